// PDCCH blind decoder top: job engine, soft buffer, decode path, OSD and result writer.
module rwb_pdcch_top
  import rwb_pkg::*;
#(
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned ID_W   = 4
) (
    input logic clk,
    input logic rst_n,

    // REGISTERS
    input  logic [11:0] s_axil_awaddr,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [11:0] s_axil_araddr,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    // SOFT VALUES
    input  logic [127:0] s_axis_tdata,
    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    input  logic         s_axis_tlast,
    input  logic [  8:0] s_axis_tuser,

    // MEMORY
    output logic [  ID_W-1:0] m_axi_awid,
    output logic [ADDR_W-1:0] m_axi_awaddr,
    output logic [       7:0] m_axi_awlen,
    output logic [       2:0] m_axi_awsize,
    output logic [       1:0] m_axi_awburst,
    output logic              m_axi_awvalid,
    input  logic              m_axi_awready,
    output logic [     127:0] m_axi_wdata,
    output logic [      15:0] m_axi_wstrb,
    output logic              m_axi_wlast,
    output logic              m_axi_wvalid,
    input  logic              m_axi_wready,
    input  logic [  ID_W-1:0] m_axi_bid,
    input  logic [       1:0] m_axi_bresp,
    input  logic              m_axi_bvalid,
    output logic              m_axi_bready,
    output logic [  ID_W-1:0] m_axi_arid,
    output logic [ADDR_W-1:0] m_axi_araddr,
    output logic [       7:0] m_axi_arlen,
    output logic [       2:0] m_axi_arsize,
    output logic [       1:0] m_axi_arburst,
    output logic              m_axi_arvalid,
    input  logic              m_axi_arready,
    input  logic [  ID_W-1:0] m_axi_rid,
    input  logic [     127:0] m_axi_rdata,
    input  logic [       1:0] m_axi_rresp,
    input  logic              m_axi_rlast,
    input  logic              m_axi_rvalid,
    output logic              m_axi_rready,

    output logic irq
);

  logic                                           rst_sync_n;

  // REGISTERS AND JOB ENGINE
  cfg_t                                           regs_cfg;
  logic                                           regs_eng_abort;
  logic                                           regs_eng_enable_set;
  logic             [   RingIndexW-1:0]           eng_regs_head;
  logic                                           eng_regs_idle;
  logic             [              1:0]           eng_regs_jobs_held;
  logic                                           eng_regs_job_valid;
  job_event_t                                     eng_regs_job;
  logic                                           eng_regs_error_valid;
  engine_error_e                                  eng_regs_error_code;
  logic             [   RingIndexW-1:0]           eng_regs_error_index;

  // ENGINE AND SOFT BUFFER
  logic                                           eng_sbuf_bind_valid;
  logic                                           eng_sbuf_bind_ready;
  bind_t                                          eng_sbuf_bind;
  logic                                           eng_sbuf_bind_aborted;
  logic                                           eng_sbuf_abort;
  logic                                           sbuf_eng_done_valid;
  stream_done_t                                   sbuf_eng_done;
  logic                                           sbuf_eng_first_valid;
  logic                                           sbuf_eng_first_bank;

  // ENGINE AND SCHEDULER
  logic                                           eng_sched_job_valid;
  logic                                           eng_sched_job_ready;
  job_ctx_t                                       eng_sched_job;
  logic                                           eng_sched_abort;
  logic                                           sched_eng_cand_req_valid;
  logic                                           sched_eng_cand_req_parity;
  logic             [        CandW-1:0]           sched_eng_cand_req_index;
  logic                                           eng_sched_cand_valid;
  cand_entry_t                                    eng_sched_cand;
  logic                                           sched_eng_done_valid;
  job_result_t                                    sched_eng_done;

  // ENGINE AND RESULT WRITER
  logic                                           eng_wr_job_valid;
  logic                                           eng_wr_job_ready;
  writeback_t                                     eng_wr_job;
  logic             [       CycleW-1:0]           eng_wr_cycle;
  logic                                           wr_eng_done_valid;
  writeback_done_t                                wr_eng_done;

  // GATHER, CONSTRUCTION AND RATE RECOVERY
  logic                                           sched_sbuf_gather_valid;
  logic                                           sched_sbuf_gather_ready;
  gather_req_t                                    sched_sbuf_gather;
  logic                                           sbuf_rr_valid;
  logic                                           sbuf_rr_ready;
  logic             [    SoftWordW-1:0]           sbuf_rr_data;
  logic                                           sbuf_rr_last;
  logic                                           sched_cc_req_valid;
  logic                                           sched_cc_req_ready;
  construct_req_t                                 sched_cc_req;
  logic                                           cc_sched_done_valid;
  construct_done_t                                cc_sched_done;
  logic                                           cc_otab_wr_valid;
  logic                                           cc_otab_wr_ready;
  osd_table_wr_t                                  cc_otab_wr_dest;
  osd_table_t                                     cc_otab_wr;
  logic                                           sched_rr_req_valid;
  logic                                           sched_rr_req_ready;
  recover_req_t                                   sched_rr_req;
  logic                                           rr_sched_done_valid;
  logic                                           rr_sched_done_half;
  logic             [     SoftSumW-1:0]           rr_sched_done_sum;
  logic                                           rr_dec_llr_valid;
  logic                                           rr_dec_llr_half;
  logic             [ LlrWordAddrW-1:0]           rr_dec_llr_addr;
  logic             [        Lanes-1:0][LlrW-1:0] rr_dec_llr_data;
  logic                                           rr_osd_llr_valid;
  logic             [ LlrWordAddrW-1:0]           rr_osd_llr_addr;
  logic             [        Lanes-1:0][LlrW-1:0] rr_osd_llr_data;

  // DECODE PATH
  logic                                           dec_cc_node_req_valid;
  logic             [        SlotW-1:0]           dec_cc_node_req_slot;
  logic             [   NodeIndexW-1:0]           dec_cc_node_req_index;
  logic                                           cc_dec_node_valid;
  node_entry_t                                    cc_dec_node;
  logic                                           dec_cc_pos_req_valid;
  logic             [        SlotW-1:0]           dec_cc_pos_req_slot;
  logic             [         PosW-3:0]           dec_cc_pos_req_word;
  logic                                           cc_dec_pos_valid;
  pos_row_t         [     PosLanes-1:0]           cc_dec_pos;
  logic                                           sched_dec_start_valid;
  logic                                           sched_dec_start_ready;
  decode_req_t                                    sched_dec_start;
  logic                                           dec_sched_done_valid;
  logic             [    ListLanes-1:0]           dec_sched_done_escalate;
  logic                                           sched_dec_member_valid;
  logic                                           sched_dec_member_ready;
  logic             [      MaxRnti-1:0]           sched_dec_member_mask;
  logic             [    ListLaneW-1:0]           sched_dec_member_lane;
  logic                                           dec_sched_result_valid;
  member_result_t                                 dec_sched_result;

  // RESULT BUFFER
  logic                                           sched_rbuf_wr_valid;
  logic                                           sched_rbuf_wr_half;
  logic             [        CandW-1:0]           sched_rbuf_wr_index;
  result_record_t                                 sched_rbuf_wr_record;
  logic                                           osdq_rbuf_req_valid;
  logic                                           osdq_rbuf_req_write;
  logic                                           osdq_rbuf_req_half;
  logic             [        CandW-1:0]           osdq_rbuf_req_index;
  result_record_t                                 osdq_rbuf_req_record;
  logic                                           osdq_rbuf_req_ready;
  logic             [      RecordW-1:0]           rbuf_osdq_rd_data;
  logic                                           dup_rbuf_req_valid;
  logic                                           dup_rbuf_req_ready;
  logic                                           dup_rbuf_req_write;
  logic                                           dup_rbuf_req_half;
  logic             [        CandW-1:0]           dup_rbuf_req_index;
  result_record_t                                 dup_rbuf_req_record;
  logic             [      RecordW-1:0]           rbuf_dup_rd_data;
  logic                                           wr_rbuf_rd_valid;
  logic                                           wr_rbuf_rd_half;
  logic             [        CandW-1:0]           wr_rbuf_rd_index;
  logic             [      RecordW-1:0]           rbuf_wr_rd_data;

  // DUPLICATE FILTER
  logic             [         CceW-1:0]           sched_dup_wr_cce;
  logic                                           sched_dup_start_valid;
  dup_start_t                                     sched_dup_start;
  logic                                           dup_sched_done_valid;
  logic             [              7:0]           dup_sched_done_count;
  // SCHEDULER, OSD QUEUE AND OSD
  logic                                           sched_osdq_job_valid;
  osd_job_t                                       sched_osdq_job;
  logic                                           sched_osdq_abort;
  logic                                           sched_osdq_member_valid;
  osd_member_t                                    sched_osdq_member;
  logic             [      CellIdW-1:0]           sched_osdq_member_cell_id;
  logic                                           sched_osdq_member_lmax64;
  logic                                           osdq_sched_recover_ready;
  logic                                           sched_osdq_recover_done;
  logic                                           sched_osd_start_valid;
  logic                                           sched_osd_start_ready;
  osd_start_t                                     sched_osd_start;
  logic                                           sched_osd_start_parity;
  logic                                           sched_osd_flush_valid;
  logic                                           osd_sched_rnti_valid;
  osd_rnti_result_t                               osd_sched_rnti;
  logic                                           osd_sched_done_valid;
  logic                                           osd_otab_req_valid;
  logic                                           osd_otab_req_ready;
  osd_table_wr_t                                  osd_otab_req;
  logic                                           otab_osd_word_valid;
  logic             [              3:0]           otab_osd_word_index;
  logic             [OsdTableWordW-1:0]           otab_osd_word;
  logic                                           osdq_sched_idle;
  logic             [              7:0]           osdq_sched_attempts;
  logic             [              7:0]           osdq_sched_passes;
  logic                                           osdq_sched_recover_valid;
  osd_decode_t                                    osdq_sched_recover;
  logic                                           osdq_dup_wr_valid;
  logic             [        CandW-1:0]           osdq_dup_wr_index;
  result_record_t                                 osdq_dup_wr_record;

  rwb_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  rwb_regs #(
      .ADDR_W(ADDR_W)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .regs_cfg            (regs_cfg),
      .regs_eng_abort      (regs_eng_abort),
      .regs_eng_enable_set (regs_eng_enable_set),
      .eng_regs_head       (eng_regs_head),
      .eng_regs_idle       (eng_regs_idle),
      .eng_regs_jobs_held  (eng_regs_jobs_held),
      .eng_regs_job_valid  (eng_regs_job_valid),
      .eng_regs_job        (eng_regs_job),
      .eng_regs_error_valid(eng_regs_error_valid),
      .eng_regs_error_code (eng_regs_error_code),
      .eng_regs_error_index(eng_regs_error_index),
      .irq                 (irq)
  );

  rwb_job_engine #(
      .ADDR_W(ADDR_W),
      .ID_W  (ID_W)
  ) u_job_engine (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .regs_cfg                 (regs_cfg),
      .regs_eng_abort           (regs_eng_abort),
      .regs_eng_enable_set      (regs_eng_enable_set),
      .eng_regs_head            (eng_regs_head),
      .eng_regs_idle            (eng_regs_idle),
      .eng_regs_jobs_held       (eng_regs_jobs_held),
      .eng_regs_job_valid       (eng_regs_job_valid),
      .eng_regs_job             (eng_regs_job),
      .eng_regs_error_valid     (eng_regs_error_valid),
      .eng_regs_error_code      (eng_regs_error_code),
      .eng_regs_error_index     (eng_regs_error_index),
      .m_axi_arid               (m_axi_arid),
      .m_axi_araddr             (m_axi_araddr),
      .m_axi_arlen              (m_axi_arlen),
      .m_axi_arsize             (m_axi_arsize),
      .m_axi_arburst            (m_axi_arburst),
      .m_axi_arvalid            (m_axi_arvalid),
      .m_axi_arready            (m_axi_arready),
      .m_axi_rid                (m_axi_rid),
      .m_axi_rdata              (m_axi_rdata),
      .m_axi_rresp              (m_axi_rresp),
      .m_axi_rlast              (m_axi_rlast),
      .m_axi_rvalid             (m_axi_rvalid),
      .m_axi_rready             (m_axi_rready),
      .eng_sbuf_bind_valid      (eng_sbuf_bind_valid),
      .eng_sbuf_bind_ready      (eng_sbuf_bind_ready),
      .eng_sbuf_bind            (eng_sbuf_bind),
      .eng_sbuf_bind_aborted    (eng_sbuf_bind_aborted),
      .eng_sbuf_abort           (eng_sbuf_abort),
      .sbuf_eng_done_valid      (sbuf_eng_done_valid),
      .sbuf_eng_done            (sbuf_eng_done),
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
      .eng_sched_cand           (eng_sched_cand),
      .sched_eng_done_valid     (sched_eng_done_valid),
      .sched_eng_done           (sched_eng_done),
      .eng_wr_job_valid         (eng_wr_job_valid),
      .eng_wr_job_ready         (eng_wr_job_ready),
      .eng_wr_job               (eng_wr_job),
      .eng_wr_cycle             (eng_wr_cycle),
      .wr_eng_done_valid        (wr_eng_done_valid),
      .wr_eng_done              (wr_eng_done)
  );

  rwb_soft_buffer u_soft_buffer (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .regs_cfg               (regs_cfg),
      .s_axis_tdata           (s_axis_tdata),
      .s_axis_tvalid          (s_axis_tvalid),
      .s_axis_tready          (s_axis_tready),
      .s_axis_tlast           (s_axis_tlast),
      .s_axis_tuser           (s_axis_tuser),
      .eng_sbuf_bind_valid    (eng_sbuf_bind_valid),
      .eng_sbuf_bind_ready    (eng_sbuf_bind_ready),
      .eng_sbuf_bind          (eng_sbuf_bind),
      .eng_sbuf_bind_aborted  (eng_sbuf_bind_aborted),
      .eng_sbuf_abort         (eng_sbuf_abort),
      .sbuf_eng_done_valid    (sbuf_eng_done_valid),
      .sbuf_eng_done          (sbuf_eng_done),
      .sbuf_eng_first_valid   (sbuf_eng_first_valid),
      .sbuf_eng_first_bank    (sbuf_eng_first_bank),
      .sched_sbuf_gather_valid(sched_sbuf_gather_valid),
      .sched_sbuf_gather_ready(sched_sbuf_gather_ready),
      .sched_sbuf_gather      (sched_sbuf_gather),
      .sbuf_rr_valid          (sbuf_rr_valid),
      .sbuf_rr_ready          (sbuf_rr_ready),
      .sbuf_rr_data           (sbuf_rr_data),
      .sbuf_rr_last           (sbuf_rr_last)
  );

  rwb_scheduler u_scheduler (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .eng_sched_job_valid        (eng_sched_job_valid),
      .eng_sched_job_ready        (eng_sched_job_ready),
      .eng_sched_job              (eng_sched_job),
      .eng_sched_abort            (eng_sched_abort),
      .eng_sched_cycle            (eng_wr_cycle),
      .sched_eng_cand_req_valid   (sched_eng_cand_req_valid),
      .sched_eng_cand_req_parity  (sched_eng_cand_req_parity),
      .sched_eng_cand_req_index   (sched_eng_cand_req_index),
      .eng_sched_cand_valid       (eng_sched_cand_valid),
      .eng_sched_cand             (eng_sched_cand),
      .sched_eng_done_valid       (sched_eng_done_valid),
      .sched_eng_done             (sched_eng_done),
      .sched_sbuf_gather_valid    (sched_sbuf_gather_valid),
      .sched_sbuf_gather_ready    (sched_sbuf_gather_ready),
      .sched_sbuf_gather          (sched_sbuf_gather),
      .sched_cc_req_valid         (sched_cc_req_valid),
      .sched_cc_req_ready         (sched_cc_req_ready),
      .sched_cc_req               (sched_cc_req),
      .cc_sched_done_valid        (cc_sched_done_valid),
      .cc_sched_done              (cc_sched_done),
      .sched_rr_req_valid         (sched_rr_req_valid),
      .sched_rr_req_ready         (sched_rr_req_ready),
      .sched_rr_req               (sched_rr_req),
      .rr_sched_done_valid        (rr_sched_done_valid),
      .rr_sched_done_half         (rr_sched_done_half),
      .rr_sched_done_sum          (rr_sched_done_sum),
      .sched_dec_start_valid      (sched_dec_start_valid),
      .sched_dec_start_ready      (sched_dec_start_ready),
      .sched_dec_start            (sched_dec_start),
      .dec_sched_done_valid       (dec_sched_done_valid),
      .dec_sched_done_escalate    (dec_sched_done_escalate),
      .sched_dec_member_valid     (sched_dec_member_valid),
      .sched_dec_member_ready     (sched_dec_member_ready),
      .sched_dec_member_mask      (sched_dec_member_mask),
      .sched_dec_member_lane      (sched_dec_member_lane),
      .regs_sched_esc_threshold   (regs_cfg.esc_threshold),
      .regs_sched_reject_threshold(regs_cfg.reject_threshold),
      .regs_sched_pbch_floor      (regs_cfg.pbch_floor),
      .dec_sched_result_valid     (dec_sched_result_valid),
      .dec_sched_result           (dec_sched_result),
      .sched_rbuf_wr_valid        (sched_rbuf_wr_valid),
      .sched_rbuf_wr_half         (sched_rbuf_wr_half),
      .sched_rbuf_wr_index        (sched_rbuf_wr_index),
      .sched_rbuf_wr_record       (sched_rbuf_wr_record),
      .sched_dup_wr_cce           (sched_dup_wr_cce),
      .sched_dup_start_valid      (sched_dup_start_valid),
      .sched_dup_start            (sched_dup_start),
      .dup_sched_done_valid       (dup_sched_done_valid),
      .dup_sched_done_count       (dup_sched_done_count),
      .sched_osdq_job_valid       (sched_osdq_job_valid),
      .sched_osdq_job             (sched_osdq_job),
      .sched_osdq_abort           (sched_osdq_abort),
      .sched_osdq_member_valid    (sched_osdq_member_valid),
      .sched_osdq_member          (sched_osdq_member),
      .sched_osdq_member_cell_id  (sched_osdq_member_cell_id),
      .sched_osdq_member_lmax64   (sched_osdq_member_lmax64),
      .osdq_sched_idle            (osdq_sched_idle),
      .osdq_sched_attempts        (osdq_sched_attempts),
      .osdq_sched_passes          (osdq_sched_passes),
      .osdq_sched_recover_valid   (osdq_sched_recover_valid),
      .osdq_sched_recover_ready   (osdq_sched_recover_ready),
      .osdq_sched_recover         (osdq_sched_recover),
      .sched_osdq_recover_done    (sched_osdq_recover_done)
  );

  rwb_code_construct u_code_construct (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .sched_cc_req_valid   (sched_cc_req_valid),
      .sched_cc_req_ready   (sched_cc_req_ready),
      .sched_cc_req         (sched_cc_req),
      .cc_sched_done_valid  (cc_sched_done_valid),
      .cc_sched_done        (cc_sched_done),
      .cc_otab_wr_valid     (cc_otab_wr_valid),
      .cc_otab_wr_ready     (cc_otab_wr_ready),
      .cc_otab_wr_dest      (cc_otab_wr_dest),
      .cc_otab_wr           (cc_otab_wr),
      .dec_cc_node_req_valid(dec_cc_node_req_valid),
      .dec_cc_node_req_slot (dec_cc_node_req_slot),
      .dec_cc_node_req_index(dec_cc_node_req_index),
      .cc_dec_node_valid    (cc_dec_node_valid),
      .cc_dec_node          (cc_dec_node),
      .dec_cc_pos_req_valid (dec_cc_pos_req_valid),
      .dec_cc_pos_req_slot  (dec_cc_pos_req_slot),
      .dec_cc_pos_req_word  (dec_cc_pos_req_word),
      .cc_dec_pos_valid     (cc_dec_pos_valid),
      .cc_dec_pos           (cc_dec_pos)
  );

  rwb_rate_recovery u_rate_recovery (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .sched_rr_req_valid (sched_rr_req_valid),
      .sched_rr_req_ready (sched_rr_req_ready),
      .sched_rr_req       (sched_rr_req),
      .sbuf_rr_valid      (sbuf_rr_valid),
      .sbuf_rr_ready      (sbuf_rr_ready),
      .sbuf_rr_data       (sbuf_rr_data),
      .sbuf_rr_last       (sbuf_rr_last),
      .rr_dec_llr_valid   (rr_dec_llr_valid),
      .rr_dec_llr_half    (rr_dec_llr_half),
      .rr_dec_llr_addr    (rr_dec_llr_addr),
      .rr_dec_llr_data    (rr_dec_llr_data),
      .rr_osd_llr_valid   (rr_osd_llr_valid),
      .rr_osd_llr_addr    (rr_osd_llr_addr),
      .rr_osd_llr_data    (rr_osd_llr_data),
      .rr_sched_done_valid(rr_sched_done_valid),
      .rr_sched_done_half (rr_sched_done_half),
      .rr_sched_done_sum  (rr_sched_done_sum)
  );

  rwb_decode_path u_decode_path (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .rr_dec_llr_valid       (rr_dec_llr_valid),
      .rr_dec_llr_half        (rr_dec_llr_half),
      .rr_dec_llr_addr        (rr_dec_llr_addr),
      .rr_dec_llr_data        (rr_dec_llr_data),
      .dec_cc_node_req_valid  (dec_cc_node_req_valid),
      .dec_cc_node_req_slot   (dec_cc_node_req_slot),
      .dec_cc_node_req_index  (dec_cc_node_req_index),
      .cc_dec_node_valid      (cc_dec_node_valid),
      .cc_dec_node            (cc_dec_node),
      .dec_cc_pos_req_valid   (dec_cc_pos_req_valid),
      .dec_cc_pos_req_slot    (dec_cc_pos_req_slot),
      .dec_cc_pos_req_word    (dec_cc_pos_req_word),
      .cc_dec_pos_valid       (cc_dec_pos_valid),
      .cc_dec_pos             (cc_dec_pos),
      .sched_dec_start_valid  (sched_dec_start_valid),
      .sched_dec_start_ready  (sched_dec_start_ready),
      .sched_dec_start        (sched_dec_start),
      .dec_sched_done_valid   (dec_sched_done_valid),
      .dec_sched_done_escalate(dec_sched_done_escalate),
      .sched_dec_member_valid (sched_dec_member_valid),
      .sched_dec_member_ready (sched_dec_member_ready),
      .sched_dec_member_mask  (sched_dec_member_mask),
      .sched_dec_member_lane  (sched_dec_member_lane),
      .dec_sched_result_valid (dec_sched_result_valid),
      .dec_sched_result       (dec_sched_result)
  );

  rwb_result_buffer u_result_buffer (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .sched_rbuf_wr_valid (sched_rbuf_wr_valid),
      .sched_rbuf_wr_half  (sched_rbuf_wr_half),
      .sched_rbuf_wr_index (sched_rbuf_wr_index),
      .sched_rbuf_wr_record(sched_rbuf_wr_record),
      .osdq_rbuf_req_valid (osdq_rbuf_req_valid),
      .osdq_rbuf_req_ready (osdq_rbuf_req_ready),
      .osdq_rbuf_req_write (osdq_rbuf_req_write),
      .osdq_rbuf_req_half  (osdq_rbuf_req_half),
      .osdq_rbuf_req_index (osdq_rbuf_req_index),
      .osdq_rbuf_req_record(osdq_rbuf_req_record),
      .rbuf_osdq_rd_data   (rbuf_osdq_rd_data),
      .dup_rbuf_req_valid  (dup_rbuf_req_valid),
      .dup_rbuf_req_ready  (dup_rbuf_req_ready),
      .dup_rbuf_req_write  (dup_rbuf_req_write),
      .dup_rbuf_req_half   (dup_rbuf_req_half),
      .dup_rbuf_req_index  (dup_rbuf_req_index),
      .dup_rbuf_req_record (dup_rbuf_req_record),
      .rbuf_dup_rd_data    (rbuf_dup_rd_data),
      .wr_rbuf_rd_valid    (wr_rbuf_rd_valid),
      .wr_rbuf_rd_half     (wr_rbuf_rd_half),
      .wr_rbuf_rd_index    (wr_rbuf_rd_index),
      .rbuf_wr_rd_data     (rbuf_wr_rd_data)
  );

  rwb_dup_filter u_dup_filter (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .sched_rbuf_wr_valid  (sched_rbuf_wr_valid),
      .sched_rbuf_wr_index  (sched_rbuf_wr_index),
      .sched_rbuf_wr_record (sched_rbuf_wr_record),
      .sched_dup_wr_cce     (sched_dup_wr_cce),
      .osdq_dup_wr_valid    (osdq_dup_wr_valid),
      .osdq_dup_wr_index    (osdq_dup_wr_index),
      .osdq_dup_wr_record   (osdq_dup_wr_record),
      .sched_dup_start_valid(sched_dup_start_valid),
      .sched_dup_start      (sched_dup_start),
      .dup_sched_done_valid (dup_sched_done_valid),
      .dup_sched_done_count (dup_sched_done_count),
      .dup_rbuf_req_valid   (dup_rbuf_req_valid),
      .dup_rbuf_req_ready   (dup_rbuf_req_ready),
      .dup_rbuf_req_write   (dup_rbuf_req_write),
      .dup_rbuf_req_half    (dup_rbuf_req_half),
      .dup_rbuf_req_index   (dup_rbuf_req_index),
      .dup_rbuf_req_record  (dup_rbuf_req_record),
      .rbuf_dup_rd_data     (rbuf_dup_rd_data)
  );

  rwb_osd_queue u_osd_queue (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .eng_osdq_cycle           (eng_wr_cycle),
      .regs_osdq_pbch_floor     (regs_cfg.pbch_floor),
      .sched_osdq_job_valid     (sched_osdq_job_valid),
      .sched_osdq_job           (sched_osdq_job),
      .sched_osdq_abort         (sched_osdq_abort),
      .sched_osdq_member_valid  (sched_osdq_member_valid),
      .sched_osdq_member        (sched_osdq_member),
      .sched_osdq_member_cell_id(sched_osdq_member_cell_id),
      .sched_osdq_member_lmax64 (sched_osdq_member_lmax64),
      .osdq_sched_idle          (osdq_sched_idle),
      .osdq_sched_attempts      (osdq_sched_attempts),
      .osdq_sched_passes        (osdq_sched_passes),
      .osdq_sched_recover_valid (osdq_sched_recover_valid),
      .osdq_sched_recover_ready (osdq_sched_recover_ready),
      .osdq_sched_recover       (osdq_sched_recover),
      .sched_osdq_recover_done  (sched_osdq_recover_done),
      .sched_osd_start_valid    (sched_osd_start_valid),
      .sched_osd_start_ready    (sched_osd_start_ready),
      .sched_osd_start          (sched_osd_start),
      .sched_osd_start_parity   (sched_osd_start_parity),
      .sched_osd_flush_valid    (sched_osd_flush_valid),
      .osd_sched_rnti_valid     (osd_sched_rnti_valid),
      .osd_sched_rnti           (osd_sched_rnti),
      .osd_sched_done_valid     (osd_sched_done_valid),
      .osdq_rbuf_req_valid      (osdq_rbuf_req_valid),
      .osdq_rbuf_req_ready      (osdq_rbuf_req_ready),
      .osdq_rbuf_req_write      (osdq_rbuf_req_write),
      .osdq_rbuf_req_half       (osdq_rbuf_req_half),
      .osdq_rbuf_req_index      (osdq_rbuf_req_index),
      .osdq_rbuf_req_record     (osdq_rbuf_req_record),
      .rbuf_osdq_rd_data        (rbuf_osdq_rd_data),
      .osdq_dup_wr_valid        (osdq_dup_wr_valid),
      .osdq_dup_wr_index        (osdq_dup_wr_index),
      .osdq_dup_wr_record       (osdq_dup_wr_record)
  );

  rwb_osd u_osd (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .regs_osd_accept       (regs_cfg.osd_accept),
      .rr_osd_llr_valid      (rr_osd_llr_valid),
      .rr_osd_llr_addr       (rr_osd_llr_addr),
      .rr_osd_llr_data       (rr_osd_llr_data),
      .sched_osd_start_valid (sched_osd_start_valid),
      .sched_osd_start_ready (sched_osd_start_ready),
      .sched_osd_start       (sched_osd_start),
      .sched_osd_start_parity(sched_osd_start_parity),
      .sched_osd_flush_valid (sched_osd_flush_valid),
      .osd_sched_rnti_valid  (osd_sched_rnti_valid),
      .osd_sched_rnti        (osd_sched_rnti),
      .osd_sched_done_valid  (osd_sched_done_valid),
      .osd_otab_req_valid    (osd_otab_req_valid),
      .osd_otab_req_ready    (osd_otab_req_ready),
      .osd_otab_req          (osd_otab_req),
      .otab_osd_word_valid   (otab_osd_word_valid),
      .otab_osd_word_index   (otab_osd_word_index),
      .otab_osd_word         (otab_osd_word)
  );

  rwb_osd_table_store u_osd_table_store (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .cc_otab_wr_valid   (cc_otab_wr_valid),
      .cc_otab_wr_ready   (cc_otab_wr_ready),
      .cc_otab_wr_dest    (cc_otab_wr_dest),
      .cc_otab_wr         (cc_otab_wr),
      .osd_otab_req_valid (osd_otab_req_valid),
      .osd_otab_req_ready (osd_otab_req_ready),
      .osd_otab_req       (osd_otab_req),
      .otab_osd_word_valid(otab_osd_word_valid),
      .otab_osd_word_index(otab_osd_word_index),
      .otab_osd_word      (otab_osd_word)
  );

  rwb_result_writer #(
      .ADDR_W(ADDR_W),
      .ID_W  (ID_W)
  ) u_result_writer (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .eng_wr_job_valid (eng_wr_job_valid),
      .eng_wr_job_ready (eng_wr_job_ready),
      .eng_wr_job       (eng_wr_job),
      .eng_wr_cycle     (eng_wr_cycle),
      .wr_eng_done_valid(wr_eng_done_valid),
      .wr_eng_done      (wr_eng_done),
      .wr_rbuf_rd_valid (wr_rbuf_rd_valid),
      .wr_rbuf_rd_half  (wr_rbuf_rd_half),
      .wr_rbuf_rd_index (wr_rbuf_rd_index),
      .rbuf_wr_rd_data  (rbuf_wr_rd_data),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready)
  );

endmodule
