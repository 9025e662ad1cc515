// Access checks for rwb_ram_1r1w.
module rwb_ram_1r1w_chk #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned ADDR_WIDTH = 7
) (
    input logic                  clk,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] waddr,
    input logic                  re,
    input logic [ADDR_WIDTH-1:0] raddr
);

  // The wrapper has no reset, so only enabled cycles are checked, from the second edge on
  // because a random start state leaves the first edge undefined.
  a_write_known :
  assert property (@(posedge clk) 1'b1 ##1 we |-> !$isunknown(waddr));

  a_write_range :
  assert property (@(posedge clk) 1'b1 ##1 we |-> 32'(waddr) < DEPTH);

  a_read_known :
  assert property (@(posedge clk) 1'b1 ##1 re |-> !$isunknown(raddr));

  a_read_range :
  assert property (@(posedge clk) 1'b1 ##1 re |-> 32'(raddr) < DEPTH);

endmodule

bind rwb_ram_1r1w rwb_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_rwb_ram_1r1w_chk (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .re   (re),
    .raddr(raddr)
);
