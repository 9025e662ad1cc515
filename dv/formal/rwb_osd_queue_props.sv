// Formal form of the re-fetch budget checks of rwb_osd_queue_chk, with the scheduler's contract.
module rwb_osd_queue_props
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic                     sched_osdq_job_valid,
    input osd_job_t                 sched_osdq_job,
    input logic        [CycleW-1:0] eng_osdq_cycle,
    input logic                     sched_osdq_member_valid,
    input logic                     osdq_sched_idle,
    input logic                     osdq_sched_recover_valid,
    input logic                     osdq_sched_recover_ready,
    input osd_decode_t              osdq_sched_recover,

    // QUEUE STATE
    input logic             [                    3:0] state_q,
    input logic                                       queue_out_valid,
    input logic                                       queue_empty,
    input logic                                       push_valid,
    input logic                                       queue_in_ready,
    input logic             [$clog2(MaxCand + 1)-1:0] queue_count,
    input osd_queue_entry_t                           queue_out_data,   // cut, so the head is free
    input osd_queue_entry_t                           head_q,
    input logic             [           OsdCostW-1:0] cost_q,
    input logic             [               CycleW:0] charge_q,
    input logic                                       fits_q,
    input logic             [             CycleW-1:0] elapsed_q,
    input logic                                       origin_valid_q,
    input logic             [             CycleW-1:0] origin_q,
    input logic             [             CycleW-1:0] handoff_cycle_q,
    input logic             [             CycleW-1:0] lag_q
);

  localparam logic [3:0] QueueIdle = 4'd0;
  localparam logic [3:0] QueueCost = 4'd1;
  localparam logic [3:0] QueueCheck = 4'd2;
  localparam logic [3:0] QueueAdmit = 4'd3;
  localparam logic [3:0] QueueRecover = 4'd4;
  localparam logic [CycleW-1:0] RecentAge = CycleW'(1) << (CycleW - 2);
  localparam logic [NLog2W-1:0] MaxNLog2 = NLog2W'(9);

  function automatic logic [31:0] attempt_cost(input osd_queue_entry_t entry);
    logic [31:0] length;
    logic [31:0] rntis;
    length = 32'd1 << entry.decode.n_log2;
    rntis  = '0;
    for (int unsigned r = 0; r < MaxRnti; r++) rntis += 32'(entry.rnti_mask[r]);
    return 32'd768 + (length << 1) + (rntis << entry.decode.n_log2) + (rntis << 6);
  endfunction

  // HISTORY
  logic past_valid_q = 1'b0;  // formal start only
  logic past_rst_n_q;
  logic [CycleW-1:0] past_cycle_q;
  osd_job_t past_job_q;
  logic past_held_q;

  always_ff @(posedge clk) begin
    past_valid_q <= 1'b1;
    past_rst_n_q <= rst_n;
    past_cycle_q <= eng_osdq_cycle;
    past_job_q   <= sched_osdq_job;
    past_held_q  <= rst_n && osdq_sched_recover_valid && !osdq_sched_recover_ready;
  end

  // BUDGET
  // These are the checker's origin, budget and elapsed count.
  logic              job_seen_q;
  logic [CycleW-1:0] chk_origin_q;
  logic [      31:0] budget_q;
  logic [CycleW-1:0] elapsed;
  logic [  CycleW:0] attempt_end;
  logic              over_budget;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_seen_q   <= 1'b0;
      chk_origin_q <= '0;
      budget_q     <= '0;
    end else if (sched_osdq_job_valid) begin
      job_seen_q   <= 1'b1;
      chk_origin_q <= sched_osdq_job.origin;
      budget_q     <= sched_osdq_job.cycle_budget;
    end
  end

  assign elapsed = eng_osdq_cycle - chk_origin_q;
  // The cost stays below 2**13, so one bit past the count's width holds the sum.
  assign attempt_end = (CycleW + 1)'(elapsed) + (CycleW + 1)'(attempt_cost(head_q));
  assign over_budget = attempt_end > (CycleW + 1)'(budget_q);

  // SCHEDULER CONTRACT
  always_comb begin
    if (rst_n && past_valid_q) begin
      f_counter_step : assume (eng_osdq_cycle == past_cycle_q + CycleW'(1));
      if (!sched_osdq_job_valid) f_job_held : assume (sched_osdq_job == past_job_q);
    end
    if (rst_n) begin
      // A job is handed over only to an idle queue, and its members follow the hand-off.
      if (sched_osdq_job_valid) begin
        f_job_idle : assume (osdq_sched_idle);
        f_origin_recent : assume ((eng_osdq_cycle - sched_osdq_job.origin) < RecentAge);
      end
      if (sched_osdq_member_valid) f_member_in_job : assume (job_seen_q);
      // A job has at most one queued decode per candidate, and its first follows an empty queue.
      if (push_valid) f_queue_room : assume (queue_in_ready);
      if (queue_out_valid) f_head_size : assume (queue_out_data.decode.n_log2 <= MaxNLog2);
    end
  end

  // RE-FETCH WITHIN THE BUDGET
  always_comb begin
    if (rst_n) begin
      if (osdq_sched_recover_valid && osdq_sched_recover_ready) begin
        a_refetch_fits : assert (!over_budget);
      end
    end
  end

  // PROOF AIDS
  logic attempt_state;

  assign attempt_state = state_q inside {QueueCheck, QueueAdmit, QueueRecover};

  always_comb begin
    if (rst_n && past_valid_q) begin
      f_origin_copy : assert (chk_origin_q == origin_q);
      f_budget_copy :
      assert (!job_seen_q || sched_osdq_job_valid || budget_q == sched_osdq_job.cycle_budget);
      f_handoff_recent : assert (!job_seen_q || (handoff_cycle_q - origin_q) < RecentAge);
      f_elapsed :
      assert (!job_seen_q || elapsed_q == '1 ||
              elapsed_q == eng_osdq_cycle - handoff_cycle_q - CycleW'(1));
      f_lag :
      assert (!job_seen_q || origin_valid_q || lag_q == handoff_cycle_q - origin_q + CycleW'(1));
      f_queue_empty :
      assert (queue_empty == (queue_count == '0) && (!queue_in_ready || queue_count != MaxCand));
      f_queue_job : assert (queue_empty || job_seen_q);
      f_attempt_job :
      assert (!(attempt_state || state_q == QueueCost) || (job_seen_q && !origin_valid_q));
      f_head_cost :
      assert (!(attempt_state || state_q == QueueCost) ||
              (head_q.decode.n_log2 <= MaxNLog2 && 32'(cost_q) == attempt_cost(
          head_q
      )));
      f_charge :
      assert (!attempt_state ||
              charge_q == (CycleW + 1)'(cost_q) + (CycleW + 1)'(lag_q) + (CycleW + 1)'(1));
      f_fits :
      assert (!(state_q inside {QueueAdmit, QueueRecover}) ||
              fits_q == ((34'(elapsed_q) + 34'(charge_q)) <= 34'(sched_osdq_job.cycle_budget) + 34'd1));
      f_count_origin :
      assert (!job_seen_q || origin_valid_q || elapsed_q == '1 || elapsed == elapsed_q + lag_q);
      f_fits_count :
      assert (!(state_q inside {QueueAdmit, QueueRecover}) || !fits_q ||
              (34'(elapsed_q) + 34'(lag_q) + 34'(cost_q) <= 34'(sched_osdq_job.cycle_budget)));
      f_request_state : assert (!osdq_sched_recover_valid || state_q == QueueRecover);
      f_recover_head : assert (osdq_sched_recover == head_q.decode);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      c_refetch : cover (osdq_sched_recover_valid && osdq_sched_recover_ready);
      c_refetch_withdrawn :
      cover (past_valid_q && past_rst_n_q && past_held_q && !osdq_sched_recover_valid);
    end
  end

endmodule
