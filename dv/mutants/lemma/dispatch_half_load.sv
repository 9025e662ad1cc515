// The decoding half of the dispatcher is read only by a decode's done, by pending or cancelled
// escalations and by an escalation's start, and none of them comes before the first start of a
// group, which loads it.
bind rwb_sched_dispatch reset_unread u_dispatch_half_load (
    .clk  (clk),
    .rst_n(rst_n),
    .load (start_half_accept),
    .read (decode_done || (escalate_pending_q != '0) || start_escalation_q)
);
