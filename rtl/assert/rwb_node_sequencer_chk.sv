// Program fetch and step handshake checks for rwb_node_sequencer.
module rwb_node_sequencer_chk
  import rwb_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ld_seq_start_valid,
    input logic        [NLog2W-1:0] ld_seq_start_n_log2,
    input logic                     ld_seq_flush_valid,
    input logic                     dec_cc_node_req_valid,
    input logic                     cc_dec_node_valid,
    input node_entry_t              cc_dec_node,
    input logic                     node_pending_q,
    input logic        [NLog2W-1:0] n_log2_q,
    input logic        [       2:0] queue_count_q,
    input logic                     queue_push,
    input logic                     queue_pop,
    input logic                     seq_ld_op_valid,
    input logic                     seq_ld_op_ready,
    input tree_op_t                 seq_ld_op
);

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !dec_cc_node_req_valid && !seq_ld_op_valid);

  // START
  a_start_code_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_seq_start_valid |-> ld_seq_start_n_log2 >= NLog2W'(MinNLog2) &&
      ld_seq_start_n_log2 <= NLog2W'(MaxNLog2));

  // NODE PORT
  // The node program answers every request one cycle later.
  a_node_answered :
  assert property (@(posedge clk) disable iff (!rst_n) node_pending_q |-> cc_dec_node_valid);

  a_node_known :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !$isunknown(cc_dec_node));

  // Fast nodes other than RATE0 are at most 32 wide, and every node lies inside the code.
  a_node_fast_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push && cc_dec_node.kind != NODE_RATE0 |-> cc_dec_node.size_log2 <= NLog2W'(MaxFastLog2));

  a_node_in_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> cc_dec_node.size_log2 < n_log2_q &&
      (cc_dec_node.first & PosW'((1 << cc_dec_node.size_log2) - 1)) == '0 &&
      ({1'b0, cc_dec_node.first} + (PosW + 1)'(1 << cc_dec_node.size_log2) <=
       (PosW + 1)'(1 << n_log2_q)));

  // Each node starts where the one before it ended.
  logic [PosW:0] next_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_first_q <= '0;
    end else if (ld_seq_start_valid || queue_push) begin
      next_first_q <= ld_seq_start_valid ? '0 :
          {1'b0, cc_dec_node.first} + (PosW + 1)'(1 << cc_dec_node.size_log2);
    end
  end

  a_nodes_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> {1'b0, cc_dec_node.first} == next_first_q);

  a_last_ends_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push && cc_dec_node.last |->
      {1'b0, cc_dec_node.first} + (PosW + 1)'(1 << cc_dec_node.size_log2) ==
      (PosW + 1)'(1 << n_log2_q));

  // NODE QUEUE
  a_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= 3'd4);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count_q == 3'd4 |-> !queue_push || queue_pop);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q == '0 |-> !queue_pop);

  // STEP OUTPUT
  a_op_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_ld_op_valid && !seq_ld_op_ready && !ld_seq_flush_valid && !ld_seq_start_valid |=>
      seq_ld_op_valid && $stable(
      seq_ld_op
  ));

  a_op_known :
  assert property (@(posedge clk) disable iff (!rst_n) seq_ld_op_valid |-> !$isunknown(seq_ld_op));

  a_op_chunk_in_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_ld_op_valid |-> (seq_ld_op.stage > NLog2W'(5)) ||  seq_ld_op.chunk == '0);

endmodule

bind rwb_node_sequencer rwb_node_sequencer_chk u_rwb_node_sequencer_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ld_seq_start_valid   (ld_seq_start_valid),
    .ld_seq_start_n_log2  (ld_seq_start_n_log2),
    .ld_seq_flush_valid   (ld_seq_flush_valid),
    .dec_cc_node_req_valid(dec_cc_node_req_valid),
    .cc_dec_node_valid    (cc_dec_node_valid),
    .cc_dec_node          (cc_dec_node),
    .node_pending_q       (node_pending_q),
    .n_log2_q             (n_log2_q),
    .queue_count_q        (queue_count_q),
    .queue_push           (queue_push),
    .queue_pop            (queue_pop),
    .seq_ld_op_valid      (seq_ld_op_valid),
    .seq_ld_op_ready      (seq_ld_op_ready),
    .seq_ld_op            (seq_ld_op)
);
