// List decoder alone, with the list manager's clone commands free under their contract.
module rwb_list_pointer_env
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     start_valid,
    input logic        [NLog2W-1:0] start_n_log2,
    input logic                     start_slot,
    input logic                     node_valid,
    input node_entry_t              program_entry,
    input logic                     stop_valid,
    input logic                     clone_valid,
    input clone_cmd_t               clone
);

  localparam int unsigned PtrStages = MaxNLog2 - 1;
  localparam int unsigned QueueDepth = 4;

  // EIGHT-PATH TIE-OFFS
  logic                 start_half;
  logic                 start_two_path;
  logic [ListLaneW-1:0] start_lane;
  logic [ListLanes-1:0] lane_hold;

  assign start_half     = 1'b0;
  assign start_two_path = 1'b0;
  assign start_lane     = '0;
  assign lane_hold      = '0;

`include "rwb_list_pointer_decoder.svh"

`include "rwb_list_pointer_walk.svh"

  // PROOF AIDS
  // Every stage is written for all eight slots at once, so its shadow bit is the same in every
  // slot. The walk aids then follow the step in execute, the step in the read stage, the
  // sequencer's open node and the queued nodes, each with the stages it will read, as they stand
  // once the steps ahead of it have run.
  logic [PtrStages:1] current;
  logic [PtrStages:1] current_after_exec;
  logic [PtrStages:1] current_after_read;
  logic [     PosW:0] walk_first;
  logic               current_uniform;
  logic               queue_ok;
  logic               parent_ok;

  assign current = current_q[0];

  // A step after the first chunk of its stage writes the slots' own entries again, which needs
  // the stage's shadows on them. A clone may move them while a node waits.
  logic [PtrStages:1] own;
  logic [PtrStages:1] own_after_exec;
  logic [PtrStages:1] own_after_read;

  always_comb begin
    for (int unsigned stage = 1; stage <= PtrStages; stage++) begin
      own[stage] = 1'b1;
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        if (shadow_slot_q[slot][stage] != PathW'(slot)) own[stage] = 1'b0;
      end
    end
  end

  assign own_after_exec = (u_list_decoder.node_wait_q ? '0 : own) | (op_valid_e ? owned(
      op_e.stage, op_e.chunk, op_e.leaf
  ) : '0);
  assign own_after_read = own_after_exec | (read_valid ? owned(
      read_op.stage, read_op.chunk, read_op.leaf
  ) : '0);
  assign current_after_exec = op_valid_e ? after_step(
      current, op_e.stage, op_e.chunk, op_e.leaf
  ) : current;
  assign current_after_read = read_valid ? after_step(
      current_after_exec, read_op.stage, read_op.chunk, read_op.leaf
  ) : current_after_exec;
  assign walk_first = (queue_count_q != '0) ? {1'b0, queue_q[queue_head_q].first} : next_first_q;

  always_comb begin
    current_uniform = 1'b1;
    for (int unsigned slot = 1; slot < Paths; slot++) begin
      if (current_q[slot] != current_q[0]) current_uniform = 1'b0;
    end
  end

  always_comb begin
    queue_ok = 1'b1;
    for (int unsigned place = 0; place < QueueDepth; place++) begin
      node_desc_t entry;
      logic [PosW:0] follower;
      entry = queue_q[2'(queue_head_q+place)];
      follower = (place + 1 < queue_count_q) ? {1'b0, queue_q[2'(queue_head_q + place + 1)].first} :
          next_first_q;
      if (place < queue_count_q) begin
        if (!node_shape(
                entry, n_log2
            ) || node_end(
                entry
            ) != follower || entry.entry_stage != entry_stage(
                {1'b0, entry.first}, n_log2
            )) begin
          queue_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    parent_ok = 1'b1;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      for (int unsigned stage = 1; stage <= PtrStages; stage++) begin
        if (op_e.stage + 1'b1 == NLog2W'(stage) &&
            parent_pointer_e[slot] != Paths'(1) << pointer_q[slot][stage]) begin
          parent_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      f_code_size :
      assert (n_log2 >= NLog2W'(MinNLog2) && n_log2 <= NLog2W'(MaxNLog2) &&
              u_list_decoder.n_log2_q == n_log2);
      f_current_uniform : assert (current_uniform);
      f_current_in_code : assert ((current & ~needed('0, '0, 1'b1, n_log2)) == '0);
      f_pointers_held : assert (u_list_decoder.u_list_decoder_props.pointers_held);
      f_wait_tracked : assert (u_list_decoder.node_wait_q == u_clone_contract.waiting);
      f_queue_bounded :
      assert (queue_count_q + 3'(dec_cc_node_req_valid) +
              3'(u_list_decoder.u_node_sequencer.node_pending_q) <= 3'(QueueDepth) &&
              u_list_decoder.u_node_sequencer.queue_tail_q == 2'(queue_head_q + queue_count_q));
      f_queue_nodes : assert (queue_ok);
      if (u_list_decoder.node_wait_q) begin
        f_wait_first_chunk :
        assert (op_valid_e ? op_e.chunk == '0 : read_valid ? read_op.chunk == '0 : !node_open_q);
      end
      if (u_list_decoder.frozen_pending_q) begin
        f_frozen_first_chunk :
        assert (op_valid_e ? op_e.chunk == '0 : read_valid ? read_op.chunk == '0 : !node_open_q);
      end
      if (op_valid_e && op_e.leaf && op_e.last_chunk) begin
        f_exec_node_end : assert (read_valid ? read_op.chunk == '0 : !node_open_q);
      end
      if (read_valid && read_op.leaf && read_op.last_chunk) f_read_node_end : assert (!node_open_q);
      if (op_valid_e) begin
        f_exec_shape : assert (op_shape(op_e, n_log2));
        f_exec_current :
        assert ((needed(
            op_e.stage, op_e.chunk, op_e.leaf, n_log2
        ) & ~current) == '0 && (stale(
            op_e.stage, op_e.chunk, op_e.leaf
        ) & current) == '0 && (own_needed(
            op_e.stage, op_e.chunk, op_e.leaf
        ) & ~own) == '0);
        if (!op_e.root) f_parent_pointer : assert (parent_ok);
      end
      if (read_valid) begin
        f_read_shape : assert (op_shape(read_op, n_log2));
        f_read_current :
        assert ((needed(
            read_op.stage, read_op.chunk, read_op.leaf, n_log2
        ) & ~current_after_exec) == '0 && (stale(
            read_op.stage, read_op.chunk, read_op.leaf
        ) & current_after_exec) == '0 && (own_needed(
            read_op.stage, read_op.chunk, read_op.leaf
        ) & ~own_after_exec) == '0);
      end
      if (node_open_q) begin
        f_walk_shape :
        assert (node_shape(
            node_q, n_log2
        ) && node_end(
            node_q
        ) == walk_first && step_stage_q >= node_q.size_log2 && step_stage_q < n_log2 &&
            step_chunk_q <= chunk_last(
            step_stage_q
        ));
        f_walk_current :
        assert ((needed(
            step_stage_q, step_chunk_q, step_stage_q == node_q.size_log2, n_log2
        ) & ~current_after_read) == '0 && (stale(
            step_stage_q, step_chunk_q, step_stage_q == node_q.size_log2
        ) & current_after_read) == '0 && (own_needed(
            step_stage_q, step_chunk_q, step_stage_q == node_q.size_log2
        ) & ~own_after_read) == '0);
      end else if (more_nodes) begin
        f_next_node_current :
        assert ((needed(
            entry_stage(walk_first, n_log2), '0, 1'b1, n_log2
        ) & ~current_after_read) == '0);
      end
    end
  end

  // REACHABILITY
  // A clone on a full list moves some slot onto another path's pointers and frees the slot that
  // no path names any more.
  logic [Paths-1:0] sources_named;
  logic             clone_frees_slot;
  logic [      3:0] clones_q;

  always_comb begin
    sources_named = '0;
    for (int unsigned slot = 0; slot < Paths; slot++) sources_named |= clone.source[slot];
    clone_frees_slot = clone_valid && sources_named != '1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clones_q <= '0;
    end else if (start_valid) begin
      clones_q <= '0;
    end else if (clone_valid && clones_q != '1) begin
      clones_q <= clones_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      f_clone_frees_slot : cover (clone_frees_slot && u_list_decoder.exec_e);
      f_second_clone_frees_slot : cover (clone_frees_slot && clones_q >= 4'd1);
      f_shared_read :
      cover (u_list_decoder.exec_e && !op_e.root && clones_q >= 4'd1 &&
             parent_pointer_e[0] == parent_pointer_e[1] && !clone_valid);
      f_chunked_read : cover (u_list_decoder.exec_e && !op_e.root && op_e.chunk != '0);
      f_bank_read_after_clone :
      cover (u_list_decoder.exec_e && !op_e.root && op_e.stage >= NLog2W'(5) &&
             (clone_valid || clones_q >= 4'd1));
    end
  end

endmodule
