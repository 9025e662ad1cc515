// Cover points of the test plan on the block's ports and the links between its units.
module tb_cover
  import rwb_pkg::*;
#(
    parameter int ADDR_W = 40
) (
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic              s_axis_tvalid,
    input logic              s_axis_tready,
    input logic              s_axis_tlast,
    input logic              m_axi_arvalid,
    input logic              m_axi_arready,
    input logic              m_axi_rvalid,
    input logic              m_axi_rready,
    input logic              m_axi_rlast,
    input logic              m_axi_awvalid,
    input logic              m_axi_awready,
    input logic [ADDR_W-1:0] m_axi_awaddr,
    input logic [       7:0] m_axi_awlen,
    input logic              m_axi_bvalid,
    input logic              m_axi_bready,

    // REGISTERS AND JOB ENGINE
    input cfg_t                           regs_cfg,
    input logic                           regs_eng_abort,
    input logic          [RingIndexW-1:0] eng_regs_head,
    input logic          [           1:0] eng_regs_jobs_held,
    input logic                           eng_regs_job_valid,
    input job_event_t                     eng_regs_job,
    input logic                           eng_regs_error_valid,
    input engine_error_e                  eng_regs_error_code,
    input logic                           eng_sbuf_bind_valid,
    input logic                           eng_sbuf_bind_ready,
    input bind_t                          eng_sbuf_bind,
    input logic                           sbuf_eng_done_valid,
    input stream_done_t                   sbuf_eng_done,
    input logic                           eng_sched_job_valid,
    input logic                           eng_sched_job_ready,
    input job_ctx_t                       eng_sched_job,
    input logic                           eng_sched_cand_valid,
    input cand_entry_t                    eng_sched_cand,

    // DECODING
    input logic           sched_rr_req_valid,
    input logic           sched_rr_req_ready,
    input recover_req_t   sched_rr_req,
    input logic           cc_dec_node_valid,
    input node_entry_t    cc_dec_node,
    input logic           sched_dec_start_valid,
    input logic           sched_dec_start_ready,
    input decode_req_t    sched_dec_start,
    input logic           dec_sched_done_valid,
    input logic [ListLanes-1:0] dec_sched_done_escalate,
    input logic           sched_dec_member_valid,
    input logic           sched_dec_member_ready,
    input logic           dec_sched_result_valid,
    input member_result_t dec_sched_result,
    input logic           sched_rbuf_wr_valid,
    input result_record_t sched_rbuf_wr_record,

    // OSD AND DUPLICATES
    input logic           sched_osd_start_valid,
    input logic           sched_osd_start_ready,
    input logic           sched_osd_flush_valid,
    input logic           osd_sched_done_valid,
    input logic           osdq_sched_recover_valid,
    input logic           osdq_sched_recover_ready,
    input logic           osdq_rbuf_req_valid,
    input logic           osdq_rbuf_req_ready,
    input logic           osdq_rbuf_req_write,
    input result_record_t osdq_rbuf_req_record,
    input logic           sched_dup_start_valid,
    input dup_start_t     sched_dup_start,
    input logic           dup_rbuf_req_valid,
    input logic           dup_rbuf_req_ready,
    input logic           dup_rbuf_req_write
);

  // TRACKING
  // These flags have no reset, because a reset cover must see them as they were when rst_n
  // fell. Each is cleared on a clock edge in reset instead.
  logic       in_occasion;
  logic [7:0] reads_open;
  logic [7:0] writes_open;
  logic       decoding;
  logic [2:0] members;
  logic       osd_busy;
  logic [7:0] last_occasion;
  logic       occasion_seen;
  logic [5:0] escalations_pending;  // verdicts whose eight-path decode has not started
  logic       escalating;
  logic       group_two_path;  // decode last started, for its verdict
  logic [ListLanes-1:0] group_lanes;
  logic       two_path_start;
  logic       escalation_start;

  assign two_path_start = rst_n && sched_dec_start_valid && sched_dec_start_ready &&
      sched_dec_start.two_path;
  assign escalation_start = rst_n && sched_dec_start_valid && sched_dec_start_ready &&
      !sched_dec_start.two_path && escalations_pending != '0;

  initial begin
    in_occasion   = 1'b0;
    reads_open    = '0;
    writes_open   = '0;
    decoding      = 1'b0;
    members       = '0;
    osd_busy      = 1'b0;
    occasion_seen = 1'b0;
    escalations_pending = '0;
    escalating    = 1'b0;
    group_two_path = 1'b0;
    group_lanes   = '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_occasion <= 1'b0;
      reads_open  <= '0;
      writes_open <= '0;
      decoding    <= 1'b0;
      members     <= '0;
      osd_busy    <= 1'b0;
      escalations_pending <= '0;
      escalating  <= 1'b0;
      group_two_path <= 1'b0;
      group_lanes <= '0;
    end else begin
      if (s_axis_tvalid && s_axis_tready) in_occasion <= !s_axis_tlast;
      reads_open <= reads_open + 8'(m_axi_arvalid && m_axi_arready) -
          8'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes_open <= writes_open + 8'(m_axi_awvalid && m_axi_awready) -
          8'(m_axi_bvalid && m_axi_bready);
      if (sched_dec_start_valid && sched_dec_start_ready) begin
        group_two_path <= sched_dec_start.two_path;
        group_lanes    <= sched_dec_start.lane_valid;
      end
      if (sched_dec_start_valid && sched_dec_start_ready) decoding <= 1'b1;
      else if (dec_sched_done_valid) decoding <= 1'b0;
      if (dec_sched_done_valid) members <= '0;
      else if (sched_dec_member_valid && sched_dec_member_ready && members != '1)
        members <= members + 1;
      if (sched_osd_start_valid && sched_osd_start_ready) osd_busy <= 1'b1;
      else if (osd_sched_done_valid || sched_osd_flush_valid) osd_busy <= 1'b0;
      if (eng_sbuf_bind_valid && eng_sbuf_bind_ready && !eng_sbuf_bind.malformed) begin
        last_occasion <= eng_sbuf_bind.occasion;
        occasion_seen <= 1'b1;
      end

      // An abort cancels the pending escalations, so the count restarts there
      if (regs_eng_abort) escalations_pending <= '0;
      else if (dec_sched_done_valid)
        escalations_pending <= escalations_pending + 6'($countones(dec_sched_done_escalate));
      else if (escalation_start) escalations_pending <= escalations_pending - 1'b1;
      if (escalation_start) escalating <= 1'b1;
      else if (dec_sched_done_valid) escalating <= 1'b0;
    end
  end

  // What was in flight when rst_n fell, held through the reset
  logic reset_mid_stream;
  logic reset_in_fetch;
  logic reset_in_writeback;
  logic reset_during_osd;

  initial begin
    reset_mid_stream   = 1'b0;
    reset_in_fetch     = 1'b0;
    reset_in_writeback = 1'b0;
    reset_during_osd   = 1'b0;
  end

  always @(negedge rst_n) begin
    reset_mid_stream   = in_occasion;
    reset_in_fetch     = (reads_open != '0);
    reset_in_writeback = (writes_open != '0);
    reset_during_osd   = osd_busy;
  end

  logic stream_done;
  logic cand_taken;
  logic rr_taken;
  logic result_pass;
  logic osdq_write;
  logic job_taken;
  logic aw_taken;

  assign stream_done = rst_n && sbuf_eng_done_valid;
  assign cand_taken  = rst_n && eng_sched_cand_valid;
  assign rr_taken    = rst_n && sched_rr_req_valid && sched_rr_req_ready;
  assign result_pass = rst_n && dec_sched_result_valid && dec_sched_result.pass;
  assign osdq_write  = rst_n && osdq_rbuf_req_valid && osdq_rbuf_req_ready && osdq_rbuf_req_write;
  assign job_taken   = rst_n && eng_sched_job_valid && eng_sched_job_ready;
  assign aw_taken    = rst_n && m_axi_awvalid && m_axi_awready;

  // PBCH AND REJECTION TRACKING
  // The job flags follow the scheduler's job, and the thresholds and floor the last decode
  // start, which is the decode whose records follow.
  logic                    dec_taken;
  logic                    job_pbch;
  logic                    job_lmax8;
  logic                    job_lmax64;
  logic                    osd_pbch;
  logic                    under_floor;
  logic [RejectBaseW-1:0]  reject_base;
  logic [RejectSlopeW-1:0] reject_slope;
  logic                    pbch_list_pass;
  logic [1:0]              pbch_v;

  assign dec_taken = rst_n && sched_dec_start_valid && sched_dec_start_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_pbch    <= 1'b0;
      job_lmax8   <= 1'b0;
      job_lmax64  <= 1'b0;
      osd_pbch    <= 1'b0;
      under_floor <= 1'b0;
    end else begin
      if (job_taken) begin
        job_pbch   <= eng_sched_job.pbch;
        job_lmax8  <= 1'b0;
        job_lmax64 <= 1'b0;
      end else if (cand_taken && job_pbch && eng_sched_cand.check_code == CheckNone) begin
        if (eng_sched_cand.lmax64) job_lmax64 <= 1'b1;
        else job_lmax8 <= 1'b1;
      end
      if (sched_osd_start_valid && sched_osd_start_ready) osd_pbch <= job_pbch;
      if (dec_taken) begin
        under_floor  <= sched_dec_start.pbch && sched_dec_start.soft_sum < sched_dec_start.pbch_floor;
        reject_base  <= sched_dec_start.reject_threshold.base;
        reject_slope <= sched_dec_start.reject_threshold.slope;
      end
    end
  end

  // v from the record's SFN bits, the third (bit 25) and second (bit 26) least significant
  assign pbch_list_pass = rst_n && sched_rbuf_wr_valid && job_pbch &&
      sched_rbuf_wr_record.outcome == OUTCOME_PASS && !sched_rbuf_wr_record.osd;
  assign pbch_v = {sched_rbuf_wr_record.payload[25], sched_rbuf_wr_record.payload[26]};

  // JOBS AND RING
  cp_two_jobs_held :
  cover property (@(posedge clk) rst_n && eng_regs_jobs_held == 2'd2);

  cp_ring_wrap :
  cover property (@(posedge clk) rst_n && eng_regs_head != '0 ##1 rst_n && eng_regs_head == '0);

  cp_job_48_candidates :
  cover property (@(posedge clk) job_taken && !eng_sched_job.aborted &&
                  eng_sched_job.num_cand == CandW'(MaxCand));

  cp_disable_with_job_held :
  cover property (@(posedge clk) rst_n && !regs_cfg.enable && eng_regs_jobs_held != '0);

  // ERRORS AND CHECKS
  cp_desc_read_error :
  cover property (@(posedge clk) rst_n && eng_regs_error_valid &&
                  eng_regs_error_code == ENGINE_ERROR_DESC_READ);

  cp_status_addr_misaligned :
  cover property (@(posedge clk) rst_n && eng_regs_error_valid &&
                  eng_regs_error_code == ENGINE_ERROR_STATUS_ADDR);

  cp_write_error :
  cover property (@(posedge clk) rst_n && eng_regs_error_valid &&
                  eng_regs_error_code == ENGINE_ERROR_WRITE);

  cp_malformed_header :
  cover property (@(posedge clk) rst_n && eng_regs_job_valid && eng_regs_job.malformed);

  cp_invalid_candidate :
  cover property (@(posedge clk) cand_taken && eng_sched_cand.check_code != CheckNone);

  cp_invalid_k_over_e :
  cover property (@(posedge clk) cand_taken && eng_sched_cand.check_code == CheckKOverE);

  cp_invalid_fifth_size :
  cover property (@(posedge clk) cand_taken && eng_sched_cand.check_code == CheckFifthSize);

  // STREAM
  cp_underrun :
  cover property (@(posedge clk) stream_done && sbuf_eng_done.flags.underrun);

  cp_overrun :
  cover property (@(posedge clk) stream_done && sbuf_eng_done.flags.overrun);

  cp_stream_timeout :
  cover property (@(posedge clk) stream_done && sbuf_eng_done.flags.timeout);

  cp_stream_sync :
  cover property (@(posedge clk) stream_done && sbuf_eng_done.flags.sync);

  cp_occasion_wrap :
  cover property (@(posedge clk) rst_n && eng_sbuf_bind_valid && eng_sbuf_bind_ready &&
                  occasion_seen && last_occasion == 8'd255 && eng_sbuf_bind.occasion == 8'd0);

  // ABORT AND RESET
  cp_abort_idle :
  cover property (@(posedge clk) rst_n && regs_eng_abort && eng_regs_jobs_held == '0);

  cp_abort_mid_stream :
  cover property (@(posedge clk) rst_n && regs_eng_abort && in_occasion);

  cp_abort_decoding :
  cover property (@(posedge clk) rst_n && regs_eng_abort && decoding);

  cp_reset_mid_stream :
  cover property (@(posedge clk) !rst_n && reset_mid_stream);

  cp_reset_in_fetch :
  cover property (@(posedge clk) !rst_n && reset_in_fetch);

  cp_reset_in_writeback :
  cover property (@(posedge clk) !rst_n && reset_in_writeback);

  // DECODING
  cp_repetition :
  cover property (@(posedge clk) rr_taken && !sched_rr_req.osd &&
                  sched_rr_req.rm_mode == RM_REPETITION);

  cp_puncture :
  cover property (@(posedge clk) rr_taken && !sched_rr_req.osd &&
                  sched_rr_req.rm_mode == RM_PUNCTURE);

  cp_shorten :
  cover property (@(posedge clk) rr_taken && !sched_rr_req.osd &&
                  sched_rr_req.rm_mode == RM_SHORTEN);

  cp_node_rate0 :
  cover property (@(posedge clk) rst_n && cc_dec_node_valid && cc_dec_node.kind == NODE_RATE0);

  cp_node_rate1 :
  cover property (@(posedge clk) rst_n && cc_dec_node_valid && cc_dec_node.kind == NODE_RATE1);

  cp_node_rep :
  cover property (@(posedge clk) rst_n && cc_dec_node_valid && cc_dec_node.kind == NODE_REP);

  cp_node_spc :
  cover property (@(posedge clk) rst_n && cc_dec_node_valid && cc_dec_node.kind == NODE_SPC);

  // Members are handed over one by one after the decode ends, so the second one since the
  // end marks a merged decode.
  cp_merged_decode :
  cover property (@(posedge clk) rst_n && sched_dec_member_valid && sched_dec_member_ready &&
                  members == 3'd1);

  cp_multiple_match :
  cover property (@(posedge clk) result_pass && dec_sched_result.multiple_match);

  cp_records_cross_4k :
  cover property (@(posedge clk) aw_taken && m_axi_awaddr[11:0] != '0 &&
                  13'(m_axi_awaddr[11:0]) + (13'(m_axi_awlen) + 13'd1) * 13'd16 == 13'h1000);

  // OSD
  cp_osd_budget_zero :
  cover property (@(posedge clk) job_taken && eng_sched_job.osd_enable &&
                  eng_sched_job.cycle_budget == '0);

  cp_osd_admitted :
  cover property (@(posedge clk) rst_n && sched_osd_start_valid && sched_osd_start_ready);

  cp_osd_refused_budget :
  cover property (@(posedge clk) osdq_write && osdq_rbuf_req_record.osd_skipped);

  cp_osd_pass :
  cover property (@(posedge clk) osdq_write && osdq_rbuf_req_record.osd &&
                  osdq_rbuf_req_record.outcome == OUTCOME_PASS);

  cp_abort_during_osd :
  cover property (@(posedge clk) rst_n && regs_eng_abort && osd_busy);

  cp_reset_during_osd :
  cover property (@(posedge clk) !rst_n && reset_during_osd);

  // ADAPTIVE DECODING
  cp_two_path_one_lane :
  cover property (@(posedge clk) two_path_start && sched_dec_start.lane_valid == 4'b0001);

  cp_two_path_two_lanes :
  cover property (@(posedge clk) two_path_start && sched_dec_start.lane_valid == 4'b0011);

  cp_two_path_four_lanes :
  cover property (@(posedge clk) two_path_start && sched_dec_start.lane_valid == 4'b1111);

  cp_escalate_lane0 :
  cover property (@(posedge clk) rst_n && dec_sched_done_valid && dec_sched_done_escalate[0]);

  cp_escalate_lane1 :
  cover property (@(posedge clk) rst_n && dec_sched_done_valid && dec_sched_done_escalate[1]);

  cp_escalate_lane2 :
  cover property (@(posedge clk) rst_n && dec_sched_done_valid && dec_sched_done_escalate[2]);

  cp_escalate_lane3 :
  cover property (@(posedge clk) rst_n && dec_sched_done_valid && dec_sched_done_escalate[3]);

  cp_group_all_escalate :
  cover property (@(posedge clk) rst_n && dec_sched_done_valid && group_two_path &&
                  $countones(group_lanes) >= 2 && dec_sched_done_escalate == group_lanes);

  cp_abort_during_escalation :
  cover property (@(posedge clk) rst_n && regs_eng_abort && escalating);

  // EARLY REJECTION
  cp_reject_escalation :
  cover property (@(posedge clk) rst_n && sched_rbuf_wr_valid && sched_rbuf_wr_record.escalated &&
                  sched_rbuf_wr_record.rejected);

  cp_reject_osd_pass :
  cover property (@(posedge clk) osdq_write && osdq_rbuf_req_record.osd &&
                  osdq_rbuf_req_record.rejected && osdq_rbuf_req_record.outcome == OUTCOME_PASS);

  // The queue drops its re-fetch request without a grant once the attempt no longer fits.
  cp_osd_refetch_withdrawn :
  cover property (@(posedge clk) rst_n && osdq_sched_recover_valid && !osdq_sched_recover_ready
                  ##1 rst_n && !osdq_sched_recover_valid);

  // Rejection at a BASE alone (SLOPE 0) and at a SLOPE alone (BASE 0), so that the limit at the
  // rejecting node end is the product of S with one field
  cp_reject_by_base :
  cover property (@(posedge clk) rst_n && sched_rbuf_wr_valid && sched_rbuf_wr_record.rejected &&
                  reject_slope == '0 && reject_base != '0 && reject_base != RejectBaseOff);

  cp_reject_by_slope :
  cover property (@(posedge clk) rst_n && sched_rbuf_wr_valid && sched_rbuf_wr_record.rejected &&
                  reject_slope != '0 && reject_base == '0);

  // AL1 with E - K under 32, where shortening leaves fewer than 32 counted frozen positions
  cp_reject_exempt_decode :
  cover property (@(posedge clk) dec_taken && sched_dec_start.early_reject &&
                  !sched_dec_start.two_path && sched_dec_start.params.al_log2 == '0 &&
                  sched_dec_start.params.e < EW'(sched_dec_start.params.k) + EW'(32));

  // PBCH
  // One label per v and L_max, since the coverage summary adds up a label's instances
  cp_pbch_v0_lmax8 :
  cover property (@(posedge clk) pbch_list_pass && pbch_v == 2'd0 && job_lmax8 && !job_lmax64);

  cp_pbch_v1_lmax8 :
  cover property (@(posedge clk) pbch_list_pass && pbch_v == 2'd1 && job_lmax8 && !job_lmax64);

  cp_pbch_v2_lmax8 :
  cover property (@(posedge clk) pbch_list_pass && pbch_v == 2'd2 && job_lmax8 && !job_lmax64);

  cp_pbch_v3_lmax8 :
  cover property (@(posedge clk) pbch_list_pass && pbch_v == 2'd3 && job_lmax8 && !job_lmax64);

  cp_pbch_v0_lmax64 :
  cover property (@(posedge clk) pbch_list_pass && pbch_v == 2'd0 && job_lmax64 && !job_lmax8);

  cp_pbch_v1_lmax64 :
  cover property (@(posedge clk) pbch_list_pass && pbch_v == 2'd1 && job_lmax64 && !job_lmax8);

  cp_pbch_v2_lmax64 :
  cover property (@(posedge clk) pbch_list_pass && pbch_v == 2'd2 && job_lmax64 && !job_lmax8);

  cp_pbch_v3_lmax64 :
  cover property (@(posedge clk) pbch_list_pass && pbch_v == 2'd3 && job_lmax64 && !job_lmax8);

  cp_pbch_floor_fail :
  cover property (@(posedge clk) rst_n && dec_sched_result_valid && under_floor &&
                  !dec_sched_result.pass && !dec_sched_result.rejected);

  cp_pbch_invalid_cell_id :
  cover property (@(posedge clk) cand_taken && eng_sched_cand.check_code == CheckCellId);

  cp_pbch_invalid_repeat :
  cover property (@(posedge clk) cand_taken && eng_sched_cand.check_code == CheckPbchRepeat);

  cp_pbch_osd_pass :
  cover property (@(posedge clk) osdq_write && osd_pbch && osdq_rbuf_req_record.osd &&
                  osdq_rbuf_req_record.outcome == OUTCOME_PASS);

  cp_pbch_escalation :
  cover property (@(posedge clk) escalation_start && sched_dec_start.pbch);

  cp_pbch_rejected :
  cover property (@(posedge clk) rst_n && sched_rbuf_wr_valid && job_pbch &&
                  sched_rbuf_wr_record.rejected);

  cp_abort_pbch_decode :
  cover property (@(posedge clk) rst_n && regs_eng_abort && decoding && job_pbch);

  cp_abort_pbch_osd :
  cover property (@(posedge clk) rst_n && regs_eng_abort && osd_busy && osd_pbch);

  // PBCH DECODE TIME
  // Cycles from an eight-path PBCH decode's start to its verdict, for the performance report
  longint unsigned cover_cycle;
  longint unsigned pbch_start_cycle;
  logic            pbch_timing;

  initial cover_cycle = 0;
  always @(posedge clk) cover_cycle <= cover_cycle + 1;

  always @(posedge clk) begin
    if (!rst_n) pbch_timing <= 1'b0;
    else if (dec_taken && sched_dec_start.pbch && !sched_dec_start.two_path) begin
      pbch_timing      <= 1'b1;
      pbch_start_cycle <= cover_cycle;
    end else if (pbch_timing && dec_sched_done_valid) begin
      pbch_timing <= 1'b0;
      $display("PERF pbch_decode_cycles=%0d", cover_cycle - pbch_start_cycle);
    end
  end

  // DUPLICATES
  cp_dup_removed :
  cover property (@(posedge clk) rst_n && dup_rbuf_req_valid && dup_rbuf_req_ready &&
                  dup_rbuf_req_write);

  cp_dup_disabled_job :
  cover property (@(posedge clk) rst_n && sched_dup_start_valid && !sched_dup_start.enable);

endmodule

bind rwb_pdcch_top tb_cover #(
    .ADDR_W(ADDR_W)
) u_tb_cover (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .s_axis_tvalid         (s_axis_tvalid),
    .s_axis_tready         (s_axis_tready),
    .s_axis_tlast          (s_axis_tlast),
    .m_axi_arvalid         (m_axi_arvalid),
    .m_axi_arready         (m_axi_arready),
    .m_axi_rvalid          (m_axi_rvalid),
    .m_axi_rready          (m_axi_rready),
    .m_axi_rlast           (m_axi_rlast),
    .m_axi_awvalid         (m_axi_awvalid),
    .m_axi_awready         (m_axi_awready),
    .m_axi_awaddr          (m_axi_awaddr),
    .m_axi_awlen           (m_axi_awlen),
    .m_axi_bvalid          (m_axi_bvalid),
    .m_axi_bready          (m_axi_bready),
    .regs_cfg              (regs_cfg),
    .regs_eng_abort        (regs_eng_abort),
    .eng_regs_head         (eng_regs_head),
    .eng_regs_jobs_held    (eng_regs_jobs_held),
    .eng_regs_job_valid    (eng_regs_job_valid),
    .eng_regs_job          (eng_regs_job),
    .eng_regs_error_valid  (eng_regs_error_valid),
    .eng_regs_error_code   (eng_regs_error_code),
    .eng_sbuf_bind_valid   (eng_sbuf_bind_valid),
    .eng_sbuf_bind_ready   (eng_sbuf_bind_ready),
    .eng_sbuf_bind         (eng_sbuf_bind),
    .sbuf_eng_done_valid   (sbuf_eng_done_valid),
    .sbuf_eng_done         (sbuf_eng_done),
    .eng_sched_job_valid   (eng_sched_job_valid),
    .eng_sched_job_ready   (eng_sched_job_ready),
    .eng_sched_job         (eng_sched_job),
    .eng_sched_cand_valid  (eng_sched_cand_valid),
    .eng_sched_cand        (eng_sched_cand),
    .sched_rr_req_valid    (sched_rr_req_valid),
    .sched_rr_req_ready    (sched_rr_req_ready),
    .sched_rr_req          (sched_rr_req),
    .cc_dec_node_valid     (cc_dec_node_valid),
    .cc_dec_node           (cc_dec_node),
    .sched_dec_start_valid (sched_dec_start_valid),
    .sched_dec_start_ready (sched_dec_start_ready),
    .sched_dec_start       (sched_dec_start),
    .dec_sched_done_valid  (dec_sched_done_valid),
    .dec_sched_done_escalate(dec_sched_done_escalate),
    .sched_dec_member_valid(sched_dec_member_valid),
    .sched_dec_member_ready(sched_dec_member_ready),
    .dec_sched_result_valid(dec_sched_result_valid),
    .dec_sched_result      (dec_sched_result),
    .sched_rbuf_wr_valid   (sched_rbuf_wr_valid),
    .sched_rbuf_wr_record  (sched_rbuf_wr_record),
    .sched_osd_start_valid (sched_osd_start_valid),
    .sched_osd_start_ready (sched_osd_start_ready),
    .sched_osd_flush_valid (sched_osd_flush_valid),
    .osd_sched_done_valid  (osd_sched_done_valid),
    .osdq_sched_recover_valid(osdq_sched_recover_valid),
    .osdq_sched_recover_ready(osdq_sched_recover_ready),
    .osdq_rbuf_req_valid   (osdq_rbuf_req_valid),
    .osdq_rbuf_req_ready   (osdq_rbuf_req_ready),
    .osdq_rbuf_req_write   (osdq_rbuf_req_write),
    .osdq_rbuf_req_record  (osdq_rbuf_req_record),
    .sched_dup_start_valid (sched_dup_start_valid),
    .sched_dup_start       (sched_dup_start),
    .dup_rbuf_req_valid    (dup_rbuf_req_valid),
    .dup_rbuf_req_ready    (dup_rbuf_req_ready),
    .dup_rbuf_req_write    (dup_rbuf_req_write)
);
