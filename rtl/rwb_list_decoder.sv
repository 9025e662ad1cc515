// Eight path lanes of min-sum f and g over a pointer-shared LLR memory, one tree step per cycle.
module rwb_list_decoder
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CHANNEL WRITES
    input logic                              rr_dec_llr_valid,
    input logic                              rr_dec_llr_half,
    input logic [LlrWordAddrW-1:0]           rr_dec_llr_addr,
    input logic [       Lanes-1:0][LlrW-1:0] rr_dec_llr_data,

    // NODE PROGRAM
    output logic                         dec_cc_node_req_valid,
    output logic        [     SlotW-1:0] dec_cc_node_req_slot,
    output logic        [NodeIndexW-1:0] dec_cc_node_req_index,
    input  logic                         cc_dec_node_valid,
    input  node_entry_t                  cc_dec_node,

    // CONTROL
    input logic                 crc_ld_start_valid,
    input logic [   NLog2W-1:0] crc_ld_start_n_log2,
    input logic [    SlotW-1:0] crc_ld_start_slot,
    input logic                 crc_ld_start_half,
    input logic                 crc_ld_start_two_path,
    input logic [ListLaneW-1:0] crc_ld_start_lane,
    input logic                 lm_ld_stop_valid,
    input logic [ListLanes-1:0] lm_ld_lane_hold,

    // LIST MANAGER
    output logic        ld_lm_node_valid,
    output leaf_event_t ld_lm_node,
    input  logic        lm_ld_clone_valid,
    input  clone_cmd_t  lm_ld_clone
);

  localparam int unsigned PesLog2 = $clog2(Pes);
  localparam int unsigned SmallStages = 5;  // stages 1 to 5 sit in flops
  localparam int unsigned BankDepth = 7;
  localparam int unsigned BankAddrW = 3;
  localparam int unsigned ChanGroups = MaxN / Lanes;
  localparam int unsigned ChanWordW = $clog2(MaxN / Pes);
  localparam int unsigned BetaW = MaxN - 1;
  localparam int unsigned PtrStages = MaxNLog2 - 1;

  typedef logic [Pes-1:0][LlrW-1:0] llr_word_t;

  // Partial sums of stage s start at bit 2**s - 1.
  function automatic int unsigned beta_base(input int unsigned stage);
    return (1 << stage) - 1;
  endfunction

  // Stage 6 has one word per bank, stage 7 two and stage 8 four.
  function automatic logic [BankAddrW-1:0] bank_base(input logic [NLog2W-1:0] stage);
    case (stage)
      NLog2W'(6): return BankAddrW'(0);
      NLog2W'(7): return BankAddrW'(1);
      default:    return BankAddrW'(3);
    endcase
  endfunction

  // The result is a or b, negated when the other input is negative, so both negations are formed
  // beside the compare and none follows it. An input of -128 cannot come from rate recovery, and
  // its negation is clamped so that the result stays within the symmetric range.
  function automatic logic [LlrW-1:0] pe_f(input logic [LlrW-1:0] a, input logic [LlrW-1:0] b);
    logic [LlrW-1:0] negative_a;
    logic [LlrW-1:0] negative_b;
    logic [LlrW-1:0] magnitude_a;
    logic [LlrW-1:0] magnitude_b;
    negative_a  = (a == LlrW'(1 << (LlrW - 1))) ? LlrW'(LlrMax) : -a;
    negative_b  = (b == LlrW'(1 << (LlrW - 1))) ? LlrW'(LlrMax) : -b;
    magnitude_a = a[LlrW-1] ? -a : a;
    magnitude_b = b[LlrW-1] ? -b : b;
    if (magnitude_a < magnitude_b) return b[LlrW-1] ? negative_a : a;
    return a[LlrW-1] ? negative_b : b;
  endfunction

  function automatic logic [LlrW-1:0] saturate(input logic signed [LlrW:0] sum);
    if (sum > (LlrW + 1)'(LlrMax)) return LlrW'(LlrMax);
    if (sum < -(LlrW + 1)'(LlrMax)) return -LlrW'(LlrMax);
    return sum[LlrW-1:0];
  endfunction

  // Both results are formed and the partial sum picks one, because it settles last. The pick is
  // an AND-OR so that synthesis does not share one adder between them and put u in front of it.
  function automatic logic [LlrW-1:0] pe_g(input logic [LlrW-1:0] a, input logic [LlrW-1:0] b,
                                           input logic u);
    logic [LlrW-1:0] plus;
    logic [LlrW-1:0] minus;
    plus  = saturate($signed({b[LlrW-1], b}) + $signed({a[LlrW-1], a}));
    minus = saturate($signed({b[LlrW-1], b}) - $signed({a[LlrW-1], a}));
    return (minus & {LlrW{u}}) | (plus & {LlrW{!u}});
  endfunction

  // DECODE SETTINGS
  logic      [    NLog2W-1:0]                           n_log2_q;
  logic                                                 half_q;
  logic                                                 two_path_q;
  logic      [ ChanWordW-1:0]                           root_base_q;
  logic      [ ChanWordW-1:0]                           root_span_q;
  logic      [ ListLanes-1:0]                           hold_q;
  logic      [     Paths-1:0]                           slot_hold;

  // STEP PIPELINE
  logic                                                 seq_ld_op_valid;
  logic                                                 seq_ld_op_ready;
  tree_op_t                                             seq_ld_op;
  logic      [    NLog2W-1:0]                           read_stage_r;
  logic                                                 read_from_bank_r;
  logic                                                 read_hazard_r;
  logic                                                 op_valid_e;
  tree_op_t                                             op_e;
  logic                                                 exec_e;
  logic      [ SmallStages:0]                           parent_select_e     [Paths];
  logic                                                 node_wait_q;
  logic                                                 frozen_pending_q;
  logic                                                 node_end_e;
  logic      [      PosW-1:0]                           node_first_q;
  logic      [    NLog2W-1:0]                           node_size_q;

  // NODE UPDATE
  logic                                                 update_valid;
  logic      [     Paths-1:0][    Paths-1:0]            update_source;
  logic      [     Paths-1:0][      Pes-1:0]            update_decision;
  logic      [  MaxNLog2-1:0]                           update_stage_onehot;
  logic      [  MaxNLog2-1:0]                           update_stage_used;
  logic      [     BetaW-1:0]                           update_mask;
  logic      [       Pes-1:0]                           update_chunk_mask;
  logic      [     Paths-1:0][      Pes-1:0]            decision_q;
  logic      [     Paths-1:0][      Pes-1:0]            decision_now;

  // PATH STATE
  logic      [     Paths-1:0][  PtrStages:1][PathW-1:0] pointer_q;
  logic      [     Paths-1:0][  PtrStages:1][PathW-1:0] pointer_source;
  logic      [     Paths-1:0][  PtrStages:1][PathW-1:0] pointer_d;
  logic      [     Paths-1:0]                           pointer_en;
  logic      [     BetaW-1:0]                           beta_q              [Paths];
  logic      [     BetaW-1:0]                           beta_zero           [Paths];
  logic      [     BetaW-1:0]                           beta_source         [Paths];
  logic      [     BetaW-1:0]                           beta_effective      [Paths];
  logic      [       Pes-1:0]                           chunk_beta_zero     [Paths];

  // LLR STORAGE
  logic      [Lanes*LlrW-1:0]                           channel_group       [    2] [   ChanGroups];
  llr_word_t                                            small_word          [Paths] [1:SmallStages];
  llr_word_t                                            bank_rdata          [Paths] [            2];
  logic      [     Paths-1:0][          1:0]            bank_we;
  logic      [ BankAddrW-1:0]                           bank_waddr;
  logic      [ BankAddrW-1:0]                           bank_raddr;
  logic                                                 bank_re;

  // LANE DATAPATH
  logic      [ ListLanes-1:0][ChanWordW-1:0]            root_lower_word_r;
  logic      [ ListLanes-1:0][ChanWordW-1:0]            root_upper_word_r;
  llr_word_t [ ListLanes-1:0]                           root_lower_r;
  llr_word_t [ ListLanes-1:0]                           root_upper_r;
  llr_word_t [ ListLanes-1:0]                           root_lower_e;
  llr_word_t [ ListLanes-1:0]                           root_upper_e;
  llr_word_t                                            lane_upper          [Paths];
  llr_word_t                                            slot_lower_e        [Paths];
  llr_word_t                                            slot_upper_e        [Paths];
  llr_word_t                                            source_lower_e      [Paths];
  llr_word_t                                            source_upper_e      [Paths];
  logic      [     Paths-1:0][    Paths-1:0]            parent_pointer_r;
  logic      [     Paths-1:0]                           slot_read_r;
  logic      [     Paths-1:0][    Paths-1:0]            parent_pointer_e;
  llr_word_t                                            lane_lower          [Paths];
  logic      [       Pes-1:0]                           lane_beta           [Paths];
  llr_word_t                                            lane_out            [Paths];
  logic                                                 chunk_upper_bank;
  logic      [ BankAddrW-1:0]                           bank_offset;

  // SETTINGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_log2_q <= NLog2W'(MinNLog2);
      half_q   <= 1'b0;
    end else if (crc_ld_start_valid) begin
      n_log2_q <= crc_ld_start_n_log2;
      half_q   <= crc_ld_start_half;
    end
  end

  // ROOT OFFSETS
  // Lane g of a two-path decode reads its root at LLR g * N of the half, and an eight-path decode
  // reads every slot's root at lane * N through lane 0. The base is a multiple of N/32 words
  // while a root chunk stays below N/64, so lane 0 forms its word addresses with OR.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      two_path_q  <= 1'b0;
      root_base_q <= '0;
      root_span_q <= '0;
    end else if (crc_ld_start_valid) begin
      two_path_q <= crc_ld_start_two_path;
      root_base_q <= crc_ld_start_two_path ? '0 :
          ChanWordW'(crc_ld_start_lane) << (crc_ld_start_n_log2 - NLog2W'(PesLog2));
      root_span_q <= '0;
      if (crc_ld_start_n_log2 > NLog2W'(PesLog2)) begin
        root_span_q <= ChanWordW'(1 << (crc_ld_start_n_log2 - NLog2W'(PesLog2 + 1)));
      end
    end
  end

  // LANE HOLD
  // An ended or unused lane stops writing from the cycle after its hold rises, and a start frees
  // every lane again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else if (crc_ld_start_valid) begin
      hold_q <= '0;
    end else begin
      hold_q <= lm_ld_lane_hold;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) slot_hold[slot] = hold_q[slot/2];
  end

  // NODE SEQUENCER
  rwb_node_sequencer u_node_sequencer (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ld_seq_start_valid   (crc_ld_start_valid),
      .ld_seq_start_n_log2  (crc_ld_start_n_log2),
      .ld_seq_start_slot    (crc_ld_start_slot),
      .ld_seq_flush_valid   (lm_ld_stop_valid),
      .dec_cc_node_req_valid(dec_cc_node_req_valid),
      .dec_cc_node_req_slot (dec_cc_node_req_slot),
      .dec_cc_node_req_index(dec_cc_node_req_index),
      .cc_dec_node_valid    (cc_dec_node_valid),
      .cc_dec_node          (cc_dec_node),
      .seq_ld_op_valid      (seq_ld_op_valid),
      .seq_ld_op_ready      (seq_ld_op_ready),
      .seq_ld_op            (seq_ld_op)
  );

  // READ STAGE
  // Banked stages are read one cycle ahead. A step that reads the word written by the step now
  // executing waits a cycle, because the bank would return the old word. The stages do not share
  // words, so the address alone tells it, and in practice only a descent from stage 6 waits.
  assign read_stage_r = seq_ld_op.stage + 1'b1;
  assign read_from_bank_r = !seq_ld_op.root && (read_stage_r > NLog2W'(SmallStages));
  assign read_hazard_r = read_from_bank_r && exec_e && (op_e.stage > NLog2W'(SmallStages)) &&
      (bank_waddr == bank_raddr);
  assign seq_ld_op_ready = (!op_valid_e || exec_e) && !read_hazard_r && !lm_ld_stop_valid;
  assign bank_re = seq_ld_op_valid && seq_ld_op_ready && read_from_bank_r;
  assign bank_raddr = bank_base(read_stage_r) + BankAddrW'(seq_ld_op.chunk);

  // EXECUTE STAGE
  // A step after an information node waits here until the survivors are placed, and then runs
  // in the same cycle as the clone with the new pointers and partial sums bypassed to it.
  assign exec_e = op_valid_e && (!node_wait_q || lm_ld_clone_valid) && !lm_ld_stop_valid;

  // The operand select by parent stage is decoded on entry to execute, one copy for each slot,
  // because it fans out to every operand bit. A copy is cleared when no path reads its slot. The
  // copies then differ, so synthesis does not join them back into one heavily loaded register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parent_select_e <= '{default: '0};
    end else if (seq_ld_op_valid && seq_ld_op_ready) begin
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        parent_select_e[slot][0] <= slot_read_r[slot] && (read_stage_r > NLog2W'(SmallStages));
        for (int unsigned stage = 1; stage <= SmallStages; stage++) begin
          parent_select_e[slot][stage] <= slot_read_r[slot] && (read_stage_r == NLog2W'(stage));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_e <= 1'b0;
    end else if (crc_ld_start_valid || lm_ld_stop_valid) begin
      op_valid_e <= 1'b0;
    end else if (!op_valid_e || exec_e) begin
      op_valid_e <= seq_ld_op_valid && seq_ld_op_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_ld_op_valid && seq_ld_op_ready) op_e <= seq_ld_op;
  end

  assign node_end_e = exec_e && op_e.leaf && op_e.last_chunk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_wait_q      <= 1'b0;
      frozen_pending_q <= 1'b0;
    end else if (crc_ld_start_valid || lm_ld_stop_valid) begin
      node_wait_q      <= 1'b0;
      frozen_pending_q <= 1'b0;
    end else begin
      node_wait_q      <= (node_end_e && op_e.node.kind != NODE_RATE0) ||
          (node_wait_q && !lm_ld_clone_valid);
      frozen_pending_q <= node_end_e && op_e.node.kind == NODE_RATE0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_first_q <= '0;
      node_size_q  <= '0;
    end else if (node_end_e) begin
      node_first_q <= op_e.node.first;
      node_size_q  <= op_e.node.size_log2;
    end
  end

  // NODE UPDATE
  // Every node updates the partial sums in the cycle after it, a RATE0 node with zeros in place
  // and an information node with the survivors' sources and bits.
  assign update_valid = frozen_pending_q || lm_ld_clone_valid;

  assign update_source = lm_ld_clone.source;
  assign update_decision = lm_ld_clone.decision;

  // The node completes every node it is the last part of, up to the first stage where its path
  // turned left, and that stage takes the combined partial sums. Stages below the node's own
  // hold sums of earlier nodes and take no part.
  always_comb begin
    for (int unsigned stage = 0; stage < MaxNLog2; stage++) begin
      update_stage_used[stage]   = (NLog2W'(stage) >= node_size_q);
      update_stage_onehot[stage] = update_stage_used[stage] && !node_first_q[stage];
      for (int unsigned below = 0; below < stage; below++) begin
        if (NLog2W'(below) >= node_size_q) update_stage_onehot[stage] &= node_first_q[below];
      end
    end
  end

  // One chunk of partial sums at the child stage of a step
  function automatic logic [Pes-1:0] beta_chunk(
      input logic [BetaW-1:0] beta, input logic [NLog2W-1:0] stage, input logic [ChunkW-1:0] chunk);
    logic [Pes-1:0] bits;
    bits = '0;
    for (int unsigned level = 0; level < MaxNLog2; level++) begin
      if (stage == NLog2W'(level)) begin
        if (level < PesLog2) begin
          for (int unsigned bit_index = 0; bit_index < (1 << level); bit_index++) begin
            bits[bit_index] = beta[beta_base(level)+bit_index];
          end
        end else begin
          for (int unsigned bit_index = 0; bit_index < Pes; bit_index++) begin
            bits[bit_index] = beta[beta_base(level)+Pes*int'(chunk)+bit_index];
          end
        end
      end
    end
    return bits;
  endfunction

  always_comb begin
    update_mask = '0;
    for (int unsigned stage = 0; stage < MaxNLog2; stage++) begin
      if (update_stage_onehot[stage]) begin
        for (int unsigned bit_index = 0; bit_index < (1 << stage); bit_index++) begin
          update_mask[beta_base(stage)+bit_index] = 1'b1;
        end
      end
    end
  end

  assign update_chunk_mask = beta_chunk(update_mask, op_e.stage, op_e.chunk);

  // The node's bits enter every bit of the combined partial sums, repeated with the node's period,
  // so each source path is combined with zero bits ahead of the clone select and the selected
  // sums take the decision in one XOR. This keeps the XOR tree off the clone path. beta_zero
  // always holds the last node's update, and once that update is stored, XOR with decision_q
  // gives beta_q back, so the step operands need no select on update_valid.
  for (genvar source = 0; source < Paths; source++) begin : g_path_combine
    logic [MaxN/2-1:0] combined[MaxNLog2];

    // COMBINE PARTIAL SUMS
    // Bit i of the sums at stage t takes bit i mod 2**k of stage k for every k below t where bit
    // k of i is 0. Each bit is written as one XOR reduction so that it becomes a tree, not the
    // ripple of the stage-by-stage form.
    always_comb begin
      for (int unsigned stage = 0; stage < MaxNLog2; stage++) begin
        combined[stage] = '0;
        for (int unsigned bit_index = 0; bit_index < (1 << stage); bit_index++) begin
          logic [MaxNLog2-1:0] terms;
          terms = '0;
          for (int unsigned below = 0; below < stage; below++) begin
            if (!bit_index[below] && update_stage_used[below]) begin
              terms[below] = beta_q[source][beta_base(below)+(bit_index%(1<<below))];
            end
          end
          combined[stage][bit_index] = ^terms;
        end
      end
    end

    always_comb begin
      beta_zero[source] = beta_q[source];
      for (int unsigned stage = 0; stage < MaxNLog2; stage++) begin
        if (update_stage_onehot[stage]) begin
          for (int unsigned bit_index = 0; bit_index < (1 << stage); bit_index++) begin
            beta_zero[source][beta_base(stage)+bit_index] = combined[stage][bit_index];
          end
        end
      end
    end

    assign chunk_beta_zero[source] = beta_chunk(beta_zero[source], op_e.stage, op_e.chunk);
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      if (update_valid && !slot_hold[slot]) decision_q[slot] <= update_decision[slot];
    end
  end

  // Decided bits spread over every stage, bit i of a stage taking bit i mod 32
  function automatic logic [BetaW-1:0] spread(input logic [Pes-1:0] bits);
    logic [BetaW-1:0] wide;
    for (int unsigned stage = 0; stage < MaxNLog2; stage++) begin
      for (int unsigned bit_index = 0; bit_index < (1 << stage); bit_index++) begin
        wide[beta_base(stage)+bit_index] = bits[bit_index%Pes];
      end
    end
    return wide;
  endfunction

  assign decision_now = update_valid ? update_decision : decision_q;

  for (genvar slot = 0; slot < Paths; slot++) begin : g_path_state
    always_comb begin
      beta_source[slot] = '0;
      for (int unsigned source = 0; source < Paths; source++) begin
        beta_source[slot] |= beta_zero[source] & {BetaW{update_source[slot][source]}};
      end
      beta_effective[slot] = beta_source[slot] ^ (update_mask & spread(update_decision[slot]));
    end

    always_ff @(posedge clk) begin
      if (update_valid && !slot_hold[slot]) beta_q[slot] <= beta_effective[slot];
    end

    // POINTERS
    always_comb begin
      pointer_source[slot] = '0;
      for (int unsigned source = 0; source < Paths; source++) begin
        pointer_source[slot] |=
            pointer_q[source] & {(PtrStages * PathW) {update_source[slot][source]}};
      end
    end

    always_comb begin
      pointer_d[slot] = pointer_source[slot];
      for (int unsigned stage = 1; stage <= PtrStages; stage++) begin
        if (exec_e && op_e.stage == NLog2W'(stage)) pointer_d[slot][stage] = PathW'(slot);
      end
    end

    assign pointer_en[slot] = crc_ld_start_valid ||
        ((update_valid || (exec_e && !op_e.leaf)) && !slot_hold[slot]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pointer_q[slot] <= {PtrStages{PathW'(slot)}};
      end else if (pointer_en[slot]) begin
        pointer_q[slot] <= crc_ld_start_valid ? {PtrStages{PathW'(slot)}} : pointer_d[slot];
      end
    end
  end

  // CHANNEL BUFFER
  // Each half is an array of its own, under the flop array limit.
  for (genvar half = 0; half < 2; half++) begin : g_channel_half
    logic [Lanes*LlrW-1:0] channel_q[ChanGroups];

    always_ff @(posedge clk) begin
      if (rr_dec_llr_valid && rr_dec_llr_half == half[0]) begin
        channel_q[rr_dec_llr_addr] <= rr_dec_llr_data;
      end
    end

    for (genvar group = 0; group < ChanGroups; group++) begin : g_group
      assign channel_group[half][group] = channel_q[group];
    end
  end

  // The root pairs value i with value i + N/2, so the upper word sits N/64 words further on.
  // Its operands are read in the read stage, as the banks are.
  // Lanes 1 to 3 read only in two-path decodes of N = 256 and below, each within its own region,
  // so their word muxes are written over the few words they can reach. N = 256 has lane 1 only.
  assign root_lower_word_r[0] = {1'b0, seq_ld_op.chunk} | root_base_q;
  assign root_upper_word_r[0] = root_lower_word_r[0] | root_span_q;

  for (genvar list_lane = 1; list_lane < ListLanes; list_lane++) begin : g_lane_word
    always_comb begin
      case (n_log2_q)
        NLog2W'(PesLog2): begin
          root_lower_word_r[list_lane] = ChanWordW'(list_lane);
          root_upper_word_r[list_lane] = ChanWordW'(list_lane);
        end
        NLog2W'(PesLog2 + 1): begin
          root_lower_word_r[list_lane] = ChanWordW'(2 * list_lane);
          root_upper_word_r[list_lane] = ChanWordW'(2 * list_lane + 1);
        end
        NLog2W'(PesLog2 + 2): begin
          root_lower_word_r[list_lane] = ChanWordW'(4 * list_lane) | ChanWordW'(seq_ld_op.chunk[0]);
          root_upper_word_r[list_lane] = ChanWordW'(4 * list_lane + 2) |
              ChanWordW'(seq_ld_op.chunk[0]);
        end
        default: begin
          root_lower_word_r[list_lane] = ChanWordW'(8) | ChanWordW'(seq_ld_op.chunk[1:0]);
          root_upper_word_r[list_lane] = ChanWordW'(12) | ChanWordW'(seq_ld_op.chunk[1:0]);
        end
      endcase
    end
  end

  for (genvar list_lane = 0; list_lane < ListLanes; list_lane++) begin : g_root
    always_comb begin
      root_lower_r[list_lane] = {
        channel_group[half_q][{root_lower_word_r[list_lane], 1'b1}],
        channel_group[half_q][{root_lower_word_r[list_lane], 1'b0}]
      };
      root_upper_r[list_lane] = {
        channel_group[half_q][{root_upper_word_r[list_lane], 1'b1}],
        channel_group[half_q][{root_upper_word_r[list_lane], 1'b0}]
      };
      if (n_log2_q == NLog2W'(PesLog2)) begin
        root_lower_r[list_lane] = llr_word_t'(channel_group[half_q][{
          root_lower_word_r[list_lane], 1'b0
        }]);
        root_upper_r[list_lane] = llr_word_t'(channel_group[half_q][{
          root_lower_word_r[list_lane], 1'b1
        }]);
      end
    end

    always_ff @(posedge clk) begin
      if (seq_ld_op_valid && seq_ld_op_ready && seq_ld_op.root && !hold_q[list_lane]) begin
        root_lower_e[list_lane] <= (two_path_q || list_lane == 0) ? root_lower_r[list_lane] :
            root_lower_r[0];
        root_upper_e[list_lane] <= (two_path_q || list_lane == 0) ? root_upper_r[list_lane] :
            root_upper_r[0];
      end
    end
  end

  // SMALL STAGES
  for (genvar stage = 1; stage <= SmallStages; stage++) begin : g_small
    localparam int unsigned Values = 1 << stage;
    logic [Values-1:0][LlrW-1:0] stage_q[Paths];

    for (genvar slot = 0; slot < Paths; slot++) begin : g_slot
      always_ff @(posedge clk) begin
        if (exec_e && op_e.stage == NLog2W'(stage) && !slot_hold[slot]) begin
          stage_q[slot] <= lane_out[slot][Values-1:0];
        end
      end

      assign small_word[slot][stage] = llr_word_t'(stage_q[slot]);
    end
  end

  // BANKED STAGES
  // The lower half of a stage sits in bank 0 and the upper half in bank 1, so one step reads
  // both operands of a chunk in one cycle.
  always_comb begin
    case (op_e.stage)
      NLog2W'(6): begin
        chunk_upper_bank = op_e.chunk[0];
        bank_offset      = '0;
      end
      NLog2W'(7): begin
        chunk_upper_bank = op_e.chunk[1];
        bank_offset      = BankAddrW'(op_e.chunk[0]);
      end
      default: begin
        chunk_upper_bank = op_e.chunk[2];
        bank_offset      = BankAddrW'(op_e.chunk[1:0]);
      end
    endcase
  end

  assign bank_waddr = bank_base(op_e.stage) + bank_offset;

  for (genvar slot = 0; slot < Paths; slot++) begin : g_bank_slot
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      assign bank_we[slot][bank] = exec_e && (op_e.stage > NLog2W'(SmallStages)) &&
          (chunk_upper_bank == bank[0]) && !slot_hold[slot];

      rwb_ram_1r1w #(
          .DEPTH(BankDepth),
          .WIDTH(Pes * LlrW)
      ) u_bank (
          .clk  (clk),
          .we   (bank_we[slot][bank]),
          .waddr(bank_waddr),
          .wdata(lane_out[slot]),
          .re   (bank_re),
          .raddr(bank_raddr),
          .rdata(bank_rdata[slot][bank])
      );
    end
  end

  // OPERANDS BY SLOT
  // Operands of a small parent are its two halves, widened to a full word. The select is one-hot,
  // so it is written as a flat AND-OR rather than a chain of choices.
  for (genvar slot = 0; slot < Paths; slot++) begin : g_operands
    always_comb begin
      slot_lower_e[slot] = bank_rdata[slot][0] & {(Pes * LlrW) {parent_select_e[slot][0]}};
      slot_upper_e[slot] = bank_rdata[slot][1] & {(Pes * LlrW) {parent_select_e[slot][0]}};
      for (int unsigned stage = 1; stage <= SmallStages; stage++) begin
        for (int unsigned value = 0; value < (1 << (stage - 1)); value++) begin
          slot_lower_e[slot][value] |=
              small_word[slot][stage][value] & {LlrW{parent_select_e[slot][stage]}};
          slot_upper_e[slot][value] |=
              small_word[slot][stage][value+(1<<(stage-1))] & {LlrW{parent_select_e[slot][stage]}};
        end
      end
    end
  end

  // PARENT POINTERS
  // Each slot's pointer at the parent stage of the step entering execute is taken one-hot from
  // the pointers as they stand after this cycle, so execute needs only the clone source to find
  // it.
  always_comb begin
    parent_pointer_r = '0;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      parent_pointer_r[slot] = Paths'(1) << slot;
      for (int unsigned stage = 1; stage <= PtrStages; stage++) begin
        if (read_stage_r == NLog2W'(stage)) begin
          parent_pointer_r[slot] = Paths'(1) << pointer_d[slot][stage];
        end
      end
    end
  end

  always_comb begin
    slot_read_r = '0;
    for (int unsigned source = 0; source < Paths; source++) slot_read_r |= parent_pointer_r[source];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parent_pointer_e <= '0;
    end else if (seq_ld_op_valid && seq_ld_op_ready) begin
      parent_pointer_e <= parent_pointer_r;
    end
  end

  // SOURCE OPERANDS
  // Each path's operands are first taken at its own parent pointer, which settles early. The
  // clone select then picks among them as the last step, so it passes through one crossbar only.
  for (genvar source = 0; source < Paths; source++) begin : g_source
    always_comb begin
      source_lower_e[source] = '0;
      source_upper_e[source] = '0;
      for (int unsigned parent = 0; parent < Paths; parent++) begin
        source_lower_e[source] |=
            slot_lower_e[parent] & {(Pes * LlrW) {parent_pointer_e[source][parent]}};
        source_upper_e[source] |=
            slot_upper_e[parent] & {(Pes * LlrW) {parent_pointer_e[source][parent]}};
      end
    end
  end

  // LANES
  for (genvar lane = 0; lane < Paths; lane++) begin : g_lane
    always_comb begin
      lane_lower[lane] = '0;
      lane_upper[lane] = '0;
      if (op_e.root) begin
        lane_lower[lane] = root_lower_e[lane/2];
        lane_upper[lane] = root_upper_e[lane/2];
      end else begin
        for (int unsigned source = 0; source < Paths; source++) begin
          lane_lower[lane] |= source_lower_e[source] & {(Pes * LlrW) {update_source[lane][source]}};
          lane_upper[lane] |= source_upper_e[source] & {(Pes * LlrW) {update_source[lane][source]}};
        end
      end
    end

    // Partial sums of the left sibling, one chunk of the child stage. Between placements the
    // clone command is the identity, so the lane reads its own slot.
    always_comb begin
      lane_beta[lane] = '0;
      for (int unsigned source = 0; source < Paths; source++) begin
        lane_beta[lane] |= chunk_beta_zero[source] & {Pes{update_source[lane][source]}};
      end
      lane_beta[lane] ^= update_chunk_mask & decision_now[lane];
    end

    always_comb begin
      for (int unsigned pe = 0; pe < Pes; pe++) begin
        lane_out[lane][pe] = op_e.g ?
            pe_g(lane_lower[lane][pe], lane_upper[lane][pe], lane_beta[lane][pe]) :
            pe_f(lane_lower[lane][pe], lane_upper[lane][pe]);
      end
    end
  end

  // NODE EVENT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_lm_node_valid <= 1'b0;
    end else begin
      ld_lm_node_valid <= exec_e && op_e.leaf;
    end
  end

  always_ff @(posedge clk) begin
    if (exec_e && op_e.leaf) begin
      ld_lm_node.kind         <= op_e.node.kind;
      ld_lm_node.size_log2    <= op_e.node.size_log2;
      ld_lm_node.first        <= op_e.node.first;
      ld_lm_node.last         <= op_e.node.last;
      ld_lm_node.frozen_count <= op_e.node.frozen_count;
      ld_lm_node.last_chunk   <= op_e.last_chunk;
      for (int unsigned lane = 0; lane < Paths; lane++) ld_lm_node.llr[lane] <= lane_out[lane];
    end
  end

endmodule
