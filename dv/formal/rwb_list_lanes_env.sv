// List manager alone running two-path lanes, with the list decoder's side of the handshake free.
module rwb_list_lanes_env
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                                 start_valid,
    input logic        [                SlotW-1:0]              start_slot,
    input logic        [              MaxRnti-1:0]              start_mask,
    input logic        [            ListLanes-1:0]              start_lane_valid,
    input logic        [            ListLanes-1:0][MaxRnti-1:0] start_lane_mask,
    input logic        [              MaxRnti-1:0][  RntiW-1:0] start_rnti,
    input logic        [                 CrcW-1:0]              start_offset,
    input logic                                                 start_reject,
    input logic        [ SoftSumW+RejectBaseW-1:0]              start_reject_base,
    input logic        [SoftSumW+RejectSlopeW-1:0]              start_reject_slope,
    input logic                                                 ld_lm_node_valid,
    input leaf_event_t                                          ld_lm_node,
    input pos_row_t    [             PosLanes-1:0]              position_rows
);

  // TWO-PATH TIE-OFF
  logic start_two_path;

  assign start_two_path = 1'b1;

  `include "rwb_list_manager_hookup.svh"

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
      cover (u_list_manager.lane_hold_q[1:0] == 2'b10 && u_list_manager.busy_q && lane_full[1]);
      f_stop_full : cover (lm_ld_stop_valid && lane_full[0]);
      f_restart_full : cover (start_valid && lane_full[0]);
    end
  end

endmodule
