// Step, clone and pointer-sharing checks for rwb_list_decoder.
module rwb_list_decoder_chk
  import rwb_pkg::*;
#(
    parameter int unsigned PtrStages = MaxNLog2 - 1,
    parameter int unsigned BankAddrW = 3,
    parameter int unsigned BetaW = MaxN - 1,
    parameter int unsigned ChanWordW = 4,
    parameter int unsigned ChanGroups = MaxN / Lanes
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  crc_ld_start_valid,
    input logic        [   NLog2W-1:0]                           crc_ld_start_n_log2,
    input logic                                                  crc_ld_start_half,
    input logic                                                  crc_ld_start_two_path,
    input logic        [ListLaneW-1:0]                           crc_ld_start_lane,
    input logic        [ListLanes-1:0]                           lm_ld_lane_hold,
    input logic                                                  lm_ld_stop_valid,
    input logic                                                  lm_ld_clone_valid,
    input logic        [    Paths-1:0][    Paths-1:0]            lm_ld_clone_source,
    input logic                                                  ld_lm_node_valid,
    input leaf_event_t                                           ld_lm_node,
    input logic                                                  seq_ld_op_valid,
    input logic                                                  seq_ld_op_ready,
    input tree_op_t                                              seq_ld_op,
    input logic                                                  exec_e,
    input logic                                                  op_leaf_e,
    input logic                                                  op_root_e,
    input logic                                                  op_g_e,
    input logic        [   NLog2W-1:0]                           op_stage_e,
    input logic        [   ChunkW-1:0]                           op_chunk_e,
    input logic                                                  node_wait_q,
    input logic                                                  frozen_pending_q,
    input logic                                                  update_valid,
    input logic        [    Paths-1:0][  PtrStages:1][PathW-1:0] pointer_q,
    input logic        [    Paths-1:0][  PtrStages:1][PathW-1:0] pointer_source,
    input logic        [    Paths-1:0][    Paths-1:0]            parent_pointer_e,
    input logic        [    Paths-1:0][          1:0]            bank_we,
    input logic        [BankAddrW-1:0]                           bank_waddr,
    input logic                                                  bank_re,
    input logic        [BankAddrW-1:0]                           bank_raddr,
    input logic        [    BetaW-1:0]                           beta_q               [Paths],
    input logic        [    Paths-1:0][      Pes-1:0]            decision_q,
    input logic        [      Pes-1:0]                           lane_beta            [Paths],
    input logic        [ListLanes-1:0][ChanWordW-1:0]            root_lower_word_r,
    input logic        [ListLanes-1:0][ChanWordW-1:0]            root_upper_word_r,
    input logic        [Lanes*LlrW-1:0]                          channel_group    [2][ChanGroups],
    input logic        [      Pes-1:0][     LlrW-1:0]            lane_lower           [Paths],
    input logic        [      Pes-1:0][     LlrW-1:0]            lane_upper           [Paths],
    input logic        [      Pes-1:0][     LlrW-1:0]            small_word           [Paths] [1:5],
    input logic        [ListLanes-1:0][      Pes-1:0][LlrW-1:0]  root_lower_e,
    input logic        [ListLanes-1:0][      Pes-1:0][LlrW-1:0]  root_upper_e
);

  localparam int unsigned GenW = 16;
  localparam logic [GenW-1:0] GenNone = '1;

  logic [     GenW-1:0]                         stamp_q;
  logic [    Paths-1:0][PtrStages:1][ GenW-1:0] written_gen_q;
  logic [    Paths-1:0][PtrStages:1][PathW-1:0] shadow_slot_q;
  logic [    Paths-1:0][PtrStages:1][PathW-1:0] shadow_slot_source;
  logic [    Paths-1:0][PtrStages:1][ GenW-1:0] shadow_gen_q;
  logic [    Paths-1:0][PtrStages:1][ GenW-1:0] shadow_gen_source;
  logic                                         writes_stage;
  logic [   NLog2W-1:0]                         parent_stage;
  logic [    Paths-1:0]                         lane_ok;

  // LANE HOLD
  // A lane is held from the cycle after its hold input rises until the next start.
  logic [ListLanes-1:0]                         held_q;
  logic [    Paths-1:0]                         slot_held;
  logic                                         two_path_q;
  logic [ListLaneW-1:0]                         lane_q;
  logic [   NLog2W-1:0]                         n_log2_q;
  logic                                         half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= '0;
      two_path_q <= 1'b0;
      lane_q     <= '0;
      n_log2_q   <= NLog2W'(MinNLog2);
      half_q     <= 1'b0;
    end else if (crc_ld_start_valid) begin
      held_q     <= '0;
      two_path_q <= crc_ld_start_two_path;
      lane_q     <= crc_ld_start_lane;
      n_log2_q   <= crc_ld_start_n_log2;
      half_q     <= crc_ld_start_half;
    end else begin
      held_q <= lm_ld_lane_hold;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) slot_held[slot] = held_q[slot/2];
  end

  // A held slot keeps last cycle's state unless a start frees it. The compare is exact because
  // the slots of an unused lane may still hold unknown values from reset.
  logic [Paths-1:0]                         held_check_q;
  logic [BetaW-1:0]                         beta_past_q     [Paths];
  logic [Paths-1:0][PtrStages:1][PathW-1:0] pointer_past_q;
  logic [Paths-1:0][    Pes-1:0]            decision_past_q;
  logic [  Pes-1:0][   LlrW-1:0]            small_past_q    [Paths] [1:5];
  logic [ListLanes-1:0][Pes-1:0][LlrW-1:0]  root_lower_past_q;
  logic [ListLanes-1:0][Pes-1:0][LlrW-1:0]  root_upper_past_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_check_q <= '0;
    end else begin
      held_check_q <= slot_held & {Paths{!crc_ld_start_valid}};
    end
  end

  always_ff @(posedge clk) begin
    beta_past_q     <= beta_q;
    pointer_past_q  <= pointer_q;
    decision_past_q <= decision_q;
    small_past_q      <= small_word;
    root_lower_past_q <= root_lower_e;
    root_upper_past_q <= root_upper_e;
  end

  for (genvar slot = 0; slot < Paths; slot++) begin : g_held
    a_held_no_bank_write :
    assert property (@(posedge clk) disable iff (!rst_n) slot_held[slot] |-> bank_we[slot] == '0);

    a_held_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_check_q[slot] |-> beta_q[slot] === beta_past_q[slot] &&
        pointer_q[slot] === pointer_past_q[slot] && decision_q[slot] === decision_past_q[slot] &&
        small_word[slot] === small_past_q[slot] &&
        root_lower_e[slot/2] === root_lower_past_q[slot/2] &&
        root_upper_e[slot/2] === root_upper_past_q[slot/2]);
  end

  // An eight-path decode holds no lane.
  a_hold_two_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      !two_path_q && !crc_ld_start_valid |-> lm_ld_lane_hold == '0);

  // ROOT READS
  // Each lane reads only the N LLRs of its own region of the half, and the region fits the half.
  // An eight-path decode reads through lane 0 alone.
  logic [ListLanes-1:0] root_in_range;

  always_comb begin
    for (int unsigned list_lane = 0; list_lane < ListLanes; list_lane++) begin
      int unsigned region;
      int unsigned words;
      region = two_path_q ? list_lane : 32'(lane_q);
      words = (1 << n_log2_q) / Pes;
      root_in_range[list_lane] = (region + 1) * words <= (1 << ChanWordW) &&
          32'(root_lower_word_r[list_lane]) >= region * words &&
          32'(root_lower_word_r[list_lane]) < (region + 1) * words &&
          32'(root_upper_word_r[list_lane]) >= region * words &&
          32'(root_upper_word_r[list_lane]) < (region + 1) * words;
    end
  end

  a_root_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_ld_op_valid && seq_ld_op_ready && seq_ld_op.root && !crc_ld_start_valid |->
      (root_in_range | held_q | (two_path_q ? '0 : ~ListLanes'(1))) == '1);

  // The words a root step reads, taken from the channel at LLR index region * N of the half, and
  // N/2 further on for the upper word, as the step enters execute. N = 32 fills half a word.
  typedef logic [Pes-1:0][LlrW-1:0] llr_word_t;

  llr_word_t [ListLanes-1:0] expect_lower;
  llr_word_t [ListLanes-1:0] expect_upper;
  llr_word_t [ListLanes-1:0] expect_lower_e;
  llr_word_t [ListLanes-1:0] expect_upper_e;
  logic      [ListLanes-1:0] region_fits;
  logic      [ListLanes-1:0] fits_e;
  logic      [    Paths-1:0] root_ok;

  function automatic llr_word_t channel_word(input logic half, input int unsigned first,
                                             input logic narrow);
    llr_word_t word;
    word = '0;
    if (first / Lanes < ChanGroups) word[Lanes-1:0] = channel_group[half][first/Lanes];
    if (!narrow && first / Lanes + 1 < ChanGroups) begin
      word[Pes-1:Lanes] = channel_group[half][first/Lanes+1];
    end
    return word;
  endfunction

  always_comb begin
    for (int unsigned list_lane = 0; list_lane < ListLanes; list_lane++) begin
      int unsigned size;
      int unsigned base;
      int unsigned chunk_first;
      size = 1 << n_log2_q;
      base = (two_path_q ? list_lane : 32'(lane_q)) * size;
      chunk_first = Pes * 32'(seq_ld_op.chunk);
      region_fits[list_lane] = base + size <= MaxN;
      if (size == Pes) begin
        expect_lower[list_lane] = channel_word(half_q, base, 1'b1);
        expect_upper[list_lane] = channel_word(half_q, base + size / 2, 1'b1);
      end else begin
        expect_lower[list_lane] = channel_word(half_q, base + chunk_first, 1'b0);
        expect_upper[list_lane] = channel_word(half_q, base + size / 2 + chunk_first, 1'b0);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned list_lane = 0; list_lane < ListLanes; list_lane++) begin
      if (seq_ld_op_valid && seq_ld_op_ready && seq_ld_op.root && !held_q[list_lane]) begin
        expect_lower_e[list_lane] <= expect_lower[list_lane];
        expect_upper_e[list_lane] <= expect_upper[list_lane];
        fits_e[list_lane]         <= region_fits[list_lane];
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      root_ok[slot] = fits_e[slot/2] && lane_lower[slot] === expect_lower_e[slot/2] &&
          lane_upper[slot] === expect_upper_e[slot/2];
    end
  end

  // At two paths slots 2g and 2g+1 take the words of region g, and at eight paths every slot
  // takes the start lane's region.
  a_root_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_e && op_root_e |-> (root_ok | slot_held) == '1);

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !ld_lm_node_valid);

  // CLONE COMMANDS
  // A placement arrives only while a step waits on an information node. The list manager's
  // checker holds the same rule on the ports.
  a_clone_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) lm_ld_clone_valid |-> node_wait_q);

  a_update_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(frozen_pending_q && lm_ld_clone_valid));

  // NODE EVENTS
  // The wait on a placement and the pending RATE0 update as the list manager sees them at the
  // ports. The list manager proof assumes a_node_after_clone and a_node_kind_size, and proves its
  // clone properties against this view.
  logic wait_hold_q;
  logic wait_port;
  logic frozen_port;

  assign wait_port   = (ld_lm_node_valid && ld_lm_node.kind != NODE_RATE0) || wait_hold_q;
  assign frozen_port = ld_lm_node_valid && ld_lm_node.kind == NODE_RATE0 && ld_lm_node.last_chunk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_hold_q <= 1'b0;
    end else begin
      wait_hold_q <= wait_port && !lm_ld_clone_valid && !crc_ld_start_valid && !lm_ld_stop_valid;
    end
  end

  a_wait_at_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_wait_q == wait_port && frozen_pending_q == frozen_port);

  // No node event reaches the list manager while a node waits for its placement.
  a_node_after_clone :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_port && !lm_ld_clone_valid |=> !ld_lm_node_valid);

  a_node_kind_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_lm_node_valid |-> (ld_lm_node.kind == NODE_RATE0) ||
      (ld_lm_node.kind == NODE_RATE1 && ld_lm_node.size_log2 <= NLog2W'(MaxFastLog2)) ||
      (ld_lm_node.kind == NODE_REP && ld_lm_node.size_log2 >= NLog2W'(1) &&
       ld_lm_node.size_log2 <= NLog2W'(MaxFastLog2)) ||
      (ld_lm_node.kind == NODE_SPC && ld_lm_node.size_log2 >= NLog2W'(2) &&
       ld_lm_node.size_log2 <= NLog2W'(MaxFastLog2)));

  // A node counts at most its frozen positions, all of a RATE0 node and one less than its size
  // at most for the others.
  a_node_frozen_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_lm_node_valid |-> (ld_lm_node.kind == NODE_RATE1) ? (ld_lm_node.frozen_count == '0) :
      (ld_lm_node.kind == NODE_SPC) ? (ld_lm_node.frozen_count <= FrozenCountW'(1)) :
      (ld_lm_node.kind == NODE_REP) ?
      (ld_lm_node.frozen_count < (FrozenCountW'(1) << ld_lm_node.size_log2)) :
      (ld_lm_node.frozen_count <= (FrozenCountW'(1) << ld_lm_node.size_log2)));

  // STEPS
  a_op_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_ld_op_valid && !seq_ld_op_ready && !lm_ld_stop_valid && !crc_ld_start_valid |=>
      seq_ld_op_valid && $stable(
      seq_ld_op
  ));

  a_exec_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(exec_e));

  // The slots of an unused or ended lane read stage words that may never have been written since
  // reset, so only running slots must carry known node LLRs.
  logic [Paths-1:0] node_slot_known;

  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      node_slot_known[slot] = slot_held[slot] || !$isunknown(ld_lm_node.llr[slot]);
    end
  end

  a_node_known :
  assert property (@(posedge clk) disable iff (!rst_n) ld_lm_node_valid |-> !$isunknown(
      {ld_lm_node.kind, ld_lm_node.size_log2, ld_lm_node.first, ld_lm_node.last,
       ld_lm_node.last_chunk}
  ) && node_slot_known == '1);

  // A bank read must never meet a write of the same word, because the bank returns old data.
  a_bank_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_re && (bank_we != '0) |-> bank_waddr != bank_raddr);

  // POINTER SHARING
  // Every stage write takes a new stamp. A shadow pointer carries the slot and stamp of the data
  // it was set to, and is copied with them on a clone. A lane must read through the same slot,
  // and that slot's stage must still hold the stamped data, so no shared stage is overwritten
  // while a pointer still needs it. A node's own stage is stamped too, although no pointer is
  // moved to it, so a later read of it through an older pointer fails.
  logic writes_node_stage;
  assign writes_stage = exec_e && !op_leaf_e && op_chunk_e == '0;
  assign writes_node_stage = exec_e && op_leaf_e && op_chunk_e == '0;
  assign parent_stage = op_stage_e + 1'b1;

  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      shadow_slot_source[slot] = shadow_slot_q[slot];
      shadow_gen_source[slot]  = shadow_gen_q[slot];
      if (update_valid && !slot_held[slot]) begin
        for (int unsigned source = 0; source < Paths; source++) begin
          if (lm_ld_clone_source[slot][source]) begin
            shadow_slot_source[slot] = shadow_slot_q[source];
            shadow_gen_source[slot]  = shadow_gen_q[source];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q       <= '0;
      written_gen_q <= '0;
      shadow_slot_q <= '0;
      shadow_gen_q  <= {(Paths * PtrStages) {GenNone}};
    end else if (crc_ld_start_valid) begin
      shadow_gen_q <= {(Paths * PtrStages) {GenNone}};
    end else begin
      shadow_slot_q <= shadow_slot_source;
      shadow_gen_q  <= shadow_gen_source;
      if (writes_stage || writes_node_stage) stamp_q <= stamp_q + 1'b1;
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        for (int unsigned stage = 1; stage <= PtrStages; stage++) begin
          if (writes_node_stage && op_stage_e == NLog2W'(stage) && !slot_held[slot]) begin
            written_gen_q[slot][stage] <= stamp_q;
          end
          if (writes_stage && op_stage_e == NLog2W'(stage) && !slot_held[slot]) begin
            written_gen_q[slot][stage] <= stamp_q;
            shadow_slot_q[slot][stage] <= PathW'(slot);
            shadow_gen_q[slot][stage]  <= stamp_q;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Paths; lane++) begin
      logic [Paths-1:0] read_onehot;
      lane_ok[lane] = 1'b1;
      read_onehot   = '0;
      for (int unsigned source = 0; source < Paths; source++) begin
        if (lm_ld_clone_source[lane][source]) read_onehot |= parent_pointer_e[source];
      end
      for (int unsigned stage = 1; stage <= PtrStages; stage++) begin
        if (parent_stage == NLog2W'(stage)) begin
          lane_ok[lane] = (shadow_gen_source[lane][stage] != GenNone) &&
              (pointer_source[lane][stage] == shadow_slot_source[lane][stage]) &&
              (written_gen_q[shadow_slot_source[lane][stage]][stage] ==
               shadow_gen_source[lane][stage]) &&
              (read_onehot == Paths'(1) << shadow_slot_source[lane][stage]);
        end
      end
    end
  end

  // A held lane computes on stale operands, and nothing of it is stored.
  a_pointer_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_e && !op_root_e |-> (lane_ok | slot_held) == '1);

  // A pointer whose entry still holds the stamped data names that entry.
  logic pointers_held;

  always_comb begin
    pointers_held = 1'b1;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      for (int unsigned stage = 1; stage <= PtrStages; stage++) begin
        if (shadow_gen_q[slot][stage] != GenNone &&
            written_gen_q[shadow_slot_q[slot][stage]][stage] == shadow_gen_q[slot][stage] &&
            pointer_q[slot][stage] != shadow_slot_q[slot][stage]) begin
          pointers_held = 1'b0;
        end
      end
    end
  end

  a_pointer_held :
  assert property (@(posedge clk) disable iff (!rst_n) pointers_held);

  // A two-path lane is a decode of its own, so its pointers name its own two slots.
  logic pointer_in_lane;

  always_comb begin
    pointer_in_lane = 1'b1;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      for (int unsigned stage = 1; stage <= PtrStages; stage++) begin
        if (32'(pointer_q[slot][stage]) / 2 != slot / 2) pointer_in_lane = 1'b0;
      end
    end
  end

  a_pointer_in_lane :
  assert property (@(posedge clk) disable iff (!rst_n) two_path_q |-> pointer_in_lane);

  a_pointer_range :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pointer_q));

  // PARTIAL SUMS
  // Without an update a g step must read each slot's own stored sums, which the datapath rebuilds
  // from the last node's combine and decision rather than reading them directly.
  logic [Paths-1:0] beta_stored_ok;

  always_comb begin
    for (int unsigned lane = 0; lane < Paths; lane++) begin
      logic [Pes-1:0] stored;
      int unsigned first;
      stored = '0;
      first  = 0;
      for (int unsigned level = 0; level < MaxNLog2; level++) begin
        if (op_stage_e == NLog2W'(level)) begin
          first = (1 << level) - 1;
          if (level >= $clog2(Pes)) first += Pes * int'(op_chunk_e);
          for (int unsigned bit_index = 0; bit_index < Pes; bit_index++) begin
            if (bit_index < (1 << level)) stored[bit_index] = beta_q[lane][first+bit_index];
          end
        end
      end
      beta_stored_ok[lane] = (lane_beta[lane] === stored);
    end
  end

  a_beta_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_e && op_g_e && !update_valid |-> (beta_stored_ok | slot_held) == '1);

endmodule

bind rwb_list_decoder rwb_list_decoder_chk u_rwb_list_decoder_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .crc_ld_start_valid   (crc_ld_start_valid),
    .crc_ld_start_n_log2  (crc_ld_start_n_log2),
    .crc_ld_start_half    (crc_ld_start_half),
    .crc_ld_start_two_path(crc_ld_start_two_path),
    .crc_ld_start_lane    (crc_ld_start_lane),
    .lm_ld_lane_hold      (lm_ld_lane_hold),
    .lm_ld_stop_valid     (lm_ld_stop_valid),
    .lm_ld_clone_valid    (lm_ld_clone_valid),
    .lm_ld_clone_source   (lm_ld_clone.source),
    .ld_lm_node_valid     (ld_lm_node_valid),
    .ld_lm_node           (ld_lm_node),
    .seq_ld_op_valid      (seq_ld_op_valid),
    .seq_ld_op_ready      (seq_ld_op_ready),
    .seq_ld_op            (seq_ld_op),
    .exec_e               (exec_e),
    .op_leaf_e            (op_e.leaf),
    .op_root_e            (op_e.root),
    .op_g_e               (op_e.g),
    .op_stage_e           (op_e.stage),
    .op_chunk_e           (op_e.chunk),
    .node_wait_q          (node_wait_q),
    .frozen_pending_q     (frozen_pending_q),
    .update_valid         (update_valid),
    .pointer_q            (pointer_q),
    .pointer_source       (pointer_source),
    .parent_pointer_e     (parent_pointer_e),
    .bank_we              (bank_we),
    .bank_waddr           (bank_waddr),
    .bank_re              (bank_re),
    .bank_raddr           (bank_raddr),
    .beta_q               (beta_q),
    .decision_q           (decision_q),
    .lane_beta            (lane_beta),
    .root_lower_word_r    (root_lower_word_r),
    .root_upper_word_r    (root_upper_word_r),
    .channel_group        (channel_group),
    .lane_lower           (lane_lower),
    .lane_upper           (lane_upper),
    .small_word           (small_word),
    .root_lower_e         (root_lower_e),
    .root_upper_e         (root_upper_e)
);
