// Two-entry skid buffer with registered ready, valid and data.
module rwb_skid_buffer #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             in_push;
  logic             out_pop;
  logic             out_free;
  logic             out_load_en;
  logic             skid_load_en;
  logic             out_valid_en;
  logic             out_valid_d;
  logic             skid_valid_d;

  // HANDSHAKES
  assign in_push = in_valid && in_ready;
  assign out_pop = out_valid && out_ready;
  assign out_free = !out_valid || out_ready;

  // OUTPUT REGISTER
  assign out_load_en = out_free && (skid_valid_q || in_push);
  assign out_valid_en = out_free;
  assign out_valid_d = skid_valid_q || in_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_valid_en) begin
      out_valid <= out_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load_en) out_data <= skid_valid_q ? skid_data_q : in_data;
  end

  // SKID REGISTER
  assign skid_load_en = in_push && !out_free;

  assign skid_valid_d = skid_load_en || (skid_valid_q && !out_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (skid_load_en || out_pop) begin
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_load_en) skid_data_q <= in_data;
  end

  // INPUT READY
  // Ready is a flop of its own so that it stays low in reset and rises on the first edge after.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready <= 1'b0;
    end else begin
      in_ready <= !skid_valid_d;
    end
  end

endmodule
