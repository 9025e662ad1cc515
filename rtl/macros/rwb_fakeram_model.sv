// Behavioural model of a one-port fakeram macro, for simulation only.
module rwb_fakeram_model #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  ce_in,
    input  logic                  we_in,
    input  logic [ADDR_WIDTH-1:0] addr_in,
    input  logic [     WIDTH-1:0] wd_in,
    output logic [     WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // An unknown enable or address spoils the output and, on a write, the array.
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in)) begin
      rd_out <= 'x;
    end else if (ce_in) begin
      if ($isunknown({we_in, addr_in})) begin
        rd_out <= 'x;
        if (we_in !== 1'b0) begin
          for (int unsigned word = 0; word < DEPTH; word++) mem[word] <= 'x;
        end
      end else if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
