// AXI4-Lite register file with the job counters, interrupt status and engine control pulses.
module rwb_regs
  import rwb_pkg::*;
#(
    parameter int unsigned ADDR_W = 40
) (
    input logic clk,
    input logic rst_n,

    // AXI4-LITE
    // Address bits 1:0 are ignored by the register map.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [11:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [11:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    // ENGINE
    output cfg_t                           regs_cfg,
    output logic                           regs_eng_abort,
    output logic                           regs_eng_enable_set,
    input  logic          [RingIndexW-1:0] eng_regs_head,
    input  logic                           eng_regs_idle,
    input  logic          [           1:0] eng_regs_jobs_held,
    input  logic                           eng_regs_job_valid,
    input  job_event_t                     eng_regs_job,
    input  logic                           eng_regs_error_valid,
    input  engine_error_e                  eng_regs_error_code,
    input  logic          [RingIndexW-1:0] eng_regs_error_index,

    output logic irq
);

  localparam int unsigned BaseHighW = ADDR_W - 32;
  localparam int unsigned WordW = 10;
  localparam logic [WordW-1:0] AcceptWord = RegOsdAccept[11:2];
  localparam logic [WordW-1:0] EscalationWord = RegEscThreshold[11:2];
  localparam logic [WordW-1:0] RejectionWord = RegRejectThreshold[11:2];

  if (ADDR_W <= 32 || ADDR_W > HostAddrW) begin : g_bad_addr_w
    $error("rwb_regs: ADDR_W %0d must be 33 to %0d", ADDR_W, HostAddrW);
  end

  // WRITE CHANNEL
  logic             aw_held_q;
  logic             w_held_q;
  logic [WordW-1:0] write_word_q;
  logic [     31:0] write_data_q;
  logic [      3:0] write_strobe_q;
  logic             aw_take;
  logic             w_take;
  logic             write_commit;
  logic             aw_held_d;
  logic             w_held_d;
  logic             bvalid_d;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign write_commit = aw_held_q && w_held_q;

  assign aw_held_d = (aw_held_q || aw_take) && !write_commit;
  assign w_held_d = (w_held_q || w_take) && !write_commit;
  assign bvalid_d = write_commit || (s_axil_bvalid && !s_axil_bready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q      <= 1'b0;
      w_held_q       <= 1'b0;
      s_axil_bvalid  <= 1'b0;
      s_axil_awready <= 1'b0;
      s_axil_wready  <= 1'b0;
    end else begin
      aw_held_q      <= aw_held_d;
      w_held_q       <= w_held_d;
      s_axil_bvalid  <= bvalid_d;
      s_axil_awready <= !aw_held_d && !bvalid_d;
      s_axil_wready  <= !w_held_d && !bvalid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) write_word_q <= s_axil_awaddr[11:2];
  end

  always_ff @(posedge clk) begin
    if (w_take) begin
      write_data_q   <= s_axil_wdata;
      write_strobe_q <= s_axil_wstrb;
    end
  end

  assign s_axil_bresp = 2'b00;

  // REGISTER WRITE DECODE
  logic write_ctrl;
  logic write_base_low;
  logic write_base_high;
  logic write_ring_size;
  logic write_ring_tail;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_timeout;
  logic [OsdClasses-1:0] write_threshold;
  logic [OsdClasses-1:0] write_floor;
  logic [OsdClasses-1:0] write_escalation;
  logic [RejectClasses-1:0] write_rejection;
  logic write_pbch_floor;

  assign write_ctrl       = write_commit && (write_word_q == RegCtrl[11:2]);
  assign write_base_low   = write_commit && (write_word_q == RegRingBaseLo[11:2]);
  assign write_base_high  = write_commit && (write_word_q == RegRingBaseHi[11:2]);
  assign write_ring_size  = write_commit && (write_word_q == RegRingSize[11:2]);
  assign write_ring_tail  = write_commit && (write_word_q == RegRingTail[11:2]);
  assign write_irq_status = write_commit && (write_word_q == RegIrqStatus[11:2]);
  assign write_irq_enable = write_commit && (write_word_q == RegIrqEnable[11:2]);
  assign write_timeout    = write_commit && (write_word_q == RegStreamTimeout[11:2]);
  assign write_pbch_floor = write_commit && (write_word_q == RegPbchFloor[11:2]);

  for (genvar c = 0; c < OsdClasses; c++) begin : g_accept_decode
    assign write_threshold[c]  = write_commit && (write_word_q == AcceptWord + WordW'(2 * c));
    assign write_floor[c]      = write_commit && (write_word_q == AcceptWord + WordW'(2 * c + 1));
    assign write_escalation[c] = write_commit && (write_word_q == EscalationWord + WordW'(c));
  end

  for (genvar r = 0; r < RejectClasses; r++) begin : g_rejection_decode
    assign write_rejection[r] = write_commit && (write_word_q == RejectionWord + WordW'(r));
  end

  // CONFIGURATION
  logic        [          31:8] ring_base_low_q;
  logic        [ BaseHighW-1:0] ring_base_high_q;
  logic        [           3:0] ring_size_q;
  logic        [RingIndexW-1:0] ring_tail_q;
  logic        [  TimeoutW-1:0] stream_timeout_q;
  osd_accept_t [OsdClasses-1:0] osd_accept_q;
  logic        [          31:0] write_mask;
  logic        [          31:0] write_bits;

  // Byte strobes become a bit mask, and every write keeps the bits outside it.
  assign write_mask = {
    {8{write_strobe_q[3]}}, {8{write_strobe_q[2]}}, {8{write_strobe_q[1]}}, {8{write_strobe_q[0]}}
  };
  assign write_bits = write_data_q & write_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base_low_q <= '0;
    end else if (write_base_low) begin
      ring_base_low_q <= (ring_base_low_q & ~write_mask[31:8]) | write_bits[31:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base_high_q <= '0;
    end else if (write_base_high) begin
      ring_base_high_q <= (ring_base_high_q & ~write_mask[BaseHighW-1:0]) |
          write_bits[BaseHighW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_size_q <= '0;
    end else if (write_ring_size) begin
      ring_size_q <= (ring_size_q & ~write_mask[3:0]) | write_bits[3:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_tail_q <= '0;
    end else if (write_ring_tail) begin
      ring_tail_q <= (ring_tail_q & ~write_mask[RingIndexW-1:0]) | write_bits[RingIndexW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_timeout_q <= '0;
    end else if (write_timeout) begin
      stream_timeout_q <= (stream_timeout_q & ~write_mask[TimeoutW-1:0]) | write_bits[TimeoutW-1:0];
    end
  end

  // OSD ACCEPTANCE TABLE
  for (genvar c = 0; c < OsdClasses; c++) begin : g_accept
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        osd_accept_q[c].threshold <= OsdAcceptReset[c].threshold;
      end else if (write_threshold[c]) begin
        osd_accept_q[c].threshold <= (osd_accept_q[c].threshold & ~write_mask[OsdThresholdW-1:0]) |
            write_bits[OsdThresholdW-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        osd_accept_q[c].floor <= OsdAcceptReset[c].floor;
      end else if (write_floor[c]) begin
        osd_accept_q[c].floor <= (osd_accept_q[c].floor & ~write_mask[OsdFloorW-1:0]) |
            write_bits[OsdFloorW-1:0];
      end
    end
  end

  // ESCALATION THRESHOLDS
  logic [OsdClasses-1:0][EscThresholdW-1:0] esc_threshold_q;

  for (genvar c = 0; c < OsdClasses; c++) begin : g_escalation
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        esc_threshold_q[c] <= EscThresholdReset[c];
      end else if (write_escalation[c]) begin
        esc_threshold_q[c] <= (esc_threshold_q[c] & ~write_mask[EscThresholdW-1:0]) |
            write_bits[EscThresholdW-1:0];
      end
    end
  end

  // REJECTION THRESHOLDS
  reject_threshold_t [RejectClasses-1:0] reject_threshold_q;

  for (genvar r = 0; r < RejectClasses; r++) begin : g_rejection
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reject_threshold_q[r] <= RejectThresholdReset[r];
      end else if (write_rejection[r]) begin
        reject_threshold_q[r] <= (reject_threshold_q[r] & ~write_mask) | write_bits;
      end
    end
  end

  // PBCH FLOOR
  logic [SoftSumW-1:0] pbch_floor_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pbch_floor_q <= PbchFloorReset;
    end else if (write_pbch_floor) begin
      pbch_floor_q <= (pbch_floor_q & ~write_mask[SoftSumW-1:0]) | write_bits[SoftSumW-1:0];
    end
  end

  // CONTROL AND HALT
  // A halting error wins over a software write of ENABLE in the same cycle, and the enable pulse
  // is then held back so that the engine stays halted together with HALTED.
  logic enable_q;
  logic halted_q;
  logic ctrl_byte_written;
  logic enable_set;
  logic abort_set;
  logic enable_en;
  logic enable_d;
  logic halted_en;
  logic halted_d;

  assign ctrl_byte_written = write_ctrl && write_strobe_q[0];
  assign enable_set = ctrl_byte_written && write_data_q[0] && !eng_regs_error_valid;
  assign abort_set = ctrl_byte_written && write_data_q[1];

  assign enable_en = eng_regs_error_valid || ctrl_byte_written;
  assign enable_d = !eng_regs_error_valid && write_data_q[0];
  assign halted_en = eng_regs_error_valid || enable_set;
  assign halted_d = eng_regs_error_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (enable_en) begin
      enable_q <= enable_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q <= 1'b0;
    end else if (halted_en) begin
      halted_q <= halted_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_eng_enable_set <= 1'b0;
      regs_eng_abort      <= 1'b0;
    end else begin
      regs_eng_enable_set <= enable_set;
      regs_eng_abort      <= abort_set;
    end
  end

  // INTERRUPTS
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_enable_q;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;

  always_comb begin
    irq_set               = '0;
    irq_set[IrqJobDone]   = eng_regs_job_valid;
    irq_set[IrqError]     = eng_regs_error_valid;
    irq_set[IrqStream]    = eng_regs_job_valid && eng_regs_job.stream_error;
    irq_set[IrqMalformed] = eng_regs_job_valid && eng_regs_job.malformed;
  end

  assign irq_clear = (write_irq_status && write_strobe_q[0]) ? write_data_q[IrqW-1:0] : '0;

  // A set in the same cycle as a clear of the same bit wins, so no event is lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (|irq_set || |irq_clear) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_irq_enable) begin
      irq_enable_q <= (irq_enable_q & ~write_mask[IrqW-1:0]) | write_bits[IrqW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // ERROR LATCH
  // The latch is open while IRQ_STATUS.ERROR is clear, or is being cleared in this cycle.
  logic [           3:0] error_code_q;
  logic [RingIndexW-1:0] error_index_q;
  logic                  error_latch;

  assign error_latch = eng_regs_error_valid && (!irq_status_q[IrqError] || irq_clear[IrqError]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_code_q  <= '0;
      error_index_q <= '0;
    end else if (error_latch) begin
      error_code_q  <= eng_regs_error_code;
      error_index_q <= eng_regs_error_index;
    end
  end

  // COUNTERS
  logic [31:0] count_jobs_q;
  logic [31:0] count_records_q;
  logic [31:0] count_passes_q;
  logic [31:0] count_malformed_q;
  logic [31:0] count_stream_errors_q;
  logic [31:0] count_osd_attempts_q;
  logic [31:0] count_osd_passes_q;
  logic [31:0] count_escalations_q;
  logic [31:0] count_rejections_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_jobs_q          <= '0;
      count_records_q       <= '0;
      count_passes_q        <= '0;
      count_malformed_q     <= '0;
      count_stream_errors_q <= '0;
      count_osd_attempts_q  <= '0;
      count_osd_passes_q    <= '0;
      count_escalations_q   <= '0;
      count_rejections_q    <= '0;
    end else if (eng_regs_job_valid) begin
      count_jobs_q          <= count_jobs_q + 32'd1;
      count_records_q       <= count_records_q + 32'(eng_regs_job.records);
      count_passes_q        <= count_passes_q + 32'(eng_regs_job.passes);
      count_malformed_q     <= count_malformed_q + 32'(eng_regs_job.malformed);
      count_stream_errors_q <= count_stream_errors_q + 32'(eng_regs_job.stream_error);
      count_osd_attempts_q  <= count_osd_attempts_q + 32'(eng_regs_job.osd_attempts);
      count_osd_passes_q    <= count_osd_passes_q + 32'(eng_regs_job.osd_passes);
      count_escalations_q   <= count_escalations_q + 32'(eng_regs_job.escalations);
      count_rejections_q    <= count_rejections_q + 32'(eng_regs_job.rejections);
    end
  end

  // READ CHANNEL
  logic             read_pending_q;
  logic [WordW-1:0] read_word_q;
  logic             ar_take;
  logic             read_pending_d;
  logic             rvalid_d;
  logic [     31:0] read_value;

  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign read_pending_d = ar_take;
  assign rvalid_d = read_pending_q || (s_axil_rvalid && !s_axil_rready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
      s_axil_rvalid  <= 1'b0;
      s_axil_arready <= 1'b0;
    end else begin
      read_pending_q <= read_pending_d;
      s_axil_rvalid  <= rvalid_d;
      s_axil_arready <= !read_pending_d && !rvalid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) read_word_q <= s_axil_araddr[11:2];
  end

  always_comb begin
    read_value = '0;
    case (read_word_q)
      RegId[11:2]:              read_value = BlockId;
      RegCtrl[11:2]:            read_value = 32'(enable_q);
      RegStatus[11:2]:          read_value = 32'({eng_regs_jobs_held, halted_q, eng_regs_idle});
      RegRingBaseLo[11:2]:      read_value = {ring_base_low_q, 8'h00};
      RegRingBaseHi[11:2]:      read_value = 32'(ring_base_high_q);
      RegRingSize[11:2]:        read_value = 32'(ring_size_q);
      RegRingHead[11:2]:        read_value = 32'(eng_regs_head);
      RegRingTail[11:2]:        read_value = 32'(ring_tail_q);
      RegIrqStatus[11:2]:       read_value = 32'(irq_status_q);
      RegIrqEnable[11:2]:       read_value = 32'(irq_enable_q);
      RegStreamTimeout[11:2]:   read_value = 32'(stream_timeout_q);
      RegError[11:2]:           read_value = {error_index_q, 12'h000, error_code_q};
      RegCntJobs[11:2]:         read_value = count_jobs_q;
      RegCntRecords[11:2]:      read_value = count_records_q;
      RegCntPasses[11:2]:       read_value = count_passes_q;
      RegCntMalformed[11:2]:    read_value = count_malformed_q;
      RegCntStreamErrors[11:2]: read_value = count_stream_errors_q;
      RegCntOsdAttempts[11:2]:  read_value = count_osd_attempts_q;
      RegCntOsdPasses[11:2]:    read_value = count_osd_passes_q;
      RegCntEscalations[11:2]:  read_value = count_escalations_q;
      RegCntRejections[11:2]:   read_value = count_rejections_q;
      RegPbchFloor[11:2]:       read_value = 32'(pbch_floor_q);
      default:                  read_value = '0;
    endcase
    for (int unsigned c = 0; c < OsdClasses; c++) begin
      if (read_word_q == AcceptWord + WordW'(2 * c)) read_value = 32'(osd_accept_q[c].threshold);
      if (read_word_q == AcceptWord + WordW'(2 * c + 1)) read_value = 32'(osd_accept_q[c].floor);
      if (read_word_q == EscalationWord + WordW'(c)) read_value = 32'(esc_threshold_q[c]);
    end
    for (int unsigned r = 0; r < RejectClasses; r++) begin
      if (read_word_q == RejectionWord + WordW'(r)) read_value = reject_threshold_q[r];
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending_q) s_axil_rdata <= read_value;
  end

  assign s_axil_rresp = 2'b00;

  // CONFIGURATION OUTPUT
  always_comb begin
    regs_cfg                  = '0;
    regs_cfg.enable           = enable_q;
    regs_cfg.ring_base        = HostAddrW'({ring_base_high_q, ring_base_low_q, 8'h00});
    regs_cfg.ring_size_log2   = ring_size_q;
    regs_cfg.ring_tail        = ring_tail_q;
    regs_cfg.stream_timeout   = stream_timeout_q;
    regs_cfg.osd_accept       = osd_accept_q;
    regs_cfg.esc_threshold    = esc_threshold_q;
    regs_cfg.reject_threshold = reject_threshold_q;
    regs_cfg.pbch_floor       = pbch_floor_q;
  end

endmodule
