// Fails the run if a control output of the block is unknown once the reset has been applied.
module tb_reset_known #(
    parameter int unsigned Width = 12
) (
    input logic             clk,
    input logic             rst_n,
    input logic [Width-1:0] control
);

  bit reset_seen;
  bit reported;
  int unknown_cycles;

  always @(negedge rst_n) reset_seen <= 1'b1;

  always @(posedge clk) begin
    if (reset_seen && $isunknown(control)) begin
      unknown_cycles++;
      if (!reported) begin
        $error("control outputs unknown %b, reset %b", control, rst_n);
        reported = 1'b1;
      end
    end
  end

  final begin
    if (!reset_seen) $error("the reset never fell");
    $display("reset_known: %0d cycles with an unknown control output", unknown_cycles);
  end

endmodule
