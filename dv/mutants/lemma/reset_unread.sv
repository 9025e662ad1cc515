// Fails when a register is read before its first load after reset.
module reset_unread (
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic read
);

  logic loaded_q;
  logic started_q = 1'b0;  // formal start only

  // The run starts in reset.
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (load) begin
      loaded_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) assert (!read || loaded_q);
  end

endmodule
