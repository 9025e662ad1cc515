// Bus, hand-off and ring order checks for rwb_job_engine.
module rwb_job_engine_chk
  import rwb_pkg::*;
#(
    parameter int unsigned ADDR_W = 40
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           cfg_enable,
    input logic          [RingIndexW-1:0] cfg_ring_tail,
    input logic          [RingIndexW-1:0] eng_regs_head,
    input logic                           eng_regs_idle,
    input logic          [           1:0] eng_regs_jobs_held,
    input logic                           eng_regs_job_valid,
    input logic                           eng_regs_error_valid,
    input engine_error_e                  eng_regs_error_code,
    input logic          [    ADDR_W-1:0] m_axi_araddr,
    input logic          [           7:0] m_axi_arlen,
    input logic          [           2:0] m_axi_arsize,
    input logic          [           1:0] m_axi_arburst,
    input logic                           m_axi_arvalid,
    input logic                           m_axi_arready,
    input logic                           m_axi_rlast,
    input logic                           m_axi_rvalid,
    input logic                           m_axi_rready,
    input logic                           eng_sbuf_bind_valid,
    input logic                           eng_sbuf_bind_ready,
    input bind_t                          eng_sbuf_bind,
    input logic                           eng_sbuf_bind_aborted,
    input logic                           regs_eng_abort,
    input logic                           eng_sbuf_abort,
    input logic                           sbuf_eng_done_valid,
    input logic                           sbuf_eng_done_bank,
    input logic                           sbuf_eng_first_valid,
    input logic                           sbuf_eng_first_bank,
    input logic                           eng_sched_job_valid,
    input logic                           eng_sched_job_ready,
    input job_ctx_t                       eng_sched_job,
    input logic                           eng_sched_abort,
    input logic                           sched_eng_cand_req_valid,
    input logic                           sched_eng_cand_req_parity,
    input logic          [     CandW-1:0] sched_eng_cand_req_index,
    input logic                           eng_sched_cand_valid,
    input logic                           sched_eng_done_valid,
    input logic                           sched_eng_done_parity,
    input logic                           eng_wr_job_valid,
    input logic                           eng_wr_job_ready,
    input writeback_t                     eng_wr_job,
    input logic          [    CycleW-1:0] eng_wr_cycle,
    input logic                           wr_eng_done_valid,
    input logic                           wr_eng_done_parity,
    input job_state_e                     job_state_0,
    input job_state_e                     job_state_1,
    input logic          [           1:0] job_aborted,
    input logic          [RingIndexW-1:0] job_ring_index_0,
    input logic          [RingIndexW-1:0] job_ring_index_1,
    input logic                           fetch_start,
    input logic          [RingIndexW-1:0] fetch_index_q,
    input logic                           halted_q,
    input logic          [           3:0] r_count_q,
    input logic          [RingIndexW-1:0] ring_mask,
    input logic          [           3:0] sched_job_num_rnti
);

  logic [       1:0] owned_sched;
  logic [       1:0] owned_write;
  logic [       1:0] streaming;
  logic [       1:0] held;
  logic              head_parity_q;
  logic [       1:0] first_seen_q;
  logic [CycleW-1:0] first_beat_wait;

  assign streaming   = {job_state_1 == JOB_STREAM, job_state_0 == JOB_STREAM};
  assign owned_sched = {job_state_1 == JOB_SCHED, job_state_0 == JOB_SCHED};
  assign owned_write = {job_state_1 == JOB_WRITE, job_state_0 == JOB_WRITE};
  assign held        = {job_state_1 != JOB_FREE, job_state_0 != JOB_FREE};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_parity_q <= 1'b0;
    end else if (wr_eng_done_valid) begin
      head_parity_q <= !head_parity_q;
    end
  end

  assign first_beat_wait = eng_sched_job.first_beat_cycle - eng_sched_job.start_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seen_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (sbuf_eng_done_valid && sbuf_eng_done_bank == 1'(p)) first_seen_q[p] <= 1'b0;
        else if (sbuf_eng_first_valid && sbuf_eng_first_bank == 1'(p)) first_seen_q[p] <= 1'b1;
      end
    end
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !m_axi_arvalid && !m_axi_rready &&
      !eng_sbuf_bind_valid && !eng_sched_job_valid && !eng_wr_job_valid && !eng_sbuf_abort &&
      !eng_sched_abort && !eng_sched_cand_valid && !eng_regs_job_valid && !eng_regs_error_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        m_axi_arvalid,
        m_axi_rready,
        eng_sbuf_bind_valid,
        eng_sched_job_valid,
        eng_wr_job_valid,
        eng_sbuf_abort,
        eng_sched_abort,
        eng_regs_job_valid,
        eng_regs_error_valid,
        eng_regs_idle,
        eng_regs_jobs_held,
        eng_regs_head
      }
  ));

  // DESCRIPTOR READ
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_araddr
  ));

  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen == 8'd15 &&
      m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01 && m_axi_araddr[7:0] == '0);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> !m_axi_rready);

  a_rlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready |->
      m_axi_rlast == (r_count_q == 4'd15));

  a_fetch_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_start |-> cfg_enable &&
      !halted_q && |((fetch_index_q ^ cfg_ring_tail) & ring_mask));

  a_fetch_index :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_start |-> fetch_index_q == ((
      eng_regs_head + RingIndexW'($countones(
      held
  ))) & ring_mask));

  // HAND-OFF HANDSHAKES
  a_bind_held :
  assert property (@(posedge clk) disable iff (!rst_n) eng_sbuf_bind_valid &&
      !eng_sbuf_bind_ready |=> eng_sbuf_bind_valid && $stable(
      eng_sbuf_bind
  ) && (eng_sbuf_bind_aborted || !$past(
      eng_sbuf_bind_aborted
  )));

  a_sched_job_held :
  assert property (@(posedge clk) disable iff (!rst_n) eng_sched_job_valid &&
      !eng_sched_job_ready |=> eng_sched_job_valid && $stable(
      eng_sched_job
  ));

  a_wr_job_held :
  assert property (@(posedge clk) disable iff (!rst_n) eng_wr_job_valid && !eng_wr_job_ready |=>
      eng_wr_job_valid && $stable(
      eng_wr_job
  ));

  a_wr_job_fields :
  assert property (@(posedge clk) disable iff (!rst_n) eng_wr_job_valid |->
      eng_wr_job.num_records <= CandW'(MaxCand) && eng_wr_job.status.completion <=
      COMPLETION_ABORTED && eng_wr_job.status_addr[4:0] == '0 &&
      (eng_wr_job.status.completion != COMPLETION_MALFORMED || eng_wr_job.num_records == '0));

  a_malformed_no_counts :
  assert property (@(posedge clk) disable iff (!rst_n) eng_wr_job_valid &&
      (eng_wr_job.status.completion == COMPLETION_MALFORMED) |-> eng_wr_job.status.passes == '0 &&
      eng_wr_job.status.osd_attempts == '0 && eng_wr_job.status.osd_passes == '0 &&
      eng_wr_job.status.escalations == '0 && eng_wr_job.status.rejections == '0);

  // OWNERSHIP OF PULSES AND READS
  a_stream_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sbuf_eng_done_valid |->
      streaming[sbuf_eng_done_bank]);

  a_first_beat_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sbuf_eng_first_valid |->
      streaming[sbuf_eng_first_bank] && !first_seen_q[sbuf_eng_first_bank]);

  a_first_beat_before_done :
  assert property (@(posedge clk) disable iff (!rst_n) sbuf_eng_done_valid |->
      first_seen_q[sbuf_eng_done_bank] ||
      (sbuf_eng_first_valid && sbuf_eng_first_bank == sbuf_eng_done_bank));

  a_first_beat_after_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) eng_sched_job_valid |->
      !first_beat_wait[CycleW-1]);

  a_sched_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) sched_eng_done_valid |->
      owned_sched[sched_eng_done_parity]);

  a_cand_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) sched_eng_cand_req_valid |->
      owned_sched[sched_eng_cand_req_parity] && sched_eng_cand_req_index < CandW'(MaxCand));

  a_write_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) wr_eng_done_valid |->
      owned_write[wr_eng_done_parity]);

  // RING ORDER
  a_write_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) wr_eng_done_valid |->
      wr_eng_done_parity == head_parity_q);

  a_write_done_at_head :
  assert property (@(posedge clk) disable iff (!rst_n) wr_eng_done_valid |-> eng_regs_head == (
      wr_eng_done_parity ? job_ring_index_1 : job_ring_index_0));

  a_sched_job_after_stream :
  assert property (@(posedge clk) disable iff (!rst_n) eng_sched_job_valid |->
      owned_sched[eng_sched_job.parity]);

  // ABORT
  a_abort_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_eng_abort |-> eng_sbuf_abort &&
      eng_sched_abort);

  a_abort_pulses_together :
  assert property (@(posedge clk) disable iff (!rst_n) eng_sbuf_abort |-> eng_sched_abort);

  // Every held job outside write-back is marked from the cycle after the pulse, a descriptor
  // read in flight included.
  a_abort_marks_held :
  assert property (@(posedge clk) disable iff (!rst_n) regs_eng_abort |=> (!$past(
      held[0]
  ) || job_aborted[0] || owned_write[0] || $past(
      owned_write[0]
  )) && (!$past(
      held[1]
  ) || job_aborted[1] || owned_write[1] || $past(
      owned_write[1]
  )));

  a_bind_marked :
  assert property (@(posedge clk) disable iff (!rst_n) eng_sbuf_bind_valid |->
      eng_sbuf_bind_aborted == job_aborted[eng_sbuf_bind.bank]);

  // STATUS AND REPORTS
  a_held_limit :
  assert property (@(posedge clk) disable iff (!rst_n) eng_regs_jobs_held <= 2'd2);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) eng_regs_idle |-> eng_regs_jobs_held == '0
      && !m_axi_arvalid && !m_axi_rready);

  a_error_code :
  assert property (@(posedge clk) disable iff (!rst_n) eng_regs_error_valid |->
      eng_regs_error_code != ENGINE_ERROR_NONE);

  a_cycle_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> eng_wr_cycle == $past(
      eng_wr_cycle
  ) + CycleW'(1));

  // PBCH JOBS
  a_pbch_rnti_forced :
  assert property (@(posedge clk) disable iff (!rst_n) eng_sched_job_valid && eng_sched_job.pbch
      |-> eng_sched_job.rnti == '0 && eng_sched_job.osd_rnti_mask == 8'h01 &&
      !eng_sched_job.dup_enable);

  a_pbch_num_rnti :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_sched_job_valid && eng_sched_job.pbch |-> sched_job_num_rnti == 4'd1);

