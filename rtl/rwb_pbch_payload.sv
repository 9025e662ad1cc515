// PBCH payload stage: descrambling and deinterleaving of a passing block's 32 bits.
module rwb_pbch_payload
  import rwb_pkg::*;
  import rwb_pbch_rom::*;
(
    input logic clk,
    input logic rst_n,

    input logic               in_valid,
    input logic [  PbchA-1:0] in_payload,
    input logic [CellIdW-1:0] in_cell_id,
    input logic               in_lmax64,

    output logic             out_valid,
    output logic [PbchA-1:0] out_payload
);

  logic [      1:0] sequence_offset;  // v
  logic [CellIdW:0] cell_term;
  logic [PbchA-1:0] scramble;
  logic [PbchA-1:0] descrambled;
  logic [PbchA-1:0] payload_d;

  // DESCRAMBLING
  // The SFN's third and second least significant bits are never scrambled and pick the
  // sequence's quarter.
  assign sequence_offset = {in_payload[6], in_payload[24]};
  assign cell_term = {in_cell_id, 1'b1};

  always_comb begin
    for (int unsigned k = 0; k < PbchA; k++) begin
      scramble[k] = ^(cell_term & PbchScrambleWord[in_lmax64][sequence_offset][k]);
    end
  end

  assign descrambled = in_payload ^ scramble;

  // DEINTERLEAVING
  always_comb begin
    for (int unsigned i = 0; i < PbchA; i++) payload_d[i] = descrambled[PbchPayloadSource[i]];
  end

  // OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) out_payload <= payload_d;
  end

endmodule
