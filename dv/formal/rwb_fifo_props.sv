// Formal form of the rwb_fifo_chk properties, under the same labels.
module rwb_fifo_props #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned COUNT_WIDTH = $clog2(DEPTH + 1),
    parameter bit INPUTS_ASSUMED = 1'b1,
    parameter bit ORDER_CHECKED = 1'b1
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

  // HISTORY
  // A property that spans two cycles is checked only if rst_n was high in both, as disable iff
  // drops the attempt otherwise.
  logic                   past_rst_n_q;
  logic                   past_in_stalled_q;
  logic [      WIDTH-1:0] past_in_data_q;
  logic                   past_out_stalled_q;
  logic [      WIDTH-1:0] past_out_data_q;
  logic [COUNT_WIDTH-1:0] past_count_next_q;
  logic                   running;

  always_ff @(posedge clk) begin
    past_rst_n_q       <= rst_n;
    past_in_stalled_q  <= in_valid && !in_ready;
    past_in_data_q     <= in_data;
    past_out_stalled_q <= out_valid && !out_ready;
    past_out_data_q    <= out_data;
    past_count_next_q  <= count + COUNT_WIDTH'(in_push) - COUNT_WIDTH'(out_pop);
  end

  assign running = rst_n && past_rst_n_q;

  // RESET
  always_comb begin
    if (!rst_n) begin
      a_quiet_in_reset : assert (!in_ready && !out_valid && empty && count == '0);
    end
  end

  // INPUT SIDE
  if (INPUTS_ASSUMED) begin : g_inputs_assumed
    always_comb begin
      if (running && past_in_stalled_q) begin
        a_in_valid_held : assume (in_valid);
        a_in_data_stable : assume (in_data == past_in_data_q);
      end
    end
  end else begin : g_inputs_asserted
    always_comb begin
      if (running && past_in_stalled_q) begin
        a_in_valid_held : assert (in_valid);
        a_in_data_stable : assert (in_data == past_in_data_q);
      end
    end
  end

  // OUTPUT SIDE
  always_comb begin
    if (running && past_out_stalled_q) begin
      a_out_valid_held : assert (out_valid);
      a_out_data_stable : assert (out_data == past_out_data_q);
    end
  end

  // One freely chosen entry stands for every entry, so a pop is checked when it takes that one.
  if (ORDER_CHECKED) begin : g_order
    logic             model_empty;
    logic             tracked_pop;
    logic [WIDTH-1:0] tracked_data;

    rwb_stream_order #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_stream_order (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (in_valid),
        .in_ready    (in_ready),
        .in_data     (in_data),
        .out_valid   (out_valid),
        .out_ready   (out_ready),
        .out_data    (out_data),
        .model_empty (model_empty),
        .tracked_pop (tracked_pop),
        .tracked_data(tracked_data)
    );

    always_comb begin
      if (rst_n && out_pop) begin
        a_out_data_order : assert (!model_empty && (!tracked_pop || out_data == tracked_data));
      end
    end
  end

  // LEVELS
  always_comb begin
    if (rst_n) begin
      a_count_range : assert (count <= COUNT_WIDTH'(DEPTH));
      a_full_flag : assert (full == (count == COUNT_WIDTH'(DEPTH)));
      a_empty_flag : assert (empty == (count == '0) && out_valid == !empty);
    end
    if (running) begin
      a_count_step : assert (count == past_count_next_q);
      a_ready_flag : assert (in_ready == !full);
    end
  end

endmodule
