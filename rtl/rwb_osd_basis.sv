// OSD first pass: row reduction of the sorted generator columns in the square transform.
module rwb_osd_basis
  import rwb_pkg::*;
#(
    parameter int unsigned MsgRows   = OsdMsgW,
    parameter int unsigned MsgCountW = $clog2(MsgRows + 1),
    parameter int unsigned MsgIndexW = $clog2(MsgRows)
) (
    input logic clk,
    input logic rst_n,

    // CONTROL
    input  logic                 osd_bas_clear,
    input  logic                 osd_bas_pivot_enable,
    input  logic [MsgCountW-1:0] osd_bas_msg_bits,
    output logic                 bas_osd_full,
    output logic                 bas_osd_taken_valid,

    // COLUMNS
    input logic                  osd_bas_valid,
    input logic [   MsgRows-1:0] osd_bas_column,
    input logic [      PosW-1:0] osd_bas_pos,
    input logic                  osd_bas_hard,
    input logic [      MagW-1:0] osd_bas_weight,
    input logic [OsdCrcRows-1:0] osd_bas_hits,
    input logic                  osd_bas_last,

    // SECOND PASS
    output logic                               bas_scr_column_valid,
    output logic                               bas_scr_pivot_valid,
    output logic [ MsgIndexW-1:0]              bas_scr_pivot_row,
    output logic [   MsgRows-1:0]              bas_scr_product,
    output logic [      PosW-1:0]              bas_scr_pos,
    output logic                               bas_scr_hard,
    output logic [      MagW-1:0]              bas_scr_weight,
    output logic [OsdCrcRows-1:0]              bas_scr_hits,
    output logic                               bas_scr_last,
    output logic [   MsgRows-1:0][MsgRows-1:0] bas_scr_transform
);

  // TRANSFORM
  logic [   MsgRows-1:0][MsgRows-1:0] transform_q;
  logic [   MsgRows-1:0]              pivoted_q;
  logic [ MsgCountW-1:0]              pivot_count_q;
  logic [   MsgRows-1:0]              row_limit_q;

  // PRODUCT STAGE
  logic                               valid_q1;
  logic [   MsgRows-1:0]              product_q1;
  logic [      PosW-1:0]              pos_q1;
  logic                               hard_q1;
  logic [      MagW-1:0]              weight_q1;
  logic [OsdCrcRows-1:0]              hits_q1;
  logic                               last_q1;

  // PIVOT STAGE
  logic [   MsgRows-1:0]              update_row_q;  // pivot taken last cycle, one-hot
  logic [   MsgRows-1:0]              update_set_q;  // rows that took it
  logic                               update_carry;
  logic [   MsgRows-1:0]              product;
  logic [   MsgRows-1:0]              product_fixed;
  logic [   MsgRows-1:0]              open_plain;
  logic [   MsgRows-1:0]              open_fixed;
  logic                               pivot_any;
  logic [   MsgRows-1:0]              pivot_onehot;
  logic [ MsgIndexW-1:0]              pivot_index;
  logic [   MsgRows-1:0]              pivot_data;
  logic                               pivot_take;

  // PRODUCT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= osd_bas_valid && !osd_bas_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (osd_bas_valid) begin
      for (int unsigned row = 0; row < MsgRows; row++) begin
        product_q1[row] <= ^(transform_q[row] & osd_bas_column);
      end
      pos_q1    <= osd_bas_pos;
      hard_q1   <= osd_bas_hard;
      weight_q1 <= osd_bas_weight;
      hits_q1   <= osd_bas_hits;
      last_q1   <= osd_bas_last;
    end
  end

  // CORRECTION AND PIVOT
  // The product was taken before last cycle's pivot reached the transform, so it is corrected
  // here with that one pivot rather than recomputed. The lowest open row is searched for both
  // values of the correction while the correction itself is found, to keep the search off the
  // critical path.
  function automatic logic [MsgRows-1:0] lowest_row(logic [MsgRows-1:0] rows);
    logic [MsgRows-1:0] below;
    below = rows << 1;
    for (int unsigned span = 1; span < MsgRows; span = span * 2) below = below | (below << span);
    return rows & ~below;
  endfunction

  always_comb begin
    product_fixed = product_q1 ^ update_set_q;
    open_plain    = product_q1 & ~pivoted_q & row_limit_q;
    open_fixed    = product_fixed & ~pivoted_q & row_limit_q;
    update_carry  = |(product_q1 & update_row_q);
    if (update_carry) begin
      product      = product_fixed;
      pivot_any    = (open_fixed != '0);
      pivot_onehot = lowest_row(open_fixed);
    end else begin
      product      = product_q1;
      pivot_any    = (open_plain != '0);
      pivot_onehot = lowest_row(open_plain);
    end
    pivot_take = valid_q1 && osd_bas_pivot_enable && (pivot_count_q < osd_bas_msg_bits) &&
        pivot_any;
    pivot_index = '0;
    pivot_data = '0;
    for (int unsigned row = 0; row < MsgRows; row++) begin
      if (pivot_onehot[row]) begin
        pivot_index = pivot_index | MsgIndexW'(row);
        pivot_data  = pivot_data | transform_q[row];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (osd_bas_clear) begin
      for (int unsigned row = 0; row < MsgRows; row++) begin
        transform_q[row] <= MsgRows'(1) << row;
      end
    end else if (pivot_take) begin
      for (int unsigned row = 0; row < MsgRows; row++) begin
        if (product[row] && !pivot_onehot[row]) begin
          transform_q[row] <= transform_q[row] ^ pivot_data;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pivoted_q     <= '0;
      pivot_count_q <= '0;
      update_row_q  <= '0;
      update_set_q  <= '0;
      row_limit_q   <= '0;
    end else if (osd_bas_clear) begin
      pivoted_q     <= '0;
      pivot_count_q <= '0;
      update_row_q  <= '0;
      update_set_q  <= '0;
      row_limit_q   <= '0;
    end else begin
      for (int unsigned row = 0; row < MsgRows; row++) begin
        row_limit_q[row] <= (row < 32'(osd_bas_msg_bits));
      end
      update_row_q <= pivot_take ? pivot_onehot : '0;
      update_set_q <= product & ~pivot_onehot;
      if (pivot_take) begin
        pivoted_q     <= pivoted_q | pivot_onehot;
        pivot_count_q <= pivot_count_q + 1'b1;
      end
    end
  end

  assign bas_osd_full      = (pivot_count_q == osd_bas_msg_bits);
  assign bas_scr_transform = transform_q;

  // OUTPUTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bas_osd_taken_valid  <= 1'b0;
      bas_scr_column_valid <= 1'b0;
      bas_scr_pivot_valid  <= 1'b0;
    end else begin
      bas_osd_taken_valid  <= valid_q1 && !osd_bas_clear;
      bas_scr_column_valid <= valid_q1 && !osd_bas_clear && !osd_bas_pivot_enable;
      bas_scr_pivot_valid  <= pivot_take && !osd_bas_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      bas_scr_pivot_row <= pivot_index;
      bas_scr_product   <= product;
      bas_scr_pos       <= pos_q1;
      bas_scr_hard      <= hard_q1;
      bas_scr_weight    <= weight_q1;
      bas_scr_hits      <= hits_q1;
      bas_scr_last      <= last_q1;
    end
  end

endmodule
