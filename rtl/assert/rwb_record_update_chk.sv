// Record updates and the filter's time to the status, for the scheduler's current job.
module rwb_record_update_chk
  import rwb_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 eng_sched_job_valid,
    input logic                 eng_sched_job_ready,
    input logic     [CandW-1:0] eng_sched_job_num_cand,
    input logic                 eng_sched_job_parity,
    input logic                 sched_eng_done_valid,
    input logic                 sched_rbuf_wr_valid,
    input logic                 sched_rbuf_wr_half,
    input logic     [CandW-1:0] sched_rbuf_wr_index,
    input logic     [      2:0] sched_rbuf_wr_flags,
    input logic                 osdq_rbuf_req_valid,
    input logic                 osdq_rbuf_req_ready,
    input logic                 osdq_rbuf_req_write,
    input logic                 osdq_rbuf_req_half,
    input logic     [CandW-1:0] osdq_rbuf_req_index,
    input logic     [      2:0] osdq_rbuf_req_flags,
    input outcome_e             osdq_rbuf_req_outcome,
    input logic                 dup_rbuf_req_valid,
    input logic                 dup_rbuf_req_ready,
    input logic                 dup_rbuf_req_write,
    input logic                 dup_rbuf_req_half,
    input logic     [CandW-1:0] dup_rbuf_req_index,
    input logic     [      2:0] dup_rbuf_req_flags,
    input logic                 sched_dup_start_valid,
    input logic                 sched_sbuf_gather_valid,
    input logic                 sched_sbuf_gather_ready,
    input logic                 sched_rr_req_valid,
    input logic                 sched_rr_req_ready,
    input logic                 rr_sched_done_valid,
    input logic                 osdq_sched_recover_valid,
    input logic                 osdq_sched_recover_ready,
    input logic                 sched_osd_start_valid,
    input logic                 sched_osd_start_ready,
    input logic                 sched_osd_flush_valid,
    input logic                 osd_sched_done_valid,
    input logic                 sched_osdq_abort
);

  localparam int unsigned BoundW = 16;

  logic job_accept;
  logic osdq_update;
  logic dup_update;
  logic job_open_q;
  logic job_parity_q;
  logic [CandW-1:0] job_size_q;
  logic [MaxCand-1:0] recorded_q;
  logic filter_wait_q;
  logic [BoundW-1:0] filter_cycles_q;
  logic [BoundW-1:0] status_bound;

  assign job_accept  = eng_sched_job_valid && eng_sched_job_ready;
  assign osdq_update = osdq_rbuf_req_valid && osdq_rbuf_req_ready && osdq_rbuf_req_write;
  assign dup_update  = dup_rbuf_req_valid && dup_rbuf_req_ready && dup_rbuf_req_write;

  // JOB AND RECORDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q   <= 1'b0;
      job_parity_q <= 1'b0;
      job_size_q   <= '0;
      recorded_q   <= '0;
    end else if (job_accept) begin
      job_open_q   <= 1'b1;
      job_parity_q <= eng_sched_job_parity;
      job_size_q   <= eng_sched_job_num_cand;
      recorded_q   <= '0;
    end else begin
      if (sched_eng_done_valid) job_open_q <= 1'b0;
      if (sched_rbuf_wr_valid) recorded_q[sched_rbuf_wr_index] <= 1'b1;
    end
  end

  // RECORD FLAGS
  // Rejected, escalated and two-path, as the last write of each record left them
  logic [MaxCand-1:0][2:0] flags_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q <= '0;
    end else begin
      if (sched_rbuf_wr_valid) flags_q[sched_rbuf_wr_index] <= sched_rbuf_wr_flags;
      if (osdq_update) flags_q[osdq_rbuf_req_index] <= osdq_rbuf_req_flags;
    end
  end

  // FILTER TIME
  // With n candidates the filter takes at most 4 + n * (4 + 5 * (n - 1)) cycles from its start
  // to the status: four a row, five for each beater read of a row, and four to finish.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_wait_q   <= 1'b0;
      filter_cycles_q <= '0;
    end else if (sched_dup_start_valid || filter_wait_q) begin
      filter_wait_q   <= !sched_eng_done_valid;
      filter_cycles_q <= sched_dup_start_valid ? BoundW'(1) : filter_cycles_q + BoundW'(1);
    end
  end

  assign status_bound = BoundW'(4) + BoundW'(job_size_q) * (BoundW'(5) * BoundW'(job_size_q) - 1);

  // TIME AFTER THE LAST RECORD
  // Once every candidate has its record, the job takes at most 22 cycles a candidate more than
  // the filter's bound, not counting cycles in which it waits on a neighbour: a gather, recovery
  // or OSD start not taken, an OSD recovery without its done, or an attempt running unaborted.
  logic all_recorded;
  logic neighbour_wait;
  logic recover_open_q;
  logic osd_running_q;
  logic tail_q;
  logic [BoundW-1:0] tail_cycles_q;
  logic [BoundW-1:0] tail_bound;

  always_comb begin
    all_recorded = 1'b1;
    for (int unsigned i = 0; i < MaxCand; i++) begin
      if (CandW'(i) < job_size_q && !recorded_q[i]) all_recorded = 1'b0;
    end
  end

  assign neighbour_wait = (sched_sbuf_gather_valid && !sched_sbuf_gather_ready) ||
      (sched_rr_req_valid && !sched_rr_req_ready) || recover_open_q ||
      (sched_osd_start_valid && !sched_osd_start_ready) ||
      (osd_running_q && !osd_sched_done_valid && !sched_osdq_abort);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recover_open_q <= 1'b0;
      osd_running_q  <= 1'b0;
    end else begin
      if ((osdq_sched_recover_valid && osdq_sched_recover_ready) || rr_sched_done_valid) begin
        recover_open_q <= osdq_sched_recover_valid && osdq_sched_recover_ready;
      end
      if (sched_osd_start_valid && sched_osd_start_ready) osd_running_q <= 1'b1;
      else if (osd_sched_done_valid || sched_osd_flush_valid) osd_running_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q        <= 1'b0;
      tail_cycles_q <= '0;
    end else if (job_accept || sched_eng_done_valid) begin
      tail_q        <= 1'b0;
      tail_cycles_q <= '0;
    end else if (tail_q) begin
      if (!neighbour_wait) tail_cycles_q <= tail_cycles_q + BoundW'(1);
    end else begin
      tail_q <= job_open_q && all_recorded && !sched_rbuf_wr_valid;
    end
  end

  assign tail_bound = BoundW'(22) * BoundW'(job_size_q) + BoundW'(4) + status_bound;

  // RECORD WRITES
  a_record_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rbuf_wr_valid |-> job_open_q && sched_rbuf_wr_half == job_parity_q);

  // An OSD or duplicate update rewrites a record of the open job that the scheduler has written.
  a_update_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      osdq_update |-> job_open_q && !sched_eng_done_valid && osdq_rbuf_req_half == job_parity_q &&
      osdq_rbuf_req_index < job_size_q && recorded_q[osdq_rbuf_req_index]);

  a_dup_update_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      dup_update |-> job_open_q && !sched_eng_done_valid && dup_rbuf_req_half == job_parity_q &&
      dup_rbuf_req_index < job_size_q && recorded_q[dup_rbuf_req_index]);

  // An OSD record keeps the flags of its list decode, and an ABORTED record carries none.
  a_osdq_flags :
  assert property (@(posedge clk) disable iff (!rst_n) osdq_update |->
      ((osdq_rbuf_req_outcome == OUTCOME_ABORTED) ? (osdq_rbuf_req_flags == '0) :
       (osdq_rbuf_req_flags == flags_q[osdq_rbuf_req_index])));

  a_dup_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      dup_update |-> dup_rbuf_req_flags == flags_q[dup_rbuf_req_index]);

  // STATUS
  a_status_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !filter_wait_q || filter_cycles_q <= status_bound);

  a_tail_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !tail_q || tail_cycles_q <= tail_bound);

