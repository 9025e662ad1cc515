// Two-port RAM with one write and one registered read port, in flops or in ASAP7 fakeregfile tiles.
module rwb_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] waddr,
    input  logic [     WIDTH-1:0] wdata,
    input  logic                  re,
    input  logic [ADDR_WIDTH-1:0] raddr,
    output logic [     WIDTH-1:0] rdata
);

  // rdata changes only on a read and holds otherwise. A read of the address written in the same
  // cycle returns the old word, in flops and in macros alike.

  // MACRO TABLE
  // Cost is the placed area in um2 with the 2 um halo and a fixed 100 um2 for pin access.
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned MACRO_COUNT = 3;

  // These run only at elaboration, so simulation can never count them.
  // verilator coverage_off
  function automatic int unsigned macro_depth(int unsigned index);
    case (index)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned index);
    case (index)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned macro_cost(int unsigned index);
    case (index)
      0: return 565;
      1: return 496;
      default: return 310;
    endcase
  endfunction

  function automatic int unsigned tiling_cost(int unsigned index);
    int unsigned rows;
    int unsigned columns;
    rows = (DEPTH + macro_depth(index) - 1) / macro_depth(index);
    columns = (WIDTH + macro_width(index) - 1) / macro_width(index);
    return rows * columns * macro_cost(index);
  endfunction

  // Lowest total cost wins, and the first entry wins a tie.
  function automatic int unsigned pick_macro();
    int unsigned best;
    best = 0;
    for (int unsigned index = 1; index < MACRO_COUNT; index++) begin
      if (tiling_cost(index) < tiling_cost(best)) best = index;
    end
    return best;
  endfunction
  // verilator coverage_on

  if (ADDR_WIDTH < $unsigned($clog2(DEPTH))) begin : g_bad_addr_width
    $error("rwb_ram_1r1w: ADDR_WIDTH %0d is too narrow for DEPTH %0d", ADDR_WIDTH, DEPTH);
  end

  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem       [DEPTH];
    logic [WIDTH-1:0] read_data;

    always_ff @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
    end

    // The read is an AND-OR over the real entries, because DEPTH need not be a power of two.
    always_comb begin
      read_data = '0;
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        read_data |= mem[entry] & {WIDTH{raddr == ADDR_WIDTH'(entry)}};
      end
    end

    always_ff @(posedge clk) begin
      if (re) rdata <= read_data;
    end

  end else begin : g_macros

    localparam int unsigned MACRO = pick_macro();
    localparam int unsigned TILE_DEPTH = macro_depth(MACRO);
    localparam int unsigned TILE_WIDTH = macro_width(MACRO);
    localparam int unsigned TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_ADDR_WIDTH = ROW_WIDTH + TILE_ADDR_WIDTH;
    localparam int unsigned FULL_WIDTH = COLUMNS * TILE_WIDTH;

    // ADDRESS AND DATA SPLIT
    logic [FULL_ADDR_WIDTH-1:0] waddr_full;
    logic [FULL_ADDR_WIDTH-1:0] raddr_full;
    logic [      ROW_WIDTH-1:0] write_row;
    logic [      ROW_WIDTH-1:0] read_row;
    logic [      ROW_WIDTH-1:0] read_row_q;
    logic [     FULL_WIDTH-1:0] wdata_full;
    logic [     FULL_WIDTH-1:0] row_rdata  [2**ROW_WIDTH];
    logic [     FULL_WIDTH-1:0] rdata_full;

    assign waddr_full = FULL_ADDR_WIDTH'(waddr);
    assign raddr_full = FULL_ADDR_WIDTH'(raddr);
    assign write_row  = (ROWS > 1) ? waddr_full[FULL_ADDR_WIDTH-1-:ROW_WIDTH] : '0;
    assign read_row   = (ROWS > 1) ? raddr_full[FULL_ADDR_WIDTH-1-:ROW_WIDTH] : '0;
    assign wdata_full = FULL_WIDTH'(wdata);

    always_ff @(posedge clk) begin
      if (re) read_row_q <= read_row;
    end

    assign rdata_full = row_rdata[read_row_q];
    assign rdata = rdata_full[WIDTH-1:0];

    // Columns past WIDTH are written with zeros and never read.
    if (FULL_WIDTH > WIDTH) begin : g_pad_columns
      logic pad_unused;
      assign pad_unused = ^rdata_full[FULL_WIDTH-1:WIDTH];
    end

    // Rows past the end read as zero, so the row mux covers a power-of-two range.
    for (genvar r = ROWS; r < 2 ** ROW_WIDTH; r++) begin : g_pad_row
      assign row_rdata[r] = '0;
    end

    // TILES
    // Both clock pins take clk, so a read that meets a write sees the word from before the edge.
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_write;
      logic row_read;

      assign row_write = we && (write_row == ROW_WIDTH'($unsigned(r)));
      assign row_read  = re && (read_row == ROW_WIDTH'($unsigned(r)));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_full[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (MACRO)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (row_write),
                .waddr_in (waddr_full[TILE_ADDR_WIDTH-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .ren_in   (row_read),
                .raddr_in (raddr_full[TILE_ADDR_WIDTH-1:0]),
                .rdata_out(tile_rdata)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (row_write),
                .waddr_in (waddr_full[TILE_ADDR_WIDTH-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .ren_in   (row_read),
                .raddr_in (raddr_full[TILE_ADDR_WIDTH-1:0]),
                .rdata_out(tile_rdata)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (row_write),
                .waddr_in (waddr_full[TILE_ADDR_WIDTH-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .ren_in   (row_read),
                .raddr_in (raddr_full[TILE_ADDR_WIDTH-1:0]),
                .rdata_out(tile_rdata)
            );
          end
        endcase
      end
    end

  end

endmodule
