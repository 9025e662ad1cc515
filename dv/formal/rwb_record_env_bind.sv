// Record count properties for the rwb_record_env proof.
bind rwb_scheduler rwb_record_once_props #(
    .CANDS(4)
) u_record_once_props (
`include "rwb_record_once_ports.svh"
    .clk  (clk),
    .rst_n(rst_n)
);
