// Handshake and occupancy checks for rwb_skid_buffer.
module rwb_skid_buffer_chk #(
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

  // RESET
  // The first sample is left out, because a simulator that starts in two states with the reset
  // already low sees no reset edge before the first clock.
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !in_ready && !out_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, in_ready, out_valid, out_ready}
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

  a_out_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_data));

  // OCCUPANCY
  a_occupancy_range :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_q <= 2'd2);

  a_out_valid_matches :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (occupancy_q != '0));

  // Ready stays low for the first cycle after release, so that cycle is left out.
  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) |-> in_ready == (occupancy_q != 2'd2));

endmodule

bind rwb_skid_buffer rwb_skid_buffer_chk #(
    .WIDTH(WIDTH)
) u_rwb_skid_buffer_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
