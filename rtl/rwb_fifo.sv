// Flop-based FIFO with registered ready, valid, data and levels.
module rwb_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  logic [      WIDTH-1:0] in_data,
    output logic                   out_valid,
    input  logic                   out_ready,
    output logic [      WIDTH-1:0] out_data,
    output logic [COUNT_WIDTH-1:0] count,
    output logic                   full,
    output logic                   empty
);

  // The head entry sits in the output register and the rest in a body array behind it.
  localparam int unsigned BODY_DEPTH = DEPTH - 1;
  localparam int unsigned POINTER_WIDTH = (BODY_DEPTH > 1) ? $clog2(BODY_DEPTH) : 1;
  localparam int unsigned BODY_COUNT_WIDTH = $clog2(BODY_DEPTH + 1);

  if (DEPTH < 2) begin : g_bad_depth
    $error("rwb_fifo: DEPTH must be at least 2, got %0d", DEPTH);
  end

  if (COUNT_WIDTH < $unsigned($clog2(DEPTH + 1))) begin : g_bad_count_width
    $error("rwb_fifo: COUNT_WIDTH %0d is too narrow for DEPTH %0d", COUNT_WIDTH, DEPTH);
  end

  logic                        in_push;
  logic                        out_pop;
  logic                        head_free;
  logic                        body_empty;
  logic                        head_from_body;
  logic                        head_from_input;
  logic                        body_write;
  logic [   POINTER_WIDTH-1:0] write_pointer_q;
  logic [   POINTER_WIDTH-1:0] read_pointer_q;
  logic [BODY_COUNT_WIDTH-1:0] body_count_q;
  logic [     COUNT_WIDTH-1:0] count_d;
  logic [           WIDTH-1:0] body_mem        [BODY_DEPTH];
  logic [           WIDTH-1:0] body_read_data;

  // HANDSHAKES
  assign in_push         = in_valid && in_ready;
  assign out_pop         = out_valid && out_ready;
  assign head_free       = !out_valid || out_ready;

  // ROUTING
  assign body_empty      = (body_count_q == '0);
  assign head_from_body  = head_free && !body_empty;
  assign head_from_input = head_free && body_empty && in_push;
  assign body_write      = in_push && !head_from_input;

  // HEAD REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (head_free) begin
      out_valid <= head_from_body || head_from_input;
    end
  end

  always_ff @(posedge clk) begin
    if (head_from_body) begin
      out_data <= body_read_data;
    end else if (head_from_input) begin
      out_data <= in_data;
    end
  end

  // BODY ARRAY
  // The body depth need not be a power of two, so the read is an AND-OR over the real entries.
  always_comb begin
    body_read_data = '0;
    for (int unsigned entry = 0; entry < BODY_DEPTH; entry++) begin
      body_read_data |= body_mem[entry] & {WIDTH{read_pointer_q == POINTER_WIDTH'(entry)}};
    end
  end

  always_ff @(posedge clk) begin
    if (body_write) body_mem[write_pointer_q] <= in_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (body_write) begin
      write_pointer_q <= (write_pointer_q == POINTER_WIDTH'(BODY_DEPTH - 1)) ? '0 :
          write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (head_from_body) begin
      read_pointer_q <= (read_pointer_q == POINTER_WIDTH'(BODY_DEPTH - 1)) ? '0 :
          read_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_count_q <= '0;
    end else if (body_write != head_from_body) begin
      body_count_q <= body_write ? body_count_q + 1'b1 : body_count_q - 1'b1;
    end
  end

  // LEVELS
  // Ready and the flags are registered from the next count, and ready stays low in reset.
  assign count_d = count + COUNT_WIDTH'(in_push) - COUNT_WIDTH'(out_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count    <= '0;
      full     <= 1'b0;
      empty    <= 1'b1;
      in_ready <= 1'b0;
    end else begin
      count    <= count_d;
      full     <= (count_d == COUNT_WIDTH'(DEPTH));
      empty    <= (count_d == '0);
      in_ready <= (count_d != COUNT_WIDTH'(DEPTH));
    end
  end

endmodule
