// List manager alone running two-path lanes, with the list decoder's side of the handshake free.
module rwb_list_lanes_env
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                  start_valid,
    input logic        [   SlotW-1:0]            start_slot,
    input logic        [ MaxRnti-1:0]            start_mask,
    input logic        [ListLanes-1:0]           start_lane_valid,
    input logic        [ListLanes-1:0][MaxRnti-1:0] start_lane_mask,
    input logic        [ MaxRnti-1:0][RntiW-1:0] start_rnti,
    input logic        [    CrcW-1:0]            start_offset,
    input logic                                  start_reject,
    input logic        [SoftSumW-1:0]            start_reject_limit,
    input logic                                  node_valid,
    input leaf_event_t                           node,
    input pos_row_t    [PosLanes-1:0]            position_rows
);

  logic                                    dec_cc_pos_req_valid;
  logic       [   SlotW-1:0]               dec_cc_pos_req_slot;
  logic       [  PosW-2-1:0]               dec_cc_pos_req_word;
  logic       [         1:0]               pos_delay_q;
  logic                                    clone_valid;
  clone_cmd_t                              clone;
  logic                                    stop_valid;
  logic                                    final_valid;
  logic       [ListLanes-1:0]              final_early;
  logic       [ListLanes-1:0]              lane_hold;
  logic       [   Paths-1:0][ MetricW-1:0] final_metric;
  logic       [   Paths-1:0][   PathW-1:0] final_rank;
  logic       [   Paths-1:0]               final_active;
  logic       [   Paths-1:0][ MaxRnti-1:0] final_alive;
  logic       [   Paths-1:0][PayloadW-1:0] final_payload;
  logic       [ListLanes-1:0][OffsetW-1:0] final_offset;

  rwb_formal_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // EARLY REJECTION
  // The CRC check gives the limit a cycle after the start and holds it until the next one. It
  // never asks for the test at two paths.
  logic [SoftSumW-1:0] reject_limit_q;
  logic                final_rejected;

  always_ff @(posedge clk) begin
    if (start_valid) reject_limit_q <= start_reject_limit;
  end

  always_comb begin
    if (rst_n && start_valid) a_reject_eight_path : assume (!start_reject);
  end

  rwb_list_manager u_list_manager (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .crc_lm_start_valid       (start_valid),
      .crc_lm_start_slot        (start_slot),
      .crc_lm_start_mask        (start_mask),
      .crc_lm_start_rnti        (start_rnti),
      .crc_lm_start_offset      (start_offset),
      .crc_lm_start_two_path    (1'b1),
      .crc_lm_start_lane_valid  (start_lane_valid),
      .crc_lm_start_lane_mask   (start_lane_mask),
      .crc_lm_start_reject      (start_reject),
      .crc_lm_start_reject_limit(reject_limit_q),
      .ld_lm_node_valid         (node_valid),
      .ld_lm_node               (node),
      .lm_ld_clone_valid        (clone_valid),
      .lm_ld_clone              (clone),
      .lm_ld_stop_valid         (stop_valid),
      .lm_ld_lane_hold          (lane_hold),
      .dec_cc_pos_req_valid     (dec_cc_pos_req_valid),
      .dec_cc_pos_req_slot      (dec_cc_pos_req_slot),
      .dec_cc_pos_req_word      (dec_cc_pos_req_word),
      .cc_dec_pos_valid         (pos_delay_q[1]),
      .cc_dec_pos               (position_rows),
      .lm_crc_final_valid       (final_valid),
      .lm_crc_final_early       (final_early),
      .lm_crc_final_rejected    (final_rejected),
      .lm_crc_metric            (final_metric),
      .lm_crc_rank              (final_rank),
      .lm_crc_active            (final_active),
      .lm_crc_alive             (final_alive),
      .lm_crc_payload           (final_payload),
      .lm_crc_offset            (final_offset)
  );

  // POSITION PORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_delay_q <= '0;
    end else begin
      pos_delay_q <= {pos_delay_q[0], dec_cc_pos_req_valid};
    end
  end

  // LANES
  // The dispatcher fills the lanes of a group from lane 0 up.
  logic lanes_ok;

  always_comb begin
    lanes_ok = start_lane_valid[0];
    for (int unsigned lane = 1; lane < ListLanes; lane++) begin
      if (start_lane_valid[lane] && !start_lane_valid[lane-1]) lanes_ok = 1'b0;
    end
  end

  always_comb begin
    if (rst_n && start_valid) f_start_lanes : assume (lanes_ok);
  end

  // REACHABILITY
  // Placements on a full lane 0, counted to three
  logic [1:0] full_splits_q;
  logic [1:0] lane_full;
  logic [1:0] lane_split;

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      lane_full[lane] = u_list_manager.active_q[2*lane+:2] == 2'b11;
      lane_split[lane] = u_list_manager.valid_m3 && !u_list_manager.lane_hold_q[lane] &&
          lane_full[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_splits_q <= '0;
    end else begin
      if (start_valid) begin
        full_splits_q <= '0;
      end else if (lane_split[0] && full_splits_q != '1) begin
        full_splits_q <= full_splits_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      f_lane_full : cover (lane_full[0]);
      f_lane_split_full : cover (lane_split[0]);
      f_lane_second_split_full : cover (lane_split[0] && full_splits_q == 2'd1);
      f_lane_third_split_full : cover (lane_split[0] && full_splits_q == 2'd2);
      f_two_lanes_split_full : cover (lane_split == 2'b11);
      f_lane_ends_alone :
      cover (u_list_manager.lane_hold_q[1:0] == 2'b10 && u_list_manager.busy_q &&
             lane_full[1]);
      f_stop_full : cover (stop_valid && lane_full[0]);
      f_restart_full : cover (start_valid && lane_full[0]);
    end
  end

endmodule
