// Random access harness for rwb_ram_1r1w against a reference array.
module lib_ram_1r1w_test #(
    parameter int unsigned SALT  = 1,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 16
) (
    input  logic        clk,
    output int unsigned reads,
    output int unsigned collisions,
    output int unsigned errors
);

  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                  we;
  logic [ADDR_WIDTH-1:0] waddr;
  logic [     WIDTH-1:0] wdata;
  logic                  re;
  logic [ADDR_WIDTH-1:0] raddr;
  logic [     WIDTH-1:0] rdata;

  rwb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  // REFERENCE
  logic [     WIDTH-1:0] model        [DEPTH];
  bit                    model_written[DEPTH];
  logic [     WIDTH-1:0] held_data;
  bit                    held_known;
  logic [ADDR_WIDTH-1:0] next_waddr;

  // Each instance reseeds its own stream, so harnesses of one shape differ.
  bit                    seeded;

  // STIMULUS AND CHECK
  // A read that meets a write to the same address must return the old word.
  always @(posedge clk) begin
    if (!seeded) begin
      seeded = 1'b1;
      void'($urandom(SALT + $urandom));
    end

    if (held_known && rdata !== held_data) begin
      $error("%m: rdata %h, expected %h", rdata, held_data);
      errors <= errors + 1;
    end

    if (re) begin
      held_known = model_written[raddr];
      held_data  = model[raddr];
      reads <= reads + 1;
      if (we && waddr == raddr && model_written[raddr]) collisions <= collisions + 1;
    end

    if (we) begin
      model[waddr]         = wdata;
      model_written[waddr] = 1'b1;
    end

    next_waddr = ADDR_WIDTH'($urandom_range(DEPTH - 1));
    we    <= $urandom_range(2) != 0;
    waddr <= next_waddr;
    wdata <= WIDTH'({$urandom, $urandom, $urandom, $urandom});
    re    <= $urandom_range(2) != 0;
    raddr <= ($urandom_range(2) == 0) ? next_waddr : ADDR_WIDTH'($urandom_range(DEPTH - 1));
  end

  initial begin
    seeded     = 1'b0;
    reads      = 0;
    collisions = 0;
    errors     = 0;
    we         = 1'b0;
    waddr      = '0;
    wdata      = '0;
    re         = 1'b0;
    raddr      = '0;
    held_known = 1'b0;
  end

endmodule
