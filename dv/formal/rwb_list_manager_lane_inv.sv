// Order contract of the cut compares and proof aids of the two-path list manager proof.
module rwb_list_manager_lane_inv
  import rwb_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        busy_q,
    input logic                                        two_path_q,
    input logic       [ListLanes-1:0]                  lane_hold_q,
    input logic                                        split_go_q,
    input logic                                        valid_m2,
    input logic                                        valid_m3,
    input logic                                        end_pending_q,
    input logic                                        update_done_q,
    input logic       [    Paths-1:0]                  active_q,
    input logic       [    Paths-1:0][    PathW-1:0]   rank_q,
    input logic       [    Paths-1:0][    PathW-1:0]   origin_q,
    input logic       [    Paths-1:0][  MaxRnti-1:0]   alive_q,
    input logic       [   ChildW-1:0][   ChildW-1:0]   ahead_m2,
    input logic       [   ChildW-1:0]                  child_valid_m2,
    input logic       [    Paths-1:0]                  keep_bit_m2,
    input logic       [    Paths-1:0][    Paths-1:0]   source_m3,
    input logic       [    Paths-1:0]                  active_m3,
    input logic       [    Paths-1:0][      PathW:0]   place_child_m3,
    input logic       [   ChildW-1:0][    PathW-1:0]   child_rank_m3,
    input logic                                        end_lm_dead,
    input logic       [ListLanes-1:0]                  end_lm_lane_dead,
    input logic       [ListLanes-1:0]                  lm_crc_final_early,
    input logic       [ListLanes-1:0]                  used_q
);

  localparam int unsigned LaneSlots = Paths / ListLanes;
  localparam int unsigned LaneChildren = 2 * LaneSlots;

  // ORDER OF THE COMPARES
  // The compare keys (metric, parent rank, child) of a lane are distinct while its active slots
  // hold distinct ranks, so the compares order the lane's children strictly and totally.
  function automatic logic lane_order(input logic [ChildW-1:0][ChildW-1:0] ahead_of,
                                      input logic [ChildW-1:0] member, input int unsigned lane);
    logic total;
    total = 1'b1;
    for (int unsigned a = LaneChildren * lane; a < LaneChildren * (lane + 1); a++) begin
      for (int unsigned b = LaneChildren * lane; b < LaneChildren * (lane + 1); b++) begin
        if (member[a] && member[b]) begin
          if (a == b && ahead_of[a][b]) total = 1'b0;
          if (a != b && ahead_of[a][b] == ahead_of[b][a]) total = 1'b0;
          for (int unsigned c = LaneChildren * lane; c < LaneChildren * (lane + 1); c++) begin
            if (member[c] && ahead_of[a][b] && ahead_of[b][c] && !ahead_of[a][c]) total = 1'b0;
          end
        end
      end
    end
    return total;
  endfunction

  logic [ListLanes-1:0] order_m2;

  always_comb begin
    for (int unsigned lane = 0; lane < ListLanes; lane++) begin
      order_m2[lane] = lane_order(ahead_m2, child_valid_m2, lane);
    end
  end

  // PROOF AIDS
  logic in_node;
  logic origins_in_lane;
  logic sources_in_lane;
  logic keep_ahead;

  assign in_node = split_go_q || valid_m2 || valid_m3 || end_pending_q;

  always_comb begin
    keep_ahead = 1'b1;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      if (child_valid_m2[2*slot] && keep_bit_m2[slot] != ahead_m2[2*slot][2*slot+1]) begin
        keep_ahead = 1'b0;
      end
    end
  end

  always_comb begin
    origins_in_lane = 1'b1;
    sources_in_lane = 1'b1;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      if (origin_q[slot] / LaneSlots != slot / LaneSlots) origins_in_lane = 1'b0;
      for (int unsigned source = 0; source < Paths; source++) begin
        if (source_m3[slot][source] && source / LaneSlots != slot / LaneSlots) begin
          sources_in_lane = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      f_dead_lanes : assert (end_lm_dead == &end_lm_lane_dead);
      if (busy_q) f_used_first : assert (used_q[0]);
      if (two_path_q) f_early_used : assert ((lm_crc_final_early & ~used_q) == '0);
      if (two_path_q && busy_q) begin
        f_hold_used : assert (lane_hold_q == (~used_q | lm_crc_final_early));
      end
      if (two_path_q && in_node) f_origins_in_lane : assert (origins_in_lane);
      if (two_path_q && valid_m3) f_sources_in_lane : assert (sources_in_lane);
      if (two_path_q && valid_m2) f_keep_ahead : assert (keep_ahead);
    end
  end

  for (genvar lane = 0; lane < ListLanes; lane++) begin : g_lane
    localparam int unsigned First = LaneSlots * lane;
    localparam int unsigned Second = First + 1;

    logic lane_alive;

    assign lane_alive = alive_q[First] != '0 || alive_q[Second] != '0;

    always_comb begin
      if (rst_n) begin
        if (two_path_q && valid_m2 && !lane_hold_q[lane]) f_order_m2 : assert (order_m2[lane]);
        if (update_done_q) f_lane_dead : assert (end_lm_lane_dead[lane] == !lane_alive);
        if (two_path_q && busy_q) begin
          if (used_q[lane]) f_lane_first : assert (active_q[First]);
          if (!used_q[lane]) f_lane_unused : assert (!active_q[First] && !active_q[Second]);
          if (lane_hold_q[lane]) f_lane_held_dead : assert (!lane_alive);
        end
        if (two_path_q && valid_m3 && !lane_hold_q[lane] && active_q[First]) begin
          f_lane_placed :
          assert (active_m3[First] && active_m3[Second] &&
                  child_rank_m3[place_child_m3[First]] <= PathW'(1) &&
                  child_rank_m3[place_child_m3[Second]] <= PathW'(1) &&
                  child_rank_m3[place_child_m3[First]] != child_rank_m3[place_child_m3[Second]]);
        end
      end
    end
  end

endmodule

bind rwb_list_manager rwb_list_manager_lane_inv u_list_manager_lane_inv (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .busy_q                 (busy_q),
    .two_path_q             (two_path_q),
    .lane_hold_q            (lane_hold_q),
    .split_go_q             (split_go_q),
    .valid_m2               (valid_m2),
    .valid_m3               (valid_m3),
    .end_pending_q          (end_pending_q),
    .update_done_q          (update_done_q),
    .active_q               (active_q),
    .rank_q                 (rank_q),
    .origin_q               (origin_q),
    .alive_q                (lm_crc_alive),
    .ahead_m2               (ahead_m2),
    .child_valid_m2         (child_valid_m2),
    .keep_bit_m2            (keep_bit_m2),
    .source_m3              (source_m3),
    .active_m3              (active_m3),
    .place_child_m3         (place_child_m3),
    .child_rank_m3          (child_rank_m3),
    .end_lm_dead            (end_lm_dead),
    .end_lm_lane_dead       (end_lm_lane_dead),
    .lm_crc_final_early     (lm_crc_final_early),
    .used_q                 (u_list_manager_lane_props.used_q)
);
