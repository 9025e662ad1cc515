// Output and credit checks for rwb_soft_gather.
module rwb_soft_gather_chk
  import rwb_pkg::*;
#(
    parameter int unsigned OutDepth = 4,
    parameter int unsigned CreditW  = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 sbuf_rr_valid,
    input logic                 sbuf_rr_ready,
    input logic [SoftWordW-1:0] sbuf_rr_data,
    input logic                 sbuf_rr_last,
    input logic                 out_push,
    input logic                 out_in_ready,
    input logic [  CreditW-1:0] credit_q,
    input logic [  CreditW-1:0] out_count
);

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !sbuf_rr_valid && credit_q == '0);

  // OUTPUT
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) sbuf_rr_valid && !sbuf_rr_ready |=>
      sbuf_rr_valid && $stable(
      sbuf_rr_data
  ) && $stable(
      sbuf_rr_last
  ));

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) sbuf_rr_valid |-> !$isunknown(
      {sbuf_rr_data, sbuf_rr_last}
  ));

  // CREDITS
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_in_ready);

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_q <= CreditW'(OutDepth) && out_count <= credit_q);

endmodule

bind rwb_soft_gather rwb_soft_gather_chk #(
    .OutDepth(OutDepth),
    .CreditW (CreditW)
) u_rwb_soft_gather_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .sbuf_rr_valid(sbuf_rr_valid),
    .sbuf_rr_ready(sbuf_rr_ready),
    .sbuf_rr_data (sbuf_rr_data),
    .sbuf_rr_last (sbuf_rr_last),
    .out_push     (out_push),
    .out_in_ready (out_in_ready),
    .credit_q     (credit_q),
    .out_count    (out_count)
);
