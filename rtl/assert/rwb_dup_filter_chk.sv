// Request, record and count checks for rwb_dup_filter.
module rwb_dup_filter_chk
  import rwb_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       sched_dup_start_valid,
    input dup_start_t                 sched_dup_start,
    input logic                       dup_sched_done_valid,
    input logic           [      7:0] dup_sched_done_count,
    input logic                       dup_rbuf_req_valid,
    input logic                       dup_rbuf_req_ready,
    input logic                       dup_rbuf_req_write,
    input logic                       dup_rbuf_req_half,
    input logic           [CandW-1:0] dup_rbuf_req_index,
    input result_record_t             dup_rbuf_req_record
);

  logic       busy_q;
  logic       parity_q;
  logic       enable_q;
  logic [7:0] writes_q;
  logic       request_accept;

  assign request_accept = dup_rbuf_req_valid && dup_rbuf_req_ready;

  // RUN TRACKING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      parity_q <= 1'b0;
      enable_q <= 1'b0;
      writes_q <= '0;
    end else if (sched_dup_start_valid) begin
      busy_q   <= 1'b1;
      parity_q <= sched_dup_start.parity;
      enable_q <= sched_dup_start.enable;
      writes_q <= '0;
    end else begin
      if (dup_sched_done_valid) busy_q <= 1'b0;
      if (request_accept && dup_rbuf_req_write) writes_q <= writes_q + 1'b1;
    end
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !dup_rbuf_req_valid && !dup_sched_done_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dup_rbuf_req_valid, dup_sched_done_valid}
  ));

  // RUN
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sched_dup_start_valid |-> !busy_q);

  a_done_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) dup_sched_done_valid |-> busy_q);

  a_done_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      dup_sched_done_valid |-> dup_sched_done_count == writes_q && !dup_rbuf_req_valid);

  a_disabled_touches_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) dup_rbuf_req_valid |-> busy_q && enable_q);

  // REQUESTS
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) dup_rbuf_req_valid && !dup_rbuf_req_ready
      |=> dup_rbuf_req_valid && $stable(
      {dup_rbuf_req_write, dup_rbuf_req_half, dup_rbuf_req_index, dup_rbuf_req_record}
  ));

  a_request_half :
  assert property (@(posedge clk) disable iff (!rst_n) dup_rbuf_req_valid |->
      dup_rbuf_req_half == parity_q && 32'(dup_rbuf_req_index) < MaxCand);

  // A removed record stays a PASS and names another candidate.
  a_write_marks_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) dup_rbuf_req_valid && dup_rbuf_req_write
      |-> dup_rbuf_req_record.duplicate && dup_rbuf_req_record.outcome == OUTCOME_PASS &&
      dup_rbuf_req_record.kept_index != dup_rbuf_req_index);

  c_duplicate_removed :
  cover property (@(posedge clk) disable iff (!rst_n) request_accept && dup_rbuf_req_write);

endmodule

bind rwb_dup_filter rwb_dup_filter_chk u_rwb_dup_filter_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sched_dup_start_valid(sched_dup_start_valid),
    .sched_dup_start      (sched_dup_start),
    .dup_sched_done_valid (dup_sched_done_valid),
    .dup_sched_done_count (dup_sched_done_count),
    .dup_rbuf_req_valid   (dup_rbuf_req_valid),
    .dup_rbuf_req_ready   (dup_rbuf_req_ready),
    .dup_rbuf_req_write   (dup_rbuf_req_write),
    .dup_rbuf_req_half    (dup_rbuf_req_half),
    .dup_rbuf_req_index   (dup_rbuf_req_index),
    .dup_rbuf_req_record  (dup_rbuf_req_record)
);
