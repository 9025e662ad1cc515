  // STATE UNDER PROOF
  logic       [NLog2W-1:0]                         n_log2;
  logic                                            op_valid_e;
  tree_op_t                                        op_e;
  logic                                            read_valid;
  tree_op_t                                        read_op;
  logic                                            node_open_q;
  node_desc_t                                      node_q;
  logic       [NLog2W-1:0]                         step_stage_q;
  logic       [ChunkW-1:0]                         step_chunk_q;
  node_desc_t                                      queue_q          [QueueDepth];
  logic       [       1:0]                         queue_head_q;
  logic       [       2:0]                         queue_count_q;
  logic                                            more_nodes;
  logic       [    PosW:0]                         next_first_q;
  logic       [ Paths-1:0][PtrStages:1][PathW-1:0] pointer_q;
  logic       [ Paths-1:0][  Paths-1:0]            parent_pointer_e;
  logic       [ Paths-1:0][PtrStages:1]            current_q;
  logic       [ Paths-1:0][PtrStages:1][PathW-1:0] shadow_slot_q;

  assign n_log2           = u_list_decoder.u_node_sequencer.n_log2_q;
  assign op_valid_e       = u_list_decoder.op_valid_e;
  assign op_e             = u_list_decoder.op_e;
  assign read_valid       = u_list_decoder.seq_ld_op_valid;
  assign read_op          = u_list_decoder.seq_ld_op;
  assign node_open_q      = u_list_decoder.u_node_sequencer.node_open_q;
  assign node_q           = u_list_decoder.u_node_sequencer.node_q;
  assign step_stage_q     = u_list_decoder.u_node_sequencer.step_stage_q;
  assign step_chunk_q     = u_list_decoder.u_node_sequencer.step_chunk_q;
  assign queue_head_q     = u_list_decoder.u_node_sequencer.queue_head_q;
  assign queue_count_q    = u_list_decoder.u_node_sequencer.queue_count_q;
  assign next_first_q     = u_list_decoder.u_node_sequencer.u_node_sequencer_props.next_first_q;
  assign pointer_q        = u_list_decoder.pointer_q;
  assign parent_pointer_e = u_list_decoder.parent_pointer_e;
  assign current_q        = u_list_decoder.u_list_decoder_props.current_q;
  assign shadow_slot_q    = u_list_decoder.u_list_decoder_props.shadow_slot_q;

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_queue
    assign queue_q[entry] = u_list_decoder.u_node_sequencer.queue_q[entry];
  end

  // Nodes can still enter the queue until the program's last entry or a flush.
  assign more_nodes = queue_count_q != '0 || (!u_list_decoder.u_node_sequencer.program_done_q &&
      (u_list_decoder.u_node_sequencer.fetch_busy_q || dec_cc_node_req_valid ||
       u_list_decoder.u_node_sequencer.node_pending_q));

  // WALK ARITHMETIC
  function automatic logic [NLog2W-1:0] entry_stage(input logic [PosW:0] first,
                                                    input logic [NLog2W-1:0] n_log2_now);
    entry_stage = n_log2_now - 1'b1;
    if (first != '0) begin
      for (int bit_index = PosW; bit_index >= 0; bit_index--) begin
        if (first[bit_index]) entry_stage = NLog2W'(bit_index);
      end
    end
  endfunction

  function automatic logic [ChunkW-1:0] chunk_last(input logic [NLog2W-1:0] stage);
    chunk_last = (stage > NLog2W'(5)) ? ChunkW'((1 << (stage - NLog2W'(5))) - 1) : '0;
  endfunction

  function automatic logic [PtrStages:1] stage_bit(input logic [NLog2W-1:0] stage);
    stage_bit = '0;
    for (int unsigned level = 1; level <= PtrStages; level++) begin
      if (stage == NLog2W'(level)) stage_bit[level] = 1'b1;
    end
  endfunction

  // Stages a step reads on its way down: every stage above its own, and its own stage after the
  // first chunk of a step that is not a node's leaf.
  function automatic logic [PtrStages:1] needed(input logic [NLog2W-1:0] stage,
                                                input logic [ChunkW-1:0] chunk, input logic leaf,
                                                input logic [NLog2W-1:0] n_log2_now);
    for (int unsigned level = 1; level <= PtrStages; level++) begin
      needed[level] = (NLog2W'(level) > stage) && (NLog2W'(level) < n_log2_now);
    end
    if (chunk != '0 && !leaf) needed |= stage_bit(stage);
  endfunction

  // A node's own stage stays stale through the later chunks of its leaf step.
  function automatic logic [PtrStages:1] stale(input logic [NLog2W-1:0] stage,
                                               input logic [ChunkW-1:0] chunk, input logic leaf);
    stale = (chunk != '0 && leaf) ? stage_bit(stage) : '0;
  endfunction

  // Current stages after a step, which marks its stage current or, as a leaf, stale.
  function automatic logic [PtrStages:1] after_step(
      input logic [PtrStages:1] current, input logic [NLog2W-1:0] stage,
      input logic [ChunkW-1:0] chunk, input logic leaf);
    after_step = current;
    if (chunk == '0) after_step = leaf ? current & ~stage_bit(stage) : current | stage_bit(stage);
  endfunction

  // Stages that a step writes with the shadows on the slots' own entries
  function automatic logic [PtrStages:1] owned(input logic [NLog2W-1:0] stage,
                                               input logic [ChunkW-1:0] chunk, input logic leaf);
    owned = (chunk == '0 && !leaf) ? stage_bit(stage) : '0;
  endfunction

  function automatic logic [PtrStages:1] own_needed(
      input logic [NLog2W-1:0] stage, input logic [ChunkW-1:0] chunk, input logic leaf);
    own_needed = (chunk != '0 && !leaf) ? stage_bit(stage) : '0;
  endfunction

  function automatic logic op_shape(input tree_op_t op, input logic [NLog2W-1:0] n_log2_now);
    op_shape = op.stage < n_log2_now && op.node.size_log2 <= op.stage &&
        op.root == (op.stage + 1'b1 == n_log2_now) && op.leaf == (op.stage == op.node.size_log2) &&
        op.chunk <= chunk_last(op.stage) && op.last_chunk == (op.chunk == chunk_last(op.stage));
  endfunction

  function automatic logic [PosW:0] node_end(input node_desc_t node);
    node_end = {1'b0, node.first} + (PosW + 1)'(1 << node.size_log2);
  endfunction

  function automatic logic node_shape(input node_desc_t node, input logic [NLog2W-1:0] n_log2_now);
    node_shape = node.size_log2 < n_log2_now &&
        (node.first & PosW'((1 << node.size_log2) - 1)) == '0 &&
        node_end(node) <= (PosW + 1)'(1 << n_log2_now);
  endfunction
