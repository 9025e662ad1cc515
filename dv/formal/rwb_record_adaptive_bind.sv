// Formal start and record properties of adaptive jobs for the rwb_scheduler proof.
bind rwb_scheduler rwb_formal_start u_formal_start (
    .clk  (clk),
    .rst_n(rst_n)
);

bind rwb_scheduler rwb_record_once_props #(
    .ADAPTIVE(1'b1)
) u_record_once_props (
`include "rwb_record_once_ports.svh"
`include "rwb_record_lane_ports.svh"
    .clk  (clk),
    .rst_n(rst_n)
);
