// List decoder alone at both list sizes, with the list manager's commands free under its contract.
module rwb_list_pointer_lanes_env
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     start_valid,
    input logic        [NLog2W-1:0] start_n_log2,
    input logic                     start_slot,
    input logic                     start_half,
    input logic                     start_two_path,
    input logic     [ListLaneW-1:0] start_lane,
    input logic     [ListLanes-1:0] lane_hold,
    input logic                     node_valid,
    input node_entry_t              program_entry,
    input logic                     stop_valid,
    input logic                     clone_valid,
    input clone_cmd_t               clone
);

  localparam int unsigned PtrStages = MaxNLog2 - 1;
  localparam int unsigned QueueDepth = 4;

`include "rwb_list_pointer_decoder.svh"

  // LANE CONTRACT
  // The manager's rules at two paths on its ports, as rwb_list_manager_chk checks them.
  localparam int unsigned LaneSlots = Paths / ListLanes;

  logic                 two_path_q;
  logic [ListLanes-1:0] hold_past_q;
  logic                 start_past_q;
  logic                 rst_past_q;
  logic                 clone_in_lane;
  logic [ListLanes-1:0] clone_held_identity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      two_path_q   <= 1'b0;
      start_past_q <= 1'b1;
    end else begin
      start_past_q <= start_valid;
      if (start_valid) two_path_q <= start_two_path;
    end
  end

  always_ff @(posedge clk) begin
    hold_past_q <= lane_hold;
    rst_past_q  <= rst_n;
  end

  always_comb begin
    clone_in_lane = 1'b1;
    clone_held_identity = '1;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      for (int unsigned source = 0; source < Paths; source++) begin
        if (clone.source[slot][source] && source / LaneSlots != slot / LaneSlots) begin
          clone_in_lane = 1'b0;
        end
      end
      if (clone.source[slot] != Paths'(1) << slot || clone.decision[slot] != '0) begin
        clone_held_identity[slot/LaneSlots] = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (!two_path_q && !start_valid) a_hold_two_path : assume (lane_hold == '0);
      if (rst_past_q && !start_past_q) begin
        a_lane_hold_stays : assume ((hold_past_q & ~lane_hold) == '0);
      end
      if (clone_valid && two_path_q) a_lane_clone_sources : assume (clone_in_lane);
      if (clone_valid) a_lane_held_identity : assume ((lane_hold & ~clone_held_identity) == '0);
    end
  end

`include "rwb_list_pointer_walk.svh"

  // PROOF AIDS
  // Every stage is written for all running slots at once, so its shadow bit is the same in every
  // running slot, and the first running slot stands for them. A held slot keeps its bits. The
  // walk aids then follow the step in execute, the step in the read stage, the sequencer's open
  // node and the queued nodes, each with the stages it will read, as they stand once the steps
  // ahead of it have run. They say nothing once every lane is held.
  logic [Paths-1:0]   slot_hold;
  logic               running;
  logic [PathW-1:0]   first_running;
  logic [PtrStages:1] current;
  logic [PtrStages:1] current_after_exec;
  logic [PtrStages:1] current_after_read;
  logic [     PosW:0] walk_first;
  logic               current_uniform;
  logic               queue_ok;
  logic               parent_ok;

  assign slot_hold = u_list_decoder.slot_hold;
  assign running   = slot_hold != '1;

  always_comb begin
    first_running = '0;
    for (int slot = Paths - 1; slot >= 0; slot--) begin
      if (!slot_hold[slot]) first_running = PathW'(slot);
    end
  end

  assign current = current_q[first_running];

  // A step after the first chunk of its stage writes the slots' own entries again, which needs
  // the stage's shadows on them. A clone may move them while a node waits.
  logic [PtrStages:1] own;
  logic [PtrStages:1] own_after_exec;
  logic [PtrStages:1] own_after_read;

  always_comb begin
    for (int unsigned stage = 1; stage <= PtrStages; stage++) begin
      own[stage] = 1'b1;
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        if (!slot_hold[slot] && shadow_slot_q[slot][stage] != PathW'(slot)) own[stage] = 1'b0;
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
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      if (!slot_hold[slot] && current_q[slot] != current) current_uniform = 1'b0;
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
        if (!slot_hold[slot] && op_e.stage + 1'b1 == NLog2W'(stage) &&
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
      f_current_in_code : assert (!running || (current & ~needed('0, '0, 1'b1, n_log2)) == '0);
      f_pointers_held : assert (u_list_decoder.u_list_decoder_props.pointers_held);
      f_wait_tracked : assert (u_list_decoder.node_wait_q == u_clone_contract.waiting);
      f_queue_bounded :
      assert (queue_count_q + 3'(dec_cc_node_req_valid) +
              3'(u_list_decoder.u_node_sequencer.node_pending_q) <= 3'(QueueDepth) &&
              u_list_decoder.u_node_sequencer.queue_tail_q == 2'(queue_head_q + queue_count_q));
      f_queue_nodes : assert (queue_ok);
      f_two_path_tracked :
      assert (u_list_decoder.two_path_q == two_path_q &&
              u_list_decoder.u_list_pointer_lanes_props.two_path_q == two_path_q);
      f_hold_tracked :
      assert (u_list_decoder.u_list_pointer_lanes_props.held_q == u_list_decoder.hold_q &&
              (u_list_decoder.hold_q & ~lane_hold) == '0 &&
              (two_path_q || u_list_decoder.hold_q == '0));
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
        assert (!running || (needed(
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
        assert (!running || (needed(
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
        assert (!running || (needed(
            step_stage_q, step_chunk_q, step_stage_q == node_q.size_log2, n_log2
        ) & ~current_after_read) == '0 && (stale(
            step_stage_q, step_chunk_q, step_stage_q == node_q.size_log2
        ) & current_after_read) == '0 && (own_needed(
            step_stage_q, step_chunk_q, step_stage_q == node_q.size_log2
        ) & ~own_after_read) == '0);
      end else if (more_nodes) begin
        f_next_node_current :
        assert (!running || (needed(
            entry_stage(walk_first, n_log2), '0, 1'b1, n_log2
        ) & ~current_after_read) == '0);
      end
    end
  end

  // REACHABILITY
  // A clone at two paths that gives a lane's second slot the first slot's pointers, while
  // another lane is held
  logic lane_split;
  logic some_held;
  logic [3:0] clones_q;

  assign some_held  = slot_hold != '0 && running;
  assign lane_split = clone_valid && two_path_q && clone.source[3] == Paths'(1) << 2;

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
      f_lane_split_beside_held : cover (lane_split && some_held && u_list_decoder.exec_e);
      f_read_after_lane_split :
      cover (u_list_decoder.exec_e && !op_e.root && two_path_q && clones_q >= 4'd1 &&
             parent_pointer_e[3] == Paths'(1) << 2 && !slot_hold[2]);
      f_held_lane_steps :
      cover (u_list_decoder.exec_e && !op_e.leaf && two_path_q && some_held && clones_q >= 4'd1);
      f_eight_path_clone : cover (clone_valid && !two_path_q && clone.source[7] != Paths'(1) << 7);
    end
  end

endmodule
