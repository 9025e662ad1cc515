// Invariants of the rwb_fifo pointers and levels that induction needs in the proofs around it.
module rwb_fifo_inv #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned COUNT_WIDTH = $clog2(DEPTH + 1),
    parameter int unsigned POINTER_WIDTH = 1,
    parameter int unsigned BODY_COUNT_WIDTH = 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        out_valid,
    input logic                        in_ready,
    input logic                        full,
    input logic [     COUNT_WIDTH-1:0] count,
    input logic [   POINTER_WIDTH-1:0] write_pointer_q,
    input logic [   POINTER_WIDTH-1:0] read_pointer_q,
    input logic [BODY_COUNT_WIDTH-1:0] body_count_q
);

  localparam int unsigned BodyDepth = DEPTH - 1;

  logic [POINTER_WIDTH:0] write_expected;

  assign write_expected = (POINTER_WIDTH + 1)'(read_pointer_q) + (POINTER_WIDTH + 1)'(body_count_q);

  always_comb begin
    if (rst_n) begin
      f_body_count : assert (body_count_q <= BODY_COUNT_WIDTH'(BodyDepth));
      f_read_pointer : assert (read_pointer_q <= POINTER_WIDTH'(BodyDepth - 1));
      f_write_pointer :
      assert (write_pointer_q == POINTER_WIDTH'(
          (write_expected >= (POINTER_WIDTH + 1)'(BodyDepth)) ?
          write_expected - (POINTER_WIDTH + 1)'(BodyDepth) : write_expected));
      f_count_split : assert (count == COUNT_WIDTH'(body_count_q) + COUNT_WIDTH'(out_valid));
      f_ready_room : assert (!in_ready || !full);
    end
  end

endmodule

bind rwb_fifo rwb_fifo_inv #(
    .DEPTH           (DEPTH),
    .COUNT_WIDTH     (COUNT_WIDTH),
    .POINTER_WIDTH   (POINTER_WIDTH),
    .BODY_COUNT_WIDTH(BODY_COUNT_WIDTH)
) u_rwb_fifo_inv (
    .clk            (clk),
    .rst_n          (rst_n),
    .out_valid      (out_valid),
    .in_ready       (in_ready),
    .full           (full),
    .count          (count),
    .write_pointer_q(write_pointer_q),
    .read_pointer_q (read_pointer_q),
    .body_count_q   (body_count_q)
);
