// Record count per candidate of the scheduler's current job.
module rwb_record_once_chk
  import rwb_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             eng_sched_job_valid,
    input logic             eng_sched_job_ready,
    input logic [CandW-1:0] eng_sched_job_num_cand,
    input logic             sched_eng_done_valid,
    input logic             sched_rbuf_wr_valid,
    input logic [CandW-1:0] sched_rbuf_wr_index
);

  logic job_accept;
  logic [MaxCand-1:0][1:0] records_q;  // saturates at 3
  logic [MaxCand-1:0] written;
  logic [MaxCand-1:0] job_cands;
  logic [CandW-1:0] job_size_q;

  assign job_accept = eng_sched_job_valid && eng_sched_job_ready;

  // RECORD COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_q  <= '0;
      job_size_q <= '0;
    end else if (job_accept) begin
      records_q  <= '0;
      job_size_q <= eng_sched_job_num_cand;
    end else if (sched_rbuf_wr_valid && records_q[sched_rbuf_wr_index] != 2'd3) begin
      records_q[sched_rbuf_wr_index] <= records_q[sched_rbuf_wr_index] + 2'd1;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < MaxCand; i++) begin
      written[i]   = (records_q[i] != '0);
      job_cands[i] = (CandW'(i) < job_size_q);
    end
  end

  // EXACTLY ONE RECORD
  a_record_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rbuf_wr_valid |-> records_q[sched_rbuf_wr_index] == '0);

  a_record_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rbuf_wr_valid |-> sched_rbuf_wr_index < job_size_q);

  a_record_before_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_eng_done_valid |-> !sched_rbuf_wr_valid && written == job_cands);

endmodule

bind rwb_scheduler rwb_record_once_chk u_rwb_record_once_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .eng_sched_job_valid   (eng_sched_job_valid),
    .eng_sched_job_ready   (eng_sched_job_ready),
    .eng_sched_job_num_cand(eng_sched_job.num_cand),
    .sched_eng_done_valid  (sched_eng_done_valid),
    .sched_rbuf_wr_valid   (sched_rbuf_wr_valid),
    .sched_rbuf_wr_index   (sched_rbuf_wr_index)
);
