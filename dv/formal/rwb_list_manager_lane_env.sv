// List manager alone at two and eight paths, with the list decoder's side of the handshake free.
module rwb_list_manager_lane_env
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                                 start_valid,
    input logic        [                SlotW-1:0]              start_slot,
    input logic        [              MaxRnti-1:0]              start_mask,
    input logic        [              MaxRnti-1:0][  RntiW-1:0] start_rnti,
    input logic        [                 CrcW-1:0]              start_offset,
    input logic                                                 start_reject,
    input logic        [ SoftSumW+RejectBaseW-1:0]              start_reject_base,
    input logic        [SoftSumW+RejectSlopeW-1:0]              start_reject_slope,
    input logic                                                 start_two_path,
    input logic        [            ListLanes-1:0]              start_lane_valid,
    input logic        [            ListLanes-1:0][MaxRnti-1:0] start_lane_mask,
    input logic                                                 ld_lm_node_valid,
    input leaf_event_t                                          ld_lm_node,
    input pos_row_t    [             PosLanes-1:0]              position_rows
);

  `include "rwb_list_manager_hookup.svh"

  // EARLY REJECTION
  always_comb begin
    if (rst_n) f_reject_end : cover (lm_crc_final_valid && lm_crc_final_rejected);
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
        lm_ld_lane_hold[0] && !lm_ld_lane_hold[1] && lane_full[1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_early_q <= '0;
    end else if (start_valid) begin
      lane_early_q <= '0;
    end else if (lm_crc_final_valid) begin
      lane_early_q <= lm_crc_final_early;
    end
  end

  always_comb begin
    if (rst_n) begin
      f_lane_full_split :
      cover (u_list_manager.two_path_q && lane_full[3] && u_list_manager.valid_m3);
      f_lane_clone_four : cover (u_list_manager.two_path_q && lm_ld_clone_valid && lane_full == '1);
      f_lane_split_held : cover (lane_split_held);
      f_lane_stop_two :
      cover (lm_ld_stop_valid && u_list_manager.two_path_q && lm_crc_final_early == 4'b0011);
      f_lane_end_one :
      cover (u_list_manager.two_path_q && lm_crc_final_early == 4'b0001 && !lm_crc_final_valid &&
             u_list_manager.busy_q);
      f_lane_last_node :
      cover (lm_crc_final_valid && u_list_manager.two_path_q && !lm_ld_stop_valid &&
             lm_crc_final_early == 4'b0010);
      f_lane_then_eight : cover (start_valid && !start_two_path && lane_early_q != '0);
      f_eight_full_split : cover (eight_full && u_list_manager.valid_m3);
      f_eight_full_stop : cover (eight_full && lm_ld_stop_valid);
    end
  end

endmodule
