// Compaction count check for rwb_construct_interleave.
module rwb_construct_interleave_chk
  import rwb_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          cc_perm_start,
    input logic          perm_cc_done,
    input logic [KW-1:0] cc_perm_k,
    input logic [KW-1:0] perm_count_q
);

  logic compacting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compacting_q <= 1'b0;
    end else if (cc_perm_start) begin
      compacting_q <= 1'b1;
    end else if (perm_cc_done) begin
      compacting_q <= 1'b0;
    end
  end

  a_interleaver_compacted :
  assert property (@(posedge clk) disable iff (!rst_n) compacting_q && perm_cc_done |->
      perm_count_q == cc_perm_k);

endmodule

bind rwb_construct_interleave rwb_construct_interleave_chk u_rwb_construct_interleave_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cc_perm_start(cc_perm_start),
    .perm_cc_done (perm_cc_done),
    .cc_perm_k    (cc_perm_k),
    .perm_count_q (perm_count_q)
);
