// Handshake, attempt and record checks for rwb_osd_queue.
module rwb_osd_queue_chk
  import rwb_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            sched_osdq_job_valid,
    input logic                            sched_osdq_job_parity,
    input logic           [    CycleW-1:0] sched_osdq_job_origin,
    input logic           [          31:0] sched_osdq_job_budget,
    input logic           [    CycleW-1:0] eng_osdq_cycle,
    input logic           [   MaxRnti-1:0] head_rnti_mask,
    input logic                            sched_osdq_job_pbch,
    input logic           [  SoftSumW-1:0] head_soft_sum,
    input logic           [  SoftSumW-1:0] regs_osdq_pbch_floor,
    input logic                            payload_in_valid,
    input logic                            osdq_sched_idle,
    input logic                            osdq_sched_recover_valid,
    input logic                            osdq_sched_recover_ready,
    input osd_decode_t                     osdq_sched_recover,
    input logic                            sched_osd_start_valid,
    input logic                            sched_osd_start_ready,
    input osd_start_t                      sched_osd_start,
    input logic                            sched_osd_flush_valid,
    input logic                            osd_sched_rnti_valid,
    input logic           [RntiIndexW-1:0] osd_sched_rnti_index,
    input logic                            osd_sched_done_valid,
    input logic                            osdq_rbuf_req_valid,
    input logic                            osdq_rbuf_req_ready,
    input logic                            osdq_rbuf_req_write,
    input logic                            osdq_rbuf_req_half,
    input logic           [     CandW-1:0] osdq_rbuf_req_index,
    input result_record_t                  osdq_rbuf_req_record,
    input logic                            push_valid,
    input logic                            queue_in_ready
);

  logic               parity_q;
  logic               attempt_q;  // started and not yet done or flushed
  logic [MaxRnti-1:0] results_left_q;
  logic [MaxCand-1:0] written_q;
  logic               request_accept;
  logic [ CycleW-1:0] origin_q;
  logic [       31:0] budget_q;
  logic [ CycleW-1:0] elapsed;
  logic [        3:0] head_rntis;
  logic [       63:0] code_length;
  logic [       63:0] attempt_end;
  logic               over_budget;
  logic               pbch_q;
  logic               floor_met_q;  // of the running or last attempt

  assign request_accept = osdq_rbuf_req_valid && osdq_rbuf_req_ready;

  // PBCH FLOOR
  // The decode's S is compared with the floor as the attempt starts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pbch_q      <= 1'b0;
      floor_met_q <= 1'b0;
    end else begin
      if (sched_osdq_job_valid) pbch_q <= sched_osdq_job_pbch;
      if (sched_osd_start_valid && sched_osd_start_ready) begin
        floor_met_q <= head_soft_sum >= regs_osdq_pbch_floor;
      end
    end
  end

  a_pbch_pass_floor :
  assert property (@(posedge clk) disable iff (!rst_n) request_accept && osdq_rbuf_req_write &&
      osdq_rbuf_req_record.osd && osdq_rbuf_req_record.outcome == OUTCOME_PASS && pbch_q |->
      floor_met_q);

  a_pbch_pass_record :
  assert property (@(posedge clk) disable iff (!rst_n) request_accept && osdq_rbuf_req_write &&
      osdq_rbuf_req_record.outcome == OUTCOME_PASS && pbch_q |->
      osdq_rbuf_req_record.rnti_index == '0 && osdq_rbuf_req_record.rnti_value == '0 &&
      osdq_rbuf_req_record.payload[PayloadW-1:PbchA] == '0);

  // A PDCCH record never goes through the payload stage.
  a_pdcch_no_stage :
  assert property (@(posedge clk) disable iff (!rst_n) payload_in_valid |-> pbch_q);

  c_pbch_pass :
  cover property (@(posedge clk) disable iff (!rst_n) request_accept && osdq_rbuf_req_write &&
      osdq_rbuf_req_record.osd && pbch_q);

  c_pbch_under_floor :
  cover property (@(posedge clk) disable iff (!rst_n)
      sched_osd_start_valid && sched_osd_start_ready && sched_osdq_job_pbch &&
      head_soft_sum < regs_osdq_pbch_floor);

  // BUDGET
  // Elapsed cycles from the origin plus the attempt's cost, 256 + 2N + R * (N + 64) + 512
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      origin_q <= '0;
      budget_q <= '0;
    end else if (sched_osdq_job_valid) begin
      origin_q <= sched_osdq_job_origin;
      budget_q <= sched_osdq_job_budget;
    end
  end

  // The count wraps with the cycle counter, so the difference is taken at its width.
  assign elapsed = eng_osdq_cycle - origin_q;
  assign head_rntis = 4'($countones(head_rnti_mask));
  assign code_length = 64'd1 << osdq_sched_recover.n_log2;
  assign attempt_end = 64'(elapsed) + 64'd768 + 2 * code_length +
      64'(head_rntis) * (code_length + 64'd64);
  assign over_budget = attempt_end > 64'(budget_q);

  // TRACKING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q  <= 1'b0;
      written_q <= '0;
    end else if (sched_osdq_job_valid) begin
      parity_q  <= sched_osdq_job_parity;
      written_q <= '0;
    end else if (request_accept && osdq_rbuf_req_write) begin
      written_q[osdq_rbuf_req_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt_q      <= 1'b0;
      results_left_q <= '0;
    end else if (sched_osd_start_valid && sched_osd_start_ready) begin
      attempt_q      <= 1'b1;
      results_left_q <= sched_osd_start.rnti_mask;
    end else begin
      if (osd_sched_done_valid || sched_osd_flush_valid) attempt_q <= 1'b0;
      if (osd_sched_rnti_valid) results_left_q[osd_sched_rnti_index] <= 1'b0;
    end
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !osdq_sched_recover_valid &&
      !sched_osd_start_valid && !sched_osd_flush_valid && !osdq_rbuf_req_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        osdq_sched_idle,
        osdq_sched_recover_valid,
        sched_osd_start_valid,
        sched_osd_flush_valid,
        osdq_rbuf_req_valid
      }
  ));

  // HELD REQUESTS
  // A re-fetch request is withdrawn only once its attempt no longer fits the budget.
  a_recover_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      osdq_sched_recover_valid && !osdq_sched_recover_ready |=> over_budget ||
      (osdq_sched_recover_valid && $stable(
      osdq_sched_recover
  )));

  a_start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_osd_start_valid && !sched_osd_start_ready |=> sched_osd_start_valid && $stable(
      sched_osd_start
  ));

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) osdq_rbuf_req_valid && !osdq_rbuf_req_ready
      |=> osdq_rbuf_req_valid && $stable(
      {osdq_rbuf_req_write, osdq_rbuf_req_half, osdq_rbuf_req_index, osdq_rbuf_req_record}
  ));

  // ATTEMPTS
  a_refetch_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      osdq_sched_recover_valid && osdq_sched_recover_ready |-> !over_budget);

  // One attempt runs at a time, and its LLRs are recovered while none runs.
  a_one_attempt :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_osd_start_valid || osdq_sched_recover_valid |-> !attempt_q);

  a_start_rntis :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_osd_start_valid |-> sched_osd_start.rnti_mask != '0);

  a_flush_in_attempt :
  assert property (@(posedge clk) disable iff (!rst_n) sched_osd_flush_valid |-> attempt_q);

  // The OSD reports each attempt RNTI once, lowest index first.
  a_result_in_attempt :
  assert property (@(posedge clk) disable iff (!rst_n) osd_sched_rnti_valid |-> attempt_q &&
      results_left_q[osd_sched_rnti_index] &&
      ((results_left_q & ((MaxRnti'(1) << osd_sched_rnti_index) - 1'b1)) == '0));

  a_done_after_results :
  assert property (@(posedge clk) disable iff (!rst_n)
      osd_sched_done_valid |-> attempt_q && results_left_q == '0);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> queue_in_ready);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) osdq_sched_idle |-> !attempt_q &&
      !osdq_sched_recover_valid && !sched_osd_start_valid && !osdq_rbuf_req_valid);

  // RECORDS
  a_request_half :
  assert property (@(posedge clk) disable iff (!rst_n) osdq_rbuf_req_valid |->
      osdq_rbuf_req_half == parity_q && 32'(osdq_rbuf_req_index) < MaxCand);

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      osdq_rbuf_req_valid && osdq_rbuf_req_write |-> !written_q[osdq_rbuf_req_index]);

  a_write_kind :
  assert property (@(posedge clk) disable iff (!rst_n) osdq_rbuf_req_valid && osdq_rbuf_req_write
      |-> (osdq_rbuf_req_record.outcome == OUTCOME_PASS && osdq_rbuf_req_record.osd &&
      osdq_rbuf_req_record.confidence == '0) || (osdq_rbuf_req_record.outcome == OUTCOME_FAIL &&
      osdq_rbuf_req_record.osd_skipped) || (osdq_rbuf_req_record.outcome == OUTCOME_ABORTED &&
      osdq_rbuf_req_record.metric == '0));

  c_skip :
  cover property (@(posedge clk) disable iff (!rst_n) request_accept && osdq_rbuf_req_write &&
      osdq_rbuf_req_record.osd_skipped);

  c_osd_pass :
  cover property (@(posedge clk) disable iff (!rst_n) request_accept && osdq_rbuf_req_write &&
      osdq_rbuf_req_record.osd);

  c_flush :
  cover property (@(posedge clk) disable iff (!rst_n) sched_osd_flush_valid);

  c_refetch_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n)
      osdq_sched_recover_valid && !osdq_sched_recover_ready ##1 !osdq_sched_recover_valid);

endmodule

bind rwb_osd_queue rwb_osd_queue_chk u_rwb_osd_queue_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .sched_osdq_job_valid    (sched_osdq_job_valid),
    .sched_osdq_job_parity   (sched_osdq_job.parity),
    .sched_osdq_job_origin   (sched_osdq_job.origin),
    .sched_osdq_job_budget   (sched_osdq_job.cycle_budget),
    .eng_osdq_cycle          (eng_osdq_cycle),
    .head_rnti_mask          (head_q.rnti_mask),
    .sched_osdq_job_pbch     (sched_osdq_job.pbch),
    .head_soft_sum           (head_q.decode.soft_sum),
    .regs_osdq_pbch_floor    (regs_osdq_pbch_floor),
    .payload_in_valid        (payload_in_valid),
    .osdq_sched_idle         (osdq_sched_idle),
    .osdq_sched_recover_valid(osdq_sched_recover_valid),
    .osdq_sched_recover_ready(osdq_sched_recover_ready),
    .osdq_sched_recover      (osdq_sched_recover),
    .sched_osd_start_valid   (sched_osd_start_valid),
    .sched_osd_start_ready   (sched_osd_start_ready),
    .sched_osd_start         (sched_osd_start),
    .sched_osd_flush_valid   (sched_osd_flush_valid),
    .osd_sched_rnti_valid    (osd_sched_rnti_valid),
    .osd_sched_rnti_index    (osd_sched_rnti.rnti_index),
    .osd_sched_done_valid    (osd_sched_done_valid),
    .osdq_rbuf_req_valid     (osdq_rbuf_req_valid),
    .osdq_rbuf_req_ready     (osdq_rbuf_req_ready),
    .osdq_rbuf_req_write     (osdq_rbuf_req_write),
    .osdq_rbuf_req_half      (osdq_rbuf_req_half),
    .osdq_rbuf_req_index     (osdq_rbuf_req_index),
    .osdq_rbuf_req_record    (osdq_rbuf_req_record),
    .push_valid              (push_valid),
    .queue_in_ready          (queue_in_ready)
);
