// Datapath contract and proof aids of the list manager proof.
module rwb_list_manager_inv
  import rwb_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     crc_lm_start_valid,
    input logic                                     ld_lm_node_valid,
    input node_kind_e                               ld_lm_node_kind,
    input logic       [ NLog2W-1:0]                 ld_lm_node_size_log2,
    input logic                                     ld_lm_node_last_chunk,
    input logic                                     lm_ld_clone_valid,
    input clone_cmd_t                               lm_ld_clone,
    input logic                                     lm_ld_stop_valid,
    input logic                                     lm_crc_final_valid,
    input logic                                     busy_q,
    input logic       [  Paths-1:0]                 active_q,
    input logic       [  Paths-1:0][PathW-1:0]      origin_q,
    input logic       [  Paths-1:0][  Pes-1:0]      bits_q,
    input logic       [  Paths-1:0]                 parity_flip_q,
    input logic       [  PathW-1:0]                 split_q,
    input logic       [  PathW-1:0]                 split_last_q,
    input logic                                     split_go_q,
    input logic                                     valid_m2,
    input logic                                     valid_m3,
    input logic                                     end_pending_q,
    input logic                                     update_done_q,
    input node_kind_e                               kind_q,
    input logic       [ NLog2W-1:0]                 size_log2_q,
    input logic       [  Paths-1:0][  Pes-1:0]      flip_bits_q,
    input logic       [  Paths-1:0][  Pes-1:0]      flip_bits_m2,
    input logic       [  Paths-1:0][  Pes-1:0]      flip_bits_m3,
    input logic       [ ChildW-1:0]                 child_valid_m2,
    input logic       [  Paths-1:0][Paths-1:0]      source_m3,
    input logic       [  Paths-1:0]                 decision_m3,
    input logic       [  Paths-1:0]                 active_m3,
    input logic       [  Paths-1:0][PathW:0]        place_child_m3,
    input logic                                     valid_p2,
    input node_kind_e                               kind_p2,
    input logic       [ NLog2W-1:0]                 size_log2_p2,
    input logic                                     valid_p3,
    input node_kind_e                               kind_p3,
    input logic       [ NLog2W-1:0]                 size_log2_p3,
    input logic                                     prep_lm_valid,
    input node_kind_e                               prep_lm_kind,
    input logic       [ NLog2W-1:0]                 prep_lm_size_log2,
    input logic       [  Paths-1:0][  Pes-1:0]      prep_lm_hard,
    input logic       [  Paths-1:0]                 prep_lm_parity,
    input logic       [  Paths-1:0][Paths-1:0][Pes-1:0] prep_lm_sorted_onehot,
    input logic                                     two_path_q,
    input logic       [ListLanes-1:0]               lane_hold_q,
    input logic                                     reject_on_q,
    input logic                                     reject_hit_q,
    input logic                                     lm_crc_final_rejected,
    input logic                                     limit_take_q,
    input logic       [SoftSumW+RejectSlopeW-1:0]   slope_q,
    input logic       [SoftSumW+RejectSlopeW-1:0]   crc_lm_start_reject_slope,
    input logic       [ OffsetW-1:0]                limit_offset,
    input logic                                     grow_valid_q,
    input logic                                     grow_add_q,
    input logic       [ OffsetW-1:0]                offset
);

  localparam int unsigned LaneSlots = Paths / ListLanes;

  function automatic logic kind_size_ok(input node_kind_e kind, input logic [NLog2W-1:0] size_log2);
    return (kind == NODE_RATE0) ||
        (kind == NODE_RATE1 && size_log2 <= NLog2W'(MaxFastLog2)) ||
        (kind == NODE_REP && size_log2 >= NLog2W'(1) && size_log2 <= NLog2W'(MaxFastLog2)) ||
        (kind == NODE_SPC && size_log2 >= NLog2W'(2) && size_log2 <= NLog2W'(MaxFastLog2));
  endfunction

  function automatic logic [Pes-1:0] node_mask(input logic [NLog2W-1:0] size_log2);
    logic [Pes-1:0] mask;
    for (int unsigned lane = 0; lane < Pes; lane++) mask[lane] = (lane < (1 << size_log2));
    return mask;
  endfunction

  function automatic logic [Pes-1:0] lanes_below(input logic [PathW:0] count);
    logic [Pes-1:0] mask;
    for (int unsigned lane = 0; lane < Pes; lane++) mask[lane] = (lane < count);
    return mask;
  endfunction

  // Order place of a lane under the ascending order of the preparation contract
  function automatic logic [Pes-1:0] order_lane(input logic [PathW-1:0] place,
                                                input logic [NLog2W-1:0] size_log2);
    return (place < (1 << size_log2)) ? (Pes'(1) << place) : '0;
  endfunction

  function automatic logic [Pes-1:0] split_flip(input node_kind_e kind,
                                                input logic [PathW-1:0] split,
                                                input logic [NLog2W-1:0] size_log2);
    if (kind == NODE_REP) return node_mask(size_log2);
    if (kind == NODE_SPC) return order_lane(split, size_log2) | order_lane('0, size_log2);
    return order_lane(split, size_log2);
  endfunction

  function automatic logic [PathW-1:0] split_last(input node_kind_e kind,
                                                  input logic [NLog2W-1:0] size_log2,
                                                  input logic two_path);
    if (two_path) return (kind == NODE_SPC) ? PathW'(1) : '0;
    case (kind)
      NODE_RATE1:
      return (size_log2 >= NLog2W'(3)) ? PathW'(Paths - 2) : PathW'((1 << size_log2) - 1);
      NODE_SPC: return (size_log2 >= NLog2W'(3)) ? PathW'(Paths - 1) : PathW'((1 << size_log2) - 1);
      default: return '0;
    endcase
  endfunction

  // DATAPATH WAIT
  // The datapath's wait on a placement and its pending RATE0 update, as seen at the ports. The
  // wait starts with the node LLRs of an information node and ends with the clone, a start or a
  // stop. The update is pending with the LLRs of the last chunk of a RATE0 node.
  logic hold_q;
  logic waiting;
  logic frozen_pending;
  logic past_rst_n_q;
  logic past_hold_q;

  assign waiting = (ld_lm_node_valid && ld_lm_node_kind != NODE_RATE0) || hold_q;
  assign frozen_pending = ld_lm_node_valid && ld_lm_node_kind == NODE_RATE0 &&
      ld_lm_node_last_chunk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= waiting && !lm_ld_clone_valid && !crc_lm_start_valid && !lm_ld_stop_valid;
    end
  end

  always_ff @(posedge clk) begin
    past_rst_n_q <= rst_n;
    past_hold_q  <= waiting && !lm_ld_clone_valid;
  end

  // OPEN DECODE
  logic decode_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_open_q <= 1'b0;
    end else if (crc_lm_start_valid || lm_crc_final_valid) begin
      decode_open_q <= crc_lm_start_valid;
    end
  end

  // CONTRACT OF THE NEIGHBOURS
  always_comb begin
    if (rst_n) begin
      a_list_start_idle : assume (!(crc_lm_start_valid && decode_open_q));
      if (past_rst_n_q && past_hold_q) a_node_after_clone : assume (!ld_lm_node_valid);
      if (ld_lm_node_valid) begin
        a_node_kind_size : assume (kind_size_ok(ld_lm_node_kind, ld_lm_node_size_log2));
      end
    end
  end

  // CLONE CONTRACT
  logic [Paths-1:0][Paths-1:0] identity;
  logic                        clone_onehot;

  always_comb begin
    clone_onehot = 1'b1;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      identity[slot] = Paths'(1) << slot;
      if (lm_ld_clone.source[slot] == '0 ||
          (lm_ld_clone.source[slot] & (lm_ld_clone.source[slot] - 1'b1)) != '0) begin
        clone_onehot = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (lm_ld_clone_valid) a_clone_when_waiting : assert (waiting);
      if (lm_ld_clone_valid) a_clone_onehot : assert (clone_onehot);
      if (!lm_ld_clone_valid) begin
        a_clone_idle_identity :
        assert (lm_ld_clone.source == identity && lm_ld_clone.decision == '0);
      end
      a_update_exclusive : assert (!(frozen_pending && lm_ld_clone_valid));
    end
  end

  // PROOF AIDS
  // One information node is in flight from its LLRs to its clone, in one stage at a time, and no
  // node follows it into the preparation.
  logic       info_p2;
  logic       info_p3;
  logic       info_p4;
  logic [7:0] stages;
  logic [4:0] split_stages;
  logic       in_node;

  assign info_p2 = valid_p2 && kind_p2 != NODE_RATE0;
  assign info_p3 = valid_p3 && kind_p3 != NODE_RATE0;
  assign info_p4 = prep_lm_valid && prep_lm_kind != NODE_RATE0;
  assign split_stages = {split_go_q, valid_m2, valid_m3, end_pending_q, lm_ld_clone_valid};
  assign stages = {info_p2, info_p3, info_p4, split_stages};
  assign in_node = split_go_q || valid_m2 || valid_m3 || end_pending_q;

  // Path state of a node against its hard decisions, with the splits so far
  logic             paths_ok;
  logic             places_ok;
  logic             flips_ok;
  logic             order_ok;
  logic [PathW:0]   splits_done;

  always_comb begin
    splits_done = {1'b0, split_q};
    if (kind_q == NODE_SPC && split_q == '0) splits_done = (PathW + 1)'(Paths);
  end

  always_comb begin
    paths_ok  = 1'b1;
    places_ok = 1'b1;
    flips_ok  = 1'b1;
    order_ok  = 1'b1;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      logic [Pes-1:0] decided;
      logic [Pes-1:0] flip;
      decided = bits_q[slot] ^ prep_lm_hard[origin_q[slot]];
      flip = split_flip(kind_q, split_q, size_log2_q);
      if (active_q[slot] && !lane_hold_q[slot/LaneSlots]) begin
        case (kind_q)
          NODE_REP: begin
            if (split_q == '0 && decided != '0) paths_ok = 1'b0;
            if (split_q != '0 && bits_q[slot] != '0 && bits_q[slot] != node_mask(size_log2_q)) begin
              paths_ok = 1'b0;
            end
          end
          NODE_SPC: begin
            if ((decided & ~lanes_below(splits_done)) != '0) paths_ok = 1'b0;
            if (decided[0] != parity_flip_q[slot]) paths_ok = 1'b0;
            if (parity_flip_q[slot] != (prep_lm_parity[origin_q[slot]] ^
                                        ^(decided & lanes_below(splits_done) & ~Pes'(1)))) begin
              paths_ok = 1'b0;
            end
          end
          default: if ((decided & ~lanes_below(splits_done)) != '0) paths_ok = 1'b0;
        endcase
      end
      if (split_go_q && flip_bits_q[slot] != flip) flips_ok = 1'b0;
      if (valid_m2 && flip_bits_m2[slot] != flip) flips_ok = 1'b0;
      if (valid_m3 && flip_bits_m3[slot] != flip) flips_ok = 1'b0;
      if (active_m3[slot]) begin
        if (source_m3[slot] != Paths'(1) << place_child_m3[slot][PathW:1]) places_ok = 1'b0;
        if (decision_m3[slot] != place_child_m3[slot][0]) places_ok = 1'b0;
        if (!active_q[place_child_m3[slot][PathW:1]]) places_ok = 1'b0;
        for (int unsigned other = slot + 1; other < Paths; other++) begin
          if (active_m3[other] && place_child_m3[other] == place_child_m3[slot]) places_ok = 1'b0;
        end
      end
      for (int unsigned place = 0; place < Paths; place++) begin
        if (prep_lm_sorted_onehot[slot][place] !=
            order_lane(PathW'(place), prep_lm_size_log2)) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  logic              first_split;
  logic              origins_own;
  logic [ChildW-1:0] children;

  for (genvar child = 0; child < ChildW; child++) begin : g_children
    assign children[child] = active_q[child/2] && !lane_hold_q[child/(2*LaneSlots)];
  end

  always_comb begin
    first_split = (split_q == ((kind_q == NODE_SPC) ? PathW'(1) : '0)) && !end_pending_q;
    origins_own = 1'b1;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      if (origin_q[slot] != PathW'(slot)) origins_own = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      f_open_busy : assert (!busy_q || decode_open_q);
      if (lm_crc_final_valid) f_final_idle : assert (!busy_q && decode_open_q);
      if (update_done_q) f_update_busy : assert (busy_q);
      f_hold_past : assert (!hold_q || (past_hold_q && past_rst_n_q));
      if (busy_q) begin
        f_one_node :
        assert (hold_q ? (stages != '0 && (stages & (stages - 1'b1)) == '0) : stages == '0);
      end else begin
        f_idle_stages : assert (split_stages == '0 && (stages & (stages - 1'b1)) == '0);
      end
      if (update_done_q) f_update_apart : assert (stages == '0 && !hold_q);
      if (busy_q && hold_q) begin
        f_prep_behind :
        assert ((!info_p3 || !valid_p2) && (!info_p4 || (!valid_p2 && !valid_p3)) &&
                (split_stages == '0 || (!valid_p2 && !valid_p3 && !prep_lm_valid)));
      end
      if (info_p2) f_kind_p2 : assert (kind_size_ok(kind_p2, size_log2_p2));
      if (info_p3) f_kind_p3 : assert (kind_size_ok(kind_p3, size_log2_p3));
      if (info_p4) f_kind_p4 : assert (kind_size_ok(prep_lm_kind, prep_lm_size_log2));
      if (info_p4 || in_node) f_order : assert (order_ok);
      if (in_node) begin
        f_node_kind :
        assert (kind_q == prep_lm_kind && kind_q != NODE_RATE0 &&
                size_log2_q == prep_lm_size_log2 && kind_size_ok(kind_q, size_log2_q));
        f_split_last : assert (split_last_q == split_last(kind_q, size_log2_q, two_path_q));
        f_split_range :
        assert (end_pending_q ? split_q == split_last_q + 1'b1 :
                split_q <= split_last_q && (kind_q != NODE_SPC || split_q != '0));
        f_flips : assert (flips_ok);
        f_paths : assert (paths_ok);
        if (first_split) f_origins_own : assert (origins_own);
      end
      if (valid_m2) f_children : assert (child_valid_m2 == children);
      if (valid_m3) f_places : assert (places_ok);


      // Rejection state. Outside a node the registered verdict matches the offset against the
      // limit, which only grows after a node end passes, and a verdict over the limit lasts only
      // until the decode has stopped.
      f_reject_eight : assert (!reject_on_q || !two_path_q);
      f_reject_hit_on : assert (!reject_hit_q || reject_on_q);
      if (busy_q && reject_hit_q) f_reject_hit_end : assert (lm_ld_clone_valid || update_done_q);
      if (lm_crc_final_rejected) f_rejected_hit : assert (reject_hit_q && !busy_q);
      if (decode_open_q && !limit_take_q) begin
        if (reject_on_q) f_reject_slope : assert (slope_q == crc_lm_start_reject_slope);
        if (in_node || (busy_q && reject_hit_q)) begin
          f_reject_grown : assert (!grow_valid_q && !grow_add_q);
        end
        if (lm_crc_final_valid && reject_hit_q) f_reject_final_grown : assert (!grow_add_q);
        if (!busy_q) f_reject_open_final : assert (lm_crc_final_valid);
        if (reject_on_q && !in_node) begin
          f_reject_offset : assert (reject_hit_q == (offset > limit_offset));
        end
      end
    end
  end

endmodule

bind rwb_list_manager rwb_list_manager_inv u_list_manager_inv (
    .clk                  (clk),
    .rst_n                (rst_n),
    .crc_lm_start_valid   (crc_lm_start_valid),
    .ld_lm_node_valid     (ld_lm_node_valid),
    .ld_lm_node_kind      (ld_lm_node.kind),
    .ld_lm_node_size_log2 (ld_lm_node.size_log2),
    .ld_lm_node_last_chunk(ld_lm_node.last_chunk),
    .lm_ld_clone_valid    (lm_ld_clone_valid),
    .lm_ld_clone          (lm_ld_clone),
    .lm_ld_stop_valid     (lm_ld_stop_valid),
    .lm_crc_final_valid   (lm_crc_final_valid),
    .busy_q               (busy_q),
    .active_q             (active_q),
    .origin_q             (origin_q),
    .bits_q               (bits_q),
    .parity_flip_q        (parity_flip_q),
    .split_q              (split_q),
    .split_last_q         (split_last_q),
    .split_go_q           (split_go_q),
    .valid_m2             (valid_m2),
    .valid_m3             (valid_m3),
    .end_pending_q        (end_pending_q),
    .update_done_q        (update_done_q),
    .kind_q               (kind_q),
    .size_log2_q          (size_log2_q),
    .flip_bits_q          (flip_bits_q),
    .flip_bits_m2         (flip_bits_m2),
    .flip_bits_m3         (flip_bits_m3),
    .child_valid_m2       (child_valid_m2),
    .source_m3            (source_m3),
    .decision_m3          (decision_m3),
    .active_m3            (active_m3),
    .place_child_m3       (place_child_m3),
    .valid_p2             (u_node_prep.valid_p2),
    .kind_p2              (u_node_prep.meta_p2.kind),
    .size_log2_p2         (u_node_prep.meta_p2.size_log2),
    .valid_p3             (u_node_prep.valid_p3),
    .kind_p3              (u_node_prep.meta_p3.kind),
    .size_log2_p3         (u_node_prep.meta_p3.size_log2),
    .prep_lm_valid        (prep_lm_valid),
    .prep_lm_kind         (prep_lm_kind),
    .prep_lm_size_log2    (prep_lm_size_log2),
    .prep_lm_hard         (prep_lm_hard),
    .prep_lm_parity       (prep_lm_parity),
    .prep_lm_sorted_onehot(prep_lm_sorted_onehot),
    .two_path_q           (two_path_q),
    .lane_hold_q          (lane_hold_q),
    .reject_on_q          (reject_on_q),
    .reject_hit_q         (reject_hit_q),
    .lm_crc_final_rejected(lm_crc_final_rejected),
    .limit_take_q         (limit_take_q),
    .slope_q              (slope_q),
    .crc_lm_start_reject_slope(crc_lm_start_reject_slope),
    .limit_offset         (limit_offset),
    .grow_valid_q         (grow_valid_q),
    .grow_add_q           (grow_add_q),
    .offset               (offset_q[0])
);
