// Path metrics, node splits and survivor placement of the list.
module rwb_list_manager
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONTROL
    input logic                                          crc_lm_start_valid,
    input logic [                SlotW-1:0]              crc_lm_start_slot,
    input logic [              MaxRnti-1:0]              crc_lm_start_mask,
    input logic [              MaxRnti-1:0][  RntiW-1:0] crc_lm_start_rnti,
    input logic [                 CrcW-1:0]              crc_lm_start_offset,
    input logic                                          crc_lm_start_two_path,
    input logic [            ListLanes-1:0]              crc_lm_start_lane_valid,
    input logic [            ListLanes-1:0][MaxRnti-1:0] crc_lm_start_lane_mask,
    input logic                                          crc_lm_start_reject,
    input logic [ SoftSumW+RejectBaseW-1:0]              crc_lm_start_reject_base,  // S * BASE
    input logic [SoftSumW+RejectSlopeW-1:0]              crc_lm_start_reject_slope, // S * SLOPE

    // LIST DECODER
    input  logic                        ld_lm_node_valid,
    input  leaf_event_t                 ld_lm_node,
    output logic                        lm_ld_clone_valid,
    output clone_cmd_t                  lm_ld_clone,
    output logic                        lm_ld_stop_valid,
    output logic        [ListLanes-1:0] lm_ld_lane_hold,

    // CONSTRUCTION POSITIONS
    output logic                    dec_cc_pos_req_valid,
    output logic     [   SlotW-1:0] dec_cc_pos_req_slot,
    output logic     [  PosW-2-1:0] dec_cc_pos_req_word,
    input  logic                    cc_dec_pos_valid,
    input  pos_row_t [PosLanes-1:0] cc_dec_pos,

    // FINAL LIST
    output logic                               lm_crc_final_valid,
    output logic [ListLanes-1:0]               lm_crc_final_early,
    output logic                               lm_crc_final_rejected,
    output logic [    Paths-1:0][ MetricW-1:0] lm_crc_metric,
    output logic [    Paths-1:0][   PathW-1:0] lm_crc_rank,
    output logic [    Paths-1:0]               lm_crc_active,
    output logic [    Paths-1:0][ MaxRnti-1:0] lm_crc_alive,
    output logic [    Paths-1:0][PayloadW-1:0] lm_crc_payload,
    output logic [ListLanes-1:0][ OffsetW-1:0] lm_crc_offset
);

  localparam int unsigned CountW = $clog2(ChildW + 1);
  localparam int unsigned ChildIndexW = $clog2(ChildW);
  localparam int unsigned LaneW = $clog2(Pes);
  localparam int unsigned PenaltyW = MagW + 1;
  localparam int unsigned LaneSlots = Paths / ListLanes;
  localparam int unsigned LaneChildren = 2 * LaneSlots;
  localparam int unsigned SlopeW = SoftSumW + RejectSlopeW;
  localparam int unsigned SlopeHalfW = SlopeW / 2;
  localparam int unsigned GrowPartW = SlopeHalfW + FrozenCountW;
  localparam int unsigned GrowTerms = 3;  // the limit and the two halves of the product

  typedef struct packed {
    logic [Paths-1:0]       source;
    logic                   decision;
    logic                   active;
    logic [ChildIndexW-1:0] child;
  } place_t;

  function automatic logic [MetricW-1:0] metric_add(input logic [MetricW-1:0] metric,
                                                    input logic [MetricW-1:0] penalty);
    logic [MetricW:0] sum;
    sum = {1'b0, metric} + {1'b0, penalty};
    return sum[MetricW] ? MetricW'(MetricMax) : sum[MetricW-1:0];
  endfunction

  // Lanes below the node size, the rest zero
  function automatic logic [Pes-1:0] size_mask(input logic [NLog2W-1:0] size_log2);
    logic [Pes-1:0] mask;
    for (int unsigned lane = 0; lane < Pes; lane++) mask[lane] = (lane < (1 << size_log2));
    return mask;
  endfunction

  // Bits repeated with the node's period across the 32 lanes
  function automatic logic [Pes-1:0] repeat_bits(input logic [Pes-1:0] bits,
                                                 input logic [NLog2W-1:0] size_log2);
    logic [Pes-1:0] wide;
    for (int unsigned lane = 0; lane < Pes; lane++) begin
      wide[lane] = bits[lane&((1<<size_log2)-1)];
    end
    return wide;
  endfunction

  // u = x G_m, with x zero above the node size
  function automatic logic [Pes-1:0] polar_transform(input logic [Pes-1:0] bits);
    logic [Pes-1:0] value;
    value = bits;
    for (int unsigned level = 0; level < LaneW; level++) begin
      for (int unsigned lane = 0; lane < Pes; lane++) begin
        if (!lane[level]) value[lane] = value[lane] ^ value[lane+(1<<level)];
      end
    end
    return value;
  endfunction

  // Child 1 penalty and flipped bits of split t for a path of the given node-start slot. An SPC
  // child 1 also flips the parity bit, which takes back its penalty when it was flipped before.
  function automatic logic [MetricW+Pes-1:0] split_penalty(
      input node_kind_e kind, input logic [Paths-1:0][MagW-1:0] magnitude,
      input logic [Paths-1:0][Pes-1:0] onehot, input logic [PathW-1:0] split,
      input logic parity_flip);
    logic [PenaltyW-1:0] penalty;
    logic [     Pes-1:0] bits;
    penalty = PenaltyW'(magnitude[split]);
    bits    = onehot[split];
    if (kind == NODE_SPC) begin
      penalty = parity_flip ? PenaltyW'(magnitude[split]) - PenaltyW'(magnitude[0]) :
          PenaltyW'(magnitude[split]) + PenaltyW'(magnitude[0]);
      bits = onehot[split] | onehot[0];
    end
    return {MetricW'(penalty), bits};
  endfunction

  // Sum of the growth words as carry-save layers and a parallel-prefix carry. Synthesis otherwise
  // builds the limit add as a ripple carry, which misses the clock.
  function automatic logic [RejectLimitW:0] limit_add(
      input logic [GrowTerms-1:0][RejectLimitW:0] words);
    logic [RejectLimitW:0] partial;
    logic [RejectLimitW:0] carry;
    logic [RejectLimitW:0] layer_partial;
    logic [RejectLimitW:0] carry_generate;
    logic [RejectLimitW:0] carry_propagate;
    partial = words[0];
    carry   = words[1];
    for (int unsigned term = 2; term < GrowTerms; term++) begin
      layer_partial = partial ^ carry ^ words[term];
      carry = ((partial & carry) | (partial & words[term]) | (carry & words[term])) << 1;
      partial = layer_partial;
    end
    carry_generate  = partial & carry;
    carry_propagate = partial ^ carry;
    for (int unsigned span = 1; span <= RejectLimitW; span *= 2) begin
      for (int unsigned index = RejectLimitW; index >= span; index--) begin
        carry_generate[index] = carry_generate[index] |
            (carry_propagate[index] & carry_generate[index-span]);
        carry_propagate[index] = carry_propagate[index] & carry_propagate[index-span];
      end
    end
    return partial ^ carry ^ (carry_generate << 1);
  endfunction

  // DECODE STATE
  logic busy_q;
  logic [Paths-1:0][MetricW-1:0] metric_q;
  logic [Paths-1:0][PathW-1:0] rank_q;
  logic [Paths-1:0] active_q;
  logic [ListLanes-1:0][OffsetW-1:0] offset_q;  // entry 0 at eight paths

  // LANES
  logic two_path_q;
  logic [ListLanes-1:0] lane_hold_q;  // ended or unused
  logic [Paths-1:0] slot_run;
  logic [Paths-1:0][Paths-1:0] rival;
  logic [ListLanes-1:0] lane_end;

  // NODE PREPARATION
  logic prep_lm_valid;
  node_kind_e prep_lm_kind;
  logic [NLog2W-1:0] prep_lm_size_log2;
  logic prep_lm_last;
  logic prep_lm_last_chunk;
  logic [Paths-1:0][Pes-1:0] prep_lm_hard;
  logic [Paths-1:0] prep_lm_parity;
  logic [Paths-1:0][MetricW-1:0] prep_lm_negative_sum;
  logic [Paths-1:0][MetricW-1:0] prep_lm_positive_sum;
  logic [Paths-1:0][Paths-1:0][MagW-1:0] prep_lm_sorted_magnitude;
  logic [Paths-1:0][Paths-1:0][Pes-1:0] prep_lm_sorted_onehot;
  logic prep_take;
  logic rate0_take;
  logic node_start;

  // NODE STATE
  // The preparation outputs hold from a node's start to its end, because the datapath sends
  // no node LLRs while survivors are pending, so the order tables are read from them in place.
  node_kind_e kind_q;
  logic [NLog2W-1:0] size_log2_q;
  logic last_q;

  // PATH STATE WITHIN A NODE
  logic [Paths-1:0][PathW-1:0] origin_q;
  logic [Paths-1:0][Pes-1:0] bits_q;
  logic [Paths-1:0] parity_flip_q;
  logic [PathW-1:0] split_q;
  logic [PathW-1:0] split_last_q;
  logic split_go_q;
  logic end_pending_q;

  // SPLIT STAGE 1
  logic [Paths-1:0][MetricW-1:0] penalty_keep_q;
  logic [Paths-1:0][MetricW-1:0] penalty_flip_q;
  logic [Paths-1:0][Pes-1:0] flip_bits_q;
  logic [Paths-1:0][MetricW-1:0] start_flip;
  logic [Paths-1:0][Pes-1:0] start_bits;
  logic [Paths-1:0][MetricW-1:0] next_flip;
  logic [Paths-1:0][Pes-1:0] next_bits;
  logic [ChildW-1:0][MetricW-1:0] child_metric;
  logic [ChildW-1:0][ChildW-1:0] ahead;
  logic [ChildW-1:0][ChildW-1:0] ahead_valid;

  // SPLIT STAGE 2
  logic valid_m2;
  logic [ChildW-1:0] child_valid_m2;
  logic [ChildW-1:0][MetricW-1:0] child_metric_m2;
  logic [ChildW-1:0][ChildW-1:0] ahead_m2;
  logic [Paths-1:0] keep_bit_m2;
  logic [Paths-1:0][Pes-1:0] flip_bits_m2;
  logic [ChildW-1:0][CountW-1:0] child_rank;
  logic [ChildW-1:0] survive;
  logic [ListLanes-1:0][MetricW-1:0] lane_best;
  logic [MetricW-1:0] list_best;
  logic [ListLanes-1:0][MetricW-1:0] best_metric;
  logic [Paths-1:0] keep;
  logic [Paths-1:0] extra;
  logic [ChildW-1:0] lane_survive;
  logic [Paths-1:0] lane_keep;
  logic [Paths-1:0] lane_extra;
  place_t [Paths-1:0] list_place;
  place_t [Paths-1:0] lane_place;
  logic [Paths-1:0][Paths-1:0] free_index;
  logic [Paths-1:0][Paths-1:0] extra_index;
  logic [Paths-1:0][Paths-1:0] place_source;
  logic [Paths-1:0] place_decision;
  logic [Paths-1:0] place_active;
  logic [Paths-1:0][ChildIndexW-1:0] place_child;

  // SPLIT STAGE 3
  logic valid_m3;
  logic [Paths-1:0][Paths-1:0] source_m3;
  logic [Paths-1:0] decision_m3;
  logic [Paths-1:0] active_m3;
  logic [Paths-1:0][ChildIndexW-1:0] place_child_m3;
  logic [ChildW-1:0][PathW-1:0] child_rank_m3;
  logic [Paths-1:0][Pes-1:0] flip_bits_m3;
  logic [ListLanes-1:0][MetricW-1:0] best_metric_m3;
  logic [Paths-1:0][MetricW-1:0] placed_metric;
  logic [Paths-1:0][PathW-1:0] placed_rank;
  logic [Paths-1:0][PathW-1:0] placed_origin;
  logic [Paths-1:0][Pes-1:0] placed_bits;
  logic [Paths-1:0] placed_parity_flip;
  logic [ListLanes-1:0][OffsetW:0] offset_sum;

  // NODE END
  logic node_end;
  logic decode_end;
  logic [Paths-1:0][Pes-1:0] u_q;
  logic last_end_q;
  logic update_done_q;
  logic end_lm_rows_ready;
  logic end_lm_dead;
  logic [ListLanes-1:0] end_lm_lane_dead;
  logic [Paths-1:0][MaxRnti-1:0] start_alive;
  logic [Paths-1:0][MaxRnti-1:0] end_lm_alive;
  logic [Paths-1:0][PayloadW-1:0] end_lm_payload;

  // EARLY REJECTION
  logic reject_on_q;
  logic limit_take_q;
  logic [SlopeW-1:0] slope_q;
  logic [SlopeW-1:0] slope_d;
  logic frozen_take;
  logic grow_valid_q;
  logic [1:0][FrozenCountW-1:0][SlopeHalfW-1:0] grow_row_q;  // S * SLOPE half, then F_node bit
  logic [1:0][GrowPartW-1:0] grow_row_sum;
  logic grow_add_q;
  logic [1:0][GrowPartW-1:0] grow_part_q;  // S * SLOPE half times F_node
  logic [GrowTerms-1:0][RejectLimitW:0] grow_words;
  logic [RejectLimitW-1:0] limit_q;
  logic [RejectLimitW:0] limit_sum;
  logic [OffsetW-1:0] limit_offset;
  logic reject_hit_q;
  logic stop_end;

  // NODE PREPARATION
  rwb_node_prep u_node_prep (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .flush_valid             (crc_lm_start_valid || !busy_q),
      .ld_prep_node_valid      (ld_lm_node_valid && busy_q),
      .ld_prep_node_kind       (ld_lm_node.kind),
      .ld_prep_node_size_log2  (ld_lm_node.size_log2),
      .ld_prep_node_last       (ld_lm_node.last),
      .ld_prep_node_last_chunk (ld_lm_node.last_chunk),
      .ld_prep_node_llr        (ld_lm_node.llr),
      .prep_lm_valid           (prep_lm_valid),
      .prep_lm_kind            (prep_lm_kind),
      .prep_lm_size_log2       (prep_lm_size_log2),
      .prep_lm_last            (prep_lm_last),
      .prep_lm_last_chunk      (prep_lm_last_chunk),
      .prep_lm_hard            (prep_lm_hard),
      .prep_lm_parity          (prep_lm_parity),
      .prep_lm_negative_sum    (prep_lm_negative_sum),
      .prep_lm_positive_sum    (prep_lm_positive_sum),
      .prep_lm_sorted_magnitude(prep_lm_sorted_magnitude),
      .prep_lm_sorted_onehot   (prep_lm_sorted_onehot)
  );

  assign prep_take  = prep_lm_valid && busy_q;
  assign rate0_take = prep_take && prep_lm_kind == NODE_RATE0;
  assign node_start = prep_take && prep_lm_kind != NODE_RATE0;

  always_ff @(posedge clk) begin
    if (node_start) begin
      kind_q      <= prep_lm_kind;
      size_log2_q <= prep_lm_size_log2;
      last_q      <= prep_lm_last;
    end
  end

  // LANES
  // A two-path decode runs lane g in slots 2g and 2g+1. A lane that has ended, and every unused
  // lane, keeps its slots with their enables off until the next start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      two_path_q <= 1'b0;
    end else if (crc_lm_start_valid) begin
      two_path_q <= crc_lm_start_two_path;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < ListLanes; lane++) begin
      lane_end[lane] = two_path_q && busy_q && update_done_q && end_lm_lane_dead[lane] &&
          !lane_hold_q[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_hold_q <= '0;
    end else if (crc_lm_start_valid) begin
      lane_hold_q <= crc_lm_start_two_path ? ~crc_lm_start_lane_valid : '0;
    end else if (two_path_q && decode_end) begin
      lane_hold_q <= '1;
    end else begin
      lane_hold_q <= lane_hold_q | lane_end;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      slot_run[slot] = !lane_hold_q[slot/LaneSlots];
    end
  end

  // Each used lane starts from one path in its first slot with the lane's mask.
  always_comb begin
    start_alive    = '0;
    start_alive[0] = crc_lm_start_mask;
    if (crc_lm_start_two_path) begin
      for (int unsigned lane = 0; lane < ListLanes; lane++) begin
        start_alive[LaneSlots*lane] =
            crc_lm_start_lane_valid[lane] ? crc_lm_start_lane_mask[lane] : '0;
      end
    end
  end

  // SPLIT COUNT
  // RATE1 splits on order positions 0 to min(L-1, m) - 1 and SPC on 1 to min(L, m) - 1. REP
  // splits once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_q      <= '0;
      split_last_q <= '0;
    end else if (node_start) begin
      split_q <= (prep_lm_kind == NODE_SPC) ? PathW'(1) : '0;
      case (prep_lm_kind)
        NODE_RATE1:
        split_last_q <= (prep_lm_size_log2 >= NLog2W'(3)) ? PathW'(Paths - 2) :
            PathW'((1 << prep_lm_size_log2) - 1);
        NODE_SPC:
        split_last_q <= (prep_lm_size_log2 >= NLog2W'(3)) ? PathW'(Paths - 1) :
            PathW'((1 << prep_lm_size_log2) - 1);
        default: split_last_q <= '0;
      endcase
      // At two paths RATE1, REP and SPC nodes all split once.
      if (two_path_q) begin
        split_last_q <= (prep_lm_kind == NODE_SPC) ? PathW'(1) : '0;
      end
    end else if (valid_m3) begin
      split_q <= split_q + 1'b1;
    end
  end

  // SPLIT PENALTIES
  // Each split's penalties are formed in the cycle before it, at the node start for the first
  // split and with the placement of the previous split for the others. A clone inherits the
  // order and magnitudes of its node-start slot, so they are read through its origin.
  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      {start_flip[slot], start_bits[slot]} = split_penalty(
        prep_lm_kind,
        prep_lm_sorted_magnitude[slot],
        prep_lm_sorted_onehot[slot],
        (prep_lm_kind == NODE_SPC) ? PathW'(1) : '0,
        prep_lm_parity[slot]
      );
      {next_flip[slot], next_bits[slot]} = split_penalty(
        kind_q,
        prep_lm_sorted_magnitude[placed_origin[slot]],
        prep_lm_sorted_onehot[placed_origin[slot]],
        split_q + 1'b1,
        placed_parity_flip[slot]
      );
    end
  end

  always_ff @(posedge clk) begin
    if (node_start) begin
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        penalty_keep_q[slot] <= '0;
        penalty_flip_q[slot] <= start_flip[slot];
        flip_bits_q[slot]    <= start_bits[slot];
        if (prep_lm_kind == NODE_REP) begin
          penalty_keep_q[slot] <= prep_lm_negative_sum[slot];
          penalty_flip_q[slot] <= prep_lm_positive_sum[slot];
          flip_bits_q[slot]    <= size_mask(prep_lm_size_log2);
        end
      end
    end else if (valid_m3) begin
      penalty_keep_q <= '0;
      penalty_flip_q <= next_flip;
      flip_bits_q    <= next_bits;
    end
  end

  // SPLIT STAGE 1
  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      child_metric[2*slot]   = metric_add(metric_q[slot], penalty_keep_q[slot]);
      child_metric[2*slot+1] = metric_add(metric_q[slot], penalty_flip_q[slot]);
    end
  end

  // Children are ordered by (metric, parent rank, child). Child 2s + c is child c of the path in
  // slot s. Only the compares are made here, and the counts follow in stage 2.
  // At two paths a child of another lane is never ahead. The lane terms come from flops and
  // meet the compare in its last gate, so they add no level to the metric path.
  always_comb begin
    for (int unsigned later = 0; later < Paths; later++) begin
      for (int unsigned earlier = 0; earlier < Paths; earlier++) begin
        rival[later][earlier] = active_q[earlier] &&
            (!two_path_q || later / LaneSlots == earlier / LaneSlots);
      end
    end
  end

  always_comb begin
    for (int unsigned later = 0; later < ChildW; later++) begin
      for (int unsigned earlier = 0; earlier < ChildW; earlier++) begin
        ahead[later][earlier] = ({child_metric[earlier], rank_q[earlier/2], 1'(earlier % 2)} <
                                 {child_metric[later], rank_q[later/2], 1'(later % 2)});
        ahead_valid[later][earlier] = rival[later/2][earlier/2] && ahead[later][earlier];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m2 <= 1'b0;
    end else begin
      valid_m2 <= split_go_q && busy_q;
    end
  end

  always_ff @(posedge clk) begin
    if (split_go_q) begin
      child_metric_m2 <= child_metric;
      ahead_m2        <= ahead_valid;
      flip_bits_m2    <= flip_bits_q;
      for (int unsigned child = 0; child < ChildW; child++) begin
        child_valid_m2[child] <= active_q[child/2] && slot_run[child/2];
      end
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        keep_bit_m2[slot] <= ahead[2*slot][2*slot+1];
      end
    end
  end

  // SPLIT STAGE 2
  // A child's new rank is the number of valid children ahead of it, and the first eight
  // children survive in their rank order, or the first two of each lane at two paths.
  always_comb begin
    for (int unsigned child = 0; child < ChildW; child++) begin
      child_rank[child] = '0;
      for (int unsigned other = 0; other < ChildW; other++) begin
        child_rank[child] += CountW'(ahead_m2[child][other]);
      end
      survive[child] = child_valid_m2[child] && (child_rank[child] < CountW'(Paths));
      lane_survive[child] = child_valid_m2[child] && (child_rank[child] < CountW'(LaneSlots));
    end
  end

  // Exactly one valid child of the list, or of each lane at two paths, has none ahead.
  always_comb begin
    lane_best = '0;
    for (int unsigned child = 0; child < ChildW; child++) begin
      if (child_valid_m2[child] && ahead_m2[child] == '0) begin
        lane_best[child/LaneChildren] |= child_metric_m2[child];
      end
    end
    list_best = '0;
    for (int unsigned lane = 0; lane < ListLanes; lane++) list_best |= lane_best[lane];
    for (int unsigned lane = 0; lane < ListLanes; lane++) begin
      best_metric[lane] = two_path_q ? lane_best[lane] : list_best;
    end
  end

  // The child ahead of its sibling keeps the parent's slot. A surviving sibling takes the next
  // free slot in slot order.
  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      keep[slot]       = survive[2*slot+keep_bit_m2[slot]];
      extra[slot]      = survive[2*slot+!keep_bit_m2[slot]];
      lane_keep[slot]  = lane_survive[2*slot+keep_bit_m2[slot]];
      lane_extra[slot] = lane_survive[2*slot+!keep_bit_m2[slot]];
    end
  end

  // The j-th free slot takes the j-th extra child. Both counts are kept one-hot, so matching
  // them is one AND-OR rather than an adder chain and a compare.
  always_comb begin
    logic [Paths-1:0] free_count;
    logic [Paths-1:0] extra_count;
    free_count  = Paths'(1);
    extra_count = Paths'(1);
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      free_index[slot]  = free_count;
      extra_index[slot] = extra_count;
      if (!keep[slot]) free_count = free_count << 1;
      if (extra[slot]) extra_count = extra_count << 1;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      list_place[slot] = '{source: Paths'(1) << slot, decision: 1'b0, active: 1'b0, child: '0};
      if (keep[slot]) begin
        list_place[slot] = '{
            source: Paths'(1) << slot,
            decision: keep_bit_m2[slot],
            active: 1'b1,
            child: {PathW'(slot), keep_bit_m2[slot]}
        };
      end else begin
        for (int unsigned parent = 0; parent < Paths; parent++) begin
          if (extra[parent] && (extra_index[parent] & free_index[slot]) != '0) begin
            list_place[slot] = '{
                source: Paths'(1) << parent,
                decision: !keep_bit_m2[parent],
                active: 1'b1,
                child: {PathW'(parent), !keep_bit_m2[parent]}
            };
          end
        end
      end
    end
  end

  // Two survivors of a lane fill its two slots, so a lane has at most one extra child and its
  // free slot takes it. This placement is made apart from the list's and selected at the end,
  // to keep the lane terms off the free-slot chain. A held lane has no valid child and no place.
  always_comb begin
    for (int unsigned lane = 0; lane < ListLanes; lane++) begin
      logic [PathW-1:0] parent;
      parent = lane_extra[LaneSlots*lane+1] ? PathW'(LaneSlots * lane + 1) :
          PathW'(LaneSlots * lane);
      for (int unsigned slot = LaneSlots * lane; slot < LaneSlots * (lane + 1); slot++) begin
        lane_place[slot] = '{
            source: Paths'(1) << slot,
            decision: 1'b0,
            active: 1'b0,
            child: '0
        };
        if (lane_keep[slot]) begin
          lane_place[slot] = '{
              source: Paths'(1) << slot,
              decision: keep_bit_m2[slot],
              active: 1'b1,
              child: {PathW'(slot), keep_bit_m2[slot]}
          };
        end else if (lane_extra[parent]) begin
          lane_place[slot] = '{
              source: Paths'(1) << parent,
              decision: !keep_bit_m2[parent],
              active: 1'b1,
              child: {parent, !keep_bit_m2[parent]}
          };
        end
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      place_source[slot]   = two_path_q ? lane_place[slot].source : list_place[slot].source;
      place_decision[slot] = two_path_q ? lane_place[slot].decision : list_place[slot].decision;
      place_active[slot]   = two_path_q ? lane_place[slot].active : list_place[slot].active;
      place_child[slot]    = two_path_q ? lane_place[slot].child : list_place[slot].child;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m3 <= 1'b0;
    end else begin
      valid_m3 <= valid_m2 && busy_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_m2) begin
      source_m3      <= place_source;
      decision_m3    <= place_decision;
      active_m3      <= place_active;
      place_child_m3 <= place_child;
      flip_bits_m3   <= flip_bits_m2;
      for (int unsigned child = 0; child < ChildW; child++) begin
        child_rank_m3[child] <= PathW'(child_rank[child]);
      end
      best_metric_m3 <= best_metric;
    end
  end

  // SPLIT STAGE 3
  // The placed metrics are renormalized to the new rank 0, and each survivor takes its parent's
  // node state with its choice applied.
  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      placed_metric[slot] = active_m3[slot] ?
          child_metric_m2[place_child_m3[slot]] - best_metric_m3[slot/LaneSlots] : '0;
      placed_rank[slot] = active_m3[slot] ? child_rank_m3[place_child_m3[slot]] : '0;
      placed_origin[slot] = '0;
      placed_bits[slot] = '0;
      placed_parity_flip[slot] = 1'b0;
      for (int unsigned source = 0; source < Paths; source++) begin
        if (source_m3[slot][source]) begin
          placed_origin[slot] = origin_q[source];
          placed_bits[slot] = bits_q[source] ^ (flip_bits_m3[source] & {Pes{decision_m3[slot]}});
          placed_parity_flip[slot] = parity_flip_q[source] ^ decision_m3[slot];
          if (kind_q == NODE_REP)
            placed_bits[slot] = flip_bits_m3[source] & {Pes{decision_m3[slot]}};
        end
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < ListLanes; lane++) begin
      offset_sum[lane] = {1'b0, offset_q[lane]} + (OffsetW + 1)'(best_metric_m3[lane]);
    end
  end

  // METRICS AND RANKS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      metric_q <= '0;
      rank_q   <= '0;
      active_q <= '0;
      offset_q <= '0;
    end else if (crc_lm_start_valid) begin
      metric_q <= '0;
      rank_q   <= '0;
      active_q <= Paths'(1);
      offset_q <= '0;
      if (crc_lm_start_two_path) begin
        for (int unsigned slot = 0; slot < Paths; slot++) begin
          active_q[slot] <= (slot % LaneSlots == 0) && crc_lm_start_lane_valid[slot/LaneSlots];
        end
      end
    end else if (valid_m3) begin
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        if (slot_run[slot]) begin
          metric_q[slot] <= placed_metric[slot];
          rank_q[slot]   <= placed_rank[slot];
          active_q[slot] <= active_m3[slot];
        end
      end
      // Only entry 0 counts at eight paths, and the others stay at 0.
      for (int unsigned lane = 0; lane < ListLanes; lane++) begin
        if (!lane_hold_q[lane] && (two_path_q || lane == 0)) begin
          offset_q[lane] <= offset_sum[lane][OffsetW] ? {OffsetW{1'b1}} :
              offset_sum[lane][OffsetW-1:0];
        end
      end
    end else if (rate0_take) begin
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        if (slot_run[slot]) begin
          metric_q[slot] <= metric_add(metric_q[slot], prep_lm_negative_sum[slot]);
        end
      end
    end else if (node_start && prep_lm_kind == NODE_SPC) begin
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        if (prep_lm_parity[slot] && slot_run[slot]) begin
          metric_q[slot] <= metric_add(metric_q[slot], MetricW'(prep_lm_sorted_magnitude[slot][0]));
        end
      end
    end
  end

  // NODE PATH STATE
  // RATE1 and SPC paths start from the hard decisions, an odd SPC path with its least reliable
  // bit flipped.
  always_ff @(posedge clk) begin
    if (node_start) begin
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        origin_q[slot] <= PathW'(slot);
        bits_q[slot] <= prep_lm_hard[slot];
        parity_flip_q[slot] <= 1'b0;
        if (prep_lm_kind == NODE_SPC && prep_lm_parity[slot]) begin
          bits_q[slot] <= prep_lm_hard[slot] ^ prep_lm_sorted_onehot[slot][0];
          parity_flip_q[slot] <= 1'b1;
        end
      end
    end else if (valid_m3) begin
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        if (slot_run[slot]) begin
          origin_q[slot]      <= placed_origin[slot];
          bits_q[slot]        <= placed_bits[slot];
          parity_flip_q[slot] <= placed_parity_flip[slot];
        end
      end
    end
  end

  // SPLIT LOOP
  // The next split reads the placed metrics in the cycle after stage 3.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_go_q    <= 1'b0;
      end_pending_q <= 1'b0;
    end else if (crc_lm_start_valid || !busy_q) begin
      split_go_q    <= 1'b0;
      end_pending_q <= 1'b0;
    end else begin
      split_go_q <= node_start || (valid_m3 && split_q != split_last_q);
      end_pending_q <= (valid_m3 && split_q == split_last_q) || (end_pending_q && !node_end);
    end
  end

  // NODE END
  // The node ends once its rows are in. The datapath takes every slot's source and bits with
  // the clone, and the syndromes follow a cycle later from the registered u bits.
  assign node_end = end_pending_q && end_lm_rows_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lm_ld_clone_valid <= 1'b0;
    end else begin
      lm_ld_clone_valid <= node_end && busy_q;
    end
  end

  // Between placements the command reads as every slot from itself with zero bits, which the
  // datapath relies on to keep the clone select off its operand path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        lm_ld_clone.source[slot] <= Paths'(1) << slot;
      end
      lm_ld_clone.decision <= '0;
    end else if (node_end || lm_ld_clone_valid) begin
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        lm_ld_clone.source[slot]   <= Paths'(1) << slot;
        lm_ld_clone.decision[slot] <= '0;
        if (node_end && active_q[slot] && slot_run[slot]) begin
          lm_ld_clone.source[slot]   <= Paths'(1) << origin_q[slot];
          lm_ld_clone.decision[slot] <= repeat_bits(bits_q[slot], size_log2_q);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (node_end) begin
      last_end_q <= last_q;
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        u_q[slot] <= polar_transform(bits_q[slot] & size_mask(size_log2_q));
      end
    end
  end

  // NODE END UPDATE
  rwb_node_end u_node_end (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lm_end_start_valid   (crc_lm_start_valid),
      .lm_end_start_slot    (crc_lm_start_slot),
      .lm_end_start_alive   (start_alive),
      .lm_end_start_rnti    (crc_lm_start_rnti),
      .lm_end_start_offset  (crc_lm_start_offset),
      .lm_end_busy          (busy_q),
      .lm_end_node_valid    (ld_lm_node_valid && busy_q),
      .lm_end_node_kind     (ld_lm_node.kind),
      .lm_end_node_first    (ld_lm_node.first),
      .lm_end_node_size_log2(ld_lm_node.size_log2),
      .dec_cc_pos_req_valid (dec_cc_pos_req_valid),
      .dec_cc_pos_req_slot  (dec_cc_pos_req_slot),
      .dec_cc_pos_req_word  (dec_cc_pos_req_word),
      .cc_dec_pos_valid     (cc_dec_pos_valid),
      .cc_dec_pos           (cc_dec_pos),
      .end_lm_rows_ready    (end_lm_rows_ready),
      .lm_end_update_valid  (lm_ld_clone_valid),
      .lm_end_update_source (lm_ld_clone.source),
      .lm_end_update_u      (u_q),
      .lm_end_update_active (active_q),
      .lm_end_lane_hold     (lane_hold_q),
      .end_lm_dead          (end_lm_dead),
      .end_lm_lane_dead     (end_lm_lane_dead),
      .end_lm_alive         (end_lm_alive),
      .end_lm_payload       (end_lm_payload)
  );

  // EARLY REJECTION
  // The test is taken with the start and is never on for a two-path decode, whatever the CRC
  // check asks. S * BASE and S * SLOPE follow a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reject_on_q <= 1'b0;
    end else if (crc_lm_start_valid) begin
      reject_on_q <= crc_lm_start_reject && !crc_lm_start_two_path;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_take_q <= 1'b0;
    end else begin
      limit_take_q <= crc_lm_start_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (limit_take_q && reject_on_q) slope_q <= crc_lm_start_reject_slope;
  end

  // LIMIT GROWTH
  // Each node adds (S * SLOPE) * F_node to the limit, taken with the node's last chunk and then
  // multiplied and added in a cycle each. A node end comes at least five cycles after its LLRs,
  // so the limit of a node end always holds every node up to it. A node's LLRs never come
  // before the cycle after the start, which leaves S * SLOPE a cycle to arrive.
  assign frozen_take = ld_lm_node_valid && ld_lm_node.last_chunk && busy_q && reject_on_q &&
      !crc_lm_start_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grow_valid_q <= 1'b0;
      grow_add_q   <= 1'b0;
    end else if (crc_lm_start_valid) begin
      grow_valid_q <= 1'b0;
      grow_add_q   <= 1'b0;
    end else begin
      grow_valid_q <= frozen_take;
      grow_add_q   <= grow_valid_q;
    end
  end

  // The rows of the multiply, each half of S * SLOPE masked by one bit of F_node, are registered
  // with the take. Each F_node bit then drives its 32 gates from the flop that takes the node,
  // where there is time for the load, and the multiply stage only sums the rows of each half.
  // slope_d is the S * SLOPE that slope_q holds in the multiply stage.
  assign slope_d = (limit_take_q && reject_on_q) ? crc_lm_start_reject_slope : slope_q;

  always_ff @(posedge clk) begin
    if (frozen_take) begin
      for (int unsigned half = 0; half < 2; half++) begin
        for (int unsigned row = 0; row < FrozenCountW; row++) begin
          grow_row_q[half][row] <= slope_d[SlopeHalfW*half+:SlopeHalfW] &
              {SlopeHalfW{ld_lm_node.frozen_count[row]}};
        end
      end
    end
  end

  always_comb begin
    for (int unsigned half = 0; half < 2; half++) begin
      grow_row_sum[half] = '0;
      for (int unsigned row = 0; row < FrozenCountW; row++) begin
        grow_row_sum[half] += GrowPartW'(grow_row_q[half][row]) << row;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grow_valid_q) grow_part_q <= grow_row_sum;
  end

  // The add saturates. A real program has at most 512 counted positions and never reaches it,
  // but the limit then only grows whatever counts arrive. Both halves are exact and the whole
  // product fits 42 bits, so limit_sum is the sum with the unsplit product.
  assign grow_words[0] = {1'b0, limit_q};
  assign grow_words[1] = (RejectLimitW + 1)'(grow_part_q[0]);
  assign grow_words[2] = (RejectLimitW + 1)'(grow_part_q[1]) << SlopeHalfW;
  assign limit_sum = limit_add(grow_words);

  always_ff @(posedge clk) begin
    if (limit_take_q && reject_on_q) begin
      limit_q <= RejectLimitW'(crc_lm_start_reject_base) << RejectBaseShift;
    end else if (grow_add_q) begin
      limit_q <= limit_sum[RejectLimitW] ? '1 : limit_sum[RejectLimitW-1:0];
    end
  end

  // The offset is final once the node's last split has placed its survivors, so the compare is
  // registered at the node end and is ready with the alive masks a cycle after the clone.
  // RATE0 nodes have no node end, which loses no rejection: their offset stands and the limit
  // only grows.
  assign limit_offset = limit_q[RejectLimitW-1-:OffsetW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reject_hit_q <= 1'b0;
    end else if (crc_lm_start_valid) begin
      reject_hit_q <= 1'b0;
    end else if (node_end) begin
      reject_hit_q <= reject_on_q && (offset_q[0] > limit_offset);
    end
  end

  // END OF DECODE
  // The alive masks of a node end are known a cycle after its clone. Every path dead, or a
  // rejection, then ends the decode at once, and later nodes are dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_done_q <= 1'b0;
    end else begin
      update_done_q <= lm_ld_clone_valid && busy_q && !crc_lm_start_valid;
    end
  end

  assign stop_end = busy_q && update_done_q && (end_lm_dead || reject_hit_q);

  // At two paths a lane whose paths are all dead ends alone, and the decode runs on until every
  // used lane has ended. The last lane to die leaves every path dead, so the stop and the final
  // list follow the eight-path rule.
  assign decode_end = busy_q && ((rate0_take && prep_lm_last && prep_lm_last_chunk) ||
                                 (update_done_q && (end_lm_dead || last_end_q || reject_hit_q)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q             <= 1'b0;
      lm_ld_stop_valid   <= 1'b0;
      lm_crc_final_valid <= 1'b0;
      lm_crc_final_early <= '0;
    end else begin
      lm_ld_stop_valid   <= stop_end;
      lm_crc_final_valid <= decode_end;
      if (crc_lm_start_valid) begin
        busy_q             <= 1'b1;
        lm_crc_final_early <= '0;
      end else begin
        if (decode_end) busy_q <= 1'b0;
        if (two_path_q) begin
          lm_crc_final_early <= lm_crc_final_early | lane_end;
        end else if (stop_end) begin
          lm_crc_final_early <= ListLanes'(1);
        end
      end
    end
  end

  // A rejection wins over every path dead at the same node end.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lm_crc_final_rejected <= 1'b0;
    end else if (crc_lm_start_valid) begin
      lm_crc_final_rejected <= 1'b0;
    end else if (stop_end && reject_hit_q) begin
      lm_crc_final_rejected <= 1'b1;
    end
  end

  // FINAL LIST
  assign lm_crc_metric  = metric_q;
  assign lm_crc_rank    = rank_q;
  assign lm_crc_active  = active_q;
  assign lm_crc_alive   = end_lm_alive;
  assign lm_crc_payload = end_lm_payload;
  assign lm_crc_offset  = offset_q;

  assign lm_ld_lane_hold = lane_hold_q;

endmodule
