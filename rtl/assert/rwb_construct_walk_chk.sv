// Position count checks for rwb_construct_walk.
module rwb_construct_walk_chk
  import rwb_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          cc_walk_start,
    input logic          cc_scan_start,
    input logic          walk_cc_done,
    input logic          walk_cc_scan_done,
    input logic [KW-1:0] k,
    input logic [EW-1:0] e,
    input logic [KW-1:0] walk_remaining_q,
    input logic [KW-1:0] scan_count_q
);

  logic walking_q;
  logic scanning_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q  <= 1'b0;
      scanning_q <= 1'b0;
    end else begin
      if (cc_walk_start) walking_q <= 1'b1;
      else if (walk_cc_done) walking_q <= 1'b0;
      if (cc_scan_start) scanning_q <= 1'b1;
      else if (walk_cc_scan_done) scanning_q <= 1'b0;
    end
  end

  // A legal pair (K at most E) always finds its K positions, and the scan hands out exactly the
  // positions found, each with its own interleaver entry.
  a_positions_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking_q && walk_cc_done && (EW'(k) <= e) |-> walk_remaining_q == '0);

  a_positions_scanned :
  assert property (@(posedge clk) disable iff (!rst_n) scanning_q && walk_cc_scan_done |->
      scan_count_q == k - walk_remaining_q);

endmodule

bind rwb_construct_walk rwb_construct_walk_chk u_rwb_construct_walk_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cc_walk_start    (cc_walk_start),
    .cc_scan_start    (cc_scan_start),
    .walk_cc_done     (walk_cc_done),
    .walk_cc_scan_done(walk_cc_scan_done),
    .k                (cc_walk_code.k),
    .e                (cc_walk_code.e),
    .walk_remaining_q (walk_remaining_q),
    .scan_count_q     (scan_count_q)
);
