// Random access harness for rwb_ram_1p against a reference array.
module lib_ram_1p_test #(
    parameter int unsigned SALT  = 1,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 16
) (
    input  logic        clk,
    output int unsigned reads,
    output int unsigned errors
);

  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                  en;
  logic                  we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] wdata;
  logic [     WIDTH-1:0] rdata;

  rwb_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // REFERENCE
  logic [     WIDTH-1:0] model        [DEPTH];
  bit                    model_written[DEPTH];
  logic [     WIDTH-1:0] held_data;
  bit                    held_known;
  logic [ADDR_WIDTH-1:0] last_write;

  // Half of the addresses fall near the last write, so reads often meet fresh data.
  function automatic logic [ADDR_WIDTH-1:0] draw_addr();
    int unsigned value;
    if ($urandom_range(1) == 0) begin
      value = $urandom_range(DEPTH - 1);
    end else begin
      value = 32'(last_write) + $urandom_range(2);
      if (value >= DEPTH) value = DEPTH - 1;
    end
    return ADDR_WIDTH'(value);
  endfunction

  // Each instance reseeds its own stream, so harnesses of one shape differ.
  bit seeded;

  // STIMULUS AND CHECK
  // The read data must hold its last read value through writes and idle cycles.
  always @(posedge clk) begin
    if (!seeded) begin
      seeded = 1'b1;
      void'($urandom(SALT + $urandom));
    end

    if (held_known && rdata !== held_data) begin
      $error("%m: rdata %h, expected %h", rdata, held_data);
      errors <= errors + 1;
    end

    if (en && we) begin
      model[addr]         = wdata;
      model_written[addr] = 1'b1;
      last_write          = addr;
    end else if (en) begin
      held_known = model_written[addr];
      held_data  = model[addr];
      reads <= reads + 1;
    end

    en <= $urandom_range(3) != 0;
    we <= $urandom_range(1) == 0;
    addr <= draw_addr();
    wdata <= WIDTH'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
  end

  initial begin
    seeded     = 1'b0;
    reads      = 0;
    errors     = 0;
    en         = 1'b0;
    we         = 1'b0;
    addr       = '0;
    wdata      = '0;
    held_known = 1'b0;
    last_write = '0;
  end

endmodule
