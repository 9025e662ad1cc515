// Single-port RAM with a registered read, in flops or in ASAP7 fakeram tiles.
module rwb_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  // rdata changes only on a read (en high, we low) and holds through writes and idle cycles.

  // MACRO TABLE
  // Cost is the placed area in um2 with the 2 um halo and a fixed 100 um2 for pin access.
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned MACRO_COUNT = 8;

  // These run only at elaboration, so simulation can never count them.
  // verilator coverage_off
  function automatic int unsigned macro_depth(int unsigned index);
    case (index)
      0: return 2048;
      1: return 256;
      2: return 256;
      3: return 256;
      4: return 256;
      5: return 128;
      6: return 64;
      default: return 512;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned index);
    case (index)
      0: return 39;
      1: return 256;
      2: return 128;
      3: return 64;
      4: return 32;
      5: return 64;
      6: return 256;
      default: return 8;
    endcase
  endfunction

  function automatic int unsigned macro_cost(int unsigned index);
    case (index)
      0: return 4251;
      1: return 3378;
      2: return 1923;
      3: return 1053;
      4: return 669;
      5: return 630;
      6: return 1992;
      default: return 476;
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
    $error("rwb_ram_1p: ADDR_WIDTH %0d is too narrow for DEPTH %0d", ADDR_WIDTH, DEPTH);
  end

  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem       [DEPTH];
    logic [WIDTH-1:0] read_data;

    always_ff @(posedge clk) begin
      if (en && we) mem[addr] <= wdata;
    end

    // The read is an AND-OR over the real entries, because DEPTH need not be a power of two.
    always_comb begin
      read_data = '0;
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        read_data |= mem[entry] & {WIDTH{addr == ADDR_WIDTH'(entry)}};
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) rdata <= read_data;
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
    logic [FULL_ADDR_WIDTH-1:0] addr_full;
    logic [TILE_ADDR_WIDTH-1:0] tile_addr;
    logic [      ROW_WIDTH-1:0] row;
    logic [      ROW_WIDTH-1:0] read_row_q;
    logic [     FULL_WIDTH-1:0] wdata_full;
    logic [     FULL_WIDTH-1:0] row_rdata  [2**ROW_WIDTH];
    logic [     FULL_WIDTH-1:0] rdata_full;

    assign addr_full  = FULL_ADDR_WIDTH'(addr);
    assign tile_addr  = addr_full[TILE_ADDR_WIDTH-1:0];
    assign row        = (ROWS > 1) ? addr_full[FULL_ADDR_WIDTH-1-:ROW_WIDTH] : '0;
    assign wdata_full = FULL_WIDTH'(wdata);

    // Only the addressed row is enabled, so the row of the last read selects the output.
    always_ff @(posedge clk) begin
      if (en && !we) read_row_q <= row;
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
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_enable;

      assign row_enable = en && (row == ROW_WIDTH'($unsigned(r)));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_full[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (MACRO)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

  end

endmodule