endmodule

bind rwb_job_engine rwb_job_engine_chk #(
    .ADDR_W(ADDR_W)
) u_rwb_job_engine_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .cfg_enable               (regs_cfg.enable),
    .cfg_ring_tail            (regs_cfg.ring_tail),
    .eng_regs_head            (eng_regs_head),
    .eng_regs_idle            (eng_regs_idle),
    .eng_regs_jobs_held       (eng_regs_jobs_held),
    .eng_regs_job_valid       (eng_regs_job_valid),
    .eng_regs_error_valid     (eng_regs_error_valid),
    .eng_regs_error_code      (eng_regs_error_code),
    .m_axi_araddr             (m_axi_araddr),
    .m_axi_arlen              (m_axi_arlen),
    .m_axi_arsize             (m_axi_arsize),
    .m_axi_arburst            (m_axi_arburst),
    .m_axi_arvalid            (m_axi_arvalid),
    .m_axi_arready            (m_axi_arready),
    .m_axi_rlast              (m_axi_rlast),
    .m_axi_rvalid             (m_axi_rvalid),
    .m_axi_rready             (m_axi_rready),
    .eng_sbuf_bind_valid      (eng_sbuf_bind_valid),
    .eng_sbuf_bind_ready      (eng_sbuf_bind_ready),
    .eng_sbuf_bind            (eng_sbuf_bind),
    .eng_sbuf_bind_aborted    (eng_sbuf_bind_aborted),
    .regs_eng_abort           (regs_eng_abort),
    .eng_sbuf_abort           (eng_sbuf_abort),
    .sbuf_eng_done_valid      (sbuf_eng_done_valid),
    .sbuf_eng_done_bank       (sbuf_eng_done.bank),
    .sbuf_eng_first_valid     (sbuf_eng_first_valid),
    .sbuf_eng_first_bank      (sbuf_eng_first_bank),
    .eng_sched_job_valid      (eng_sched_job_valid),
    .eng_sched_job_ready      (eng_sched_job_ready),
    .eng_sched_job            (eng_sched_job),
    .eng_sched_abort          (eng_sched_abort),
    .sched_eng_cand_req_valid (sched_eng_cand_req_valid),
    .sched_eng_cand_req_parity(sched_eng_cand_req_parity),
    .sched_eng_cand_req_index (sched_eng_cand_req_index),
    .eng_sched_cand_valid     (eng_sched_cand_valid),
    .sched_eng_done_valid     (sched_eng_done_valid),
    .sched_eng_done_parity    (sched_eng_done.parity),
    .eng_wr_job_valid         (eng_wr_job_valid),
    .eng_wr_job_ready         (eng_wr_job_ready),
    .eng_wr_job               (eng_wr_job),
    .eng_wr_cycle             (eng_wr_cycle),
    .wr_eng_done_valid        (wr_eng_done_valid),
    .wr_eng_done_parity       (wr_eng_done.parity),
    .job_state_0              (job_state_q[0]),
    .job_state_1              (job_state_q[1]),
    .job_aborted              (job_aborted_q),
    .job_ring_index_0         (job_ring_index_q[0]),
    .job_ring_index_1         (job_ring_index_q[1]),
    .fetch_start              (fetch_start),
    .fetch_index_q            (fetch_index_q),
    .halted_q                 (halted_q),
    .r_count_q                (r_count_q),
    .ring_mask                (ring_mask),
    .sched_job_num_rnti       (job_header_q[eng_sched_job.parity].num_rnti)
);
