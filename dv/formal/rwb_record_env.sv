// Scheduler with the duplicate filter, OSD queue and result buffer, wired as in the top.
module rwb_record_env
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JOB ENGINE
    input logic                     eng_sched_job_valid,
    input job_ctx_t                 eng_sched_job,
    input logic                     eng_sched_abort,
    input logic        [CycleW-1:0] eng_cycle,
    input logic                     eng_sched_cand_valid,
    input cand_entry_t              eng_sched_cand,

    // GATHER, CONSTRUCTION AND RATE RECOVERY
    input logic                           sched_sbuf_gather_ready,
    input logic                           sched_cc_req_ready,
    input logic                           cc_sched_done_valid,
    input construct_done_t                cc_sched_done,
    input logic                           sched_rr_req_ready,
    input logic                           rr_sched_done_valid,
    input logic                           rr_sched_done_half,
    input logic            [SoftSumW-1:0] rr_sched_done_sum,

    // DECODE PATH
    input logic                           sched_dec_start_ready,
    input logic                           dec_sched_done_valid,
    input logic           [ListLanes-1:0] dec_sched_done_escalate,
    input logic                           sched_dec_member_ready,
    input logic                           dec_sched_result_valid,
    input member_result_t                 dec_sched_result,

    // OSD ENGINE
    input logic             sched_osd_start_ready,
    input logic             osd_sched_rnti_valid,
    input osd_rnti_result_t osd_sched_rnti,
    input logic             osd_sched_done_valid,

    // RESULT WRITER
    input logic             wr_rbuf_rd_valid,
    input logic             wr_rbuf_rd_half,
    input logic [CandW-1:0] wr_rbuf_rd_index,

    // REGISTERS
    input logic              [   OsdClasses-1:0][EscThresholdW-1:0] regs_sched_esc_threshold,
    input reject_threshold_t [RejectClasses-1:0]                    regs_sched_reject_threshold,
    input logic              [     SoftSumW-1:0]                    regs_pbch_floor
);

  // SCHEDULER PORTS
  logic                           eng_sched_job_ready;
  logic                           sched_eng_cand_req_valid;
  logic                           sched_eng_cand_req_parity;
  logic           [    CandW-1:0] sched_eng_cand_req_index;
  logic                           sched_eng_done_valid;
  job_result_t                    sched_eng_done;
  logic                           sched_sbuf_gather_valid;
  gather_req_t                    sched_sbuf_gather;
  logic                           sched_cc_req_valid;
  construct_req_t                 sched_cc_req;
  logic                           sched_rr_req_valid;
  recover_req_t                   sched_rr_req;
  logic                           sched_dec_start_valid;
  decode_req_t                    sched_dec_start;
  logic                           sched_dec_member_valid;
  logic           [  MaxRnti-1:0] sched_dec_member_mask;
  logic           [ListLaneW-1:0] sched_dec_member_lane;

  // RECORD PATH
  logic                           sched_rbuf_wr_valid;
  logic                           sched_rbuf_wr_half;
  logic           [    CandW-1:0] sched_rbuf_wr_index;
  result_record_t                 sched_rbuf_wr_record;
  logic           [     CceW-1:0] sched_dup_wr_cce;
  logic                           sched_dup_start_valid;
  dup_start_t                     sched_dup_start;
  logic                           dup_sched_done_valid;
  logic           [          7:0] dup_sched_done_count;
  logic                           dup_rbuf_req_valid;
  logic                           dup_rbuf_req_ready;
  logic                           dup_rbuf_req_write;
  logic                           dup_rbuf_req_half;
  logic           [    CandW-1:0] dup_rbuf_req_index;
  result_record_t                 dup_rbuf_req_record;
  logic           [  RecordW-1:0] rbuf_dup_rd_data;
  logic           [  RecordW-1:0] rbuf_wr_rd_data;

  // OSD QUEUE PORTS
  logic                           sched_osdq_job_valid;
  osd_job_t                       sched_osdq_job;
  logic                           sched_osdq_abort;
  logic                           sched_osdq_member_valid;
  osd_member_t                    sched_osdq_member;
  logic           [  CellIdW-1:0] sched_osdq_member_cell_id;
  logic                           sched_osdq_member_lmax64;
  logic                           osdq_sched_idle;
  logic           [          7:0] osdq_sched_attempts;
  logic           [          7:0] osdq_sched_passes;
  logic                           osdq_sched_recover_valid;
  logic                           osdq_sched_recover_ready;
  osd_decode_t                    osdq_sched_recover;
  logic                           sched_osdq_recover_done;
  logic                           sched_osd_start_valid;
  osd_start_t                     sched_osd_start;
  logic                           sched_osd_start_parity;
  logic                           sched_osd_flush_valid;
  logic                           osdq_rbuf_req_valid;
  logic                           osdq_rbuf_req_ready;
  logic                           osdq_rbuf_req_write;
  logic                           osdq_rbuf_req_half;
  logic           [    CandW-1:0] osdq_rbuf_req_index;
  result_record_t                 osdq_rbuf_req_record;
  logic           [  RecordW-1:0] rbuf_osdq_rd_data;
  logic                           osdq_dup_wr_valid;
  logic           [    CandW-1:0] osdq_dup_wr_index;
  result_record_t                 osdq_dup_wr_record;

  rwb_formal_start u_formal_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  rwb_scheduler u_scheduler (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .eng_sched_job_valid        (eng_sched_job_valid),
      .eng_sched_job_ready        (eng_sched_job_ready),
      .eng_sched_job              (eng_sched_job),
      .eng_sched_abort            (eng_sched_abort),
      .eng_sched_cycle            (eng_cycle),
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
      .regs_sched_esc_threshold   (regs_sched_esc_threshold),
      .regs_sched_reject_threshold(regs_sched_reject_threshold),
      .regs_sched_pbch_floor      (regs_pbch_floor),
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

  rwb_result_buffer u_result_buffer (
      .clk                 (clk),
      .rst_n               (rst_n),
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
      .rst_n                (rst_n),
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
      .rst_n                    (rst_n),
      .eng_osdq_cycle           (eng_cycle),
      .regs_osdq_pbch_floor     (regs_pbch_floor),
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

endmodule
