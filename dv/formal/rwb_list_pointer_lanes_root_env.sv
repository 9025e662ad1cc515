// List decoder alone at two and eight paths, for the root reads of each lane.
module rwb_list_pointer_lanes_root_env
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

  localparam int unsigned QueueDepth = 4;

`include "rwb_list_pointer_decoder.svh"

  // LANE CONTRACT
  // The hold rules of rwb_list_manager_chk on the manager's ports. A lane beyond the half is
  // unused and held from the cycle after the start, and an eight-path decode reads a region
  // that fits the half, as the grouping of Decoder algorithm, Adaptive list escalation gives.
  localparam int unsigned ChanWordW = 4;

  logic                 two_path_q;
  logic [   NLog2W-1:0] code_log2_q;
  logic [ListLaneW-1:0] lane_q;
  logic [ListLanes-1:0] hold_past_q;
  logic                 start_past_q;
  logic                 rst_past_q;
  logic [ListLanes-1:0] lane_fits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      two_path_q   <= 1'b0;
      code_log2_q  <= NLog2W'(MinNLog2);
      lane_q       <= '0;
      start_past_q <= 1'b1;
    end else begin
      start_past_q <= start_valid;
      if (start_valid) begin
        two_path_q  <= start_two_path;
        code_log2_q <= start_n_log2;
        lane_q      <= start_lane;
      end
    end
  end

  always_ff @(posedge clk) begin
    hold_past_q <= lane_hold;
    rst_past_q  <= rst_n;
  end

  always_comb begin
    for (int unsigned list_lane = 0; list_lane < ListLanes; list_lane++) begin
      lane_fits[list_lane] = ((list_lane + 1) << code_log2_q) <= MaxN;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (!two_path_q && !start_valid) a_hold_two_path : assume (lane_hold == '0);
      if (rst_past_q && !start_past_q) begin
        a_lane_hold_stays : assume ((hold_past_q & ~lane_hold) == '0);
      end
      if (two_path_q && !start_valid) f_unused_lane_held : assume ((lane_fits | lane_hold) == '1);
      if (start_valid && !start_two_path) begin
        f_start_lane_fits : assume (((32'(start_lane) + 1) << start_n_log2) <= MaxN);
      end
    end
  end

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
  logic       [    PosW:0]                         next_first_q;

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

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_queue
    assign queue_q[entry] = u_list_decoder.u_node_sequencer.queue_q[entry];
  end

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

  // PROOF AIDS
  // The walk aids give every step its shape, so a root step's chunk lies within the root. The
  // lane aids tie the decoder's settings and the checker's copies to the starts.
  logic [PosW:0] walk_first;
  logic          queue_ok;
  logic [Paths-1:0] slot_hold;

  assign walk_first = (queue_count_q != '0) ? {1'b0, queue_q[queue_head_q].first} : next_first_q;
  assign slot_hold  = u_list_decoder.slot_hold;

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
    if (rst_n) begin
      f_code_size :
      assert (n_log2 >= NLog2W'(MinNLog2) && n_log2 <= NLog2W'(MaxNLog2) &&
              u_list_decoder.n_log2_q == n_log2 && code_log2_q == n_log2);
      f_queue_bounded :
      assert (queue_count_q + 3'(dec_cc_node_req_valid) +
              3'(u_list_decoder.u_node_sequencer.node_pending_q) <= 3'(QueueDepth) &&
              u_list_decoder.u_node_sequencer.queue_tail_q == 2'(queue_head_q + queue_count_q));
      f_queue_nodes : assert (queue_ok);
      if (op_valid_e && op_e.leaf && op_e.last_chunk) begin
        f_exec_node_end : assert (read_valid ? read_op.chunk == '0 : !node_open_q);
      end
      if (read_valid && read_op.leaf && read_op.last_chunk) f_read_node_end : assert (!node_open_q);
      if (op_valid_e) f_exec_shape : assert (op_shape(op_e, n_log2));
      if (read_valid) f_read_shape : assert (op_shape(read_op, n_log2));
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
      end
      f_settings_tracked :
      assert (u_list_decoder.two_path_q == two_path_q &&
              u_list_decoder.u_list_pointer_lanes_root_props.two_path_q == two_path_q &&
              u_list_decoder.u_list_pointer_lanes_root_props.n_log2_q == n_log2 &&
              u_list_decoder.u_list_pointer_lanes_root_props.lane_q == lane_q &&
              u_list_decoder.u_list_pointer_lanes_root_props.half_q == u_list_decoder.half_q);
      f_hold_tracked :
      assert (u_list_decoder.u_list_pointer_lanes_root_props.held_q == u_list_decoder.hold_q &&
              (u_list_decoder.hold_q & ~lane_hold) == '0 &&
              (two_path_q || u_list_decoder.hold_q == '0));
      if (two_path_q && !start_past_q) begin
        f_unused_held : assert ((lane_fits | u_list_decoder.hold_q) == '1);
      end
      if (!two_path_q) f_lane_fits : assert (((32'(lane_q) + 1) << n_log2) <= MaxN);
      f_root_base :
      assert (u_list_decoder.root_base_q == (two_path_q ? '0 :
              ChanWordW'(lane_q) << (n_log2 - NLog2W'(5))) &&
              u_list_decoder.root_span_q == ((n_log2 > NLog2W'(5)) ?
              ChanWordW'(1 << (n_log2 - NLog2W'(6))) : '0));
      if (op_valid_e && op_e.root) begin
        f_root_words :
        assert ((u_list_decoder.u_list_pointer_lanes_root_props.root_ok | slot_hold) == '1);
      end
    end
  end

  // REACHABILITY
  // Root reads of the last lane at two paths, of a later region at eight paths, and of a lane
  // beside a held one
  always_comb begin
    if (rst_n) begin
      f_last_lane_root :
      cover (u_list_decoder.exec_e && op_e.root && two_path_q && !slot_hold[Paths-1]);
      f_eight_path_region :
      cover (u_list_decoder.exec_e && op_e.root && !two_path_q && lane_q != '0);
      f_root_beside_held :
      cover (u_list_decoder.exec_e && op_e.root && two_path_q && slot_hold[0] && !slot_hold[2]);
      f_chunked_root : cover (u_list_decoder.exec_e && op_e.root && op_e.chunk != '0 && two_path_q);
    end
  end

endmodule
