// Pivot invariants of rwb_osd_basis.
module rwb_osd_basis_chk
  import rwb_pkg::*;
#(
    parameter int unsigned MsgCountW = $clog2(OsdMsgW + 1),
    parameter int unsigned MsgIndexW = $clog2(OsdMsgW)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 osd_bas_clear,
    input logic                 osd_bas_pivot_enable,
    input logic [MsgCountW-1:0] osd_bas_msg_bits,
    input logic                 bas_scr_column_valid,
    input logic                 bas_scr_pivot_valid,
    input logic [MsgIndexW-1:0] bas_scr_pivot_row,
    input logic [  OsdMsgW-1:0] bas_scr_product,
    input logic [  OsdMsgW-1:0] pivoted_q,
    input logic [MsgCountW-1:0] pivot_count_q,
    input logic [  OsdMsgW-1:0] update_row_q
);

  logic [OsdMsgW-1:0] pivoted_last_q;

  always_ff @(posedge clk) pivoted_last_q <= pivoted_q;

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {bas_scr_column_valid, bas_scr_pivot_valid, pivoted_q, pivot_count_q}
  ));

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pivot_count_q) == $countones(pivoted_q));

  a_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      bas_scr_pivot_valid |-> pivot_count_q <= osd_bas_msg_bits);

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      osd_bas_clear |=> (pivot_count_q == '0) && (pivoted_q == '0) && !bas_scr_pivot_valid);

  a_one_pivot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(update_row_q));

  // A pivot row is new, below M_b, and was 1 in the corrected product.
  a_pivot_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      bas_scr_pivot_valid |-> (32'(bas_scr_pivot_row) < 32'(osd_bas_msg_bits)) &&
      bas_scr_product[bas_scr_pivot_row] && !pivoted_last_q[bas_scr_pivot_row]);

  a_modes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bas_scr_column_valid && bas_scr_pivot_valid));

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      osd_bas_pivot_enable && (pivot_count_q == osd_bas_msg_bits) && (osd_bas_msg_bits != '0));

endmodule

bind rwb_osd_basis rwb_osd_basis_chk #(
    .MsgCountW(MsgCountW),
    .MsgIndexW(MsgIndexW)
) u_rwb_osd_basis_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .osd_bas_clear       (osd_bas_clear),
    .osd_bas_pivot_enable(osd_bas_pivot_enable),
    .osd_bas_msg_bits    (osd_bas_msg_bits),
    .bas_scr_column_valid(bas_scr_column_valid),
    .bas_scr_pivot_valid (bas_scr_pivot_valid),
    .bas_scr_pivot_row   (bas_scr_pivot_row),
    .bas_scr_product     (bas_scr_product),
    .pivoted_q           (pivoted_q),
    .pivot_count_q       (pivot_count_q),
    .update_row_q        (update_row_q)
);
