// Holds the unit in reset for the first cycle of every formal trace.
module rwb_formal_start (
    input logic clk,
    input logic rst_n
);

  logic started_q = 1'b0;  // formal start only

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

endmodule
