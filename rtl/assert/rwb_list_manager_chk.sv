// Split timing, placement, position port and list invariants for rwb_list_manager.
module rwb_list_manager_chk
  import rwb_pkg::*;
(
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic                                                           crc_lm_start_valid,
    input logic                                                           ld_lm_node_valid,
    input node_kind_e                                                     ld_lm_node_kind,
    input logic                                                           ld_lm_node_last_chunk,
    input logic                                                           busy_q,
    input logic                                                           prep_lm_valid,
    input logic                                                           split_go_q,
    input logic                                                           valid_m2,
    input logic                                                           valid_m3,
    input logic                                                           end_pending_q,
    input logic                                                           node_end,
    input logic                                                           node_start,
    input logic                                                           rate0_take,
    input logic                                                           lm_ld_clone_valid,
    input clone_cmd_t                                                     lm_ld_clone,
    input logic                                                           lm_ld_stop_valid,
    input logic       [                Paths-1:0][   Paths-1:0]           place_source,
    input logic       [                Paths-1:0]                         place_active,
    input logic       [                Paths-1:0]                         active_q,
    input logic       [                Paths-1:0][   PathW-1:0]           rank_q,
    input logic       [                Paths-1:0][ MetricW-1:0]           metric_q,
    input logic       [                Paths-1:0][ MaxRnti-1:0]           alive_q,
    input logic       [                Paths-1:0][   PathW-1:0]           origin_q,
    input logic       [                Paths-1:0][     Pes-1:0]           bits_q,
    input logic       [               NLog2W-1:0]                         size_log2_q,
    input logic                                                           end_lm_rows_ready,
    input logic                                                           update_done_q,
    input logic       [                Paths-1:0][   Paths-1:0][MagW-1:0] prep_lm_sorted_magnitude,
    input logic       [                Paths-1:0][   Paths-1:0][ Pes-1:0] prep_lm_sorted_onehot,
    input logic                                                           lm_crc_final_valid,
    input logic       [            ListLanes-1:0]                         lm_crc_final_early,
    input logic                                                           crc_lm_start_two_path,
    input logic       [            ListLanes-1:0]                         crc_lm_start_lane_valid,
    input logic                                                           two_path_q,
    input logic       [            ListLanes-1:0]                         lane_hold_q,
    input logic       [            ListLanes-1:0][ OffsetW-1:0]           offset_q,
    input logic       [                Paths-1:0][PayloadW-1:0]           payload_q,
    input logic                                                           crc_lm_start_reject,
    input logic                                                           reject_on_q,
    input logic                                                           limit_take_q,
    input logic       [ SoftSumW+RejectBaseW-1:0]                         crc_lm_start_reject_base,
    input logic       [SoftSumW+RejectSlopeW-1:0]                         crc_lm_start_reject_slope,
    input logic       [         FrozenCountW-1:0]                         ld_lm_node_frozen_count,
    input logic                                                           grow_valid_q,
    input logic                                                           grow_add_q,
    input logic       [         RejectLimitW-1:0]                         limit_q,
    input logic       [           RejectLimitW:0]                         limit_sum,
    input logic       [              OffsetW-1:0]                         reject_limit,
    input logic                                                           lm_crc_final_rejected
);

  localparam int unsigned LaneSlots = Paths / ListLanes;

  logic [  Paths-1:0] rank_seen;
  logic [  Paths-1:0] rank_expect;
  logic [  Paths-1:0] rank_zero_at_zero;
  logic [    PathW:0] active_count;
  logic [    PathW:0] placed_count;
  logic [  Paths-1:0] source_used;
  logic               source_twice;
  logic               decode_open_q;
  logic [MaxRnti-1:0] alive_idle;
  logic               split_busy;
  logic [    Pes-1:0] node_lanes;
  logic               same_path;

  always_comb begin
    rank_seen         = '0;
    alive_idle        = '0;
    rank_zero_at_zero = '0;
    active_count      = '0;
    placed_count      = '0;
    source_used       = '0;
    source_twice      = 1'b0;
    same_path         = 1'b0;
    for (int unsigned lane = 0; lane < Pes; lane++) node_lanes[lane] = (lane < (1 << size_log2_q));
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      if (active_q[slot]) begin
        rank_seen |= Paths'(1) << rank_q[slot];
        active_count += 1'b1;
        rank_zero_at_zero[slot] = (rank_q[slot] == '0) && (metric_q[slot] == '0);
      end
      if (!active_q[slot]) alive_idle |= alive_q[slot];
      placed_count += (PathW + 1)'(place_active[slot]);
      // A parent may give its slot to one child and one free slot to the other, no more.
      if (place_active[slot] && place_source[slot] != Paths'(1) << slot) begin
        if ((source_used & place_source[slot]) != '0) source_twice = 1'b1;
        source_used |= place_source[slot];
      end
      // Two-path lanes are separate decodes, so only slots of one lane are compared there.
      for (int unsigned other = slot + 1; other < Paths; other++) begin
        if (active_q[slot] && active_q[other] && (!two_path_q || slot / 2 == other / 2) &&
            origin_q[slot] == origin_q[other] &&
            ((bits_q[slot] ^ bits_q[other]) & node_lanes) == '0) begin
          same_path = 1'b1;
        end
      end
    end
    rank_expect = Paths'((1 << active_count) - 1);
  end

  assign split_busy = split_go_q || valid_m2 || valid_m3 || end_pending_q;

  // SPLIT TIMING
  // The datapath waits on every information node, so no node reaches a split in flight, and
  // one split runs at a time.
  a_no_node_during_split :
  assert property (@(posedge clk) disable iff (!rst_n) split_busy |-> !ld_lm_node_valid &&
      !prep_lm_valid);

  a_one_split :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {split_go_q, valid_m2, valid_m3, end_pending_q}
  ));

  // The splits read the order tables in place at the preparation outputs.
  a_tables_held :
  assert property (@(posedge clk) disable iff (!rst_n) split_busy |-> $stable(
      prep_lm_sorted_magnitude
  ) && $stable(
      prep_lm_sorted_onehot
  ));

  a_rate0_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      rate0_take |-> !valid_m3 && !lm_ld_clone_valid && !update_done_q && !node_start);

  a_clone_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) node_end && busy_q |=> lm_ld_clone_valid);

  // The split loop takes three cycles.
  a_split_loop :
  assert property (@(posedge clk) disable iff (!rst_n)
      split_go_q && busy_q |=> valid_m2 ##1 valid_m3 ##1 (split_go_q || end_pending_q || !busy_q));

  // The rows of a node are always in before its last split ends, so they never delay it.
  a_rows_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_pending_q && !two_path_q |-> end_lm_rows_ready);

  // With one split a 32-wide node can finish its splits before its last row word is in, and
  // then its end must wait for it.
  a_end_after_rows :
  assert property (@(posedge clk) disable iff (!rst_n) node_end |-> end_lm_rows_ready);

  // CLONE COMMANDS
  // An information node waits for its clone from the event of its last chunk. A start or stop in
  // the cycle before that event has already ended the node in the datapath, so it opens no wait.
  logic                        restart_q;
  logic                        node_waiting_q;
  logic                        node_waiting;
  logic [Paths-1:0][Paths-1:0] identity;

  assign node_waiting = node_waiting_q || (ld_lm_node_valid && ld_lm_node_last_chunk &&
                                           ld_lm_node_kind != NODE_RATE0 && !restart_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q      <= 1'b0;
      node_waiting_q <= 1'b0;
    end else begin
      restart_q <= crc_lm_start_valid || lm_ld_stop_valid;
      node_waiting_q <= node_waiting && !lm_ld_clone_valid && !crc_lm_start_valid &&
          !lm_ld_stop_valid;
    end
  end

  for (genvar slot = 0; slot < Paths; slot++) begin : g_identity
    assign identity[slot] = Paths'(1) << slot;
  end

  a_clone_answers_node :
  assert property (@(posedge clk) disable iff (!rst_n) lm_ld_clone_valid |-> node_waiting);

  a_clone_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) lm_ld_clone_valid |-> $onehot(
      lm_ld_clone.source[0]
  ) && $onehot(
      lm_ld_clone.source[1]
  ) && $onehot(
      lm_ld_clone.source[2]
  ) && $onehot(
      lm_ld_clone.source[3]
  ) && $onehot(
      lm_ld_clone.source[4]
  ) && $onehot(
      lm_ld_clone.source[5]
  ) && $onehot(
      lm_ld_clone.source[6]
  ) && $onehot(
      lm_ld_clone.source[7]
  ));

  a_clone_idle_identity :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lm_ld_clone_valid |-> lm_ld_clone.source == identity && lm_ld_clone.decision == '0);

  // PLACEMENT
  a_place_from_live :
  assert property (@(posedge clk) disable iff (!rst_n) valid_m2 |-> !source_twice);

  a_list_grows :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_m2 && !two_path_q |-> placed_count == ((active_count >= (PathW + 1)'(4)) ? (PathW + 1)'(Paths) :
                                    2 * active_count));

  // LIST INVARIANTS
  // The live slots hold exactly the ranks 0 to L-1, so a full list holds eight distinct paths.
  a_ranks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_q && !two_path_q |-> rank_seen == rank_expect);

  // Two live slots never hold the same path. Within a node, slots of one node-start path differ
  // in their decided bits.
  a_paths_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> !same_path);

  a_full_stays_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q == '1 && !crc_lm_start_valid |=> active_q == '1);

  a_renormalized :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      valid_m3
  ) && !$past(
      crc_lm_start_valid
  ) && busy_q && !two_path_q |-> rank_zero_at_zero != '0);

  a_alive_only_live :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> (alive_idle == '0));

  // END OF DECODE
  a_stop_is_early_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      lm_ld_stop_valid |-> lm_crc_final_valid && lm_crc_final_early != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_open_q <= 1'b0;
    end else if (crc_lm_start_valid || lm_crc_final_valid) begin
      decode_open_q <= crc_lm_start_valid;
    end
  end

  a_one_final :
  assert property (@(posedge clk) disable iff (!rst_n) lm_crc_final_valid |-> decode_open_q);

  a_early_all_dead :
  assert property (@(posedge clk) disable iff (!rst_n)
      lm_crc_final_valid && lm_crc_final_early != '0 && !two_path_q && !lm_crc_final_rejected |->
      (alive_q == '0));

  // EARLY REJECTION
  // The test runs only when asked for at eight paths, whatever the start asks at two paths, and
  // it never changes during a decode.
  a_reject_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_lm_start_valid && !crc_lm_start_reject |=> !reject_on_q);

  a_reject_two_path_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_lm_start_valid && crc_lm_start_two_path |=> !reject_on_q);

  a_reject_only_on :
  assert property (@(posedge clk) disable iff (!rst_n)
      lm_crc_final_rejected |-> reject_on_q && !two_path_q);

  a_reject_on_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !crc_lm_start_valid |=> $stable(
      reject_on_q
  ));

  // The products are taken a cycle after the start, so no node end may come before them.
  a_reject_limit_taken :
  assert property (@(posedge clk) disable iff (!rst_n) crc_lm_start_valid |=> !node_end);

  // LIMIT
  // The limit starts from S * BASE * 2^6, only grows, never wraps, and has taken every node's
  // count when a node end compares it.
  logic [FrozenCountW-1:0] frozen_total_q;
  logic [RejectLimitW-1:0] base_term_q;
  logic [RejectLimitW-1:0] slope_term_q;
  logic [RejectLimitW-1:0] limit_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_total_q <= '0;
      base_term_q    <= '0;
      slope_term_q   <= '0;
    end else begin
      if (crc_lm_start_valid) begin
        frozen_total_q <= '0;
      end else if (ld_lm_node_valid && ld_lm_node_last_chunk && busy_q) begin
        frozen_total_q <= frozen_total_q + ld_lm_node_frozen_count;
      end
      if (limit_take_q) begin
        base_term_q  <= RejectLimitW'(crc_lm_start_reject_base) << RejectBaseShift;
        slope_term_q <= RejectLimitW'(crc_lm_start_reject_slope);
      end
    end
  end

  assign limit_expect = base_term_q + slope_term_q * RejectLimitW'(frozen_total_q);

  a_reject_limit_grows :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_q && reject_on_q && !crc_lm_start_valid && !limit_take_q |=> limit_q >= $past(
      limit_q
  ));

  a_reject_limit_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      grow_add_q && reject_on_q |-> !limit_sum[RejectLimitW]);

  a_reject_limit_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_end && reject_on_q |-> !grow_valid_q && !grow_add_q);

  a_reject_limit_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_end && busy_q && reject_on_q |-> limit_q == limit_expect);

  // Offsets never fall and the limit never falls after a node end passes, so a decode with the
  // test on ends rejected exactly when its final offset is over the limit.
  a_reject_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      lm_crc_final_valid && reject_on_q |-> lm_crc_final_rejected == (offset_q[0] > reject_limit));

  a_reject_at_node_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_end && busy_q && reject_on_q && offset_q[0] > reject_limit |=>
      ##2 lm_crc_final_valid && lm_crc_final_rejected);

  a_reject_stops :
  assert property (@(posedge clk) disable iff (!rst_n)
      lm_crc_final_valid && lm_crc_final_rejected |-> lm_ld_stop_valid &&
      lm_crc_final_early == ListLanes'(1));

  a_reject_held :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_q && !crc_lm_start_valid |=> $stable(
      lm_crc_final_rejected
  ));

  // The verdict follows the start's bit, never comes at two paths, and ends the decode in the
  // second cycle after a node's clone with nothing after it until the next start.
  logic asked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked_q <= 1'b0;
    end else if (crc_lm_start_valid) begin
      asked_q <= crc_lm_start_reject;
    end
  end

  a_reject_asked :
  assert property (@(posedge clk) disable iff (!rst_n) lm_crc_final_rejected |-> asked_q);

  a_reject_two_path_never :
  assert property (@(posedge clk) disable iff (!rst_n) two_path_q |-> !lm_crc_final_rejected);

  a_reject_node_end_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      lm_crc_final_valid && lm_crc_final_rejected |-> $past(
      lm_ld_clone_valid, 2
  ));

  a_reject_no_later_node :
  assert property (@(posedge clk) disable iff (!rst_n)
      lm_crc_final_rejected && !lm_crc_final_valid |-> !busy_q && !lm_ld_clone_valid &&
      !lm_ld_stop_valid);

  // EIGHT PATHS
  a_eight_no_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !two_path_q |-> lane_hold_q == '0);

  a_eight_one_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !two_path_q |-> offset_q[ListLanes-1:1] == '0 && lm_crc_final_early[ListLanes-1:1] == '0);

  // TWO-PATH LANES
  logic [ListLanes-1:0][Paths-1:0] lane_slots;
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
      if (place_active[slot] && (place_source[slot] & ~lane_slots[slot/LaneSlots]) != '0) begin
        place_in_lane = 1'b0;
      end
      if ((lm_ld_clone.source[slot] & ~lane_slots[slot/LaneSlots]) != '0) clone_in_lane = 1'b0;
    end
  end

  a_lane_sources :
  assert property (@(posedge clk) disable iff (!rst_n) valid_m2 && two_path_q |-> place_in_lane);

  a_lane_clone_sources :
  assert property (@(posedge clk) disable iff (!rst_n)
      lm_ld_clone_valid && two_path_q |-> clone_in_lane);

  // Every node splits once at two paths.
  a_lane_one_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      two_path_q && valid_m3 && !crc_lm_start_valid |=> !split_go_q);

  // The decode stops early only when every lane in use has ended early, and it ends in the cycle
  // in which the last of them does.
  logic [ListLanes-1:0] used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (crc_lm_start_valid) begin
      used_q <= crc_lm_start_two_path ? crc_lm_start_lane_valid : ListLanes'(1);
    end
  end

  a_lane_stop_all_ended :
  assert property (@(posedge clk) disable iff (!rst_n)
      lm_ld_stop_valid && two_path_q |-> lm_crc_final_early == used_q);

  a_lane_final_all_ended :
  assert property (@(posedge clk) disable iff (!rst_n)
      lm_crc_final_valid && two_path_q |-> lane_hold_q == '1);

  a_lane_final_on_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      two_path_q && used_q != '0 && lm_crc_final_early == used_q &&
      $changed(lm_crc_final_early) |-> lm_crc_final_valid && lm_ld_stop_valid);

  for (genvar lane = 0; lane < ListLanes; lane++) begin : g_lane
    localparam int unsigned First = LaneSlots * lane;
    localparam int unsigned Second = First + 1;

    // A used lane starts with one path in its first slot, and an unused lane with none.
    a_lane_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        crc_lm_start_valid && crc_lm_start_two_path |=>
        active_q[First] == !lane_hold_q[lane] && !active_q[Second] && alive_q[Second] == '0);

    a_lane_unused_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy_q && two_path_q && lane_hold_q[lane] && !active_q[First] |->
        !active_q[Second] && alive_q[First] == '0 && alive_q[Second] == '0);

    // Once full, a lane holds exactly two paths of ranks 0 and 1 until the next start.
    a_lane_full_ranks :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy_q && two_path_q && active_q[First] && active_q[Second] |->
        rank_q[First] <= PathW'(1) && rank_q[Second] <= PathW'(1) &&
        rank_q[First] != rank_q[Second]);

    a_lane_one_rank :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy_q && two_path_q && active_q[First] && !active_q[Second] |-> rank_q[First] == '0);

    a_lane_stays_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        two_path_q && active_q[First] && active_q[Second] && !crc_lm_start_valid |=>
        active_q[First] && active_q[Second]);

    a_lane_grows :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_m2 && two_path_q && !lane_hold_q[lane] && active_q[First] |->
        place_active[First] && place_active[Second]);

    a_lane_renormalized :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_m3 && two_path_q && !lane_hold_q[lane] && active_q[First] |=>
        (rank_zero_at_zero[First] || rank_zero_at_zero[Second]));

    // A held lane changes nothing, and the datapath gets identity clones for its slots.
    a_lane_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_hold_q[lane] && !crc_lm_start_valid |=>
        $stable(
        metric_q[First]
    ) && $stable(
        metric_q[Second]
    ) && $stable(
        rank_q[First]
    ) && $stable(
        rank_q[Second]
    ) && $stable(
        active_q[First]
    ) && $stable(
        active_q[Second]
    ) && $stable(
        alive_q[First]
    ) && $stable(
        alive_q[Second]
    ) && $stable(
        payload_q[First]
    ) && $stable(
        payload_q[Second]
    ) && $stable(
        offset_q[lane]
    ));

    a_lane_held_identity :
    assert property (@(posedge clk) disable iff (!rst_n)
        lm_ld_clone_valid && lane_hold_q[lane] |->
        lm_ld_clone.source[First] == identity[First] &&
        lm_ld_clone.source[Second] == identity[Second] &&
        lm_ld_clone.decision[First] == '0 && lm_ld_clone.decision[Second] == '0);

    a_lane_hold_stays :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_hold_q[lane] && !crc_lm_start_valid |=> lane_hold_q[lane]);

    // A lane ends early only with every path of the lane dead.
    a_lane_early_dead :
    assert property (@(posedge clk) disable iff (!rst_n)
        two_path_q && lm_crc_final_early[lane] |-> lane_hold_q[lane] &&
        alive_q[First] == '0 && alive_q[Second] == '0);
  end

