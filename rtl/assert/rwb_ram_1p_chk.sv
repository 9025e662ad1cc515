// Access checks for rwb_ram_1p.
module rwb_ram_1p_chk #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned ADDR_WIDTH = 8
) (
    input logic                  clk,
    input logic                  en,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] addr
);

  // The wrapper has no reset, so only enabled cycles are checked, from the second edge on
  // because a random start state leaves the first edge undefined.
  a_control_known :
  assert property (@(posedge clk) 1'b1 ##1 en |-> !$isunknown({we, addr}));

  a_addr_range :
  assert property (@(posedge clk) 1'b1 ##1 en |-> 32'(addr) < DEPTH);

endmodule

bind rwb_ram_1p rwb_ram_1p_chk #(
    .DEPTH(DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_rwb_ram_1p_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
