// Formal form of the rwb_budget_origin_chk properties, with event ages and reachability.
module rwb_budget_origin_props
  import rwb_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [CycleW-1:0] eng_origin_cycle,
    input logic              collect_origin_exit,
    input logic              collect_origin_take,
    input logic [CycleW-1:0] eng_origin_first_beat_cycle,
    input logic [CycleW-1:0] origin_collect_cycle,
    input logic              beat,                         // the next job's first beat
    input logic [CycleW-1:0] exit_cycle_q,
    input logic              exit_stale_q
);

  // Ages count from 1 in the cycle after their event and stop one past 2**30, so that induction
  // covers gaps of any length.
  localparam logic [CycleW-1:0] StaleAge = CycleW'(1) << (CycleW - 2);
  localparam logic [CycleW-1:0] AgeTop = StaleAge + CycleW'(1);

  // HISTORY
  logic              past_valid_q = 1'b0;  // formal start only
  logic              past_rst_n_q;
  logic [CycleW-1:0] past_cycle_q;

  always_ff @(posedge clk) begin
    past_valid_q <= 1'b1;
    past_rst_n_q <= rst_n;
    past_cycle_q <= eng_origin_cycle;
  end

  // EVENT AGES
  logic              exit_seen_q;
  logic [CycleW-1:0] exit_at_q;
  logic [CycleW-1:0] exit_age_q;
  logic              beat_seen_q;
  logic [CycleW-1:0] beat_at_q;
  logic [CycleW-1:0] beat_age_q;
  logic              beat_after_exit_q;
  logic              take_q;
  logic [CycleW-1:0] expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_seen_q       <= 1'b0;
      exit_at_q         <= '0;
      exit_age_q        <= '0;
      beat_seen_q       <= 1'b0;
      beat_at_q         <= '0;
      beat_age_q        <= '0;
      beat_after_exit_q <= 1'b0;
      take_q            <= 1'b0;
      expected_q        <= '0;
    end else begin
      if (collect_origin_exit) begin
        exit_seen_q <= 1'b1;
        exit_at_q   <= eng_origin_cycle;
        exit_age_q  <= CycleW'(1);
      end else if (exit_seen_q && (exit_age_q != AgeTop)) begin
        exit_age_q <= exit_age_q + CycleW'(1);
      end

      if (beat) begin
        beat_seen_q <= 1'b1;
        beat_at_q   <= eng_origin_cycle;
        beat_age_q  <= CycleW'(1);
      end else begin
        if (collect_origin_take) beat_seen_q <= 1'b0;
        if (beat_seen_q && (beat_age_q != AgeTop)) beat_age_q <= beat_age_q + CycleW'(1);
      end

      // A beat in the cycle of the exit names the same cycle, so either may count as later.
      if (beat) beat_after_exit_q <= 1'b1;
      else if (collect_origin_exit) beat_after_exit_q <= 1'b0;

      take_q <= collect_origin_take;
      if (collect_origin_take) begin
        expected_q <= (!exit_seen_q || beat_after_exit_q) ? beat_at_q : exit_at_q;
      end
    end
  end

  // ENVIRONMENT
  always_comb begin
    if (past_valid_q) begin
      f_counter_step : assume (eng_origin_cycle == past_cycle_q + CycleW'(1));
    end
    if (rst_n && collect_origin_take) begin
      f_take_after_beat : assume (beat_seen_q && eng_origin_first_beat_cycle == beat_at_q);
      f_beat_recent : assume (!exit_seen_q || beat_after_exit_q || beat_age_q < StaleAge);
    end
    if (rst_n) begin
      a_exit_apart : assume (!(collect_origin_exit && collect_origin_take));
    end
  end

  // CHECKS
  always_comb begin
    if (rst_n && past_rst_n_q && take_q) begin
      a_origin_later : assert (origin_collect_cycle == expected_q);
    end
  end

  // PROOF AIDS
  always_comb begin
    if (rst_n) begin
      f_exit_stale : assert (exit_stale_q == (!exit_seen_q || exit_age_q == AgeTop));
      if (exit_seen_q) begin
        f_exit_cycle : assert (exit_cycle_q == exit_at_q);
        f_exit_age_range : assert (exit_age_q != '0 && exit_age_q <= AgeTop);
        if (exit_age_q != AgeTop) begin
          f_exit_age : assert (exit_at_q + exit_age_q == eng_origin_cycle);
        end
      end
      if (beat_seen_q) begin
        f_beat_age_range : assert (beat_age_q != '0 && beat_age_q <= AgeTop);
        if (beat_age_q != AgeTop) begin
          f_beat_age : assert (beat_at_q + beat_age_q == eng_origin_cycle);
        end
      end
      if (beat_seen_q && exit_seen_q) begin
        f_event_order :
        assert (beat_after_exit_q ? beat_age_q <= exit_age_q : exit_age_q <= beat_age_q);
      end
    end
  end

  // REACHABILITY
  // A stale exit lies 2**30 cycles from reset, beyond any cover depth. Induction covers it.
  always_comb begin
    if (rst_n && past_rst_n_q && take_q) begin
      c_beat_later : cover (exit_seen_q && origin_collect_cycle != exit_at_q);
      c_exit_later :
      cover (exit_seen_q && origin_collect_cycle == exit_at_q && beat_at_q != exit_at_q);
      c_wrap_between : cover (exit_seen_q && origin_collect_cycle < exit_at_q);
      c_no_exit : cover (!exit_seen_q);
    end
  end

endmodule
