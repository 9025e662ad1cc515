// List manager alone at eight paths, with the list decoder's side of the handshake free.
module rwb_list_manager_env
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                               start_valid,
    input logic        [                SlotW-1:0]            start_slot,
    input logic        [              MaxRnti-1:0]            start_mask,
    input logic        [              MaxRnti-1:0][RntiW-1:0] start_rnti,
    input logic        [                 CrcW-1:0]            start_offset,
    input logic                                               start_reject,
    input logic        [ SoftSumW+RejectBaseW-1:0]            start_reject_base,
    input logic        [SoftSumW+RejectSlopeW-1:0]            start_reject_slope,
    input logic                                               ld_lm_node_valid,
    input leaf_event_t                                        ld_lm_node,
    input pos_row_t    [             PosLanes-1:0]            position_rows
);

  // EIGHT-PATH TIE-OFFS
  logic                              start_two_path;
  logic [ListLanes-1:0]              start_lane_valid;
  logic [ListLanes-1:0][MaxRnti-1:0] start_lane_mask;

  assign start_two_path   = 1'b0;
  assign start_lane_valid = '0;
  assign start_lane_mask  = '0;

  `include "rwb_list_manager_hookup.svh"

  // EARLY REJECTION
  always_comb begin
    if (rst_n) f_reject_end : cover (lm_crc_final_valid && lm_crc_final_rejected);
  end

  // PROOF AIDS
  always_comb begin
    if (rst_n) begin
      f_eight_paths : assert (!u_list_manager.two_path_q && u_list_manager.lane_hold_q == '0);
    end
  end

  // REACHABILITY
  logic       full_q;
  logic [1:0] full_splits_q;
  logic       full_clone_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q        <= 1'b0;
      full_splits_q <= '0;
      full_clone_q  <= 1'b0;
    end else begin
      full_q <= u_list_manager.active_q == '1;
      if (start_valid) begin
        full_splits_q <= '0;
        full_clone_q  <= 1'b0;
      end else begin
        if (full_q && u_list_manager.valid_m3 && full_splits_q != '1) begin
          full_splits_q <= full_splits_q + 1'b1;
        end
        if (full_q && lm_ld_clone_valid) full_clone_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      f_clone_full : cover (lm_ld_clone_valid && full_q);
      f_two_splits_full : cover (full_splits_q == 2'd1 && full_q && u_list_manager.valid_m3);
      f_split_after_clone_full : cover (full_clone_q && full_q && u_list_manager.valid_m3);
      f_stop_full : cover (lm_ld_stop_valid && full_q);
      f_restart_full : cover (start_valid && full_q);
    end
  end

endmodule
