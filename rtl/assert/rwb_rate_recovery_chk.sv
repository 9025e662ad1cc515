// Handshake, order and hazard checks for rwb_rate_recovery.
module rwb_rate_recovery_chk
  import rwb_pkg::*;
#(
    parameter int unsigned DRAIN_BOUND = 48
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            sched_rr_req_valid,
    input logic                            sched_rr_req_ready,
    input recover_req_t                    sched_rr_req,
    input logic                            sbuf_rr_valid,
    input logic                            sbuf_rr_ready,
    input logic         [   SoftWordW-1:0] sbuf_rr_data,
    input logic                            sbuf_rr_last,
    input logic                            rr_dec_llr_valid,
    input logic                            rr_dec_llr_half,
    input logic         [LlrWordAddrW-1:0] rr_dec_llr_addr,
    input logic                            rr_osd_llr_valid,
    input logic         [LlrWordAddrW-1:0] rr_osd_llr_addr,
    input logic                            rr_sched_done_valid,
    input logic                            rr_sched_done_half,
    input logic         [    SoftSumW-1:0] rr_sched_done_sum,
    input logic                            load_re,
    input logic                            load_valid_l1,
    input logic         [             4:0] load_row,
    input logic         [             4:0] load_row_l1,
    input logic                            read_re
);

  logic                    req_accept;
  logic                    beat_accept;
  logic                    active_q;
  logic                    loaded_q;
  logic [          EW-1:0] req_e_q;
  logic [      NLog2W-1:0] req_n_log2_q;
  logic                    req_half_q;
  logic                    req_osd_q;
  logic [LlrWordAddrW-1:0] req_lane_word_q;
  logic [             7:0] beats_q;
  logic [             7:0] beats_expected;
  logic [             5:0] writes_q;
  logic [             5:0] writes_expected;
  logic [             6:0] drain_age_q;
  logic [          EW-1:0] values_left_q;
  logic [    SoftSumW-1:0] soft_sum_q;
  logic [    SoftSumW-1:0] beat_soft_sum;

  assign req_accept = sched_rr_req_valid && sched_rr_req_ready;
  assign beat_accept = sbuf_rr_valid && sbuf_rr_ready;
  assign beats_expected = 8'((req_e_q + EW'(Lanes - 1)) >> 4);
  assign writes_expected = 6'((EW'(1) << req_n_log2_q) >> 4);

  // Magnitudes of the beat's values that are among the E of the request
  always_comb begin
    beat_soft_sum = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      int value;

      value = int'($signed(sbuf_rr_data[lane*SoftW+:SoftW]));
      if (EW'(lane) < values_left_q) beat_soft_sum += SoftSumW'((value < 0) ? -value : value);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q        <= 1'b0;
      loaded_q        <= 1'b0;
      req_e_q         <= '0;
      req_n_log2_q    <= '0;
      req_half_q      <= 1'b0;
      req_osd_q       <= 1'b0;
      req_lane_word_q <= '0;
      beats_q         <= '0;
      writes_q        <= '0;
      drain_age_q     <= '0;
      values_left_q   <= '0;
      soft_sum_q      <= '0;
    end else begin
      if (req_accept) begin
        active_q        <= 1'b1;
        loaded_q        <= 1'b0;
        req_e_q         <= sched_rr_req.e;
        req_n_log2_q    <= sched_rr_req.n_log2;
        req_half_q      <= sched_rr_req.half;
        req_osd_q       <= sched_rr_req.osd;
        req_lane_word_q <= LlrWordAddrW'((11'(sched_rr_req.lane) << sched_rr_req.n_log2) >> 4);
        beats_q         <= '0;
        writes_q        <= '0;
        drain_age_q     <= '0;
        values_left_q   <= sched_rr_req.e;
        soft_sum_q      <= '0;
      end else if (rr_sched_done_valid) begin
        active_q <= 1'b0;
      end
      if (beat_accept) begin
        beats_q       <= beats_q + 8'd1;
        values_left_q <= (values_left_q > EW'(Lanes)) ? values_left_q - EW'(Lanes) : '0;
        soft_sum_q    <= soft_sum_q + beat_soft_sum;
        if (sbuf_rr_last) loaded_q <= 1'b1;
      end
      if (rr_dec_llr_valid || rr_osd_llr_valid) writes_q <= writes_q + 6'd1;
      if (loaded_q && active_q) drain_age_q <= drain_age_q + 7'd1;
    end
  end

  // RESET
  // The first sample is left out, because a simulator that starts in two states with the reset
  // already low sees no reset edge before the first clock.
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !sched_rr_req_ready && !sbuf_rr_ready &&
      !rr_dec_llr_valid && !rr_osd_llr_valid && !rr_sched_done_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        sched_rr_req_valid,
        sched_rr_req_ready,
        sbuf_rr_valid,
        sbuf_rr_ready,
        rr_dec_llr_valid,
        rr_osd_llr_valid,
        rr_sched_done_valid
      }
  ));

  // REQUEST AND BEATS
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) sched_rr_req_valid && !sched_rr_req_ready
      |=> sched_rr_req_valid && $stable(
      sched_rr_req
  ));

  a_req_legal :
  assert property (@(posedge clk) disable iff (!rst_n) sched_rr_req_valid |->
      (sched_rr_req.n_log2 >= NLog2W'(MinNLog2)) && (sched_rr_req.n_log2 <= NLog2W'(MaxNLog2)) &&
      (sched_rr_req.e != '0) && (sched_rr_req.e <= EW'(ValuesPerCce << MaxAlLog2)) &&
      ((sched_rr_req.rm_mode == RM_REPETITION) ==
       (sched_rr_req.e >= (EW'(1) << sched_rr_req.n_log2))) &&
      (sched_rr_req.rm_mode inside {RM_REPETITION, RM_PUNCTURE, RM_SHORTEN}));

  // A decoder recovery must fit its lane in the half.
  a_lane_in_half :
  assert property (@(posedge clk) disable iff (!rst_n) sched_rr_req_valid && !sched_rr_req.osd |->
      ((11'(sched_rr_req.lane) + 11'd1) << sched_rr_req.n_log2) <= 11'(MaxN));

  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n) sbuf_rr_valid && !sbuf_rr_ready |=>
      sbuf_rr_valid && $stable(
      sbuf_rr_data
  ) && $stable(
      sbuf_rr_last
  ));

  a_beat_in_request :
  assert property (@(posedge clk) disable iff (!rst_n) beat_accept |-> active_q && !loaded_q);

  a_last_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) beat_accept |->
      sbuf_rr_last == (beats_q == beats_expected - 8'd1));

  // OUTPUT
  a_writes_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) rr_dec_llr_valid |-> active_q && loaded_q
      && (rr_dec_llr_addr == req_lane_word_q + LlrWordAddrW'(writes_q)) &&
      (writes_q < writes_expected) &&
      (rr_dec_llr_half == req_half_q));

  a_osd_writes_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) rr_osd_llr_valid |-> active_q && loaded_q
      && (rr_osd_llr_addr == LlrWordAddrW'(writes_q)) && (writes_q < writes_expected));

  a_one_destination :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!rr_dec_llr_valid || !req_osd_q) && (!rr_osd_llr_valid || req_osd_q));

  a_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) rr_sched_done_valid |-> active_q &&
      (writes_q == writes_expected) && (rr_sched_done_half == req_half_q));

  // S of the request's E values, before repetition combining, with |-32| = 32
  a_done_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      rr_sched_done_valid |-> rr_sched_done_sum == soft_sum_q);

  a_done_sum_known :
  assert property (@(posedge clk) disable iff (!rst_n) rr_sched_done_valid |-> !$isunknown(
      rr_sched_done_sum
  ));

  a_drain_bound :
  assert property (@(posedge clk) disable iff (!rst_n) active_q && loaded_q |->
      drain_age_q < 7'(DRAIN_BOUND));

  // HAZARDS
  // A repeated row is read while the previous beat is written, so the two rows must differ.
  a_no_read_of_written_row :
  assert property (@(posedge clk) disable iff (!rst_n) load_re && load_valid_l1 |->
      load_row != load_row_l1);

  a_readout_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) read_re |-> !load_valid_l1);

endmodule

bind rwb_rate_recovery rwb_rate_recovery_chk u_rwb_rate_recovery_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .sched_rr_req_valid (sched_rr_req_valid),
    .sched_rr_req_ready (sched_rr_req_ready),
    .sched_rr_req       (sched_rr_req),
    .sbuf_rr_valid      (sbuf_rr_valid),
    .sbuf_rr_ready      (sbuf_rr_ready),
    .sbuf_rr_data       (sbuf_rr_data),
    .sbuf_rr_last       (sbuf_rr_last),
    .rr_dec_llr_valid   (rr_dec_llr_valid),
    .rr_dec_llr_half    (rr_dec_llr_half),
    .rr_dec_llr_addr    (rr_dec_llr_addr),
    .rr_osd_llr_valid   (rr_osd_llr_valid),
    .rr_osd_llr_addr    (rr_osd_llr_addr),
    .rr_sched_done_valid(rr_sched_done_valid),
    .rr_sched_done_half (rr_sched_done_half),
    .rr_sched_done_sum  (rr_sched_done_sum),
    .load_re            (load_re),
    .load_valid_l1      (load_valid_l1),
    .load_row           (load_row),
    .load_row_l1        (load_row_l1),
    .read_re            (read_re)
);
