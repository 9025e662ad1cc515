// Bus, interrupt and control checks for rwb_regs.
module rwb_regs_chk
  import rwb_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     s_axil_awready,
    input logic                                                     s_axil_wready,
    input logic              [              1:0]                    s_axil_bresp,
    input logic                                                     s_axil_bvalid,
    input logic                                                     s_axil_bready,
    input logic                                                     s_axil_arready,
    input logic              [             31:0]                    s_axil_rdata,
    input logic              [              1:0]                    s_axil_rresp,
    input logic                                                     s_axil_rvalid,
    input logic                                                     s_axil_rready,
    input logic                                                     regs_eng_abort,
    input logic                                                     regs_eng_enable_set,
    input logic                                                     eng_regs_error_valid,
    input logic                                                     enable_q,
    input logic                                                     halted_q,
    input logic              [         IrqW-1:0]                    irq_status_q,
    input logic              [         IrqW-1:0]                    irq_enable_q,
    input logic                                                     irq,
    input logic              [   OsdClasses-1:0][EscThresholdW-1:0] cfg_esc_threshold,
    input logic                                                     eng_regs_job_valid,
    input logic              [              7:0]                    eng_regs_job_escalations,
    input logic              [   OsdClasses-1:0]                    write_escalation,
    input logic              [EscThresholdW-1:0]                    write_mask,
    input logic              [EscThresholdW-1:0]                    write_bits,
    input logic              [   OsdClasses-1:0][EscThresholdW-1:0] esc_threshold_q,
    input logic              [             31:0]                    count_escalations_q,
    input reject_threshold_t [RejectClasses-1:0]                    cfg_reject_threshold,
    input logic              [              7:0]                    eng_regs_job_rejections,
    input logic              [RejectClasses-1:0]                    write_rejection,
    input logic              [             31:0]                    rejection_write_mask,
    input logic              [             31:0]                    rejection_write_bits,
    input reject_threshold_t [RejectClasses-1:0]                    reject_threshold_q,
    input logic              [     SoftSumW-1:0]                    cfg_pbch_floor,
    input logic                                                     write_pbch_floor,
    input logic              [     SoftSumW-1:0]                    floor_write_mask,
    input logic              [     SoftSumW-1:0]                    floor_write_bits,
    input logic              [     SoftSumW-1:0]                    pbch_floor_q,
    input logic              [             31:0]                    count_rejections_q,
    input logic                                                     read_pending_q,
    input logic              [              9:0]                    read_word_q
);

  localparam logic [9:0] EscalationWord = RegEscThreshold[11:2];
  localparam logic [9:0] CountWord = RegCntEscalations[11:2];
  localparam logic [9:0] RejectionWord = RegRejectThreshold[11:2];
  localparam logic [9:0] RejectionCountWord = RegCntRejections[11:2];
  localparam logic [9:0] PbchFloorWord = RegPbchFloor[11:2];

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !s_axil_awready && !s_axil_wready &&
      !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !regs_eng_abort &&
      !regs_eng_enable_set && !irq);

  a_escalation_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> esc_threshold_q == EscThresholdReset);

  a_count_escalations_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> count_escalations_q == '0);

  a_rejection_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> reject_threshold_q == RejectThresholdReset);

  a_count_rejections_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> count_rejections_q == '0);

  a_pbch_floor_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> pbch_floor_q == PbchFloorReset);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq}
  ));

  // WRITE RESPONSE
  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=>
      s_axil_bvalid);

  a_bresp_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == 2'b00);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !s_axil_awready &&
      !s_axil_wready);

  // READ RESPONSE
  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  a_rresp_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == 2'b00);

  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !$isunknown(s_axil_rdata));

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready);

  // CONTROL
  a_halt_clears_enable :
  assert property (@(posedge clk) disable iff (!rst_n) eng_regs_error_valid |=> !enable_q &&
      halted_q);

  a_enable_set_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_eng_enable_set |=>
      !regs_eng_enable_set);

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_eng_abort |=> !regs_eng_abort);

  a_enable_set_enables :
  assert property (@(posedge clk) disable iff (!rst_n) regs_eng_enable_set |-> enable_q &&
      !halted_q);

  // ESCALATION THRESHOLDS
  a_escalation_cfg :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_esc_threshold == esc_threshold_q);

  for (genvar c = 0; c < OsdClasses; c++) begin : g_escalation
    a_escalation_write :
    assert property (@(posedge clk) disable iff (!rst_n) write_escalation[c] |=>
        esc_threshold_q[c] == (($past(
        esc_threshold_q[c]
    ) & ~$past(
        write_mask
    )) | $past(
        write_bits
    )));

    a_escalation_held :
    assert property (@(posedge clk) disable iff (!rst_n) !write_escalation[c] |=> $stable(
        esc_threshold_q[c]
    ));

    a_escalation_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_pending_q && (read_word_q == EscalationWord + 10'(c)) |=>
        s_axil_rdata == 32'($past(
        esc_threshold_q[c]
    )));
  end

  // ESCALATION COUNTER
  a_count_escalations :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> count_escalations_q == $past(
      count_escalations_q
  ) + ($past(
      eng_regs_job_valid
  ) ? 32'($past(
      eng_regs_job_escalations
  )) : 32'd0));

  a_count_escalations_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending_q && (read_word_q == CountWord)
      |=> s_axil_rdata == $past(
      count_escalations_q
  ));

  // REJECTION THRESHOLDS
  a_rejection_cfg :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_reject_threshold == reject_threshold_q);

  for (genvar r = 0; r < RejectClasses; r++) begin : g_rejection
    a_rejection_write :
    assert property (@(posedge clk) disable iff (!rst_n) write_rejection[r] |=>
        reject_threshold_q[r] == (($past(
        reject_threshold_q[r]
    ) & ~$past(
        rejection_write_mask
    )) | $past(
        rejection_write_bits
    )));

    a_rejection_held :
    assert property (@(posedge clk) disable iff (!rst_n) !write_rejection[r] |=> $stable(
        reject_threshold_q[r]
    ));

    a_rejection_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_pending_q && (read_word_q == RejectionWord + 10'(r)) |=>
        s_axil_rdata == $past(
        reject_threshold_q[r]
    ));
  end

  // REJECTION COUNTER
  a_count_rejections :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> count_rejections_q == $past(
      count_rejections_q
  ) + ($past(
      eng_regs_job_valid
  ) ? 32'($past(
      eng_regs_job_rejections
  )) : 32'd0));

  a_count_rejections_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pending_q && (read_word_q == RejectionCountWord) |=> s_axil_rdata == $past(
      count_rejections_q
  ));

  // PBCH FLOOR
  a_pbch_floor_cfg :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_pbch_floor == pbch_floor_q);

  a_pbch_floor_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_pbch_floor |=> pbch_floor_q == (($past(
      pbch_floor_q
  ) & ~$past(
      floor_write_mask
  )) | $past(
      floor_write_bits
  )));

  a_pbch_floor_held :
  assert property (@(posedge clk) disable iff (!rst_n) !write_pbch_floor |=> $stable(pbch_floor_q));

  a_pbch_floor_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pending_q && (read_word_q == PbchFloorWord) |=> s_axil_rdata == 32'($past(
      pbch_floor_q
  )));

  // INTERRUPT
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(irq_status_q & irq_enable_q)
  ));

