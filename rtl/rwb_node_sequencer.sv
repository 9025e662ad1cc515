// Reads the node program and walks the decoding tree to each node with lockstep f and g steps.
module rwb_node_sequencer
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONTROL
    input logic              ld_seq_start_valid,
    input logic [NLog2W-1:0] ld_seq_start_n_log2,
    input logic [ SlotW-1:0] ld_seq_start_slot,
    input logic              ld_seq_flush_valid,

    // NODE PROGRAM
    output logic                         dec_cc_node_req_valid,
    output logic        [     SlotW-1:0] dec_cc_node_req_slot,
    output logic        [NodeIndexW-1:0] dec_cc_node_req_index,
    input  logic                         cc_dec_node_valid,
    input  node_entry_t                  cc_dec_node,

    // STEP OUTPUT
    output logic     seq_ld_op_valid,
    input  logic     seq_ld_op_ready,
    output tree_op_t seq_ld_op
);

  localparam int unsigned PesLog2 = $clog2(Pes);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueIndexW = 2;
  localparam int unsigned QueueCountW = 3;

  logic       [     NLog2W-1:0] n_log2_q;

  // PROGRAM FETCH STATE
  logic                         fetch_busy_q;
  logic       [ NodeIndexW-1:0] fetch_index_q;
  logic                         fetch_issue;
  logic                         node_pending_q;
  logic                         program_done_q;
  logic       [     NLog2W-1:0] answer_entry_stage;

  // NODE QUEUE
  node_desc_t                   queue_q            [QueueDepth];
  logic       [QueueIndexW-1:0] queue_head_q;
  logic       [QueueIndexW-1:0] queue_tail_q;
  logic       [QueueCountW-1:0] queue_count_q;
  logic                         queue_push;
  logic                         queue_pop;
  node_desc_t                   queue_push_desc;
  node_desc_t                   queue_head_desc;

  // STEP GENERATOR STATE
  logic                         node_open_q;
  node_desc_t                   node_q;
  logic       [     NLog2W-1:0] step_stage_q;
  logic       [     ChunkW-1:0] step_chunk_q;
  logic                         step_g_q;
  tree_op_t                     next_op;
  logic                         next_valid;
  logic                         next_take;
  logic       [     NLog2W-1:0] next_stage;
  logic       [     ChunkW-1:0] next_chunk_max;

  // Trailing zeros of a nonzero position, which is the stage where its path turns right.
  function automatic logic [NLog2W-1:0] trailing_zeros(input logic [PosW-1:0] position);
    logic [NLog2W-1:0] count;
    count = NLog2W'(PosW);
    for (int bit_index = PosW - 1; bit_index >= 0; bit_index--) begin
      if (position[bit_index]) count = NLog2W'(bit_index);
    end
    return count;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_log2_q <= NLog2W'(MinNLog2);
    end else if (ld_seq_start_valid) begin
      n_log2_q <= ld_seq_start_n_log2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_cc_node_req_slot <= '0;
    end else if (ld_seq_start_valid) begin
      dec_cc_node_req_slot <= ld_seq_start_slot;
    end
  end

  // PROGRAM FETCH
  // A request leaves on a registered port and its entry returns a cycle after that, so two can
  // be in flight. Requests run ahead of the last entry, and answers after it are dropped.
  assign fetch_issue = fetch_busy_q && !program_done_q && !ld_seq_flush_valid &&
      (queue_count_q + QueueCountW'(dec_cc_node_req_valid) + QueueCountW'(node_pending_q) <
       QueueCountW'(QueueDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_busy_q <= 1'b0;
    end else if (ld_seq_start_valid || ld_seq_flush_valid || fetch_issue) begin
      fetch_busy_q <= ld_seq_start_valid ||
          (!ld_seq_flush_valid && fetch_index_q != NodeIndexW'(MaxNodes - 1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_index_q <= '0;
    end else if (ld_seq_start_valid || fetch_issue) begin
      fetch_index_q <= ld_seq_start_valid ? '0 : fetch_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_cc_node_req_valid <= 1'b0;
      node_pending_q        <= 1'b0;
    end else if (ld_seq_start_valid || ld_seq_flush_valid) begin
      dec_cc_node_req_valid <= 1'b0;
      node_pending_q        <= 1'b0;
    end else begin
      dec_cc_node_req_valid <= fetch_issue;
      node_pending_q        <= dec_cc_node_req_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_cc_node_req_index <= '0;
    end else if (fetch_issue) begin
      dec_cc_node_req_index <= fetch_index_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      program_done_q <= 1'b0;
    end else if (ld_seq_start_valid || queue_push) begin
      program_done_q <= !ld_seq_start_valid && cc_dec_node.last;
    end
  end

  // NODE QUEUE
  assign queue_push = node_pending_q && cc_dec_node_valid && !program_done_q &&
      !ld_seq_flush_valid && !ld_seq_start_valid;

  assign answer_entry_stage = (cc_dec_node.first == '0) ? n_log2_q - 1'b1 : trailing_zeros(
      cc_dec_node.first
  );

  always_comb begin
    queue_push_desc              = '0;
    queue_push_desc.kind         = cc_dec_node.kind;
    queue_push_desc.size_log2    = cc_dec_node.size_log2;
    queue_push_desc.first        = cc_dec_node.first;
    queue_push_desc.entry_stage  = answer_entry_stage;
    queue_push_desc.last         = cc_dec_node.last;
    queue_push_desc.frozen_count = cc_dec_node.frozen_count;
  end

  assign queue_head_desc = queue_q[queue_head_q];

  always_ff @(posedge clk) begin
    if (queue_push) queue_q[queue_tail_q] <= queue_push_desc;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else if (ld_seq_start_valid || ld_seq_flush_valid) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else if (queue_push || queue_pop) begin
      queue_head_q  <= queue_head_q + QueueIndexW'(queue_pop);
      queue_tail_q  <= queue_tail_q + QueueIndexW'(queue_push);
      queue_count_q <= queue_count_q + QueueCountW'(queue_push) - QueueCountW'(queue_pop);
    end
  end

  // STEP GENERATOR
  // A node starts with g at its entry stage, or f at the top stage for position 0, and descends
  // with f to its own stage. The steps that write its own stage carry its LLRs out.
  always_comb begin
    next_op = '0;
    if (node_open_q) begin
      next_op.g     = step_g_q;
      next_op.stage = step_stage_q;
      next_op.chunk = step_chunk_q;
      next_op.node  = node_q;
    end else begin
      next_op.g     = (queue_head_desc.first != '0);
      next_op.stage = queue_head_desc.entry_stage;
      next_op.chunk = '0;
      next_op.node  = queue_head_desc;
    end
    next_op.leaf       = (next_op.stage == next_op.node.size_log2);
    next_op.root       = (next_op.stage + 1'b1 == n_log2_q);
    next_op.last_chunk = (next_op.chunk == next_chunk_max);
  end

  assign next_valid = node_open_q || (queue_count_q != '0);
  assign next_take = next_valid && (!seq_ld_op_valid || seq_ld_op_ready) && !ld_seq_flush_valid &&
      !ld_seq_start_valid;
  assign queue_pop = next_take && !node_open_q;
  // The chunk count is taken from the step's stage outside the step struct, so that no field
  // of the struct depends on another through this assign.
  assign next_stage = node_open_q ? step_stage_q : queue_head_desc.entry_stage;
  assign next_chunk_max = (next_stage > NLog2W'(PesLog2)) ?
      ChunkW'((1 << (next_stage - NLog2W'(PesLog2))) - 1) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_open_q <= 1'b0;
    end else if (ld_seq_start_valid || ld_seq_flush_valid || next_take) begin
      node_open_q <= !ld_seq_start_valid && !ld_seq_flush_valid &&
          !(next_op.last_chunk && next_op.leaf);
    end
  end

  always_ff @(posedge clk) begin
    if (next_take) begin
      node_q <= next_op.node;
      if (!next_op.last_chunk) begin
        step_stage_q <= next_op.stage;
        step_chunk_q <= next_op.chunk + 1'b1;
        step_g_q     <= next_op.g;
      end else begin
        step_stage_q <= next_op.stage - 1'b1;
        step_chunk_q <= '0;
        step_g_q     <= 1'b0;
      end
    end
  end

  // STEP REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_ld_op_valid <= 1'b0;
    end else if (ld_seq_start_valid || ld_seq_flush_valid) begin
      seq_ld_op_valid <= 1'b0;
    end else if (!seq_ld_op_valid || seq_ld_op_ready) begin
      seq_ld_op_valid <= next_take;
    end
  end

  always_ff @(posedge clk) begin
    if (next_take) seq_ld_op <= next_op;
  end

endmodule
