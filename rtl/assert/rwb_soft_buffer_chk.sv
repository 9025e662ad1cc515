// Stream, bind and bank checks for rwb_soft_buffer.
module rwb_soft_buffer_chk
  import rwb_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_axis_tvalid,
    input logic                        s_axis_tready,
    input logic                        eng_sbuf_bind_valid,
    input logic                        eng_sbuf_bind_ready,
    input bind_t                       eng_sbuf_bind,
    input logic                        eng_sbuf_bind_aborted,
    input logic                        sbuf_eng_done_valid,
    input logic                        sched_sbuf_gather_valid,
    input logic                        sched_sbuf_gather_ready,
    input gather_req_t                 sched_sbuf_gather,
    input logic                        head_valid_q,
    input logic                        head_aborted_q,
    input logic                        head_bank,
    input logic                        next_valid_q,
    input logic                        next_bank,
    input logic                        running_q,
    input logic                        pending_valid_q,
    input logic                        beat_start,
    input logic                        beat_ahead,
    input logic                        beat_behind,
    input logic                        beat_take,
    input logic                        head_end,
    input logic                        eng_sbuf_abort,
    input logic                        head_valid_d,
    input logic                        head_aborted_d,
    input logic                        pending_valid_d,
    input logic        [OccasionW-1:0] beat_number,
    input logic        [OccasionW-1:0] head_occasion,
    input logic                        write_valid_q,
    input logic                        write_bank_q,
    input logic                        gather_read_en,
    input logic                        gather_read_bank
);

  logic                 bind_push;
  logic                 gather_accept;
  logic [OccasionW-1:0] distance;

  assign bind_push     = eng_sbuf_bind_valid && eng_sbuf_bind_ready;
  assign gather_accept = sched_sbuf_gather_valid && sched_sbuf_gather_ready;
  assign distance      = beat_number - head_occasion;

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |->
      !s_axis_tready && !eng_sbuf_bind_ready && !sbuf_eng_done_valid && !sched_sbuf_gather_ready);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axis_tready, eng_sbuf_bind_ready, sbuf_eng_done_valid, sched_sbuf_gather_ready}
  ));

  // STREAM
  a_ready_from_next_state :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 ##1 1'b1 |-> s_axis_tready == ($past(
      head_valid_d && !head_aborted_d && !pending_valid_d
  ) && !eng_sbuf_abort));

  a_ready_needs_bind :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> head_valid_q);

  a_ready_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && !eng_sbuf_abort |->
      s_axis_tready);

  a_pending_waits :
  assert property (@(posedge clk) disable iff (!rst_n) pending_valid_q |->
      !running_q && !s_axis_tready);

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> !$isunknown(
      s_axis_tvalid
  ));

  // ABORT
  // Nothing taken from the pulse cycle on belongs to an aborted bind, and a marked bind ends at
  // the head without a beat.
  a_abort_drops_ready :
  assert property (@(posedge clk) disable iff (!rst_n) eng_sbuf_abort |-> !s_axis_tready ##1
      !s_axis_tready);

  a_abort_beat_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) eng_sbuf_abort |=> !write_valid_q);

  a_ready_unmarked :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> !head_aborted_q);

  a_no_beat_for_marked :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> !head_aborted_q);

  a_marked_head_ends :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid_q && head_aborted_q |-> head_end);

  a_marked_bind_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) bind_push && eng_sbuf_bind_aborted &&
      !head_valid_q |=> !s_axis_tready);

  // OCCASION NUMBERS
  a_start_matches :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take && !running_q |->
      beat_start && beat_number == head_occasion);

  a_ahead_ends_head :
  assert property (@(posedge clk) disable iff (!rst_n) beat_ahead |->
      head_end && !beat_take && distance inside {[8'd1 : 8'd127]});

  a_ahead_kept :
  assert property (@(posedge clk) disable iff (!rst_n) beat_ahead && !eng_sbuf_abort |=>
      pending_valid_q);

  a_behind_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) beat_behind && !eng_sbuf_abort |->
      !head_end && !beat_take && distance[OccasionW-1]);

  a_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {beat_start, beat_ahead, beat_behind}
  ));

  // BINDS
  a_bind_held :
  assert property (@(posedge clk) disable iff (!rst_n) eng_sbuf_bind_valid && !eng_sbuf_bind_ready
      |=> eng_sbuf_bind_valid && $stable(
      eng_sbuf_bind
  ));

  a_bind_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) bind_push |->
      !(head_valid_q && head_bank == eng_sbuf_bind.bank) &&
      !(next_valid_q && next_bank == eng_sbuf_bind.bank));

  a_next_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) next_valid_q |-> head_valid_q);

  // GATHER
  a_gather_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_sbuf_gather_valid && !sched_sbuf_gather_ready
      |=> sched_sbuf_gather_valid && $stable(
      sched_sbuf_gather
  ));

  a_gather_range :
  assert property (@(posedge clk) disable iff (!rst_n) gather_accept |->
      sched_sbuf_gather.al_log2 <= AlW'(MaxAlLog2) &&
      32'(sched_sbuf_gather.first_cce) + (32'd1 << sched_sbuf_gather.al_log2) <= MaxCce);

  a_gather_bank_done :
  assert property (@(posedge clk) disable iff (!rst_n) gather_accept |->
      !(head_valid_q && head_bank == sched_sbuf_gather.bank) &&
      !(next_valid_q && next_bank == sched_sbuf_gather.bank));

  a_banks_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_valid_q && gather_read_en && write_bank_q == gather_read_bank));

endmodule

bind rwb_soft_buffer rwb_soft_buffer_chk u_rwb_soft_buffer_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .s_axis_tvalid          (s_axis_tvalid),
    .s_axis_tready          (s_axis_tready),
    .eng_sbuf_bind_valid    (eng_sbuf_bind_valid),
    .eng_sbuf_bind_ready    (eng_sbuf_bind_ready),
    .eng_sbuf_bind          (eng_sbuf_bind),
    .eng_sbuf_bind_aborted  (eng_sbuf_bind_aborted),
    .sbuf_eng_done_valid    (sbuf_eng_done_valid),
    .sched_sbuf_gather_valid(sched_sbuf_gather_valid),
    .sched_sbuf_gather_ready(sched_sbuf_gather_ready),
    .sched_sbuf_gather      (sched_sbuf_gather),
    .head_valid_q           (head_valid_q),
    .head_aborted_q         (head_q.aborted),
    .head_bank              (head_q.job.bank),
    .next_valid_q           (next_valid_q),
    .next_bank              (next_q.job.bank),
    .running_q              (running_q),
    .pending_valid_q        (pending_valid_q),
    .beat_start             (beat_start),
    .beat_ahead             (beat_ahead),
    .beat_behind            (beat_behind),
    .beat_take              (beat_take),
    .head_end               (head_end),
    .eng_sbuf_abort         (eng_sbuf_abort),
    .head_valid_d           (head_valid_d),
    .head_aborted_d         (head_d.aborted),
    .pending_valid_d        (pending_valid_d),
    .beat_number            (beat_number),
    .head_occasion          (head_q.job.occasion),
    .write_valid_q          (write_valid_q),
    .write_bank_q           (write_bank_q),
    .gather_read_en         (gather_read_en),
    .gather_read_bank       (gather_read_bank)
);
