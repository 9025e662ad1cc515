// Lane aids of the list manager at two paths, beside the shared aids of the list manager proof.
module rwb_list_lanes_inv
  import rwb_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 lm_ld_clone_valid,
    input logic                                 busy_q,
    input logic       [  Paths-1:0]             active_q,
    input logic       [  Paths-1:0][PathW-1:0]  origin_q,
    input logic                                 split_go_q,
    input logic                                 valid_m2,
    input logic                                 valid_m3,
    input logic                                 end_pending_q,
    input node_kind_e                           kind_q,
    input logic       [ NLog2W-1:0]             size_log2_q,
    input logic       [  Paths-1:0]             active_m3,
    input logic       [  Paths-1:0][PathW:0]    place_child_m3,
    input logic                                 two_path_q,
    input logic       [ListLanes-1:0]           lane_hold_q,
    input logic       [  Paths-1:0][PathW-1:0]  rank_q,
    input logic       [ ChildW-1:0][ChildW-1:0] ahead_m2,
    input logic       [ ChildW-1:0][MetricW-1:0] child_metric_m2,
    input logic       [ ChildW-1:0][PathW-1:0]  child_rank_m3,
    input logic       [  Paths-1:0]             keep_bit_m2
);

  localparam int unsigned LaneSlots = Paths / ListLanes;

  function automatic logic kind_size_ok(input node_kind_e kind, input logic [NLog2W-1:0] size_log2);
    return (kind == NODE_RATE0) ||
        (kind == NODE_RATE1 && size_log2 <= NLog2W'(MaxFastLog2)) ||
        (kind == NODE_REP && size_log2 >= NLog2W'(1) && size_log2 <= NLog2W'(MaxFastLog2)) ||
        (kind == NODE_SPC && size_log2 >= NLog2W'(2) && size_log2 <= NLog2W'(MaxFastLog2));
  endfunction

  // NODE AIDS
  logic in_node;
  logic places_in_lane;

  assign in_node = split_go_q || valid_m2 || valid_m3 || end_pending_q;

  always_comb begin
    places_in_lane = 1'b1;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      if (active_m3[slot] && place_child_m3[slot][PathW:1] / LaneSlots != slot / LaneSlots) begin
        places_in_lane = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      f_two_paths : assert (two_path_q || (!busy_q && lane_hold_q == '0 && active_q == '0));
      if (in_node) f_kind_node : assert (kind_size_ok(kind_q, size_log2_q));
      if (valid_m3) f_places_lane : assert (places_in_lane);
    end
  end

  // LANE AIDS
  // The compares of stage 2 follow the held keys, a running lane with a path places two
  // survivors of ranks 0 and 1, and every slot takes its origin from its own lane.
  logic [ChildW-1:0][ChildW-1:0] ahead_expect;
  logic [ Paths-1:0]             keep_expect;
  logic                          origins_in_lane;

  always_comb begin
    origins_in_lane = 1'b1;
    for (int unsigned later = 0; later < ChildW; later++) begin
      for (int unsigned earlier = 0; earlier < ChildW; earlier++) begin
        ahead_expect[later][earlier] = active_q[earlier/2] &&
            (!two_path_q || later / (2 * LaneSlots) == earlier / (2 * LaneSlots)) &&
            ({child_metric_m2[earlier], rank_q[earlier/2], 1'(earlier % 2)} <
             {child_metric_m2[later], rank_q[later/2], 1'(later % 2)});
      end
    end
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      keep_expect[slot] = {child_metric_m2[2*slot+1], rank_q[slot], 1'b1} <
          {child_metric_m2[2*slot], rank_q[slot], 1'b0};
      if (origin_q[slot] / LaneSlots != slot / LaneSlots) origins_in_lane = 1'b0;
    end
  end

  for (genvar lane = 0; lane < ListLanes; lane++) begin : g_lane
    localparam int unsigned First = LaneSlots * lane;
    localparam int unsigned Second = First + 1;

    always_comb begin
      if (rst_n && two_path_q) begin
        f_lane_first : assert (active_q[First] || !active_q[Second]);
        if (!lane_hold_q[lane]) f_lane_live : assert (active_q[First]);
        if (in_node && lane_hold_q[lane]) begin
          f_lane_held_own :
          assert (origin_q[First] == PathW'(First) && origin_q[Second] == PathW'(Second));
        end
        if (valid_m3 && !lane_hold_q[lane] && active_q[First]) begin
          f_lane_placed :
          assert (active_m3[First] && active_m3[Second] &&
                  child_rank_m3[place_child_m3[First]] <= PathW'(1) &&
                  child_rank_m3[place_child_m3[Second]] <= PathW'(1) &&
                  child_rank_m3[place_child_m3[First]] != child_rank_m3[place_child_m3[Second]]);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (valid_m2) begin
        f_ahead : assert (ahead_m2 == ahead_expect);
        f_keep : assert (((keep_bit_m2 ^ keep_expect) & active_q) == '0);
      end
      if (in_node || lm_ld_clone_valid) f_origins_lane : assert (origins_in_lane);
    end
  end

endmodule

bind rwb_list_manager rwb_list_lanes_inv u_list_lanes_inv (
    .clk              (clk),
    .rst_n            (rst_n),
    .lm_ld_clone_valid(lm_ld_clone_valid),
    .busy_q           (busy_q),
    .active_q         (active_q),
    .origin_q         (origin_q),
    .split_go_q       (split_go_q),
    .valid_m2         (valid_m2),
    .valid_m3         (valid_m3),
    .end_pending_q    (end_pending_q),
    .kind_q           (kind_q),
    .size_log2_q      (size_log2_q),
    .active_m3        (active_m3),
    .place_child_m3   (place_child_m3),
    .two_path_q       (two_path_q),
    .lane_hold_q      (lane_hold_q),
    .rank_q           (rank_q),
    .ahead_m2         (ahead_m2),
    .child_metric_m2  (child_metric_m2),
    .child_rank_m3    (child_rank_m3),
    .keep_bit_m2      (keep_bit_m2)
);
