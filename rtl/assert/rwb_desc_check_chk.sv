// Beat and row sequence checks for rwb_desc_check.
module rwb_desc_check_chk
  import rwb_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       eng_check_start,
    input logic       eng_check_beat_valid,
    input logic       check_eng_row_valid,
    input logic [3:0] check_eng_row_index,
    input logic       check_eng_done_valid,
    input logic [3:0] beat_count_q
);

  logic [4:0] beats_q;
  logic [3:0] next_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q <= '0;
    end else if (eng_check_start || eng_check_beat_valid) begin
      beats_q <= eng_check_start ? '0 : beats_q + 5'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_row_q <= '0;
    end else if (eng_check_start || check_eng_row_valid) begin
      next_row_q <= eng_check_start ? '0 : check_eng_row_index + 4'd1;
    end
  end

  a_start_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(eng_check_start && eng_check_beat_valid));

  a_beat_limit :
  assert property (@(posedge clk) disable iff (!rst_n) eng_check_beat_valid |-> beats_q < 5'(
      DescBeats) && beat_count_q == beats_q[3:0]);

  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) check_eng_row_valid |->
      check_eng_row_index == next_row_q);

  a_done_with_last_row :
  assert property (@(posedge clk) disable iff (!rst_n) check_eng_done_valid |->
      check_eng_row_valid && check_eng_row_index == 4'(MaxCand / CandPerBeat - 1));

endmodule

bind rwb_desc_check rwb_desc_check_chk u_rwb_desc_check_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .eng_check_start     (eng_check_start),
    .eng_check_beat_valid(eng_check_beat_valid),
    .check_eng_row_valid (check_eng_row_valid),
    .check_eng_row_index (check_eng_row_index),
    .check_eng_done_valid(check_eng_done_valid),
    .beat_count_q        (beat_count_q)
);
