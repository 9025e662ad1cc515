// The rejection verdict of the list manager is read only while a decode is busy, and busy is set
// only by a decode's start, which clears the verdict.
bind rwb_list_manager reset_unread u_reject_hit_load (
    .clk  (clk),
    .rst_n(rst_n),
    .load (crc_lm_start_valid),
    .read (busy_q)
);
