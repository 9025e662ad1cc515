// Record count properties for the rwb_record_env proof of adaptive jobs.

// The filter takes a status with escalations past the reachability depth, so that cover point is
// left to the scheduler proof.
bind rwb_scheduler rwb_record_once_props #(
    .CANDS       (4),
    .ADAPTIVE    (1'b1),
    .STATUS_COVER(1'b0)
) u_record_once_props (
`include "rwb_record_once_ports.svh"
`include "rwb_record_lane_ports.svh"
    .clk  (clk),
    .rst_n(rst_n)
);
