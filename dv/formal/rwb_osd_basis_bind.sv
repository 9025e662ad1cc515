// Formal start and pivot properties for the rwb_osd_basis proof.
bind rwb_osd_basis rwb_formal_start u_formal_start (
    .clk  (clk),
    .rst_n(rst_n)
);

bind rwb_osd_basis rwb_osd_basis_props #(
    .MsgRows  (MsgRows),
    .MsgCountW(MsgCountW),
    .MsgIndexW(MsgIndexW)
) u_osd_basis_props (
    .clk                 (clk),
    .rst_n               (rst_n),
    .osd_bas_clear       (osd_bas_clear),
    .osd_bas_pivot_enable(osd_bas_pivot_enable),
    .osd_bas_msg_bits    (osd_bas_msg_bits),
    .osd_bas_valid       (osd_bas_valid),
    .osd_bas_column      (osd_bas_column),
    .osd_bas_hard        (osd_bas_hard),
    .bas_osd_full        (bas_osd_full),
    .bas_osd_taken_valid (bas_osd_taken_valid),
    .bas_scr_column_valid(bas_scr_column_valid),
    .bas_scr_pivot_valid (bas_scr_pivot_valid),
    .bas_scr_pivot_row   (bas_scr_pivot_row),
    .bas_scr_product     (bas_scr_product),
    .bas_scr_transform   (bas_scr_transform),
    .pivoted_q           (pivoted_q),
    .pivot_count_q       (pivot_count_q),
    .update_row_q        (update_row_q),
    .valid_q1            (valid_q1),
    .product             (product),
    .update_set_q        (update_set_q),
    .row_limit_q         (row_limit_q)
);
