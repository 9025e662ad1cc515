// Handshake and level checks for rwb_fifo.
module rwb_fifo_chk #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic [      WIDTH-1:0] in_data,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic [COUNT_WIDTH-1:0] count,
    input logic                   full,
    input logic                   empty
);

  logic in_push;
  logic out_pop;

  assign in_push = in_valid && in_ready;
  assign out_pop = out_valid && out_ready;

  // CONTENTS MODEL
  // Entry 0 is the oldest. The model holds DEPTH entries, a few flops at the sizes in use.
  logic [      WIDTH-1:0] model_q       [DEPTH];
  logic [      WIDTH-1:0] model_next    [DEPTH];
  logic [COUNT_WIDTH-1:0] model_count_q;
  logic [COUNT_WIDTH-1:0] model_tail;

  assign model_tail = model_count_q - COUNT_WIDTH'(out_pop);

  always_comb begin
    model_next = model_q;
    if (out_pop) begin
      for (int unsigned entry = 0; entry + 1 < DEPTH; entry++) begin
        model_next[entry] = model_q[entry+1];
      end
    end
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (in_push && model_tail == COUNT_WIDTH'(entry)) model_next[entry] = in_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + COUNT_WIDTH'(in_push) - COUNT_WIDTH'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (in_push || out_pop) model_q <= model_next;
  end

  // RESET
  // The first sample is left out, because a simulator that starts in two states with the reset
  // already low sees no reset edge before the first clock.
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !in_ready && !out_valid && empty && count == '0);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, in_ready, out_valid, out_ready, count, full, empty}
  ));

  // INPUT SIDE
  a_in_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid);

  a_in_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> $stable(in_data));

  // OUTPUT SIDE
  a_out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);

  a_out_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_data
  ));

  a_out_data_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_pop |-> model_count_q != '0 &&
      out_data == model_q[0]);

  a_out_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_data));

  // LEVELS
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_WIDTH'(DEPTH));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count + COUNT_WIDTH'(in_push) - COUNT_WIDTH'(out_pop)
  ));

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (count == COUNT_WIDTH'(DEPTH)));

  // Ready stays low for the first cycle after release, so that cycle is left out.
  a_ready_flag :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(rst_n) |-> in_ready == !full);

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      empty == (count == '0) && out_valid == !empty);

endmodule

bind rwb_fifo rwb_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_rwb_fifo_chk (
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
