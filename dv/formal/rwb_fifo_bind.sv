// Formal start and properties for the rwb_fifo proof.
bind rwb_fifo rwb_formal_start u_formal_start (
    .clk  (clk),
    .rst_n(rst_n)
);

// The upstream unit is outside the proof, so the input-side properties are assumed.
bind rwb_fifo rwb_fifo_props #(
    .WIDTH         (WIDTH),
    .DEPTH         (DEPTH),
    .COUNT_WIDTH   (COUNT_WIDTH),
    .INPUTS_ASSUMED(1'b1),
    .ORDER_CHECKED (1'b1)
) u_fifo_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count),
    .full     (full),
    .empty    (empty)
);
