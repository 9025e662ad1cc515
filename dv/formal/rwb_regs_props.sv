// Formal form of the rwb_regs_chk properties, under the same labels, with reachability.
module rwb_regs_props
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
    input logic              [   OsdClasses-1:0]                    write_escalation,
    input logic              [EscThresholdW-1:0]                    write_mask,
    input logic              [EscThresholdW-1:0]                    write_bits,
    input logic              [   OsdClasses-1:0][EscThresholdW-1:0] esc_threshold_q,
    input logic              [             31:0]                    count_escalations_q,
    input reject_threshold_t [RejectClasses-1:0]                    cfg_reject_threshold,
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

  // HISTORY
  // A property that spans two cycles is checked only if rst_n was high in both, as disable iff
  // drops the attempt otherwise.
  logic                                                     past_rst_n_q;
  logic                                                     past_b_stalled_q;
  logic                                                     past_r_stalled_q;
  logic              [             31:0]                    past_rdata_q;
  logic                                                     past_error_valid_q;
  logic                                                     past_enable_set_q;
  logic                                                     past_abort_q;
  logic                                                     past_irq_pending_q;
  logic              [   OsdClasses-1:0]                    past_write_escalation_q;
  logic              [EscThresholdW-1:0]                    past_write_mask_q;
  logic              [EscThresholdW-1:0]                    past_write_bits_q;
  logic              [   OsdClasses-1:0][EscThresholdW-1:0] past_esc_threshold_q;
  logic              [             31:0]                    past_count_escalations_q;
  logic              [RejectClasses-1:0]                    past_write_rejection_q;
  logic              [             31:0]                    past_rejection_write_mask_q;
  logic              [             31:0]                    past_rejection_write_bits_q;
  reject_threshold_t [RejectClasses-1:0]                    past_reject_threshold_q;
  logic                                                     past_write_pbch_floor_q;
  logic              [     SoftSumW-1:0]                    past_floor_write_mask_q;
  logic              [     SoftSumW-1:0]                    past_floor_write_bits_q;
  logic              [     SoftSumW-1:0]                    past_pbch_floor_q;
  logic              [             31:0]                    past_count_rejections_q;
  logic                                                     past_read_pending_q;
  logic              [              9:0]                    past_read_word_q;
  logic                                                     running;

  always_ff @(posedge clk) begin
    past_rst_n_q                <= rst_n;
    past_b_stalled_q            <= s_axil_bvalid && !s_axil_bready;
    past_r_stalled_q            <= s_axil_rvalid && !s_axil_rready;
    past_rdata_q                <= s_axil_rdata;
    past_error_valid_q          <= eng_regs_error_valid;
    past_enable_set_q           <= regs_eng_enable_set;
    past_abort_q                <= regs_eng_abort;
    past_irq_pending_q          <= |(irq_status_q & irq_enable_q);
    past_write_escalation_q     <= write_escalation;
    past_write_mask_q           <= write_mask;
    past_write_bits_q           <= write_bits;
    past_esc_threshold_q        <= esc_threshold_q;
    past_count_escalations_q    <= count_escalations_q;
    past_write_rejection_q      <= write_rejection;
    past_rejection_write_mask_q <= rejection_write_mask;
    past_rejection_write_bits_q <= rejection_write_bits;
    past_reject_threshold_q     <= reject_threshold_q;
    past_count_rejections_q     <= count_rejections_q;
    past_write_pbch_floor_q     <= write_pbch_floor;
    past_floor_write_mask_q     <= floor_write_mask;
    past_floor_write_bits_q     <= floor_write_bits;
    past_pbch_floor_q           <= pbch_floor_q;
    past_read_pending_q         <= read_pending_q;
    past_read_word_q            <= read_word_q;
  end

  assign running = rst_n && past_rst_n_q;

  // RESET
  always_comb begin
    if (!rst_n) begin
      a_quiet_in_reset :
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
          !s_axil_rvalid && !regs_eng_abort && !regs_eng_enable_set && !irq);
      a_escalation_reset : assert (esc_threshold_q == EscThresholdReset);
      a_count_escalations_reset : assert (count_escalations_q == '0);
      a_rejection_reset : assert (reject_threshold_q == RejectThresholdReset);
      a_count_rejections_reset : assert (count_rejections_q == '0);
      a_pbch_floor_reset : assert (pbch_floor_q == PbchFloorReset);
    end
  end

  // WRITE RESPONSE
  always_comb begin
    if (running && past_b_stalled_q) begin
      a_bvalid_held : assert (s_axil_bvalid);
    end
    if (rst_n && s_axil_bvalid) begin
      a_bresp_okay : assert (s_axil_bresp == 2'b00);
      a_one_write : assert (!s_axil_awready && !s_axil_wready);
    end
  end

  // READ RESPONSE
  always_comb begin
    if (running && past_r_stalled_q) begin
      a_rvalid_held : assert (s_axil_rvalid && s_axil_rdata == past_rdata_q);
    end
    if (rst_n && s_axil_rvalid) begin
      a_rresp_okay : assert (s_axil_rresp == 2'b00);
      a_one_read : assert (!s_axil_arready);
    end
  end

  // CONTROL
  always_comb begin
    if (running && past_error_valid_q) begin
      a_halt_clears_enable : assert (!enable_q && halted_q);
    end
    if (running && past_enable_set_q) begin
      a_enable_set_pulse : assert (!regs_eng_enable_set);
    end
    if (running && past_abort_q) begin
      a_abort_pulse : assert (!regs_eng_abort);
    end
    if (rst_n && regs_eng_enable_set) begin
      a_enable_set_enables : assert (enable_q && !halted_q);
    end
  end

  // ESCALATION THRESHOLDS
  // A write keeps the bits outside its strobes, and a read returns the value before the read.
  always_comb begin
    if (rst_n) begin
      a_escalation_cfg : assert (cfg_esc_threshold == esc_threshold_q);
    end
  end

  for (genvar c = 0; c < OsdClasses; c++) begin : g_escalation
    always_comb begin
      if (running && past_write_escalation_q[c]) begin
        a_escalation_write :
        assert (esc_threshold_q[c] == ((past_esc_threshold_q[c] &
            ~past_write_mask_q) | past_write_bits_q));
      end
      if (running && !past_write_escalation_q[c]) begin
        a_escalation_held : assert (esc_threshold_q[c] == past_esc_threshold_q[c]);
      end
      if (running && past_read_pending_q && (past_read_word_q == EscalationWord + 10'(c))) begin
        a_escalation_read : assert (s_axil_rdata == 32'(past_esc_threshold_q[c]));
      end
    end
  end

  // ESCALATION COUNTER
  // The counter step (a_count_escalations) is checked in simulation only, because the 32-bit sum
  // kept the PDR engine busy for several minutes where the rest of the proof takes seconds.
  always_comb begin
    if (running && past_read_pending_q && (past_read_word_q == CountWord)) begin
      a_count_escalations_read : assert (s_axil_rdata == past_count_escalations_q);
    end
  end

  // REJECTION THRESHOLDS
  always_comb begin
    if (rst_n) begin
      a_rejection_cfg : assert (cfg_reject_threshold == reject_threshold_q);
    end
  end

  for (genvar r = 0; r < RejectClasses; r++) begin : g_rejection
    always_comb begin
      if (running && past_write_rejection_q[r]) begin
        a_rejection_write :
        assert (reject_threshold_q[r] == ((past_reject_threshold_q[r] &
            ~past_rejection_write_mask_q) | past_rejection_write_bits_q));
      end
      if (running && !past_write_rejection_q[r]) begin
        a_rejection_held : assert (reject_threshold_q[r] == past_reject_threshold_q[r]);
      end
      if (running && past_read_pending_q && (past_read_word_q == RejectionWord + 10'(r))) begin
        a_rejection_read : assert (s_axil_rdata == past_reject_threshold_q[r]);
      end
    end
  end

  // REJECTION COUNTER
  // The counter step (a_count_rejections) is checked in simulation only, as the escalation step.
  always_comb begin
    if (running && past_read_pending_q && (past_read_word_q == RejectionCountWord)) begin
      a_count_rejections_read : assert (s_axil_rdata == past_count_rejections_q);
    end
  end

  // PBCH FLOOR
  always_comb begin
    if (rst_n) begin
      a_pbch_floor_cfg : assert (cfg_pbch_floor == pbch_floor_q);
    end
    if (running && past_write_pbch_floor_q) begin
      a_pbch_floor_write :
      assert (pbch_floor_q == ((past_pbch_floor_q & ~past_floor_write_mask_q) |
          past_floor_write_bits_q));
    end
    if (running && !past_write_pbch_floor_q) begin
      a_pbch_floor_held : assert (pbch_floor_q == past_pbch_floor_q);
    end
    if (running && past_read_pending_q && (past_read_word_q == PbchFloorWord)) begin
      a_pbch_floor_read : assert (s_axil_rdata == 32'(past_pbch_floor_q));
    end
  end

  // INTERRUPT
  always_comb begin
    if (running) begin
      a_irq_level : assert (irq == past_irq_pending_q);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      c_write_done : cover (s_axil_bvalid && s_axil_bready);
      c_write_held : cover (s_axil_bvalid && !s_axil_bready);
      c_read_done : cover (s_axil_rvalid && s_axil_rready);
      c_enable : cover (regs_eng_enable_set);
      c_abort : cover (regs_eng_abort);
      c_halted : cover (halted_q);
      c_irq : cover (irq);
      c_escalation_written : cover (write_escalation[OsdClasses-1]);
      c_escalation_read :
      cover (past_read_pending_q && (past_read_word_q == EscalationWord + 10'(OsdClasses - 1)));
      c_rejection_written : cover (write_rejection[RejectClasses-1]);
      c_rejection_read :
      cover (past_read_pending_q && (past_read_word_q == RejectionWord + 10'(RejectClasses - 1)));
      c_pbch_floor_written : cover (write_pbch_floor);
      c_pbch_floor_read : cover (past_read_pending_q && (past_read_word_q == PbchFloorWord));
      c_count_rejections_read :
      cover (past_read_pending_q && (past_read_word_q == RejectionCountWord));
    end
  end

endmodule

bind rwb_regs rwb_formal_start u_formal_start (
    .clk  (clk),
    .rst_n(rst_n)
);

bind rwb_regs rwb_regs_props u_regs_props (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axil_awready      (s_axil_awready),
    .s_axil_wready       (s_axil_wready),
    .s_axil_bresp        (s_axil_bresp),
    .s_axil_bvalid       (s_axil_bvalid),
    .s_axil_bready       (s_axil_bready),
    .s_axil_arready      (s_axil_arready),
    .s_axil_rdata        (s_axil_rdata),
    .s_axil_rresp        (s_axil_rresp),
    .s_axil_rvalid       (s_axil_rvalid),
    .s_axil_rready       (s_axil_rready),
    .regs_eng_abort      (regs_eng_abort),
    .regs_eng_enable_set (regs_eng_enable_set),
    .eng_regs_error_valid(eng_regs_error_valid),
    .enable_q            (enable_q),
    .halted_q            (halted_q),
    .irq_status_q        (irq_status_q),
    .irq_enable_q        (irq_enable_q),
    .irq                 (irq),
    .cfg_esc_threshold   (regs_cfg.esc_threshold),
    .write_escalation    (write_escalation),
    .write_mask          (write_mask[EscThresholdW-1:0]),
    .write_bits          (write_bits[EscThresholdW-1:0]),
    .esc_threshold_q     (esc_threshold_q),
    .count_escalations_q (count_escalations_q),
    .cfg_reject_threshold(regs_cfg.reject_threshold),
    .write_rejection     (write_rejection),
    .rejection_write_mask(write_mask),
    .rejection_write_bits(write_bits),
    .reject_threshold_q  (reject_threshold_q),
    .cfg_pbch_floor      (regs_cfg.pbch_floor),
    .write_pbch_floor    (write_pbch_floor),
    .floor_write_mask    (write_mask[SoftSumW-1:0]),
    .floor_write_bits    (write_bits[SoftSumW-1:0]),
    .pbch_floor_q        (pbch_floor_q),
    .count_rejections_q  (count_rejections_q),
    .read_pending_q      (read_pending_q),
    .read_word_q         (read_word_q)
);
