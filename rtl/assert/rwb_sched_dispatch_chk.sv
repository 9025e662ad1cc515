// OSD recovery, channel half, group and slot checks for rwb_sched_dispatch.
module rwb_sched_dispatch_chk
  import rwb_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               sched_rr_req_valid,
    input logic                                               sched_rr_req_ready,
    input logic                                               sched_rr_req_half,
    input logic                                               sched_rr_req_osd,
    input logic              [    ListLaneW-1:0]              sched_rr_req_lane,
    input logic                                               rr_sched_done_valid,
    input logic              [     SoftSumW-1:0]              rr_sched_done_sum,
    input logic                                               sched_dec_start_valid,
    input logic                                               sched_dec_start_ready,
    input logic                                               sched_dec_start_two_path,
    input logic              [    ListLaneW-1:0]              sched_dec_start_lane,
    input logic              [          AlW-1:0]              sched_dec_start_al_log2,
    input logic              [        SizeW-1:0]              sched_dec_start_dci_size,
    input logic                                               sched_dec_start_early_reject,
    input reject_threshold_t                                  sched_dec_start_reject_threshold,
    input logic                                               sched_dec_start_pbch,
    input logic              [     SoftSumW-1:0]              sched_dec_start_pbch_floor,
    input logic              [     SoftSumW-1:0]              sched_dec_start_soft_sum,
    input logic                                               sched_dec_start_half,
    input logic              [        SlotW-1:0]              sched_dec_start_slot,
    input logic                                               collect_dispatch_early_reject,
    input reject_threshold_t [RejectClasses-1:0]              regs_sched_reject_threshold,
    input logic                                               collect_dispatch_pbch,
    input logic              [     SoftSumW-1:0]              regs_sched_pbch_floor,
    input logic                                               sched_cc_req_zero_preset,
    input logic              [      MaxCand-1:0]              leader_first,
    input logic              [      MaxCand-1:0]              decode_members,
    input logic              [      MaxCand-1:0][CellIdW-1:0] cand_cell_id,
    input logic              [      MaxCand-1:0]              cand_lmax64,
    input logic                                               start_escalation,
    input logic                                               dec_sched_done_valid,
    input logic                                               osd_recover_busy,
    input logic                                               osd_recover_take,
    input logic                                               sched_cc_req_valid,
    input logic              [        SlotW-1:0]              sched_cc_req_slot,
    input logic                                               leader_valid,
    input logic              [    ListLaneW-1:0]              dispatch_lane,
    input logic              [        SlotW-1:0]              dispatch_slot,
    input logic              [    ListLaneW-1:0]              group_last_lane,
    input logic              [              1:0]              dispatch_half_state,
    input logic              [        SlotW-1:0]              dispatch_half_slot,
    input logic              [        SlotW-1:0]              decode_half_slot,
    input logic              [    ListLanes-1:0]              escalate_pending,
    input logic              [     2**SlotW-1:0]              slot_busy,
    input logic              [     2**SlotW-1:0]              slot_built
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

  // S OF EACH LANE
  // Kept here from the done of every list recovery, for the lane and half that it was asked for
  logic                                                               recover_osd_q;
  logic                                                               recover_half_q;
  logic              [    ListLaneW-1:0]                              recover_lane_q;
  logic                                                               start_valid_q;
  logic              [ RejectClassW-1:0]                              start_class;
  reject_threshold_t                                                  start_class_threshold;
  logic              [     SoftSumW-1:0]                              pbch_floor_q;

  logic              [              1:0][ListLanes-1:0][SoftSumW-1:0] lane_soft_sum_q;
  reject_threshold_t [RejectClasses-1:0]                              thresholds_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recover_osd_q   <= 1'b0;
      recover_half_q  <= 1'b0;
      recover_lane_q  <= '0;
      lane_soft_sum_q <= '0;
      start_valid_q   <= 1'b0;
      thresholds_q    <= '0;
      pbch_floor_q    <= '0;
    end else begin
      if (sched_rr_req_valid && sched_rr_req_ready) begin
        recover_osd_q  <= sched_rr_req_osd;
        recover_half_q <= sched_rr_req_half;
        recover_lane_q <= sched_rr_req_lane;
      end
      if (rr_sched_done_valid && !recover_osd_q) begin
        lane_soft_sum_q[recover_half_q][recover_lane_q] <= rr_sched_done_sum;
      end
      start_valid_q <= sched_dec_start_valid && !sched_dec_start_ready;
      thresholds_q  <= regs_sched_reject_threshold;
      pbch_floor_q  <= regs_sched_pbch_floor;
    end
  end

  // A decode takes the thresholds that its rejection class had in the cycle before its start is
  // offered, with a level over 4 reading the last class.
  assign start_class = reject_class(sched_dec_start_al_log2, sched_dec_start_dci_size);
  assign start_class_threshold = (start_class >= RejectClassW'(RejectClasses)) ?
      thresholds_q[RejectClasses-1] : thresholds_q[start_class];

  // An OSD recovery names no channel half.
  a_rr_half_free :
  assert property (@(posedge clk) disable iff (!rst_n) sched_rr_req_valid && !osd_recover_busy |->
      !(decoding_q && sched_rr_req_half == decode_half_q));

  // The lane of a done is taken from the last request, so requests must not overlap.
  a_rr_one_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rr_req_valid && sched_rr_req_ready |-> rr_open_q == '0);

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

  // EARLY REJECTION
  a_start_reject_kind :
  assert property (@(posedge clk) disable iff (!rst_n) sched_dec_start_valid |->
      sched_dec_start_early_reject == (collect_dispatch_early_reject && !sched_dec_start_two_path));

  a_start_reject_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dec_start_valid && !sched_dec_start_early_reject |->
      sched_dec_start_reject_threshold == '0);

  a_two_path_no_threshold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dec_start_valid && sched_dec_start_two_path |->
      sched_dec_start_reject_threshold == '0);

  a_start_soft_sum_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dec_start_valid && !sched_dec_start_early_reject && !sched_dec_start_pbch |->
      sched_dec_start_soft_sum == '0);

  a_start_soft_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dec_start_valid && (sched_dec_start_early_reject || sched_dec_start_pbch) |->
      sched_dec_start_soft_sum == lane_soft_sum_q[sched_dec_start_half][sched_dec_start_lane]);

  a_start_reject_threshold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dec_start_valid && !start_valid_q && sched_dec_start_early_reject |->
      sched_dec_start_reject_threshold == start_class_threshold);

  // PBCH
  a_start_pbch :
  assert property (@(posedge clk) disable iff (!rst_n) sched_dec_start_valid |->
      sched_dec_start_pbch == collect_dispatch_pbch);

  a_start_pbch_floor_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dec_start_valid && !sched_dec_start_pbch |-> sched_dec_start_pbch_floor == '0);

  a_start_pbch_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dec_start_valid && !start_valid_q && sched_dec_start_pbch |->
      sched_dec_start_pbch_floor == pbch_floor_q);

  a_zero_preset :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_cc_req_valid |-> sched_cc_req_zero_preset == collect_dispatch_pbch);

  // Members of a PBCH decode share the leader's cell ID and L_max flag.
  a_pbch_leader_member :
  assert property (@(posedge clk) disable iff (!rst_n)
      leader_valid |-> (decode_members & leader_first) == leader_first);

  for (genvar i = 0; i < MaxCand; i++) begin : g_member
    a_pbch_members_match :
    assert property (@(posedge clk) disable iff (!rst_n)
        leader_valid && collect_dispatch_pbch && decode_members[i] |->
        cand_cell_id[i] == cand_cell_id[one_hot_index(
        leader_first
    )] && cand_lmax64[i] == cand_lmax64[one_hot_index(
        leader_first
    )]);
  end

  c_pbch_escalation :
  cover property (@(posedge clk) disable iff (!rst_n)
      sched_dec_start_valid && sched_dec_start_pbch && start_escalation);

  c_reject_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      sched_dec_start_valid && sched_dec_start_early_reject && !start_escalation);

  c_reject_escalation :
  cover property (@(posedge clk) disable iff (!rst_n)
      sched_dec_start_valid && sched_dec_start_early_reject && start_escalation &&
      sched_dec_start_lane != '0);

  // Both slots taken while the older pair's last group escalates
  c_escalation_holds_slot :
  cover property (@(posedge clk) disable iff (!rst_n) escalate_pending != '0 && slot_busy == '1);

endmodule

bind rwb_sched_dispatch rwb_sched_dispatch_chk u_rwb_sched_dispatch_chk (
    .clk                             (clk),
    .rst_n                           (rst_n),
    .sched_rr_req_valid              (sched_rr_req_valid),
    .sched_rr_req_ready              (sched_rr_req_ready),
    .sched_rr_req_half               (sched_rr_req.half),
    .sched_rr_req_osd                (sched_rr_req.osd),
    .sched_rr_req_lane               (sched_rr_req.lane),
    .rr_sched_done_valid             (rr_sched_done_valid),
    .rr_sched_done_sum               (rr_sched_done_sum),
    .sched_dec_start_valid           (sched_dec_start_valid),
    .sched_dec_start_ready           (sched_dec_start_ready),
    .sched_dec_start_two_path        (sched_dec_start.two_path),
    .sched_dec_start_lane            (sched_dec_start.lane),
    .sched_dec_start_al_log2         (sched_dec_start.params.al_log2),
    .sched_dec_start_dci_size        (sched_dec_start.params.dci_size),
    .sched_dec_start_early_reject    (sched_dec_start.early_reject),
    .sched_dec_start_reject_threshold(sched_dec_start.reject_threshold),
    .sched_dec_start_pbch            (sched_dec_start.pbch),
    .sched_dec_start_pbch_floor      (sched_dec_start.pbch_floor),
    .sched_dec_start_soft_sum        (sched_dec_start.soft_sum),
    .sched_dec_start_half            (sched_dec_start.half),
    .sched_dec_start_slot            (sched_dec_start.slot),
    .collect_dispatch_early_reject   (collect_dispatch_early_reject),
    .regs_sched_reject_threshold     (regs_sched_reject_threshold),
    .collect_dispatch_pbch           (collect_dispatch_pbch),
    .regs_sched_pbch_floor           (regs_sched_pbch_floor),
    .sched_cc_req_zero_preset        (sched_cc_req.zero_preset),
    .leader_first                    (leader_first_q),
    .decode_members                  (decode_members),
    .cand_cell_id                    (cand_cell_id_q),
    .cand_lmax64                     (cand_lmax64_q),
    .start_escalation                (start_escalation_q),
    .dec_sched_done_valid            (dec_sched_done_valid),
    .osd_recover_busy                (osd_recover_busy_q),
    .osd_recover_take                (osd_recover_take),
    .sched_cc_req_valid              (sched_cc_req_valid),
    .sched_cc_req_slot               (sched_cc_req.slot),
    .leader_valid                    (leader_valid_q),
    .dispatch_lane                   (dispatch_lane_q),
    .dispatch_slot                   (dispatch_slot_q),
    .group_last_lane                 (group_last_lane),
    .dispatch_half_state             (half_state_q[dispatch_half_q]),
    .dispatch_half_slot              (half_slot_q[dispatch_half_q]),
    .decode_half_slot                (half_slot_q[decode_half_q]),
    .escalate_pending                (escalate_pending_q),
    .slot_busy                       (slot_busy_q),
    .slot_built                      (slot_built_q)
);
