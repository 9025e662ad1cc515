// Behavioural model of a 1R1W fakeregfile macro, for simulation only.
module rwb_fakeregfile_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  wclk,
    input  logic                  wen_in,
    input  logic [ADDR_WIDTH-1:0] waddr_in,
    input  logic [     WIDTH-1:0] wdata_in,
    input  logic [     WIDTH-1:0] wmask_in,
    input  logic                  rclk,
    input  logic                  ren_in,
    input  logic [ADDR_WIDTH-1:0] raddr_in,
    output logic [     WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // WRITE PORT
  always_ff @(posedge wclk) begin
    if (wen_in === 1'bx || (wen_in === 1'b1 && $isunknown(waddr_in))) begin
      for (int unsigned word = 0; word < DEPTH; word++) mem[word] <= 'x;
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // With both clocks on one net the read takes the word as it was before the write.
  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
