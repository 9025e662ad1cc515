// Soft buffer gather: reads a candidate's words from one bank and realigns them to lane 0.
module rwb_soft_gather
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        sched_sbuf_gather_valid,
    output logic        sched_sbuf_gather_ready,
    input  gather_req_t sched_sbuf_gather,

    // BANK READ
    output logic                                gather_read_en,
    output logic                                gather_read_bank,
    output logic [SoftAddrW-1:0]                gather_read_addr,
    input  logic [          1:0][SoftWordW-1:0] bank_read_data,

    output logic                 sbuf_rr_valid,
    input  logic                 sbuf_rr_ready,
    output logic [SoftWordW-1:0] sbuf_rr_data,
    output logic                 sbuf_rr_last
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned CreditW = $clog2(OutDepth + 1);
  localparam int unsigned SlotCountW = 7;
  localparam int unsigned StartX27W = 12;
  localparam int unsigned LaneShiftW = 4 * SoftW;  // one shift step is four lanes

  // REQUEST HOLD
  logic                          request_accept;
  logic [         StartX27W-1:0] start_x27;
  logic                          hold_valid_q;
  logic                          hold_valid_d;
  logic                          hold_bank_q;
  logic [         SoftAddrW-1:0] hold_word_q;
  logic [                   1:0] hold_shift_q;
  logic [               AlW-1:0] hold_al_q;

  // SLOT PLAN
  logic [        SlotCountW-1:0] plan_beats;
  logic [        SlotCountW-1:0] plan_slots_left;

  // ISSUE
  logic                          active_q;
  logic                          bank_q;
  logic [         SoftAddrW-1:0] addr_q;
  logic [        SlotCountW-1:0] slots_left_q;
  logic                          first_slot_q;
  logic [                   1:0] shift_q;
  logic [               AlW-1:0] al_q;
  logic                          slot_last;
  logic                          slot_beat;
  logic                          slot_real;
  logic                          issue;
  logic                          load;
  logic [           CreditW-1:0] credit_q;

  // REALIGN
  logic                          tag_valid_q;
  logic                          tag_real_q;
  logic                          tag_beat_q;
  logic                          tag_last_q;
  logic [                   1:0] tag_shift_q;
  logic [               AlW-1:0] tag_al_q;
  logic                          tag_bank_q;
  logic [         SoftWordW-1:0] word;
  logic [SoftWordW-1:LaneShiftW] previous_q;  // lanes 0 to 3 are never shifted in
  logic [         SoftWordW-1:0] aligned;
  logic [         SoftWordW-1:0] lane_mask;
  logic [         SoftWordW-1:0] beat;

  // OUTPUT FIFO
  // The credits keep the FIFO from filling, so its levels are read only by the checker.
  logic                          out_push;
  logic                          out_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          out_in_ready;
  logic [           CreditW-1:0] out_count;
  logic                          out_full;
  logic                          out_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  // REQUEST HOLD
  // The first word is 27*first_cce/4 and the remainder selects a shift of 0, 12, 8 or 4 lanes.
  assign request_accept = sched_sbuf_gather_valid && sched_sbuf_gather_ready;
  assign start_x27 = (StartX27W'(sched_sbuf_gather.first_cce) << 4) +
      (StartX27W'(sched_sbuf_gather.first_cce) << 3) +
      (StartX27W'(sched_sbuf_gather.first_cce) << 1) + StartX27W'(sched_sbuf_gather.first_cce);

  assign hold_valid_d = (hold_valid_q && !load) || request_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q            <= 1'b0;
      sched_sbuf_gather_ready <= 1'b0;
    end else begin
      hold_valid_q            <= hold_valid_d;
      sched_sbuf_gather_ready <= !hold_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (request_accept) begin
      hold_bank_q  <= sched_sbuf_gather.bank;
      hold_word_q  <= SoftAddrW'(start_x27 >> 2);
      hold_shift_q <= start_x27[1:0];
      hold_al_q    <= sched_sbuf_gather.al_log2;
    end
  end

  // SLOT PLAN
  // A shifted candidate takes one slot more than its beats, because its first slot only primes
  // the realigner. When the final beat fits in the word before, the last read is unused and the
  // lane mask hides it. A read past the end of the bank is skipped.
  always_comb begin
    case (hold_al_q)
      3'd0: plan_beats = SlotCountW'(7);
      3'd1: plan_beats = SlotCountW'(14);
      3'd2: plan_beats = SlotCountW'(27);
      3'd3: plan_beats = SlotCountW'(54);
      default: plan_beats = SlotCountW'(108);
    endcase
  end

  assign plan_slots_left = (hold_shift_q != 2'd0) ? plan_beats : plan_beats - 1'b1;
  // ISSUE
  assign slot_last = (slots_left_q == '0);
  assign slot_beat = !(first_slot_q && (shift_q != 2'd0));
  assign slot_real = (addr_q < SoftAddrW'(SoftWords));
  assign issue = active_q && (!slot_beat || (credit_q < CreditW'(OutDepth)));
  assign load = hold_valid_q && (!active_q || (issue && slot_last));

  assign gather_read_en = issue && slot_real;
  assign gather_read_bank = bank_q;
  assign gather_read_addr = addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      slots_left_q <= '0;
      first_slot_q <= 1'b0;
    end else if (load) begin
      active_q     <= 1'b1;
      slots_left_q <= plan_slots_left;
      first_slot_q <= 1'b1;
    end else if (issue) begin
      active_q     <= !slot_last;
      slots_left_q <= slots_left_q - 1'b1;
      first_slot_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      bank_q  <= hold_bank_q;
      addr_q  <= hold_word_q;
      shift_q <= hold_shift_q;
      al_q    <= hold_al_q;
    end else if (issue) begin
      addr_q <= addr_q + 1'b1;
    end
  end

  // Credits count beats issued and not yet popped, so the FIFO never refuses a beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if ((issue && slot_beat) != out_pop) begin
      credit_q <= (issue && slot_beat) ? credit_q + 1'b1 : credit_q - 1'b1;
    end
  end

  // REALIGN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= 1'b0;
    end else begin
      tag_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      tag_real_q  <= slot_real;
      tag_beat_q  <= slot_beat;
      tag_last_q  <= slot_last;
      tag_shift_q <= shift_q;
      tag_al_q    <= al_q;
      tag_bank_q  <= bank_q;
    end
  end

  assign word = tag_real_q ? bank_read_data[tag_bank_q] : '0;
  always_ff @(posedge clk) begin
    if (tag_valid_q) previous_q <= word[SoftWordW-1:LaneShiftW];
  end

  always_comb begin
    case (tag_shift_q)
      2'd1: aligned = {word[0+:LaneShiftW], previous_q[SoftWordW-1:LaneShiftW]};
      2'd2: aligned = {word[0+:2*LaneShiftW], previous_q[SoftWordW-1:2*LaneShiftW]};
      2'd3: aligned = {word[0+:3*LaneShiftW], previous_q[SoftWordW-1:3*LaneShiftW]};
      default: aligned = word;
    endcase
  end

  // Lanes past the candidate's last value are cleared on its final beat.
  always_comb begin
    lane_mask = '1;
    if (tag_last_q && (tag_al_q == 3'd0)) lane_mask = SoftWordW'({12 * SoftW{1'b1}});
    if (tag_last_q && (tag_al_q == 3'd1)) lane_mask = SoftWordW'({8 * SoftW{1'b1}});
  end

  assign beat = aligned & lane_mask;

  // OUTPUT FIFO
  assign out_push = tag_valid_q && tag_beat_q;
  assign out_pop = sbuf_rr_valid && sbuf_rr_ready;

  rwb_fifo #(
      .WIDTH(SoftWordW + 1),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  ({tag_last_q, beat}),
      .out_valid(sbuf_rr_valid),
      .out_ready(sbuf_rr_ready),
      .out_data ({sbuf_rr_last, sbuf_rr_data}),
      .count    (out_count),
      .full     (out_full),
      .empty    (out_empty)
  );

endmodule