endmodule

bind rwb_pdcch_top rwb_record_update_chk u_rwb_record_update_chk (
    .clk(clk),
    .rst_n(rst_sync_n),
    .eng_sched_job_valid(eng_sched_job_valid),
    .eng_sched_job_ready(eng_sched_job_ready),
    .eng_sched_job_num_cand(eng_sched_job.num_cand),
    .eng_sched_job_parity(eng_sched_job.parity),
    .sched_eng_done_valid(sched_eng_done_valid),
    .sched_rbuf_wr_valid(sched_rbuf_wr_valid),
    .sched_rbuf_wr_half(sched_rbuf_wr_half),
    .sched_rbuf_wr_index(sched_rbuf_wr_index),
    .sched_rbuf_wr_flags({
      sched_rbuf_wr_record.rejected, sched_rbuf_wr_record.escalated, sched_rbuf_wr_record.two_path
    }),
    .osdq_rbuf_req_valid(osdq_rbuf_req_valid),
    .osdq_rbuf_req_ready(osdq_rbuf_req_ready),
    .osdq_rbuf_req_write(osdq_rbuf_req_write),
    .osdq_rbuf_req_half(osdq_rbuf_req_half),
    .osdq_rbuf_req_index(osdq_rbuf_req_index),
    .osdq_rbuf_req_flags({
      osdq_rbuf_req_record.rejected, osdq_rbuf_req_record.escalated, osdq_rbuf_req_record.two_path
    }),
    .osdq_rbuf_req_outcome(osdq_rbuf_req_record.outcome),
    .dup_rbuf_req_valid(dup_rbuf_req_valid),
    .dup_rbuf_req_ready(dup_rbuf_req_ready),
    .dup_rbuf_req_write(dup_rbuf_req_write),
    .dup_rbuf_req_half(dup_rbuf_req_half),
    .dup_rbuf_req_index(dup_rbuf_req_index),
    .dup_rbuf_req_flags({
      dup_rbuf_req_record.rejected, dup_rbuf_req_record.escalated, dup_rbuf_req_record.two_path
    }),
    .sched_dup_start_valid(sched_dup_start_valid),
    .sched_sbuf_gather_valid(sched_sbuf_gather_valid),
    .sched_sbuf_gather_ready(sched_sbuf_gather_ready),
    .sched_rr_req_valid(sched_rr_req_valid),
    .sched_rr_req_ready(sched_rr_req_ready),
    .rr_sched_done_valid(rr_sched_done_valid),
    .osdq_sched_recover_valid(osdq_sched_recover_valid),
    .osdq_sched_recover_ready(osdq_sched_recover_ready),
    .sched_osd_start_valid(sched_osd_start_valid),
    .sched_osd_start_ready(sched_osd_start_ready),
    .sched_osd_flush_valid(sched_osd_flush_valid),
    .osd_sched_done_valid(osd_sched_done_valid),
    .sched_osdq_abort(sched_osdq_abort)
);
