// Formal form of the node program rules of rwb_node_sequencer_chk, under the same labels.
module rwb_node_sequencer_props
  import rwb_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ld_seq_start_valid,
    input logic        [NLog2W-1:0] ld_seq_start_n_log2,
    input logic                     cc_dec_node_valid,
    input node_entry_t              cc_dec_node,
    input logic                     node_pending_q,
    input logic        [NLog2W-1:0] n_log2_q,
    input logic                     queue_push
);

  // Construction is outside the proof, so its answers are assumed.
  logic [PosW:0] next_first_q;
  logic [PosW:0] node_end_position;

  assign node_end_position = {1'b0, cc_dec_node.first} + (PosW + 1)'(1 << cc_dec_node.size_log2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_first_q <= '0;
    end else if (ld_seq_start_valid || queue_push) begin
      next_first_q <= ld_seq_start_valid ? '0 : node_end_position;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (ld_seq_start_valid) begin
        a_start_code_size :
        assume (ld_seq_start_n_log2 >= NLog2W'(MinNLog2) && ld_seq_start_n_log2 <= NLog2W'(MaxNLog2));
      end
      if (node_pending_q) a_node_answered : assume (cc_dec_node_valid);
      if (queue_push) begin
        a_node_in_code :
        assume (cc_dec_node.size_log2 < n_log2_q &&
                (cc_dec_node.first & PosW'((1 << cc_dec_node.size_log2) - 1)) == '0 &&
                node_end_position <= (PosW + 1)'(1 << n_log2_q));
        a_nodes_contiguous : assume ({1'b0, cc_dec_node.first} == next_first_q);
        if (cc_dec_node.last)
          a_last_ends_code : assume (node_end_position == (PosW + 1)'(1 << n_log2_q));
      end
    end
  end

endmodule

bind rwb_node_sequencer rwb_node_sequencer_props u_node_sequencer_props (
    .clk                (clk),
    .rst_n              (rst_n),
    .ld_seq_start_valid (ld_seq_start_valid),
    .ld_seq_start_n_log2(ld_seq_start_n_log2),
    .cc_dec_node_valid  (cc_dec_node_valid),
    .cc_dec_node        (cc_dec_node),
    .node_pending_q     (node_pending_q),
    .n_log2_q           (n_log2_q),
    .queue_push         (queue_push)
);
