// The rejection count of the collector is read only into the job's done fields, and no job is
// done before its accept, which clears the count. Its own increments before that are overwritten
// by the same accept.
bind rwb_sched_collect reset_unread u_rejection_count_load (
    .clk  (clk),
    .rst_n(rst_n),
    .load (job_accept),
    .read (sched_state_d == SCHED_DONE)
);
