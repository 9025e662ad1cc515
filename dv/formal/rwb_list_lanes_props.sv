// Formal form of the rwb_list_manager_chk two-path lane invariants, under the same labels.
module rwb_list_lanes_props
  import rwb_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     crc_lm_start_valid,
    input logic                                     busy_q,
    input logic                                     two_path_q,
    input logic       [ListLanes-1:0]               lane_hold_q,
    input logic                                     valid_m2,
    input logic       [    Paths-1:0][  Paths-1:0]  place_source,
    input logic       [    Paths-1:0]               place_active,
    input logic       [    Paths-1:0]               active_q,
    input logic       [    Paths-1:0][  PathW-1:0]  rank_q,
    input logic       [    Paths-1:0][  PathW-1:0]  origin_q,
    input logic       [    Paths-1:0][    Pes-1:0]  bits_q,
    input logic       [   NLog2W-1:0]               size_log2_q,
    input logic                                     lm_ld_clone_valid,
    input clone_cmd_t                               lm_ld_clone
);

  localparam int unsigned LaneSlots = Paths / ListLanes;

  logic                 past_rst_n_q;
  logic [ListLanes-1:0] past_lane_full_q;

  // SAME PATH
  logic [Pes-1:0] node_lanes;
  logic           same_path;

  always_comb begin
    same_path = 1'b0;
    for (int unsigned lane = 0; lane < Pes; lane++) node_lanes[lane] = (lane < (1 << size_log2_q));
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      for (int unsigned other = slot + 1; other < Paths; other++) begin
        if (active_q[slot] && active_q[other] && (!two_path_q || slot / 2 == other / 2) &&
            origin_q[slot] == origin_q[other] &&
            ((bits_q[slot] ^ bits_q[other]) & node_lanes) == '0) begin
          same_path = 1'b1;
        end
      end
    end
  end

  // LANE SOURCES
  logic place_in_lane;
  logic clone_in_lane;

  always_comb begin
    place_in_lane = 1'b1;
    clone_in_lane = 1'b1;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      logic [Paths-1:0] own_lane;
      own_lane = Paths'(2'b11) << (LaneSlots * (slot / LaneSlots));
      if (place_active[slot] && (place_source[slot] & ~own_lane) != '0) place_in_lane = 1'b0;
      if ((lm_ld_clone.source[slot] & ~own_lane) != '0) clone_in_lane = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    past_rst_n_q <= rst_n;
    for (int unsigned lane = 0; lane < ListLanes; lane++) begin
      past_lane_full_q[lane] <= two_path_q && active_q[LaneSlots*lane] &&
          active_q[LaneSlots*lane+1] && !crc_lm_start_valid;
    end
  end

  // LANE INVARIANTS
  always_comb begin
    if (rst_n) begin
      if (busy_q) a_paths_distinct : assert (!same_path);
      if (valid_m2 && two_path_q) a_lane_sources : assert (place_in_lane);
      if (lm_ld_clone_valid && two_path_q) a_lane_clone_sources : assert (clone_in_lane);
    end
  end

  for (genvar lane = 0; lane < ListLanes; lane++) begin : g_lane
    localparam int unsigned First = LaneSlots * lane;
    localparam int unsigned Second = First + 1;

    always_comb begin
      if (rst_n) begin
        if (busy_q && two_path_q && active_q[First] && active_q[Second]) begin
          a_lane_full_ranks :
          assert (rank_q[First] <= PathW'(1) && rank_q[Second] <= PathW'(1) &&
                  rank_q[First] != rank_q[Second]);
        end
        if (busy_q && two_path_q && active_q[First] && !active_q[Second]) begin
          a_lane_one_rank : assert (rank_q[First] == '0);
        end
        if (past_rst_n_q && past_lane_full_q[lane]) begin
          a_lane_stays_full : assert (active_q[First] && active_q[Second]);
        end
        if (valid_m2 && two_path_q && !lane_hold_q[lane] && active_q[First]) begin
          a_lane_grows : assert (place_active[First] && place_active[Second]);
        end
      end
    end
  end

endmodule

bind rwb_list_manager rwb_list_lanes_props u_list_lanes_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .crc_lm_start_valid(crc_lm_start_valid),
    .busy_q            (busy_q),
    .two_path_q        (two_path_q),
    .lane_hold_q       (lane_hold_q),
    .valid_m2          (valid_m2),
    .place_source      (place_source),
    .place_active      (place_active),
    .active_q          (active_q),
    .rank_q            (rank_q),
    .origin_q          (origin_q),
    .bits_q            (bits_q),
    .size_log2_q       (size_log2_q),
    .lm_ld_clone_valid (lm_ld_clone_valid),
    .lm_ld_clone       (lm_ld_clone)
);
