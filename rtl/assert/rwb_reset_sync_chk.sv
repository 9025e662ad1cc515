// Assertion and release checks for rwb_reset_sync.
module rwb_reset_sync_chk (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n
);

  a_assert_follows :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !rst_sync_n);

  a_release_late :
  assert property (@(posedge clk) $rose(rst_sync_n) |-> $past(rst_n) && $past(rst_n, 2));

  a_release_done :
  assert property (@(posedge clk) rst_n [* 3] |-> rst_sync_n);

endmodule

bind rwb_reset_sync rwb_reset_sync_chk u_rwb_reset_sync_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
);
