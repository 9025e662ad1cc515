// Map prefetch and step handshake checks for rwb_node_sequencer.
module rwb_node_sequencer_chk
  import rwb_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ld_seq_start_valid,
    input logic                  ld_seq_flush_valid,
    input logic                  dec_cc_map_req_valid,
    input logic       [PosW-1:0] dec_cc_map_req_pos,
    input logic                  cc_dec_map_valid,
    input pos_entry_t            cc_dec_map,
    input logic                  map_pending_q,
    input logic       [     2:0] queue_count_q,
    input logic                  queue_push,
    input logic                  queue_pop,
    input logic                  seq_ld_op_valid,
    input logic                  seq_ld_op_ready,
    input tree_op_t              seq_ld_op
);

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !dec_cc_map_req_valid && !seq_ld_op_valid);

  // MAP PORT
  // The construction map answers every request one cycle later.
  a_map_answered :
  assert property (@(posedge clk) disable iff (!rst_n) map_pending_q |-> cc_dec_map_valid);

  a_map_known :
  assert property (@(posedge clk) disable iff (!rst_n) cc_dec_map_valid |-> !$isunknown(
      cc_dec_map
  ));

  a_map_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) dec_cc_map_req_valid |-> !$isunknown(
      dec_cc_map_req_pos
  ));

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
    .clk                 (clk),
    .rst_n               (rst_n),
    .ld_seq_start_valid  (ld_seq_start_valid),
    .ld_seq_flush_valid  (ld_seq_flush_valid),
    .dec_cc_map_req_valid(dec_cc_map_req_valid),
    .dec_cc_map_req_pos  (dec_cc_map_req_pos),
    .cc_dec_map_valid    (cc_dec_map_valid),
    .cc_dec_map          (cc_dec_map),
    .map_pending_q       (map_pending_q),
    .queue_count_q       (queue_count_q),
    .queue_push          (queue_push),
    .queue_pop           (queue_pop),
    .seq_ld_op_valid     (seq_ld_op_valid),
    .seq_ld_op_ready     (seq_ld_op_ready),
    .seq_ld_op           (seq_ld_op)
);
