// List manager alone at two and eight paths, with the list decoder's side of the handshake free.
module rwb_list_manager_lane_env
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                     start_valid,
    input logic        [    SlotW-1:0]              start_slot,
    input logic        [  MaxRnti-1:0]              start_mask,
    input logic        [  MaxRnti-1:0][  RntiW-1:0] start_rnti,
    input logic        [     CrcW-1:0]              start_offset,
    input logic                                     start_reject,
    input logic        [SoftSumW-1:0]               start_reject_limit,
    input logic                                     start_two_path,
    input logic        [ListLanes-1:0]              start_lane_valid,
    input logic        [ListLanes-1:0][MaxRnti-1:0] start_lane_mask,
    input logic                                     node_valid,
    input leaf_event_t                              node,
    input pos_row_t    [ PosLanes-1:0]              position_rows
);

  logic                                     dec_cc_pos_req_valid;
  logic       [    SlotW-1:0]               dec_cc_pos_req_slot;
  logic       [   PosW-2-1:0]               dec_cc_pos_req_word;
  logic       [          1:0]               pos_delay_q;
  logic                                     clone_valid;
  clone_cmd_t                               clone;
  logic                                     stop_valid;
  logic                                     final_valid;
  logic       [ListLanes-1:0]               final_early;
  logic       [ListLanes-1:0]               lane_hold;
  logic       [    Paths-1:0][ MetricW-1:0] final_metric;
  logic       [    Paths-1:0][   PathW-1:0] final_rank;
  logic       [    Paths-1:0]               final_active;
  logic       [    Paths-1:0][ MaxRnti-1:0] final_alive;
  logic       [    Paths-1:0][PayloadW-1:0] final_payload;
  logic       [ListLanes-1:0][ OffsetW-1:0] final_offset;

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
    if (rst_n && start_valid) a_reject_eight_path : assume (!(start_two_path && start_reject));
  end

  always_comb begin
    if (rst_n) f_reject_end : cover (final_valid && final_rejected);
  end

  rwb_list_manager u_list_manager (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .crc_lm_start_valid       (start_valid),
      .crc_lm_start_slot        (start_slot),
      .crc_lm_start_mask        (start_mask),
      .crc_lm_start_rnti        (start_rnti),
      .crc_lm_start_offset      (start_offset),
      .crc_lm_start_two_path    (start_two_path),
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

  // LANES OF A GROUP
  // A group fills its lanes from lane 0, so the lanes in use are a prefix of at least one lane.
  logic lanes_prefix;

  always_comb begin
    lanes_prefix = start_lane_valid[0];
    for (int unsigned lane = 1; lane < ListLanes; lane++) begin
      if (start_lane_valid[lane] && !start_lane_valid[lane-1]) lanes_prefix = 1'b0;
    end
  end

  always_comb begin
    if (rst_n && start_valid && start_two_path) a_lanes_prefix : assume (lanes_prefix);
  end

  // REACHABILITY
  localparam int unsigned LaneSlots = Paths / ListLanes;

  logic [ListLanes-1:0] lane_full;
  logic [ListLanes-1:0] lane_early_q;
  logic                 lane_split_held;
  logic                 eight_full;

  always_comb begin
    for (int unsigned lane = 0; lane < ListLanes; lane++) begin
      lane_full[lane] = u_list_manager.active_q[LaneSlots*lane] &&
          u_list_manager.active_q[LaneSlots*lane+1];
    end
    eight_full = !u_list_manager.two_path_q && u_list_manager.active_q == '1;
    lane_split_held = u_list_manager.two_path_q && u_list_manager.valid_m3 &&
        lane_hold[0] && !lane_hold[1] && lane_full[1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_early_q <= '0;
    end else if (start_valid) begin
      lane_early_q <= '0;
    end else if (final_valid) begin
      lane_early_q <= final_early;
    end
  end

  always_comb begin
    if (rst_n) begin
      f_lane_full_split :
      cover (u_list_manager.two_path_q && lane_full[3] && u_list_manager.valid_m3);
      f_lane_clone_four : cover (u_list_manager.two_path_q && clone_valid && lane_full == '1);
      f_lane_split_held : cover (lane_split_held);
      f_lane_stop_two : cover (stop_valid && u_list_manager.two_path_q && final_early == 4'b0011);
      f_lane_end_one : cover (u_list_manager.two_path_q && final_early == 4'b0001 && !final_valid &&
                              u_list_manager.busy_q);
      f_lane_last_node : cover (final_valid && u_list_manager.two_path_q && !stop_valid &&
                                final_early == 4'b0010);
      f_lane_then_eight : cover (start_valid && !start_two_path && lane_early_q != '0);
      f_eight_full_split : cover (eight_full && u_list_manager.valid_m3);
      f_eight_full_stop : cover (eight_full && stop_valid);
    end
  end

endmodule
