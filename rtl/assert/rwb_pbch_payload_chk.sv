// Latency and fixed-bit checks for rwb_pbch_payload.
module rwb_pbch_payload_chk
  import rwb_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic [  PbchA-1:0] in_payload,
    input logic [CellIdW-1:0] in_cell_id,
    input logic               in_lmax64,
    input logic               out_valid,
    input logic [  PbchA-1:0] out_payload
);

  // INPUTS
  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {in_payload, in_cell_id, in_lmax64}
  ));

  a_cell_id :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> 32'(in_cell_id) <= MaxCellId);

  // LATENCY
  // Every input comes out exactly one cycle later, and the output holds until the next one.
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> out_valid);

  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |=> !out_valid);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |=> $stable(out_payload));

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_payload));

  // UNSCRAMBLED BITS
  // The SFN's third and second least significant bits and the half-frame bit only move.
  a_fixed_bits :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> out_payload[25] == $past(
      in_payload[6]
  ) && out_payload[26] == $past(
      in_payload[24]
  ) && out_payload[28] == $past(
      in_payload[0]
  ));

  a_ssb_bits :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_lmax64 |=>
      out_payload[31:29] == {$past(
      in_payload[2]
  ), $past(
      in_payload[3]
  ), $past(
      in_payload[5]
  )});

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid ##1 in_valid);

endmodule

bind rwb_pbch_payload rwb_pbch_payload_chk u_rwb_pbch_payload_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_payload (in_payload),
    .in_cell_id (in_cell_id),
    .in_lmax64  (in_lmax64),
    .out_valid  (out_valid),
    .out_payload(out_payload)
);
