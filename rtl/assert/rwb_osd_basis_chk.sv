// Pivot invariants of rwb_osd_basis.
module rwb_osd_basis_chk
  import rwb_pkg::*;
#(
    parameter int unsigned MsgRows   = OsdMsgW,
    parameter int unsigned MsgCountW = $clog2(MsgRows + 1),
    parameter int unsigned MsgIndexW = $clog2(MsgRows)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              osd_bas_clear,
    input logic                              osd_bas_pivot_enable,
    input logic [MsgCountW-1:0]              osd_bas_msg_bits,
    input logic                              osd_bas_valid,
    input logic [  MsgRows-1:0]              osd_bas_column,
    input logic                              osd_bas_hard,
    input logic                              bas_osd_full,
    input logic                              bas_osd_taken_valid,
    input logic                              bas_scr_column_valid,
    input logic                              bas_scr_pivot_valid,
    input logic [MsgIndexW-1:0]              bas_scr_pivot_row,
    input logic [  MsgRows-1:0]              bas_scr_product,
    input logic [  MsgRows-1:0][MsgRows-1:0] bas_scr_transform,
    input logic [  MsgRows-1:0]              pivoted_q,
    input logic [MsgCountW-1:0]              pivot_count_q,
    input logic [  MsgRows-1:0]              update_row_q
);

  logic [MsgRows-1:0] pivoted_last_q;

  always_ff @(posedge clk) pivoted_last_q <= pivoted_q;

  // COLUMN DELAY
  // A column leaves the basis two cycles after it is given, so its own value is kept beside it.
  logic [MsgRows-1:0] given_column_q1;
  logic [MsgRows-1:0] given_column_q2;
  logic               given_hard_q1;
  logic               given_hard_q2;

  always_ff @(posedge clk) begin
    given_column_q1 <= osd_bas_column;
    given_column_q2 <= given_column_q1;
    given_hard_q1   <= osd_bas_hard;
    given_hard_q2   <= given_hard_q1;
  end

  // REPORTED PIVOTS
  logic [MsgRows-1:0]              reported_q;
  logic [MsgRows-1:0][MsgRows-1:0] basis_column_q;
  logic [MsgRows-1:0]              basis_hard_q;
  logic                            quiet_q;  // no column given since the last clear

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported_q <= '0;
      quiet_q    <= 1'b1;
    end else begin
      if (osd_bas_clear) begin
        reported_q <= '0;
      end else if (bas_scr_pivot_valid) begin
        reported_q[bas_scr_pivot_row] <= 1'b1;
      end
      quiet_q <= osd_bas_clear || (quiet_q && !osd_bas_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (bas_scr_pivot_valid) begin
      basis_column_q[bas_scr_pivot_row] <= given_column_q2;
      basis_hard_q[bas_scr_pivot_row]   <= given_hard_q2;
    end
  end

  // OPEN ROWS
  logic                 first_pass_column;
  logic [  MsgRows-1:0] row_limit;
  logic [  MsgRows-1:0] open_rows;
  logic [  MsgRows-1:0] pivot_onehot;
  logic [MsgCountW-1:0] reported_count;

  always_comb begin
    first_pass_column = bas_osd_taken_valid && !bas_scr_column_valid;
    pivot_onehot = MsgRows'(1) << bas_scr_pivot_row;
    reported_count = '0;
    for (int unsigned row = 0; row < MsgRows; row++) begin
      row_limit[row] = (row < 32'(osd_bas_msg_bits));
      reported_count = reported_count + MsgCountW'(reported_q[row]);
    end
    open_rows = bas_scr_product & ~reported_q & row_limit;
  end

  // TRANSFORM AGAINST THE BASIS
  // The heavy checks read only state that changes with a pivot or a clear, to keep simulation fast.
  // The pivot reported in this cycle is checked on its own.
  logic               pivot_unit_holds;
  logic               inverse_holds;
  logic               order0_holds;
  logic               flips_hold;
  logic [MsgRows-1:0] order0_message;

  always_comb begin
    pivot_unit_holds = 1'b1;
    for (int unsigned row = 0; row < MsgRows; row++) begin
      if ((^(bas_scr_transform[row] & given_column_q2)) != (row == 32'(bas_scr_pivot_row))) begin
        pivot_unit_holds = 1'b0;
      end
    end
  end

  always_comb begin
    order0_message = '0;
    for (int unsigned row = 0; row < MsgRows; row++) begin
      if (reported_q[row] && basis_hard_q[row]) begin
        order0_message = order0_message ^ bas_scr_transform[row];
      end
    end

    inverse_holds = 1'b1;
    order0_holds  = 1'b1;
    flips_hold    = 1'b1;
    for (int unsigned pivot = 0; pivot < MsgRows; pivot++) begin
      if (reported_q[pivot]) begin
        if ((^(order0_message & basis_column_q[pivot])) != basis_hard_q[pivot]) begin
          order0_holds = 1'b0;
        end
        for (int unsigned row = 0; row < MsgRows; row++) begin
          if ((^(bas_scr_transform[row] & basis_column_q[pivot])) != (row == pivot)) begin
            inverse_holds = 1'b0;
          end
          if (reported_q[row] && ((^((order0_message ^ bas_scr_transform[row]) &
              basis_column_q[pivot])) != (basis_hard_q[pivot] ^ (row == pivot)))) begin
            flips_hold = 1'b0;
          end
        end
      end
    end
  end

  // PROPERTIES
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {bas_scr_column_valid, bas_scr_pivot_valid, pivoted_q, pivot_count_q}
  ));

  // The engine sets M_b before the first column after a clear and holds it to the next clear.
  a_msg_bits_held :
  assert property (@(posedge clk) disable iff (!rst_n) (osd_bas_msg_bits != $past(
      osd_bas_msg_bits
  )) |-> quiet_q);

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

  a_pivot_is_column :
  assert property (@(posedge clk) disable iff (!rst_n) bas_scr_pivot_valid |-> bas_osd_taken_valid);

  a_pivots_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      pivoted_q == (reported_q | (bas_scr_pivot_valid ? pivot_onehot : '0)));

  a_pivot_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      bas_scr_pivot_valid |-> !reported_q[bas_scr_pivot_row]);

  a_pivot_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      bas_scr_pivot_valid |-> open_rows[bas_scr_pivot_row] &&
      ((open_rows & (pivot_onehot - 1'b1)) == '0));

  a_pivot_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      bas_scr_pivot_valid |-> reported_count < osd_bas_msg_bits);

  // M_b is unknown in simulation until the first attempt loads it.
  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !quiet_q |->
      bas_osd_full == ((reported_count + MsgCountW'(bas_scr_pivot_valid)) == osd_bas_msg_bits));

  a_nonbasis_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_pass_column && !bas_scr_pivot_valid |-> open_rows == '0);

  a_pivot_unit :
  assert property (@(posedge clk) disable iff (!rst_n) bas_scr_pivot_valid |-> pivot_unit_holds);

  a_basis_inverse :
  assert property (@(posedge clk) disable iff (!rst_n) inverse_holds);

  a_order0_codeword :
  assert property (@(posedge clk) disable iff (!rst_n) order0_holds);

  a_flip_codeword :
  assert property (@(posedge clk) disable iff (!rst_n) flips_hold);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      osd_bas_pivot_enable && (pivot_count_q == osd_bas_msg_bits) && (osd_bas_msg_bits != '0));

  c_pivot_run :
  cover property (@(posedge clk) disable iff (!rst_n) bas_scr_pivot_valid ##1 bas_scr_pivot_valid);

  c_nonbasis_open :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_pass_column && !bas_scr_pivot_valid && !bas_osd_full && (reported_count != '0));

endmodule

bind rwb_osd_basis rwb_osd_basis_chk #(
    .MsgRows  (MsgRows),
    .MsgCountW(MsgCountW),
    .MsgIndexW(MsgIndexW)
) u_rwb_osd_basis_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .osd_bas_clear       (osd_bas_clear),
    .osd_bas_pivot_enable(osd_bas_pivot_enable),
    .osd_bas_msg_bits    (osd_bas_msg_bits),
    .osd_bas_valid       (osd_bas_valid),
    .osd_bas_column      (osd_bas_column),
    .osd_bas_hard        (osd_bas_hard),
    .bas_osd_full        (bas_osd_full),
    .bas_osd_taken_valid (bas_osd_taken_valid),
    .bas_scr_column_valid(bas_scr_column_valid),
    .bas_scr_pivot_valid (bas_scr_pivot_valid),
    .bas_scr_pivot_row   (bas_scr_pivot_row),
    .bas_scr_product     (bas_scr_product),
    .bas_scr_transform   (bas_scr_transform),
    .pivoted_q           (pivoted_q),
    .pivot_count_q       (pivot_count_q),
    .update_row_q        (update_row_q)
);
