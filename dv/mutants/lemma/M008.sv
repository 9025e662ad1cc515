// idle_count_q clears on every edge with beat_valid or without running_q, and is read by
// end_timeout and by its own increment, both of which need running_q.
bind rwb_soft_buffer reset_unread u_m008 (
    .clk  (clk),
    .rst_n(rst_n),
    .load (beat_valid || !running_q),
    .read (running_q)
);
