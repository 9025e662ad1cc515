// Path metrics, survivor selection and placement, syndromes and RNTI alive masks of the list.
module rwb_list_manager
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONTROL
    input logic                          crc_lm_start_valid,
    input logic [  SlotW-1:0]            crc_lm_start_slot,
    input logic [MaxRnti-1:0]            crc_lm_start_mask,
    input logic [MaxRnti-1:0][RntiW-1:0] crc_lm_start_rnti,
    input logic [   CrcW-1:0]            crc_lm_start_offset,

    // LIST DECODER
    input  logic        ld_lm_leaf_valid,
    input  leaf_event_t ld_lm_leaf,
    output logic        lm_ld_clone_valid,
    output clone_cmd_t  lm_ld_clone,
    output logic        lm_ld_stop_valid,

    // CONSTRUCTION ROWS
    output logic             dec_cc_row_req_valid,
    output logic [SlotW-1:0] dec_cc_row_req_slot,
    output logic [   KW-1:0] dec_cc_row_req_index,
    input  logic             cc_dec_row_valid,
    input  logic [ CrcW-1:0] cc_dec_row,

    // FINAL LIST
    output logic                             lm_crc_final_valid,
    output logic                             lm_crc_final_early,
    output logic [  Paths-1:0][ MetricW-1:0] lm_crc_metric,
    output logic [  Paths-1:0][   PathW-1:0] lm_crc_rank,
    output logic [  Paths-1:0]               lm_crc_active,
    output logic [  Paths-1:0][ MaxRnti-1:0] lm_crc_alive,
    output logic [  Paths-1:0][PayloadW-1:0] lm_crc_payload,
    output logic [OffsetW-1:0]               lm_crc_offset
);

  localparam int unsigned CountW = $clog2(ChildW + 1);
  localparam int unsigned ChildIndexW = $clog2(ChildW);

  function automatic logic [MetricW-1:0] metric_add(input logic [MetricW-1:0] metric,
                                                    input logic [LlrW-1:0] penalty);
    logic [MetricW:0] sum;
    sum = {1'b0, metric} + (MetricW + 1)'(penalty);
    return sum[MetricW] ? MetricW'(MetricMax) : sum[MetricW-1:0];
  endfunction

  // DECODE STATE
  logic                                     busy_q;
  logic      [  SlotW-1:0]                  slot_q;
  logic      [   CrcW-1:0]                  seen_q;
  logic      [MaxRnti-1:0][       CrcW-1:0] target_q;
  logic      [  Paths-1:0][    MetricW-1:0] metric_q;
  logic      [  Paths-1:0][      PathW-1:0] rank_q;
  logic      [  Paths-1:0]                  active_q;
  logic      [  Paths-1:0][       CrcW-1:0] syndrome_q;
  logic      [  Paths-1:0][    MaxRnti-1:0] alive_q;
  logic      [  Paths-1:0][   PayloadW-1:0] payload_q;
  logic      [OffsetW-1:0]                  offset_q;

  // LEAF INPUT
  logic                                     leaf_take;
  logic                                     frozen_take;
  logic                                     split_take;
  logic      [  Paths-1:0][       LlrW-1:0] magnitude;
  logic      [  Paths-1:0]                  hard;
  logic      [ ChildW-1:0][    MetricW-1:0] child_metric;
  logic      [ ChildW-1:0][     ChildW-1:0] ahead;
  logic      [ ChildW-1:0][     ChildW-1:0] ahead_valid;

  // SPLIT STAGE 1
  logic                                     valid_m2;
  pos_kind_e                                kind_m2;
  logic      [        7:0]                  index_m2;
  logic                                     last_m2;
  logic      [ ChildW-1:0]                  child_valid_m2;
  logic      [ ChildW-1:0][    MetricW-1:0] child_metric_m2;
  logic      [ ChildW-1:0][     ChildW-1:0] ahead_m2;
  logic      [  Paths-1:0]                  keep_bit_m2;

  // SPLIT STAGE 2
  logic      [ ChildW-1:0][     CountW-1:0] child_rank;
  logic      [ ChildW-1:0]                  survive;
  logic      [MetricW-1:0]                  best_metric;
  logic      [  Paths-1:0]                  keep_bit;
  logic      [  Paths-1:0]                  keep;
  logic      [  Paths-1:0]                  extra;
  logic      [  Paths-1:0][      Paths-1:0] free_index;
  logic      [  Paths-1:0][      Paths-1:0] extra_index;
  logic      [  Paths-1:0][      Paths-1:0] place_source;
  logic      [  Paths-1:0]                  place_decision;
  logic      [  Paths-1:0]                  place_active;
  logic      [  Paths-1:0][ChildIndexW-1:0] place_child;

  // SPLIT STAGE 3
  logic                                     valid_m3;
  pos_kind_e                                kind_m3;
  logic      [        7:0]                  index_m3;
  logic                                     last_m3;
  logic      [  Paths-1:0]                  active_m3;
  logic      [  Paths-1:0][ChildIndexW-1:0] place_child_m3;
  logic      [ ChildW-1:0][      PathW-1:0] child_rank_m3;
  logic      [MetricW-1:0]                  best_metric_m3;
  logic      [  Paths-1:0][    MetricW-1:0] placed_metric;
  logic      [  Paths-1:0][      PathW-1:0] placed_rank;
  logic      [  OffsetW:0]                  offset_sum;
  logic      [   CrcW-1:0]                  delta_m3;
  logic      [   CrcW-1:0]                  seen_next;
  logic      [  Paths-1:0][       CrcW-1:0] syndrome_source;
  logic      [  Paths-1:0][    MaxRnti-1:0] alive_source;
  logic      [  Paths-1:0][       CrcW-1:0] syndrome_next;
  logic      [  Paths-1:0][    MaxRnti-1:0] alive_next;
  logic      [  Paths-1:0][   PayloadW-1:0] payload_next;
  logic                                     all_dead;

  // START
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (crc_lm_start_valid) begin
      slot_q <= crc_lm_start_slot;
    end
  end

  // Each RNTI is tested against the CRC offset with the RNTI on p_8 to p_23, most significant
  // bit on p_8.
  always_ff @(posedge clk) begin
    if (crc_lm_start_valid) begin
      for (int unsigned rnti = 0; rnti < MaxRnti; rnti++) begin
        target_q[rnti] <= crc_lm_start_offset;
        for (int unsigned bit_index = 0; bit_index < RntiW; bit_index++) begin
          target_q[rnti][CrcW-1-bit_index] <= crc_lm_start_offset[CrcW-1-bit_index] ^
              crc_lm_start_rnti[rnti][bit_index];
        end
      end
    end
  end

  // LEAF INPUT
  assign leaf_take   = ld_lm_leaf_valid && busy_q;
  assign frozen_take = leaf_take && ld_lm_leaf.kind == POS_FROZEN;
  assign split_take  = leaf_take && ld_lm_leaf.kind != POS_FROZEN;

  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      hard[slot] = ld_lm_leaf.hard[slot];
      magnitude[slot] = ld_lm_leaf.magnitude[slot];
      child_metric[2*slot] = metric_add(metric_q[slot], hard[slot] ? magnitude[slot] : '0);
      child_metric[2*slot+1] = metric_add(metric_q[slot], hard[slot] ? '0 : magnitude[slot]);
    end
  end

  // Children are ordered by (metric, parent rank, bit). Child 2s + b is the child with bit b of
  // the path in slot s. Only the compares are made here, and the counts follow in stage 2.
  always_comb begin
    for (int unsigned later = 0; later < ChildW; later++) begin
      for (int unsigned earlier = 0; earlier < ChildW; earlier++) begin
        ahead[later][earlier] = ({child_metric[earlier], rank_q[earlier/2], 1'(earlier % 2)} <
                                 {child_metric[later], rank_q[later/2], 1'(later % 2)});
        ahead_valid[later][earlier] = active_q[earlier/2] && ahead[later][earlier];
      end
    end
  end

  // SPLIT STAGE 1 REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m2 <= 1'b0;
    end else begin
      valid_m2 <= split_take;
    end
  end

  always_ff @(posedge clk) begin
    if (split_take) begin
      kind_m2         <= ld_lm_leaf.kind;
      index_m2        <= ld_lm_leaf.index;
      last_m2         <= ld_lm_leaf.last;
      child_metric_m2 <= child_metric;
      ahead_m2        <= ahead_valid;
      for (int unsigned child = 0; child < ChildW; child++) begin
        child_valid_m2[child] <= active_q[child/2];
      end
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        keep_bit_m2[slot] <= ahead[2*slot][2*slot+1];
      end
    end
  end

  // ROW REQUEST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_cc_row_req_valid <= 1'b0;
    end else begin
      dec_cc_row_req_valid <= split_take && ld_lm_leaf.kind == POS_PAYLOAD;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_cc_row_req_index <= '0;
    end else if (split_take) begin
      dec_cc_row_req_index <= KW'(ld_lm_leaf.index);
    end
  end

  assign dec_cc_row_req_slot = slot_q;

  // SPLIT STAGE 2
  // A child's new rank is the number of valid children ahead of it, and the first eight
  // children survive in their rank order.
  always_comb begin
    for (int unsigned child = 0; child < ChildW; child++) begin
      child_rank[child] = '0;
      for (int unsigned other = 0; other < ChildW; other++) begin
        child_rank[child] += CountW'(ahead_m2[child][other]);
      end
      survive[child] = child_valid_m2[child] && (child_rank[child] < CountW'(Paths));
    end
  end

  always_comb begin
    best_metric = '0;
    for (int unsigned child = 0; child < ChildW; child++) begin
      if (child_valid_m2[child] && ahead_m2[child] == '0) begin
        best_metric |= child_metric_m2[child];
      end
    end
  end

  // The hard-decision child of a path is always ahead of its sibling, so it keeps the parent's
  // slot. A surviving sibling takes the next free slot in slot order.
  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      keep_bit[slot] = keep_bit_m2[slot];
      keep[slot] = survive[2*slot+keep_bit[slot]];
      extra[slot] = survive[2*slot+!keep_bit[slot]];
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
      place_source[slot]   = Paths'(1) << slot;
      place_decision[slot] = 1'b0;
      place_active[slot]   = 1'b0;
      place_child[slot]    = '0;
      if (keep[slot]) begin
        place_decision[slot] = keep_bit[slot];
        place_active[slot]   = 1'b1;
        place_child[slot]    = {PathW'(slot), keep_bit[slot]};
      end else begin
        for (int unsigned parent = 0; parent < Paths; parent++) begin
          if (extra[parent] && (extra_index[parent] & free_index[slot]) != '0) begin
            place_source[slot]   = Paths'(1) << parent;
            place_decision[slot] = !keep_bit[parent];
            place_active[slot]   = 1'b1;
            place_child[slot]    = {PathW'(parent), !keep_bit[parent]};
          end
        end
      end
    end
  end

  // SPLIT STAGE 2 REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lm_ld_clone_valid <= 1'b0;
      valid_m3          <= 1'b0;
    end else begin
      lm_ld_clone_valid <= valid_m2;
      valid_m3          <= valid_m2;
    end
  end

  // Between placements the command reads as every slot from itself with bit 0, which the
  // datapath relies on to keep the clone select off its operand path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        lm_ld_clone.source[slot] <= Paths'(1) << slot;
      end
      lm_ld_clone.decision <= '0;
    end else if (valid_m2 || lm_ld_clone_valid) begin
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        lm_ld_clone.source[slot] <= valid_m2 ? place_source[slot] : Paths'(1) << slot;
      end
      lm_ld_clone.decision <= valid_m2 ? place_decision : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_m2) begin
      active_m3      <= place_active;
      place_child_m3 <= place_child;
      for (int unsigned child = 0; child < ChildW; child++) begin
        child_rank_m3[child] <= PathW'(child_rank[child]);
      end
      best_metric_m3 <= best_metric;
      kind_m3        <= kind_m2;
      index_m3       <= index_m2;
      last_m3        <= last_m2;
    end
  end

  // METRICS AND RANKS
  // The placed metrics are renormalized to the new rank 0 in stage 3. The next split reads them
  // a cycle later at the earliest, and the children's metrics hold until then.
  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      placed_metric[slot] = active_m3[slot] ?
          child_metric_m2[place_child_m3[slot]] - best_metric_m3 : '0;
      placed_rank[slot] = active_m3[slot] ? child_rank_m3[place_child_m3[slot]] : '0;
    end
  end

  assign offset_sum = {1'b0, offset_q} + (OffsetW + 1)'(best_metric_m3);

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
    end else if (valid_m3) begin
      metric_q <= placed_metric;
      rank_q   <= placed_rank;
      active_q <= active_m3;
      offset_q <= offset_sum[OffsetW] ? {OffsetW{1'b1}} : offset_sum[OffsetW-1:0];
    end else if (frozen_take) begin
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        metric_q[slot] <= metric_add(metric_q[slot], hard[slot] ? magnitude[slot] : '0);
      end
    end
  end

  // SPLIT STAGE 3
  // The syndrome and alive masks trail the selection by a cycle, because only the metrics feed
  // the next split, and the row read arrives in this cycle.
  assign delta_m3 = (kind_m3 == POS_PAYLOAD) ? (cc_dec_row & {CrcW{cc_dec_row_valid}}) :
      CrcW'(1) << index_m3[4:0];
  assign seen_next = (kind_m3 == POS_CRC) ? (seen_q | (CrcW'(1) << index_m3[4:0])) : seen_q;

  always_comb begin
    all_dead = 1'b1;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      syndrome_source[slot] = '0;
      payload_next[slot]    = '0;
      alive_source[slot]    = '0;
      for (int unsigned source = 0; source < Paths; source++) begin
        if (lm_ld_clone.source[slot][source]) begin
          syndrome_source[slot] |= syndrome_q[source];
          payload_next[slot] |= payload_q[source];
          alive_source[slot] |= alive_q[source];
        end
      end
      syndrome_next[slot] = syndrome_source[slot] ^ (lm_ld_clone.decision[slot] ? delta_m3 : '0);
      if (kind_m3 == POS_PAYLOAD) payload_next[slot][index_m3] = lm_ld_clone.decision[slot];
      for (int unsigned rnti = 0; rnti < MaxRnti; rnti++) begin
        alive_next[slot][rnti] = alive_source[slot][rnti] &&
            active_m3[slot] &&
            (((syndrome_next[slot] ^ target_q[rnti]) & seen_next) == '0);
      end
      if (alive_next[slot] != '0) all_dead = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (crc_lm_start_valid || valid_m3) begin
      seen_q <= crc_lm_start_valid ? '0 : seen_next;
    end
  end

  always_ff @(posedge clk) begin
    if (crc_lm_start_valid) begin
      syndrome_q <= '0;
      payload_q  <= '0;
    end else if (valid_m3) begin
      syndrome_q <= syndrome_next;
      payload_q  <= payload_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= '0;
    end else if (crc_lm_start_valid) begin
      alive_q    <= '0;
      alive_q[0] <= crc_lm_start_mask;
    end else if (valid_m3) begin
      alive_q <= alive_next;
    end
  end

  // END OF DECODE
  // Every path dead ends the decode at once, and later leaves are dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q             <= 1'b0;
      lm_ld_stop_valid   <= 1'b0;
      lm_crc_final_valid <= 1'b0;
      lm_crc_final_early <= 1'b0;
    end else begin
      lm_ld_stop_valid <= valid_m3 && all_dead && busy_q;
      lm_crc_final_valid <= busy_q && ((frozen_take && ld_lm_leaf.last) ||
                                       (valid_m3 && (all_dead || last_m3)));
      if (crc_lm_start_valid) begin
        busy_q             <= 1'b1;
        lm_crc_final_early <= 1'b0;
      end else if (busy_q && valid_m3 && all_dead) begin
        busy_q             <= 1'b0;
        lm_crc_final_early <= 1'b1;
      end else if ((frozen_take && ld_lm_leaf.last) || (valid_m3 && last_m3)) begin
        busy_q <= 1'b0;
      end
    end
  end

  // FINAL LIST
  assign lm_crc_metric  = metric_q;
  assign lm_crc_rank    = rank_q;
  assign lm_crc_active  = active_q;
  assign lm_crc_alive   = alive_q;
  assign lm_crc_payload = payload_q;
  assign lm_crc_offset  = offset_q;

endmodule