endmodule

bind rwb_regs rwb_regs_chk u_rwb_regs_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .s_axil_awready          (s_axil_awready),
    .s_axil_wready           (s_axil_wready),
    .s_axil_bresp            (s_axil_bresp),
    .s_axil_bvalid           (s_axil_bvalid),
    .s_axil_bready           (s_axil_bready),
    .s_axil_arready          (s_axil_arready),
    .s_axil_rdata            (s_axil_rdata),
    .s_axil_rresp            (s_axil_rresp),
    .s_axil_rvalid           (s_axil_rvalid),
    .s_axil_rready           (s_axil_rready),
    .regs_eng_abort          (regs_eng_abort),
    .regs_eng_enable_set     (regs_eng_enable_set),
    .eng_regs_error_valid    (eng_regs_error_valid),
    .enable_q                (enable_q),
    .halted_q                (halted_q),
    .irq_status_q            (irq_status_q),
    .irq_enable_q            (irq_enable_q),
    .irq                     (irq),
    .cfg_esc_threshold       (regs_cfg.esc_threshold),
    .eng_regs_job_valid      (eng_regs_job_valid),
    .eng_regs_job_escalations(eng_regs_job.escalations),
    .write_escalation        (write_escalation),
    .write_mask              (write_mask[EscThresholdW-1:0]),
    .write_bits              (write_bits[EscThresholdW-1:0]),
    .esc_threshold_q         (esc_threshold_q),
    .count_escalations_q     (count_escalations_q),
    .cfg_reject_threshold    (regs_cfg.reject_threshold),
    .eng_regs_job_rejections (eng_regs_job.rejections),
    .write_rejection         (write_rejection),
    .rejection_write_mask    (write_mask),
    .rejection_write_bits    (write_bits),
    .reject_threshold_q      (reject_threshold_q),
    .cfg_pbch_floor          (regs_cfg.pbch_floor),
    .write_pbch_floor        (write_pbch_floor),
    .floor_write_mask        (write_mask[SoftSumW-1:0]),
    .floor_write_bits        (write_bits[SoftSumW-1:0]),
    .pbch_floor_q            (pbch_floor_q),
    .count_rejections_q      (count_rejections_q),
    .read_pending_q          (read_pending_q),
    .read_word_q             (read_word_q)
);
