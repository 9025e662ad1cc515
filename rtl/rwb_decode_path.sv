// CRC-aided list decoder: datapath, list manager and CRC check.
module rwb_decode_path
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CHANNEL WRITES
    input logic                              rr_dec_llr_valid,
    input logic                              rr_dec_llr_half,
    input logic [LlrWordAddrW-1:0]           rr_dec_llr_addr,
    input logic [       Lanes-1:0][LlrW-1:0] rr_dec_llr_data,

    // CONSTRUCTION
    output logic                         dec_cc_node_req_valid,
    output logic        [     SlotW-1:0] dec_cc_node_req_slot,
    output logic        [NodeIndexW-1:0] dec_cc_node_req_index,
    input  logic                         cc_dec_node_valid,
    input  node_entry_t                  cc_dec_node,
    output logic                         dec_cc_pos_req_valid,
    output logic        [     SlotW-1:0] dec_cc_pos_req_slot,
    output logic        [    PosW-2-1:0] dec_cc_pos_req_word,
    input  logic                         cc_dec_pos_valid,
    input  pos_row_t    [  PosLanes-1:0] cc_dec_pos,

    // SCHEDULER
    input  logic                           sched_dec_start_valid,
    output logic                           sched_dec_start_ready,
    input  decode_req_t                    sched_dec_start,
    output logic                           dec_sched_done_valid,
    output logic           [ListLanes-1:0] dec_sched_done_escalate,
    input  logic                           sched_dec_member_valid,
    output logic                           sched_dec_member_ready,
    input  logic           [  MaxRnti-1:0] sched_dec_member_mask,
    input  logic           [ListLaneW-1:0] sched_dec_member_lane,
    output logic                           dec_sched_result_valid,
    output member_result_t                 dec_sched_result
);

  logic                                                  crc_list_start_valid;
  // The escalation and rejection fields of the start are read in the CRC check only.
  /* verilator lint_off UNUSEDSIGNAL */
  decode_req_t                                           crc_list_start;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                  ld_lm_node_valid;
  leaf_event_t                                           ld_lm_node;
  logic                                                  lm_ld_clone_valid;
  clone_cmd_t                                            lm_ld_clone;
  logic                                                  lm_ld_stop_valid;
  logic                                                  lm_crc_final_valid;
  logic        [            ListLanes-1:0]               lm_crc_final_early;
  logic                                                  lm_crc_final_rejected;
  logic                                                  crc_lm_start_reject;
  logic        [ SoftSumW+RejectBaseW-1:0]               crc_lm_start_reject_base;
  logic        [SoftSumW+RejectSlopeW-1:0]               crc_lm_start_reject_slope;
  logic        [                Paths-1:0][ MetricW-1:0] lm_crc_metric;
  logic        [                Paths-1:0][   PathW-1:0] lm_crc_rank;
  logic        [                Paths-1:0]               lm_crc_active;
  logic        [                Paths-1:0][ MaxRnti-1:0] lm_crc_alive;
  logic        [                Paths-1:0][PayloadW-1:0] lm_crc_payload;
  logic        [            ListLanes-1:0][ OffsetW-1:0] lm_crc_offset;
  logic        [            ListLanes-1:0]               lm_ld_lane_hold;

  rwb_list_decoder u_list_decoder (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rr_dec_llr_valid     (rr_dec_llr_valid),
      .rr_dec_llr_half      (rr_dec_llr_half),
      .rr_dec_llr_addr      (rr_dec_llr_addr),
      .rr_dec_llr_data      (rr_dec_llr_data),
      .dec_cc_node_req_valid(dec_cc_node_req_valid),
      .dec_cc_node_req_slot (dec_cc_node_req_slot),
      .dec_cc_node_req_index(dec_cc_node_req_index),
      .cc_dec_node_valid    (cc_dec_node_valid),
      .cc_dec_node          (cc_dec_node),
      .crc_ld_start_valid   (crc_list_start_valid),
      .crc_ld_start_n_log2  (crc_list_start.params.n_log2),
      .crc_ld_start_slot    (crc_list_start.slot),
      .crc_ld_start_half    (crc_list_start.half),
      .crc_ld_start_two_path(crc_list_start.two_path),
      .crc_ld_start_lane    (crc_list_start.lane),
      .lm_ld_stop_valid     (lm_ld_stop_valid),
      .lm_ld_lane_hold      (lm_ld_lane_hold),
      .ld_lm_node_valid     (ld_lm_node_valid),
      .ld_lm_node           (ld_lm_node),
      .lm_ld_clone_valid    (lm_ld_clone_valid),
      .lm_ld_clone          (lm_ld_clone)
  );

  rwb_list_manager u_list_manager (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .crc_lm_start_valid       (crc_list_start_valid),
      .crc_lm_start_slot        (crc_list_start.slot),
      .crc_lm_start_mask        (crc_list_start.union_mask),
      .crc_lm_start_rnti        (crc_list_start.rnti),
      .crc_lm_start_offset      (crc_list_start.params.crc_offset),
      .crc_lm_start_two_path    (crc_list_start.two_path),
      .crc_lm_start_lane_valid  (crc_list_start.lane_valid),
      .crc_lm_start_lane_mask   (crc_list_start.lane_mask),
      .crc_lm_start_reject      (crc_lm_start_reject),
      .crc_lm_start_reject_base (crc_lm_start_reject_base),
      .crc_lm_start_reject_slope(crc_lm_start_reject_slope),
      .ld_lm_node_valid         (ld_lm_node_valid),
      .ld_lm_node               (ld_lm_node),
      .lm_ld_clone_valid        (lm_ld_clone_valid),
      .lm_ld_clone              (lm_ld_clone),
      .lm_ld_stop_valid         (lm_ld_stop_valid),
      .lm_ld_lane_hold          (lm_ld_lane_hold),
      .dec_cc_pos_req_valid     (dec_cc_pos_req_valid),
      .dec_cc_pos_req_slot      (dec_cc_pos_req_slot),
      .dec_cc_pos_req_word      (dec_cc_pos_req_word),
      .cc_dec_pos_valid         (cc_dec_pos_valid),
      .cc_dec_pos               (cc_dec_pos),
      .lm_crc_final_valid       (lm_crc_final_valid),
      .lm_crc_final_early       (lm_crc_final_early),
      .lm_crc_final_rejected    (lm_crc_final_rejected),
      .lm_crc_metric            (lm_crc_metric),
      .lm_crc_rank              (lm_crc_rank),
      .lm_crc_active            (lm_crc_active),
      .lm_crc_alive             (lm_crc_alive),
      .lm_crc_payload           (lm_crc_payload),
      .lm_crc_offset            (lm_crc_offset)
  );

  rwb_crc_check u_crc_check (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .sched_dec_start_valid    (sched_dec_start_valid),
      .sched_dec_start_ready    (sched_dec_start_ready),
      .sched_dec_start          (sched_dec_start),
      .dec_sched_done_valid     (dec_sched_done_valid),
      .dec_sched_done_escalate  (dec_sched_done_escalate),
      .sched_dec_member_valid   (sched_dec_member_valid),
      .sched_dec_member_ready   (sched_dec_member_ready),
      .sched_dec_member_mask    (sched_dec_member_mask),
      .sched_dec_member_lane    (sched_dec_member_lane),
      .dec_sched_result_valid   (dec_sched_result_valid),
      .dec_sched_result         (dec_sched_result),
      .crc_list_start_valid     (crc_list_start_valid),
      .crc_list_start           (crc_list_start),
      .crc_lm_start_reject      (crc_lm_start_reject),
      .crc_lm_start_reject_base (crc_lm_start_reject_base),
      .crc_lm_start_reject_slope(crc_lm_start_reject_slope),
      .lm_crc_final_valid       (lm_crc_final_valid),
      .lm_crc_final_early       (lm_crc_final_early),
      .lm_crc_final_rejected    (lm_crc_final_rejected),
      .lm_crc_metric            (lm_crc_metric),
      .lm_crc_rank              (lm_crc_rank),
      .lm_crc_active            (lm_crc_active),
      .lm_crc_alive             (lm_crc_alive),
      .lm_crc_payload           (lm_crc_payload),
      .lm_crc_offset            (lm_crc_offset)
  );

endmodule
