// Fails when the OSD queue reads a member wait bit before the first job hand-off after reset,
// given that the scheduler hands over a job before any member result of it.
module osdq_job_first (
    input logic clk,
    input logic rst_n,
    input logic job_valid,
    input logic member_valid,
    input logic wait_read
);

  logic started_q = 1'b0;  // formal start only
  logic job_seen_q;

  // The run starts in reset.
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_seen_q <= 1'b0;
    end else if (job_valid) begin
      job_seen_q <= 1'b1;
    end
  end

  // Scheduler order, checked in simulation by a_osdq_job_first of rwb_scheduler_chk
  always_comb begin
    if (rst_n && !job_seen_q) assume (!member_valid);
  end

  always_comb begin
    if (rst_n) assert (!wait_read || job_seen_q);
  end

endmodule

bind rwb_osd_queue osdq_job_first u_osdq_job_first (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_valid   (sched_osdq_job_valid),
    .member_valid(sched_osdq_member_valid),
    .wait_read   (state_q == QUEUE_COST)
);
