// dec_cc_map_req_pos loads on every fetch_issue, and dec_cc_map_req_valid rises one edge after a
// fetch_issue. The position is read by map_pos_q and by the construction unit's map RAM read
// enables, address and parity register, all of which need dec_cc_map_req_valid.
bind rwb_node_sequencer reset_unread u_m030 (
    .clk  (clk),
    .rst_n(rst_n),
    .load (fetch_issue),
    .read (dec_cc_map_req_valid)
);
