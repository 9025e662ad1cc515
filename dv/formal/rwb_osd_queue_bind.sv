// Formal start and re-fetch budget properties for the rwb_osd_queue proof.
bind rwb_osd_queue rwb_formal_start u_formal_start (
    .clk  (clk),
    .rst_n(rst_n)
);

bind rwb_osd_queue rwb_osd_queue_props u_osd_queue_props (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .sched_osdq_job_valid    (sched_osdq_job_valid),
    .sched_osdq_job          (sched_osdq_job),
    .eng_osdq_cycle          (eng_osdq_cycle),
    .sched_osdq_member_valid (sched_osdq_member_valid),
    .osdq_sched_idle         (osdq_sched_idle),
    .osdq_sched_recover_valid(osdq_sched_recover_valid),
    .osdq_sched_recover_ready(osdq_sched_recover_ready),
    .osdq_sched_recover      (osdq_sched_recover),
    .state_q                 (state_q),
    .queue_out_valid         (queue_out_valid),
    .queue_empty             (queue_empty),
    .push_valid              (push_valid),
    .queue_in_ready          (queue_in_ready),
    .queue_count             (queue_count),
    .queue_out_data          (queue_out_data),
    .head_q                  (head_q),
    .cost_q                  (cost_q),
    .charge_q                (charge_q),
    .fits_q                  (fits_q),
    .elapsed_q               (elapsed_q),
    .origin_valid_q          (origin_valid_q),
    .origin_q                (origin_q),
    .handoff_cycle_q         (handoff_cycle_q),
    .lag_q                   (lag_q)
);
