// Proof top for rwb_budget_origin, where the first beat is a free input beside the unit's own.
module rwb_budget_origin_env
  import rwb_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [CycleW-1:0] eng_origin_cycle,
    input logic              collect_origin_exit,
    input logic              collect_origin_take,
    input logic [CycleW-1:0] eng_origin_first_beat_cycle,
    input logic              beat
);

  logic [CycleW-1:0] origin_collect_cycle;

  rwb_formal_start u_formal_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  rwb_budget_origin u_budget_origin (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .eng_origin_cycle           (eng_origin_cycle),
      .collect_origin_exit        (collect_origin_exit),
      .collect_origin_take        (collect_origin_take),
      .eng_origin_first_beat_cycle(eng_origin_first_beat_cycle),
      .origin_collect_cycle       (origin_collect_cycle)
  );

  rwb_budget_origin_props u_budget_origin_props (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .eng_origin_cycle           (eng_origin_cycle),
      .collect_origin_exit        (collect_origin_exit),
      .collect_origin_take        (collect_origin_take),
      .eng_origin_first_beat_cycle(eng_origin_first_beat_cycle),
      .origin_collect_cycle       (origin_collect_cycle),
      .beat                       (beat),
      .exit_cycle_q               (u_budget_origin.exit_cycle_q),
      .exit_stale_q               (u_budget_origin.exit_stale_q)
  );

endmodule
