// Budget origin checks for rwb_budget_origin, on cycles that do not wrap.
module rwb_budget_origin_chk
  import rwb_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [CycleW-1:0] eng_origin_cycle,
    input logic              collect_origin_exit,
    input logic              collect_origin_take,
    input logic [CycleW-1:0] eng_origin_first_beat_cycle,
    input logic [CycleW-1:0] origin_collect_cycle
);

  localparam longint unsigned StaleAge = 64'd1 << (CycleW - 2);

  logic [CycleW-1:0] last_cycle_q;
  logic [CycleW-1:0] epoch_q;
  logic [CycleW-1:0] epoch;
  logic [      63:0] now;
  logic              exit_seen_q;
  logic [      63:0] exit_time_q;
  logic [CycleW-1:0] beat_age;
  logic [      63:0] beat_time;
  logic              beat_later;
  logic              beat_recent;
  logic [CycleW-1:0] origin_expected;

  // UNWRAPPED TIME
  // The first beat is taken to lie less than 2**32 cycles before its hand-off.
  assign epoch     = epoch_q + CycleW'(eng_origin_cycle < last_cycle_q);
  assign now       = {epoch, eng_origin_cycle};
  assign beat_age  = eng_origin_cycle - eng_origin_first_beat_cycle;
  assign beat_time = now - 64'(beat_age);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_cycle_q <= '0;
      epoch_q      <= '0;
      exit_seen_q  <= 1'b0;
      exit_time_q  <= '0;
    end else begin
      last_cycle_q <= eng_origin_cycle;
      epoch_q      <= epoch;
      if (collect_origin_exit) begin
        exit_seen_q <= 1'b1;
        exit_time_q <= now;
      end
    end
  end

  // EXPECTED ORIGIN
  assign beat_later = !exit_seen_q || (beat_time >= exit_time_q);
  assign beat_recent = (64'(beat_age) < StaleAge);
  assign origin_expected = beat_later ? eng_origin_first_beat_cycle : exit_time_q[CycleW-1:0];

  // A first beat before the exit is handed off less than 2**30 cycles after that beat.
  a_origin_later :
  assert property (@(posedge clk) disable iff (!rst_n)
      collect_origin_take && (beat_later || beat_recent) |=>
      origin_collect_cycle == $past(
      origin_expected
  ));

  a_exit_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(collect_origin_exit && collect_origin_take));

endmodule

bind rwb_budget_origin rwb_budget_origin_chk u_rwb_budget_origin_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .eng_origin_cycle           (eng_origin_cycle),
    .collect_origin_exit        (collect_origin_exit),
    .collect_origin_take        (collect_origin_take),
    .eng_origin_first_beat_cycle(eng_origin_first_beat_cycle),
    .origin_collect_cycle       (origin_collect_cycle)
);
