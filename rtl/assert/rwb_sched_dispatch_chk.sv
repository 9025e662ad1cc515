// OSD recovery, channel half, group and slot checks for rwb_sched_dispatch.
module rwb_sched_dispatch_chk
  import rwb_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 sched_rr_req_valid,
    input logic                 sched_rr_req_ready,
    input logic                 sched_rr_req_half,
    input logic                 sched_rr_req_osd,
    input logic [ListLaneW-1:0] sched_rr_req_lane,
    input logic                 rr_sched_done_valid,
    input logic                 sched_dec_start_valid,
    input logic                 sched_dec_start_ready,
    input logic                 sched_dec_start_half,
    input logic [    SlotW-1:0] sched_dec_start_slot,
    input logic                 dec_sched_done_valid,
    input logic                 osd_recover_busy,
    input logic                 osd_recover_take,
    input logic                 sched_cc_req_valid,
    input logic [    SlotW-1:0] sched_cc_req_slot,
    input logic                 leader_valid,
    input logic [ListLaneW-1:0] dispatch_lane,
    input logic [    SlotW-1:0] dispatch_slot,
    input logic [ListLaneW-1:0] group_last_lane,
    input logic [          1:0] dispatch_half_state,
    input logic [    SlotW-1:0] dispatch_half_slot,
    input logic [    SlotW-1:0] decode_half_slot,
    input logic [ListLanes-1:0] escalate_pending,
    input logic [ 2**SlotW-1:0] slot_busy,
    input logic [ 2**SlotW-1:0] slot_built
);

  localparam logic [1:0] HalfRecover = 2'd1;

  logic [1:0] rr_open_q;
  logic       decoding_q;
  logic       decode_half_q;

  // WORK IN FLIGHT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_open_q     <= '0;
      decoding_q    <= 1'b0;
      decode_half_q <= 1'b0;
    end else begin
      rr_open_q <= rr_open_q + 2'(sched_rr_req_valid && sched_rr_req_ready) -
          2'(rr_sched_done_valid);
      if (sched_dec_start_valid && sched_dec_start_ready) begin
        decoding_q    <= 1'b1;
        decode_half_q <= sched_dec_start_half;
      end else if (dec_sched_done_valid) begin
        decoding_q <= 1'b0;
      end
    end
  end

  // An OSD recovery names no channel half.
  a_rr_half_free :
  assert property (@(posedge clk) disable iff (!rst_n) sched_rr_req_valid && !osd_recover_busy |->
      !(decoding_q && sched_rr_req_half == decode_half_q));

  a_osd_recover_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      osd_recover_take |-> rr_open_q == '0 && !sched_rr_req_valid && !osd_recover_busy);

  // GROUPS
  // A later lane of a group joins a half that is still recovering, for the same pair.
  a_group_one_pair :
  assert property (@(posedge clk) disable iff (!rst_n) leader_valid && dispatch_lane != '0 |->
      dispatch_half_state == HalfRecover && dispatch_slot == dispatch_half_slot);

  a_group_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      leader_valid |-> dispatch_lane <= group_last_lane);

  a_rr_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rr_req_valid && sched_rr_req_osd |-> sched_rr_req_lane == '0);

  // SLOTS
  // A decode reads its pair's slot, which stays taken until the pair's last decode, escalations
  // included.
  a_start_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n) sched_dec_start_valid |->
      slot_busy[sched_dec_start_slot] && slot_built[sched_dec_start_slot]);

  a_escalation_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n) escalate_pending != '0 |->
      slot_busy[decode_half_slot] && slot_built[decode_half_slot]);

  a_build_not_escalating :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_cc_req_valid && escalate_pending != '0 |-> sched_cc_req_slot != decode_half_slot);

  // Both slots taken while the older pair's last group escalates
  c_escalation_holds_slot :
  cover property (@(posedge clk) disable iff (!rst_n) escalate_pending != '0 && slot_busy == '1);

endmodule

bind rwb_sched_dispatch rwb_sched_dispatch_chk u_rwb_sched_dispatch_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sched_rr_req_valid   (sched_rr_req_valid),
    .sched_rr_req_ready   (sched_rr_req_ready),
    .sched_rr_req_half    (sched_rr_req.half),
    .sched_rr_req_osd     (sched_rr_req.osd),
    .sched_rr_req_lane    (sched_rr_req.lane),
    .rr_sched_done_valid  (rr_sched_done_valid),
    .sched_dec_start_valid(sched_dec_start_valid),
    .sched_dec_start_ready(sched_dec_start_ready),
    .sched_dec_start_half (sched_dec_start.half),
    .sched_dec_start_slot (sched_dec_start.slot),
    .dec_sched_done_valid (dec_sched_done_valid),
    .osd_recover_busy     (osd_recover_busy_q),
    .osd_recover_take     (osd_recover_take),
    .sched_cc_req_valid   (sched_cc_req_valid),
    .sched_cc_req_slot    (sched_cc_req.slot),
    .leader_valid         (leader_valid_q),
    .dispatch_lane        (dispatch_lane_q),
    .dispatch_slot        (dispatch_slot_q),
    .group_last_lane      (group_last_lane),
    .dispatch_half_state  (half_state_q[dispatch_half_q]),
    .dispatch_half_slot   (half_slot_q[dispatch_half_q]),
    .decode_half_slot     (half_slot_q[decode_half_q]),
    .escalate_pending     (escalate_pending_q),
    .slot_busy            (slot_busy_q),
    .slot_built           (slot_built_q)
);
