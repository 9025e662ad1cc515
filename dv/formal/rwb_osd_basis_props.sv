// Formal form of the rwb_osd_basis_chk properties, under the same labels.
module rwb_osd_basis_props
  import rwb_pkg::*;
#(
    parameter int unsigned MsgRows    = 4,
    parameter int unsigned MsgCountW  = $clog2(MsgRows + 1),
    parameter int unsigned MsgIndexW  = $clog2(MsgRows),
    parameter bit          EngineFree = 1'b1                  // M_b is an assumption, not a check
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
    input logic [  MsgRows-1:0]              update_row_q,

    // PIPELINE STATE
    input logic               valid_q1,
    input logic [MsgRows-1:0] product,
    input logic [MsgRows-1:0] update_set_q,
    input logic [MsgRows-1:0] row_limit_q
);

  // HISTORY
  logic                 past_rst_n_q;
  logic                 past_clear_q;
  logic                 past_pivot_valid_q;
  logic [MsgCountW-1:0] past_msg_bits_q;
  logic [  MsgRows-1:0] pivoted_last_q;
  logic                 running;

  always_ff @(posedge clk) begin
    past_rst_n_q       <= rst_n;
    past_clear_q       <= osd_bas_clear;
    past_pivot_valid_q <= bas_scr_pivot_valid;
    past_msg_bits_q    <= osd_bas_msg_bits;
    pivoted_last_q     <= pivoted_q;
  end

  assign running = rst_n && past_rst_n_q;

  // COLUMN DELAY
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
  // The solver picks the start value of followed_row, which then never changes, so the
  // transform checks below cover every pivot row while they keep the column of one alone. Every
  // check of the order-0 and flipped messages at a basis position reads only that column.
  logic [MsgIndexW-1:0] followed_row;

  always_ff @(posedge clk) followed_row <= followed_row;

  logic [MsgRows-1:0] reported_q;
  logic [MsgRows-1:0] reported_hard_q;
  logic [MsgRows-1:0] followed_column_q;
  logic               quiet_q;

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
    if (bas_scr_pivot_valid) reported_hard_q[bas_scr_pivot_row] <= given_hard_q2;
    if (bas_scr_pivot_valid && (bas_scr_pivot_row == followed_row)) begin
      followed_column_q <= given_column_q2;
    end
  end

  // OPEN ROWS
  logic                 first_pass_column;
  logic [  MsgRows-1:0] row_limit;
  logic [  MsgRows-1:0] open_rows;
  logic [  MsgRows-1:0] pivot_onehot;
  logic [MsgCountW-1:0] reported_count;
  logic [MsgCountW-1:0] pivoted_count;

  always_comb begin
    first_pass_column = bas_osd_taken_valid && !bas_scr_column_valid;
    pivot_onehot = MsgRows'(1) << bas_scr_pivot_row;
    reported_count = '0;
    pivoted_count = '0;
    for (int unsigned row = 0; row < MsgRows; row++) begin
      row_limit[row] = (row < 32'(osd_bas_msg_bits));
      reported_count = reported_count + MsgCountW'(reported_q[row]);
      pivoted_count  = pivoted_count + MsgCountW'(pivoted_q[row]);
    end
    open_rows = bas_scr_product & ~reported_q & row_limit;
  end

  // TRANSFORM AGAINST THE BASIS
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

    order0_message = '0;
    for (int unsigned row = 0; row < MsgRows; row++) begin
      if (reported_q[row] && reported_hard_q[row]) begin
        order0_message = order0_message ^ bas_scr_transform[row];
      end
    end

    inverse_holds = 1'b1;
    order0_holds  = 1'b1;
    flips_hold    = 1'b1;
    if (reported_q[followed_row]) begin
      if ((^(order0_message & followed_column_q)) != reported_hard_q[followed_row]) begin
        order0_holds = 1'b0;
      end
      for (int unsigned row = 0; row < MsgRows; row++) begin
        if ((^(bas_scr_transform[row] & followed_column_q)) != (row == 32'(followed_row))) begin
          inverse_holds = 1'b0;
        end
        if (reported_q[row] && ((^((order0_message ^ bas_scr_transform[row]) &
            followed_column_q)) != (reported_hard_q[followed_row] ^ (row == 32'(followed_row))))) begin
          flips_hold = 1'b0;
        end
      end
    end
  end

  // ENGINE
  // Checked from the first cycle after reset, because $past in simulation reads the reset cycle.
  // Inside the whole engine the rule is proved rather than assumed.
  if (EngineFree) begin : g_engine_free
    always_comb begin
      if (rst_n && (osd_bas_msg_bits != past_msg_bits_q)) begin
        a_msg_bits_held : assume (quiet_q);
      end
    end
  end else begin : g_engine_checked
    always_comb begin
      if (rst_n && (osd_bas_msg_bits != past_msg_bits_q)) begin
        a_msg_bits_held : assert (quiet_q);
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      a_count_matches : assert (pivot_count_q == pivoted_count);
      a_one_pivot : assert ((update_row_q & (update_row_q - 1'b1)) == '0);
      a_modes_apart : assert (!(bas_scr_column_valid && bas_scr_pivot_valid));
      a_pivots_reported :
      assert (pivoted_q == (reported_q | (bas_scr_pivot_valid ? pivot_onehot : '0)));
      a_basis_inverse : assert (inverse_holds);
      a_order0_codeword : assert (order0_holds);
      a_flip_codeword : assert (flips_hold);
      if (bas_scr_pivot_valid) begin
        a_count_limit : assert (pivot_count_q <= osd_bas_msg_bits);
        a_pivot_is_column : assert (bas_osd_taken_valid);
        a_pivot_new : assert (!reported_q[bas_scr_pivot_row]);
        a_pivot_lowest :
        assert (open_rows[bas_scr_pivot_row] && ((open_rows & (pivot_onehot - 1'b1)) == '0));
        a_pivot_stop : assert (reported_count < osd_bas_msg_bits);
        a_pivot_unit : assert (pivot_unit_holds);
      end
      if (!quiet_q) begin
        a_full_flag :
        assert (bas_osd_full ==
            ((reported_count + MsgCountW'(bas_scr_pivot_valid)) == osd_bas_msg_bits));
      end
      if (first_pass_column && !bas_scr_pivot_valid) begin
        a_nonbasis_closed : assert (open_rows == '0);
      end
    end

    if (running) begin
      if (past_clear_q) begin
        a_clear : assert ((pivot_count_q == '0) && (pivoted_q == '0) && !bas_scr_pivot_valid);
      end
      if (bas_scr_pivot_valid) begin
        a_pivot_row :
        assert ((32'(bas_scr_pivot_row) < 32'(osd_bas_msg_bits)) &&
            bas_scr_product[bas_scr_pivot_row] && !pivoted_last_q[bas_scr_pivot_row]);
      end
    end
  end

  // PROOF AIDS
  // Pipeline state in terms of the transform as it stands, so that induction needs one step of
  // the row updates and never a chain of them.
  logic [MsgRows-1:0] fixed_expected;
  logic [MsgRows-1:0] output_expected;

  always_comb begin
    for (int unsigned row = 0; row < MsgRows; row++) begin
      fixed_expected[row]  = ^(bas_scr_transform[row] & given_column_q1);
      output_expected[row] = ^(bas_scr_transform[row] & given_column_q2);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (valid_q1) begin
        f_product_fixed : assert (product == fixed_expected);
      end
      if (bas_osd_taken_valid && !bas_scr_pivot_valid) begin
        f_output_product : assert (bas_scr_product == output_expected);
      end
      if (bas_scr_pivot_valid) begin
        f_update_set : assert (update_set_q == (bas_scr_product & ~pivot_onehot));
      end
      if (!quiet_q) begin
        f_row_limit : assert (row_limit_q == row_limit);
      end else begin
        f_quiet :
        assert (!valid_q1 && !bas_osd_taken_valid && !bas_scr_column_valid &&
            !bas_scr_pivot_valid && (pivoted_q == '0) && (pivot_count_q == '0) &&
            (reported_q == '0) && (update_row_q == '0));
      end
      f_update_row : assert (update_row_q == (bas_scr_pivot_valid ? pivot_onehot : '0));
      f_pivoted_in_limit : assert ((pivoted_q & ~row_limit) == '0);
      f_column_is_taken : assert (!bas_scr_column_valid || bas_osd_taken_valid);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      c_full :
      cover (osd_bas_pivot_enable && (pivot_count_q == osd_bas_msg_bits) &&
          (osd_bas_msg_bits != '0));
      c_nonbasis_open :
      cover (first_pass_column && !bas_scr_pivot_valid && !bas_osd_full && (reported_count != '0));
      f_full_rows : cover (bas_osd_full && (osd_bas_msg_bits == MsgCountW'(MsgRows)));
      f_second_pass : cover (bas_scr_column_valid && (reported_count == MsgCountW'(MsgRows)));
    end
    if (running) begin
      c_pivot_run : cover (bas_scr_pivot_valid && past_pivot_valid_q);
    end
  end

endmodule
