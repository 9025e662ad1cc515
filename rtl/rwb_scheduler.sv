// Blind-search scheduler: candidate table, merging, work order and record writes for one job.
module rwb_scheduler
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JOB
    input  logic                  eng_sched_job_valid,
    output logic                  eng_sched_job_ready,
    input  job_ctx_t              eng_sched_job,
    input  logic                  eng_sched_abort,
    input  logic     [CycleW-1:0] eng_sched_cycle,

    // CANDIDATE TABLE
    output logic                    sched_eng_cand_req_valid,
    output logic                    sched_eng_cand_req_parity,
    output logic        [CandW-1:0] sched_eng_cand_req_index,
    input  logic                    eng_sched_cand_valid,
    input  cand_entry_t             eng_sched_cand,
    output logic                    sched_eng_done_valid,
    output job_result_t             sched_eng_done,

    // GATHER, CONSTRUCTION AND RATE RECOVERY
    output logic                           sched_sbuf_gather_valid,
    input  logic                           sched_sbuf_gather_ready,
    output gather_req_t                    sched_sbuf_gather,
    output logic                           sched_cc_req_valid,
    input  logic                           sched_cc_req_ready,
    output construct_req_t                 sched_cc_req,
    input  logic                           cc_sched_done_valid,
    input  construct_done_t                cc_sched_done,
    output logic                           sched_rr_req_valid,
    input  logic                           sched_rr_req_ready,
    output recover_req_t                   sched_rr_req,
    input  logic                           rr_sched_done_valid,
    input  logic                           rr_sched_done_half,
    input  logic            [SoftSumW-1:0] rr_sched_done_sum,

    // DECODE PATH
    output logic                                                     sched_dec_start_valid,
    input  logic                                                     sched_dec_start_ready,
    output decode_req_t                                              sched_dec_start,
    input  logic                                                     dec_sched_done_valid,
    input  logic              [    ListLanes-1:0]                    dec_sched_done_escalate,
    output logic                                                     sched_dec_member_valid,
    input  logic                                                     sched_dec_member_ready,
    output logic              [      MaxRnti-1:0]                    sched_dec_member_mask,
    output logic              [    ListLaneW-1:0]                    sched_dec_member_lane,
    input  logic              [   OsdClasses-1:0][EscThresholdW-1:0] regs_sched_esc_threshold,
    input  reject_threshold_t [RejectClasses-1:0]                    regs_sched_reject_threshold,
    input  logic              [     SoftSumW-1:0]                    regs_sched_pbch_floor,
    input  logic                                                     dec_sched_result_valid,
    input  member_result_t                                           dec_sched_result,

    // RESULT BUFFER
    output logic                       sched_rbuf_wr_valid,
    output logic                       sched_rbuf_wr_half,
    output logic           [CandW-1:0] sched_rbuf_wr_index,
    output result_record_t             sched_rbuf_wr_record,

    // DUPLICATE FILTER
    output logic       [CceW-1:0] sched_dup_wr_cce,
    output logic                  sched_dup_start_valid,
    output dup_start_t            sched_dup_start,
    input  logic                  dup_sched_done_valid,
    input  logic       [     7:0] dup_sched_done_count,

    // OSD QUEUE
    output logic                      sched_osdq_job_valid,
    output osd_job_t                  sched_osdq_job,
    output logic                      sched_osdq_abort,
    output logic                      sched_osdq_member_valid,
    output osd_member_t               sched_osdq_member,
    output logic        [CellIdW-1:0] sched_osdq_member_cell_id,
    output logic                      sched_osdq_member_lmax64,
    input  logic                      osdq_sched_idle,
    input  logic        [        7:0] osdq_sched_attempts,
    input  logic        [        7:0] osdq_sched_passes,
    input  logic                      osdq_sched_recover_valid,
    output logic                      osdq_sched_recover_ready,
    input  osd_decode_t               osdq_sched_recover,
    output logic                      sched_osdq_recover_done
);

  sched_job_t                                  collect_dispatch_job;
  sched_collect_t                              collect_dispatch_state;
  sched_load_t                                 dispatch_collect_load;
  sched_table_t                                dispatch_collect_table;
  sched_decode_t                               dispatch_collect_decode;
  sched_slots_t                                dispatch_collect_slots;
  logic                                        collect_dispatch_adaptive;
  logic                                        collect_dispatch_early_reject;
  logic                                        collect_dispatch_pbch;
  logic                                        dispatch_collect_two_path;
  logic                                        dispatch_collect_escalation;
  logic           [ListLaneW-1:0]              dispatch_collect_lane;
  logic           [ListLanes-1:0]              dispatch_collect_lane_used;
  logic           [ListLanes-1:0][MaxCand-1:0] dispatch_collect_lane_members;
  logic           [ListLanes-1:0][  CandW-1:0] dispatch_collect_lane_leaders;

  // CANDIDATE LOAD, PAIRS AND DISPATCH
  rwb_sched_dispatch u_dispatch (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .collect_dispatch_job         (collect_dispatch_job),
      .collect_dispatch_adaptive    (collect_dispatch_adaptive),
      .collect_dispatch_early_reject(collect_dispatch_early_reject),
      .collect_dispatch_pbch        (collect_dispatch_pbch),
      .collect_dispatch_state       (collect_dispatch_state),
      .dispatch_collect_load        (dispatch_collect_load),
      .dispatch_collect_table       (dispatch_collect_table),
      .dispatch_collect_decode      (dispatch_collect_decode),
      .dispatch_collect_slots       (dispatch_collect_slots),
      .dispatch_collect_two_path    (dispatch_collect_two_path),
      .dispatch_collect_escalation  (dispatch_collect_escalation),
      .dispatch_collect_lane        (dispatch_collect_lane),
      .dispatch_collect_lane_used   (dispatch_collect_lane_used),
      .dispatch_collect_lane_members(dispatch_collect_lane_members),
      .dispatch_collect_lane_leaders(dispatch_collect_lane_leaders),
      .eng_sched_cand_valid         (eng_sched_cand_valid),
      .eng_sched_cand               (eng_sched_cand),
      .sched_sbuf_gather_valid      (sched_sbuf_gather_valid),
      .sched_sbuf_gather_ready      (sched_sbuf_gather_ready),
      .sched_sbuf_gather            (sched_sbuf_gather),
      .sched_cc_req_valid           (sched_cc_req_valid),
      .sched_cc_req_ready           (sched_cc_req_ready),
      .sched_cc_req                 (sched_cc_req),
      .cc_sched_done_valid          (cc_sched_done_valid),
      .cc_sched_done                (cc_sched_done),
      .sched_rr_req_valid           (sched_rr_req_valid),
      .sched_rr_req_ready           (sched_rr_req_ready),
      .sched_rr_req                 (sched_rr_req),
      .rr_sched_done_valid          (rr_sched_done_valid),
      .rr_sched_done_half           (rr_sched_done_half),
      .rr_sched_done_sum            (rr_sched_done_sum),
      .sched_dec_start_valid        (sched_dec_start_valid),
      .sched_dec_start_ready        (sched_dec_start_ready),
      .sched_dec_start              (sched_dec_start),
      .dec_sched_done_valid         (dec_sched_done_valid),
      .dec_sched_done_escalate      (dec_sched_done_escalate),
      .regs_sched_esc_threshold     (regs_sched_esc_threshold),
      .regs_sched_reject_threshold  (regs_sched_reject_threshold),
      .regs_sched_pbch_floor        (regs_sched_pbch_floor),
      .osdq_sched_recover_valid     (osdq_sched_recover_valid),
      .osdq_sched_recover_ready     (osdq_sched_recover_ready),
      .osdq_sched_recover           (osdq_sched_recover),
      .sched_osdq_recover_done      (sched_osdq_recover_done)
  );

  // JOB STATE, MEMBER RESULTS AND RECORDS
  rwb_sched_collect u_collect (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .eng_sched_job_valid          (eng_sched_job_valid),
      .eng_sched_job_ready          (eng_sched_job_ready),
      .eng_sched_job                (eng_sched_job),
      .eng_sched_abort              (eng_sched_abort),
      .eng_sched_cycle              (eng_sched_cycle),
      .collect_dispatch_job         (collect_dispatch_job),
      .collect_dispatch_adaptive    (collect_dispatch_adaptive),
      .collect_dispatch_early_reject(collect_dispatch_early_reject),
      .collect_dispatch_pbch        (collect_dispatch_pbch),
      .collect_dispatch_state       (collect_dispatch_state),
      .dispatch_collect_load        (dispatch_collect_load),
      .dispatch_collect_table       (dispatch_collect_table),
      .dispatch_collect_decode      (dispatch_collect_decode),
      .dispatch_collect_slots       (dispatch_collect_slots),
      .dispatch_collect_two_path    (dispatch_collect_two_path),
      .dispatch_collect_escalation  (dispatch_collect_escalation),
      .dispatch_collect_lane_used   (dispatch_collect_lane_used),
      .dispatch_collect_lane_members(dispatch_collect_lane_members),
      .dispatch_collect_lane_leaders(dispatch_collect_lane_leaders),
      .dispatch_collect_lane        (dispatch_collect_lane),
      .dec_sched_done_escalate      (dec_sched_done_escalate),
      .sched_eng_cand_req_valid     (sched_eng_cand_req_valid),
      .sched_eng_cand_req_parity    (sched_eng_cand_req_parity),
      .sched_eng_cand_req_index     (sched_eng_cand_req_index),
      .sched_eng_done_valid         (sched_eng_done_valid),
      .sched_eng_done               (sched_eng_done),
      .sched_dec_member_valid       (sched_dec_member_valid),
      .sched_dec_member_ready       (sched_dec_member_ready),
      .sched_dec_member_mask        (sched_dec_member_mask),
      .sched_dec_member_lane        (sched_dec_member_lane),
      .dec_sched_result_valid       (dec_sched_result_valid),
      .dec_sched_result             (dec_sched_result),
      .sched_rbuf_wr_valid          (sched_rbuf_wr_valid),
      .sched_rbuf_wr_half           (sched_rbuf_wr_half),
      .sched_rbuf_wr_index          (sched_rbuf_wr_index),
      .sched_rbuf_wr_record         (sched_rbuf_wr_record),
      .sched_dup_wr_cce             (sched_dup_wr_cce),
      .sched_dup_start_valid        (sched_dup_start_valid),
      .sched_dup_start              (sched_dup_start),
      .dup_sched_done_valid         (dup_sched_done_valid),
      .dup_sched_done_count         (dup_sched_done_count),
      .sched_osdq_job_valid         (sched_osdq_job_valid),
      .sched_osdq_job               (sched_osdq_job),
      .sched_osdq_abort             (sched_osdq_abort),
      .sched_osdq_member_valid      (sched_osdq_member_valid),
      .sched_osdq_member            (sched_osdq_member),
      .sched_osdq_member_cell_id    (sched_osdq_member_cell_id),
      .sched_osdq_member_lmax64     (sched_osdq_member_lmax64),
      .osdq_sched_idle              (osdq_sched_idle),
      .osdq_sched_attempts          (osdq_sched_attempts),
      .osdq_sched_passes            (osdq_sched_passes)
  );

endmodule
