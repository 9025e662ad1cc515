// Random-backpressure harness for rwb_fifo or rwb_skid_buffer with an in-order scoreboard.
module lib_stream_test #(
    parameter int unsigned SALT = 1,
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 4,
    parameter bit USE_FIFO = 1'b1
) (
    input  logic        clk,
    input  logic        rst_n,
    output int unsigned transfers,
    output int unsigned errors
);

  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int unsigned PHASE_CYCLES = 400;

  logic                   in_valid;
  logic                   in_ready;
  logic [      WIDTH-1:0] in_data;
  logic                   out_valid;
  logic                   out_ready;
  logic [      WIDTH-1:0] out_data;
  logic [COUNT_WIDTH-1:0] count;
  logic                   full;
  logic                   empty;

  // DUT
  if (USE_FIFO) begin : g_fifo
    rwb_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count),
        .full     (full),
        .empty    (empty)
    );
  end else begin : g_skid
    rwb_skid_buffer #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );

    assign count = '0;
    assign full  = 1'b0;
    assign empty = 1'b0;
  end

  // RATES
  // Each phase draws new valid and ready rates, including the always-on case.
  int unsigned valid_percent;
  int unsigned ready_percent;
  int unsigned phase_cycle;
  logic [1:0] ready_history;  // out_ready at the last two edges

  function automatic int unsigned draw_percent();
    case ($urandom_range(
        4
    ))
      0: return 10;
      1: return 50;
      2: return 90;
      default: return 100;
    endcase
  endfunction

  // Each instance reseeds its own stream, so harnesses of one shape differ.
  bit seeded;

  // SOURCE, SINK AND SCOREBOARD
  logic [WIDTH-1:0] expected[$];
  logic [WIDTH-1:0] expected_data;

  always @(posedge clk or negedge rst_n) begin
    if (!seeded) begin
      seeded = 1'b1;
      void'($urandom(SALT + $urandom));
    end

    if (!rst_n) begin
      in_valid      <= 1'b0;
      in_data       <= '0;
      out_ready     <= 1'b0;
      phase_cycle   <= 0;
      ready_history <= '0;
      valid_percent <= 100;
      ready_percent <= 100;
      expected.delete();
    end else begin
      // A sink that took every beat for two cycles leaves room, so ready must be high.
      if (ready_history == 2'b11 && !in_ready) begin
        $error("%m: ready low behind a sink that is always ready");
        errors <= errors + 1;
      end
      ready_history <= {ready_history[0], out_ready};

      if (USE_FIFO && 32'(count) != expected.size()) begin
        $error("%m: count %0d, scoreboard holds %0d", count, expected.size());
        errors <= errors + 1;
      end

      if (out_valid && out_ready) begin
        if (expected.size() == 0) begin
          $error("%m: output %h with nothing sent", out_data);
          errors <= errors + 1;
        end else begin
          expected_data = expected.pop_front();
          if (out_data !== expected_data) begin
            $error("%m: got %h, expected %h", out_data, expected_data);
            errors <= errors + 1;
          end
          transfers <= transfers + 1;
        end
      end

      if (in_valid && in_ready) expected.push_back(in_data);

      // Valid rises in the first cycle after reset, so the first access is always exercised.
      if (!in_valid || in_ready) begin
        in_valid <= (phase_cycle == 0) || ($urandom_range(99) < valid_percent);
        in_data  <= WIDTH'($urandom);
      end
      out_ready <= $urandom_range(99) < ready_percent;

      if (phase_cycle == PHASE_CYCLES - 1) begin
        phase_cycle   <= 1;
        valid_percent <= draw_percent();
        ready_percent <= draw_percent();
      end else begin
        phase_cycle <= phase_cycle + 1;
      end
    end
  end

  initial begin
    seeded = 1'b0;
    transfers = 0;
    errors    = 0;
  end

endmodule
