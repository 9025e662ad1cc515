// Formal form of the rwb_skid_buffer_chk properties, under the same labels.
module rwb_skid_buffer_props #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic       in_push;
  logic       out_pop;
  logic [1:0] occupancy_q;

  assign in_push = in_valid && in_ready;
  assign out_pop = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + 2'(in_push) - 2'(out_pop);
    end
  end

  // HISTORY
  // A property that spans two cycles is checked only if rst_n was high in both, as disable iff
  // drops the attempt otherwise.
  logic             past_rst_n_q;
  logic             past_in_stalled_q;
  logic [WIDTH-1:0] past_in_data_q;
  logic             past_out_stalled_q;
  logic [WIDTH-1:0] past_out_data_q;
  logic             running;

  always_ff @(posedge clk) begin
    past_rst_n_q       <= rst_n;
    past_in_stalled_q  <= in_valid && !in_ready;
    past_in_data_q     <= in_data;
    past_out_stalled_q <= out_valid && !out_ready;
    past_out_data_q    <= out_data;
  end

  assign running = rst_n && past_rst_n_q;

  // RESET
  always_comb begin
    if (!rst_n) begin
      a_quiet_in_reset : assert (!in_ready && !out_valid);
    end
  end

  // INPUT SIDE
  // The upstream unit is outside the proof, so these are assumed.
  always_comb begin
    if (running && past_in_stalled_q) begin
      a_in_valid_held : assume (in_valid);
      a_in_data_stable : assume (in_data == past_in_data_q);
    end
  end

  // OUTPUT SIDE
  always_comb begin
    if (running && past_out_stalled_q) begin
      a_out_valid_held : assert (out_valid);
      a_out_data_stable : assert (out_data == past_out_data_q);
    end
  end

  // OCCUPANCY
  always_comb begin
    if (rst_n) begin
      a_occupancy_range : assert (occupancy_q <= 2'd2);
      a_out_valid_matches : assert (out_valid == (occupancy_q != '0));
    end
    if (running) begin
      a_ready_when_room : assert (in_ready == (occupancy_q != 2'd2));
    end
  end

  // ENTRY ORDER
  // The skid buffer checker has no data order property, so this one is formal only.
  logic             model_empty;
  logic             tracked_pop;
  logic [WIDTH-1:0] tracked_data;

  rwb_stream_order #(
      .WIDTH(WIDTH),
      .DEPTH(2)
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

endmodule

bind rwb_skid_buffer rwb_formal_start u_formal_start (
    .clk  (clk),
    .rst_n(rst_n)
);

bind rwb_skid_buffer rwb_skid_buffer_props #(
    .WIDTH(WIDTH)
) u_skid_buffer_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
