// decode_half_q takes start_half_q on every start_accept and is read only through decode_done,
// which needs decode_busy_q.
bind rwb_scheduler reset_unread u_m015 (
    .clk  (clk),
    .rst_n(rst_n),
    .load (start_accept),
    .read (decode_busy_q)
);