endmodule

bind rwb_list_manager rwb_list_manager_chk u_rwb_list_manager_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .crc_lm_start_valid       (crc_lm_start_valid),
    .ld_lm_node_valid         (ld_lm_node_valid),
    .ld_lm_node_kind          (ld_lm_node.kind),
    .ld_lm_node_last_chunk    (ld_lm_node.last_chunk),
    .busy_q                   (busy_q),
    .prep_lm_valid            (prep_lm_valid),
    .split_go_q               (split_go_q),
    .valid_m2                 (valid_m2),
    .valid_m3                 (valid_m3),
    .end_pending_q            (end_pending_q),
    .node_end                 (node_end),
    .node_start               (node_start),
    .rate0_take               (rate0_take),
    .lm_ld_clone_valid        (lm_ld_clone_valid),
    .lm_ld_clone              (lm_ld_clone),
    .lm_ld_stop_valid         (lm_ld_stop_valid),
    .place_source             (place_source),
    .place_active             (place_active),
    .active_q                 (active_q),
    .rank_q                   (rank_q),
    .metric_q                 (metric_q),
    .alive_q                  (lm_crc_alive),
    .origin_q                 (origin_q),
    .bits_q                   (bits_q),
    .size_log2_q              (size_log2_q),
    .end_lm_rows_ready        (end_lm_rows_ready),
    .update_done_q            (update_done_q),
    .prep_lm_sorted_magnitude (prep_lm_sorted_magnitude),
    .prep_lm_sorted_onehot    (prep_lm_sorted_onehot),
    .lm_crc_final_valid       (lm_crc_final_valid),
    .lm_crc_final_early       (lm_crc_final_early),
    .crc_lm_start_two_path    (crc_lm_start_two_path),
    .crc_lm_start_lane_valid  (crc_lm_start_lane_valid),
    .two_path_q               (two_path_q),
    .lane_hold_q              (lane_hold_q),
    .offset_q                 (offset_q),
    .payload_q                (lm_crc_payload),
    .crc_lm_start_reject      (crc_lm_start_reject),
    .reject_on_q              (reject_on_q),
    .limit_take_q             (limit_take_q),
    .crc_lm_start_reject_base (crc_lm_start_reject_base),
    .crc_lm_start_reject_slope(crc_lm_start_reject_slope),
    .ld_lm_node_frozen_count  (ld_lm_node.frozen_count),
    .grow_valid_q             (grow_valid_q),
    .grow_add_q               (grow_add_q),
    .limit_q                  (limit_q),
    .limit_sum                (limit_sum),
    .reject_limit             (limit_offset),
    .lm_crc_final_rejected    (lm_crc_final_rejected)
);
