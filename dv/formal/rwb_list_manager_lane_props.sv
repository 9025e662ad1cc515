// Formal form of the rwb_list_manager_chk lane properties, same labels.
module rwb_list_manager_lane_props
  import rwb_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        crc_lm_start_valid,
    input logic                                        crc_lm_start_two_path,
    input logic       [ListLanes-1:0]                  crc_lm_start_lane_valid,
    input logic                                        busy_q,
    input logic                                        two_path_q,
    input logic       [ListLanes-1:0]                  lane_hold_q,
    input logic                                        split_go_q,
    input logic                                        valid_m2,
    input logic                                        valid_m3,
    input logic       [    Paths-1:0][    Paths-1:0]   place_source,
    input logic       [    Paths-1:0]                  place_active,
    input logic       [    Paths-1:0]                  active_q,
    input logic       [    Paths-1:0][    PathW-1:0]   rank_q,
    input logic       [    Paths-1:0][  MaxRnti-1:0]   alive_q,
    input logic                                        lm_ld_clone_valid,
    input clone_cmd_t                                  lm_ld_clone,
    input logic                                        lm_ld_stop_valid,
    input logic                                        lm_crc_final_valid,
    input logic       [ListLanes-1:0]                  lm_crc_final_early,
    input logic       [ListLanes-1:0][  OffsetW-1:0]   offset_q
);

  localparam int unsigned LaneSlots = Paths / ListLanes;

  // LANES IN USE
  logic [ListLanes-1:0] used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (crc_lm_start_valid) begin
      used_q <= crc_lm_start_two_path ? crc_lm_start_lane_valid : ListLanes'(1);
    end
  end

  // PAST VALUES
  logic                 past_rst_n_q = 1'b0;  // formal start only
  logic                 past_start_q;
  logic                 past_two_path_q;
  logic                 past_valid_m3_q;
  logic [ListLanes-1:0] past_full_q;
  logic [ListLanes-1:0] past_hold_q;
  logic [ListLanes-1:0] past_early_q;
  logic [ListLanes-1:0] full;

  for (genvar lane = 0; lane < ListLanes; lane++) begin : g_full
    assign full[lane] = active_q[LaneSlots*lane] && active_q[LaneSlots*lane+1];
  end

  always_ff @(posedge clk) begin
    past_rst_n_q    <= rst_n;
    past_start_q    <= crc_lm_start_valid;
    past_two_path_q <= two_path_q;
    past_valid_m3_q <= valid_m3;
    past_full_q     <= full;
    past_hold_q     <= lane_hold_q;
    past_early_q    <= lm_crc_final_early;
  end

  // LANE SOURCES
  logic [ListLanes-1:0][Paths-1:0] lane_slots;
  logic [    Paths-1:0][Paths-1:0] identity;
  logic                            place_in_lane;
  logic                            clone_in_lane;

  always_comb begin
    place_in_lane = 1'b1;
    clone_in_lane = 1'b1;
    for (int unsigned lane = 0; lane < ListLanes; lane++) begin
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        lane_slots[lane][slot] = (slot / LaneSlots == lane);
      end
    end
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      identity[slot] = Paths'(1) << slot;
      if (place_active[slot] && (place_source[slot] & ~lane_slots[slot/LaneSlots]) != '0) begin
        place_in_lane = 1'b0;
      end
      if ((lm_ld_clone.source[slot] & ~lane_slots[slot/LaneSlots]) != '0) clone_in_lane = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (valid_m2 && two_path_q) a_lane_sources : assert (place_in_lane);
      if (lm_ld_clone_valid && two_path_q) a_lane_clone_sources : assert (clone_in_lane);
      if (!two_path_q) a_eight_no_hold : assert (lane_hold_q == '0);
      if (!two_path_q) begin
        a_eight_one_offset :
        assert (offset_q[ListLanes-1:1] == '0 && lm_crc_final_early[ListLanes-1:1] == '0);
      end
    end
  end

  // SPLITS AND END OF DECODE
  always_comb begin
    if (rst_n) begin
      if (past_rst_n_q && past_two_path_q && past_valid_m3_q && !past_start_q) begin
        a_lane_one_split : assert (!split_go_q);
      end
      if (lm_ld_stop_valid && two_path_q) begin
        a_lane_stop_all_ended : assert (lm_crc_final_early == used_q);
      end
      if (lm_crc_final_valid && two_path_q) a_lane_final_all_ended : assert (lane_hold_q == '1);
      if (past_rst_n_q && two_path_q && used_q != '0 && lm_crc_final_early == used_q &&
          past_early_q != used_q) begin
        a_lane_final_on_end : assert (lm_crc_final_valid && lm_ld_stop_valid);
      end
    end
  end

  // PER LANE
  for (genvar lane = 0; lane < ListLanes; lane++) begin : g_lane
    localparam int unsigned First = LaneSlots * lane;
    localparam int unsigned Second = First + 1;

    always_comb begin
      if (rst_n) begin
        if (busy_q && two_path_q && full[lane]) begin
          a_lane_full_ranks :
          assert (rank_q[First] <= PathW'(1) && rank_q[Second] <= PathW'(1) &&
                  rank_q[First] != rank_q[Second]);
        end
        if (busy_q && two_path_q && active_q[First] && !active_q[Second]) begin
          a_lane_one_rank : assert (rank_q[First] == '0);
        end
        if (valid_m2 && two_path_q && !lane_hold_q[lane] && active_q[First]) begin
          a_lane_grows : assert (place_active[First] && place_active[Second]);
        end
        if (past_rst_n_q && past_two_path_q && past_full_q[lane] && !past_start_q) begin
          a_lane_stays_full : assert (full[lane]);
        end
        if (past_rst_n_q && past_hold_q[lane] && !past_start_q) begin
          a_lane_hold_stays : assert (lane_hold_q[lane]);
        end
        if (lm_ld_clone_valid && lane_hold_q[lane]) begin
          a_lane_held_identity :
          assert (lm_ld_clone.source[First] == identity[First] &&
                  lm_ld_clone.source[Second] == identity[Second] &&
                  lm_ld_clone.decision[First] == '0 && lm_ld_clone.decision[Second] == '0);
        end
        if (two_path_q && lm_crc_final_early[lane]) begin
          a_lane_early_dead :
          assert (lane_hold_q[lane] && alive_q[First] == '0 && alive_q[Second] == '0);
        end
      end
    end
  end

endmodule

bind rwb_list_manager rwb_list_manager_lane_props u_list_manager_lane_props (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .crc_lm_start_valid     (crc_lm_start_valid),
    .crc_lm_start_two_path  (crc_lm_start_two_path),
    .crc_lm_start_lane_valid(crc_lm_start_lane_valid),
    .busy_q                 (busy_q),
    .two_path_q             (two_path_q),
    .lane_hold_q            (lane_hold_q),
    .split_go_q             (split_go_q),
    .valid_m2               (valid_m2),
    .valid_m3               (valid_m3),
    .place_source           (place_source),
    .place_active           (place_active),
    .active_q               (active_q),
    .rank_q                 (rank_q),
    .alive_q                (lm_crc_alive),
    .lm_ld_clone_valid      (lm_ld_clone_valid),
    .lm_ld_clone            (lm_ld_clone),
    .lm_ld_stop_valid       (lm_ld_stop_valid),
    .lm_crc_final_valid     (lm_crc_final_valid),
    .lm_crc_final_early     (lm_crc_final_early),
    .offset_q               (offset_q)
);
