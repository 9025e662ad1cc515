// CORESET soft buffer: binds stream occasions to two banks and gathers candidates from them.
module rwb_soft_buffer
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Only the stream timeout is read here, and bits 7:6 of each stream byte are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t regs_cfg,

    // STREAM
    input  logic [      127:0] s_axis_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               s_axis_tvalid,
    output logic               s_axis_tready,
    input  logic               s_axis_tlast,
    input  logic [OccasionW:0] s_axis_tuser,

    // JOB ENGINE
    input  logic         eng_sbuf_bind_valid,
    output logic         eng_sbuf_bind_ready,
    input  bind_t        eng_sbuf_bind,
    input  logic         eng_sbuf_bind_aborted,
    input  logic         eng_sbuf_abort,
    output logic         sbuf_eng_done_valid,
    output stream_done_t sbuf_eng_done,
    output logic         sbuf_eng_first_valid,
    output logic         sbuf_eng_first_bank,

    // GATHER
    input  logic                        sched_sbuf_gather_valid,
    output logic                        sched_sbuf_gather_ready,
    input  gather_req_t                 sched_sbuf_gather,
    output logic                        sbuf_rr_valid,
    input  logic                        sbuf_rr_ready,
    output logic        [SoftWordW-1:0] sbuf_rr_data,
    output logic                        sbuf_rr_last
);

  localparam int unsigned PhaseW = 7;  // values of the CCE being filled, 0 to 107
  localparam int unsigned CceX27W = 13;

  typedef struct packed {
    logic                 aborted;
    logic [SoftAddrW-1:0] last_beat;  // index of the expected last beat
    bind_t                job;
  } bind_entry_t;

  // BIND QUEUE
  logic                                         bind_push;
  logic                                         bind_push_live;
  logic          [  CceX27W-1:0]                bind_cce_x27;
  bind_entry_t                                  bind_entry;
  logic                                         head_valid_q;
  logic                                         head_valid_d;
  bind_entry_t                                  head_q;
  bind_entry_t                                  head_d;
  logic                                         next_valid_q;
  logic                                         next_valid_d;
  bind_entry_t                                  next_q;
  bind_entry_t                                  next_d;
  logic                                         queue_en;

  // BEAT DECODE
  logic          [SoftWordW-1:0]                port_data;
  logic                                         port_beat;
  logic                                         pending_use;
  logic                                         beat_valid;
  logic                                         beat_first;
  logic                                         beat_last;
  logic          [SoftWordW-1:0]                beat_data;
  logic          [OccasionW-1:0]                beat_number;
  logic          [OccasionW-1:0]                occasion_distance;
  logic                                         beat_opening;
  logic                                         beat_split;
  logic                                         beat_start;
  logic                                         beat_ahead;
  logic                                         beat_behind;
  logic                                         beat_discard;
  logic                                         beat_take;
  logic                                         beat_expected_last;
  logic                                         head_malformed;

  // OCCASION STATE
  logic                                         running_q;
  logic          [SoftAddrW-1:0]                beat_count_q;
  logic          [   PhaseW-1:0]                phase_q;
  logic          [     CceW-1:0]                cce_count_q;
  logic          [   PhaseW-1:0]                phase_sum;
  logic                                         phase_carry;
  logic          [   PhaseW-1:0]                phase_taken;
  logic          [     CceW-1:0]                cce_taken;
  logic                                         head_sync_q;
  logic                                         drop_to_tuser_q;
  logic                                         drop_to_tlast_q;
  logic                                         pending_valid_q;
  logic                                         pending_valid_d;
  logic                                         pending_hold;
  logic                                         head_ready_next;
  logic          [SoftWordW-1:0]                pending_data_q;
  logic                                         pending_last_q;
  logic          [OccasionW-1:0]                pending_number_q;
  logic                                         pending_load;
  logic                                         stream_ready_q;

  // OCCASION END
  logic                                         end_complete;
  logic                                         end_early;
  logic                                         end_timeout;
  logic                                         end_abort;
  logic                                         end_aborted;
  logic                                         head_end;
  logic                                         stream_end;
  stream_flags_t                                end_flags;
  logic          [     CceW-1:0]                end_cce;

  // TIMEOUT
  logic          [ TimeoutW-1:0]                idle_count_q;
  logic          [ TimeoutW-1:0]                timeout_limit_q;
  logic                                         timeout_enable_q;

  // BANK WRITE
  logic                                         write_valid_q;
  logic                                         write_bank_q;
  logic          [SoftAddrW-1:0]                write_addr_q;
  logic          [SoftWordW-1:0]                write_data_q;

  // GATHER PORT
  logic                                         gather_read_en;
  logic                                         gather_read_bank;
  logic          [SoftAddrW-1:0]                gather_read_addr;
  logic          [          1:0][SoftWordW-1:0] bank_read_data;

  // BIND ENTRY
  // The expected beat count is ceil(27*num_cce/4), so the last beat index is (27*num_cce-1)/4.
  assign bind_push = eng_sbuf_bind_valid && eng_sbuf_bind_ready;
  assign bind_push_live = bind_push && !eng_sbuf_bind_aborted;
  assign bind_cce_x27 = (CceX27W'(eng_sbuf_bind.num_cce) << 4) +
      (CceX27W'(eng_sbuf_bind.num_cce) << 3) + (CceX27W'(eng_sbuf_bind.num_cce) << 1) +
      CceX27W'(eng_sbuf_bind.num_cce);

  always_comb begin
    bind_entry = '0;
    bind_entry.aborted = eng_sbuf_bind_aborted;
    bind_entry.job = eng_sbuf_bind;
    bind_entry.last_beat = SoftAddrW'((bind_cce_x27 - 1'b1) >> 2);
  end

  // BEAT DECODE
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assign port_data[lane*SoftW+:SoftW] = s_axis_tdata[lane*8+:SoftW];
  end

  // A kept first beat waits in the pending register until a bind that is not aborted is at the
  // head, and it takes priority because the port is not ready meanwhile. The beat terms leave
  // out the abort, which is applied where they update state, to keep it off the long paths.
  assign port_beat = s_axis_tvalid && s_axis_tready;
  assign pending_use = pending_valid_q && head_valid_q && !head_q.aborted;
  assign beat_valid = pending_use || port_beat;
  assign beat_first = pending_use || s_axis_tuser[0];
  assign beat_last = pending_use ? pending_last_q : s_axis_tlast;
  assign beat_data = pending_use ? pending_data_q : port_data;

  assign head_malformed = head_q.job.malformed;
  assign beat_split = beat_valid && running_q && beat_first;
  assign beat_discard = beat_valid && !running_q && !beat_first;

  // OCCASION NUMBER
  // A first beat is compared with the waiting bind modulo 256. Behind drops that occasion, and
  // ahead ends the waiting bind and keeps the beat for the next one.
  assign beat_number = pending_use ? pending_number_q : s_axis_tuser[OccasionW:1];
  assign occasion_distance = beat_number - head_q.job.occasion;
  assign beat_opening = beat_valid && !running_q && beat_first;
  assign beat_start = beat_opening && (occasion_distance == '0);
  assign beat_behind = beat_opening && occasion_distance[OccasionW-1];
  assign beat_ahead = beat_opening && !occasion_distance[OccasionW-1] && (occasion_distance != '0);

  assign beat_take = beat_start || (beat_valid && running_q && !beat_first);
  assign beat_expected_last = !head_malformed && (beat_count_q == head_q.last_beat);

  // No port beat is taken in the abort cycle, so the pending load needs no abort term.
  assign pending_load = beat_split || (beat_ahead && !pending_use);

  // CCE COUNT
  assign phase_sum = phase_q + PhaseW'(Lanes);
  assign phase_carry = (phase_sum >= PhaseW'(ValuesPerCce));
  assign phase_taken = phase_carry ? phase_sum - PhaseW'(ValuesPerCce) : phase_sum;
  assign cce_taken = cce_count_q + CceW'(phase_carry);

  // OCCASION END
  assign end_complete = beat_take && beat_expected_last;
  assign end_early = beat_take && !beat_expected_last && beat_last;
  assign end_timeout = running_q && !beat_valid && timeout_enable_q &&
      (idle_count_q >= timeout_limit_q);
  assign end_abort = eng_sbuf_abort && head_valid_q;
  assign end_aborted = head_valid_q && head_q.aborted;
  assign stream_end = beat_split || beat_ahead || end_complete || end_early || end_timeout ||
      end_aborted;
  assign head_end = end_abort || (stream_end && !eng_sbuf_abort);

  always_comb begin
    end_flags = '0;
    end_cce   = cce_count_q;
    if (beat_take) end_cce = cce_taken;
    if (end_abort || end_aborted) begin
      end_cce = end_abort ? cce_count_q : '0;
    end else if (!head_malformed) begin
      end_flags.sync     = head_sync_q || beat_split;
      end_flags.underrun = beat_split || end_early || end_timeout;
      end_flags.timeout  = end_timeout;
      end_flags.overrun  = end_complete && !beat_last;
      if (beat_ahead) end_flags.underrun = 1'b1;
    end
    if (head_malformed) end_cce = '0;
  end

  // BIND QUEUE UPDATE
  // An abort marks every held bind, one taken in the same cycle included, and the engine marks a
  // bind whose descriptor read was in flight at the abort. A marked bind takes no beat and
  // reports done from the head in turn.
  always_comb begin
    head_valid_d = head_valid_q;
    head_d       = head_q;
    next_valid_d = next_valid_q;
    next_d       = next_q;
    if (head_end) begin
      head_valid_d = next_valid_q;
      head_d       = next_q;
      next_valid_d = 1'b0;
    end
    if (bind_push) begin
      if (!head_valid_d) begin
        head_valid_d = 1'b1;
        head_d       = bind_entry;
      end else begin
        next_valid_d = 1'b1;
        next_d       = bind_entry;
      end
    end
    if (eng_sbuf_abort) begin
      head_d.aborted = 1'b1;
      next_d.aborted = 1'b1;
    end
  end

  assign queue_en = head_end || bind_push || eng_sbuf_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
      head_q       <= '0;
      next_q       <= '0;
    end else if (queue_en) begin
      head_valid_q <= head_valid_d;
      next_valid_q <= next_valid_d;
      head_q       <= head_d;
      next_q       <= next_d;
    end
  end

  // HANDSHAKE READIES
  // Both readies come from flops, so neither depends on this cycle's inputs at the port. The
  // stream ready is also cleared in the cycle of the abort pulse, itself a register flop, so
  // that no beat is taken for a bind the abort ends.
  assign pending_valid_d = (pending_valid_q && !(pending_use && !beat_ahead && !eng_sbuf_abort)) ||
      pending_load;

  // The ready is built as if there were no abort and then cleared by it, which gives the same
  // value because an abort marks every bind that the next cycle could hold.
  assign pending_hold = (pending_valid_q && !(pending_use && !beat_ahead)) || beat_split ||
      (beat_ahead && !pending_use);
  assign head_ready_next = stream_end ? (next_valid_q ? !next_q.aborted : bind_push_live) :
      (head_valid_q ? !head_q.aborted : bind_push_live);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_ready_q      <= 1'b0;
      eng_sbuf_bind_ready <= 1'b0;
    end else begin
      stream_ready_q      <= !eng_sbuf_abort && head_ready_next && !pending_hold;
      eng_sbuf_bind_ready <= !next_valid_d;
    end
  end

  assign s_axis_tready = stream_ready_q && !eng_sbuf_abort;

  // OCCASION STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q    <= 1'b0;
      beat_count_q <= '0;
      phase_q      <= '0;
      cce_count_q  <= '0;
    end else if (head_end) begin
      running_q    <= 1'b0;
      beat_count_q <= '0;
      phase_q      <= '0;
      cce_count_q  <= '0;
    end else if (beat_take) begin
      running_q    <= 1'b1;
      beat_count_q <= beat_count_q + 1'b1;
      phase_q      <= phase_taken;
      cce_count_q  <= cce_taken;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_sync_q <= 1'b0;
    end else if (head_end) begin
      head_sync_q <= 1'b0;
    end else if (beat_discard && !drop_to_tuser_q && !drop_to_tlast_q && !head_malformed) begin
      head_sync_q <= 1'b1;
    end
  end

  // DROP MODES
  // After a reset, a timeout or an abort the stream is dropped up to a first beat. After an
  // overrun or a behind first beat it is dropped up to a tlast beat, or up to a first beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_to_tuser_q <= 1'b1;
      drop_to_tlast_q <= 1'b0;
    end else if (eng_sbuf_abort || end_timeout) begin
      drop_to_tuser_q <= 1'b1;
      drop_to_tlast_q <= 1'b0;
    end else if (end_complete && !beat_last) begin
      drop_to_tuser_q <= 1'b0;
      drop_to_tlast_q <= 1'b1;
    end else if (beat_behind) begin
      drop_to_tuser_q <= 1'b0;
      drop_to_tlast_q <= !beat_last;
    end else if (beat_start) begin
      drop_to_tuser_q <= 1'b0;
      drop_to_tlast_q <= 1'b0;
    end else if (beat_discard && beat_last) begin
      drop_to_tlast_q <= 1'b0;
    end
  end

  // PENDING BEAT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
    end else if (pending_load || pending_use) begin
      pending_valid_q <= pending_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (pending_load) begin
      pending_data_q   <= port_data;
      pending_last_q   <= s_axis_tlast;
      pending_number_q <= s_axis_tuser[OccasionW:1];
    end
  end

  // TIMEOUT
  // The limit is held one less than the register, so the occasion ends in the cycle that
  // completes STREAM_TIMEOUT idle cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_limit_q  <= '0;
      timeout_enable_q <= 1'b0;
    end else begin
      timeout_limit_q  <= regs_cfg.stream_timeout - 1'b1;
      timeout_enable_q <= (regs_cfg.stream_timeout != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count_q <= '0;
    end else if (beat_valid || !running_q) begin
      idle_count_q <= '0;
    end else if (timeout_enable_q) begin
      idle_count_q <= idle_count_q + 1'b1;
    end
  end

  // DONE REPORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbuf_eng_done_valid <= 1'b0;
    end else begin
      sbuf_eng_done_valid <= head_end;
    end
  end

  always_ff @(posedge clk) begin
    if (head_end) begin
      sbuf_eng_done.bank        <= head_q.job.bank;
      sbuf_eng_done.flags       <= end_flags;
      sbuf_eng_done.cce_arrived <= end_cce;
    end
  end

  // FIRST BEAT REPORT
  // One pulse per bind, at its first beat, or at its end when it never started.
  logic first_report;

  assign first_report = beat_start || (head_end && !running_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbuf_eng_first_valid <= 1'b0;
    end else begin
      sbuf_eng_first_valid <= first_report;
    end
  end

  always_ff @(posedge clk) begin
    if (first_report) sbuf_eng_first_bank <= head_q.job.bank;
  end

  // BANK WRITE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= beat_take && !head_malformed && !eng_sbuf_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      write_bank_q <= head_q.job.bank;
      write_addr_q <= beat_count_q;
      write_data_q <= beat_data;
    end
  end

  // BANKS
  // The stream and the gather never use one bank in the same cycle, and a write wins if they do.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic write_hit;
    logic read_hit;

    assign write_hit = write_valid_q && (write_bank_q == 1'(bank));
    assign read_hit  = gather_read_en && (gather_read_bank == 1'(bank));

    rwb_ram_1p #(
        .DEPTH(SoftWords),
        .WIDTH(SoftWordW)
    ) u_ram (
        .clk  (clk),
        .en   (write_hit || read_hit),
        .we   (write_hit),
        .addr (write_hit ? write_addr_q : gather_read_addr),
        .wdata(write_data_q),
        .rdata(bank_read_data[bank])
    );
  end

  // GATHER
  rwb_soft_gather u_gather (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_sbuf_gather_valid(sched_sbuf_gather_valid),
      .sched_sbuf_gather_ready(sched_sbuf_gather_ready),
      .sched_sbuf_gather      (sched_sbuf_gather),
      .gather_read_en         (gather_read_en),
      .gather_read_bank       (gather_read_bank),
      .gather_read_addr       (gather_read_addr),
      .bank_read_data         (bank_read_data),
      .sbuf_rr_valid          (sbuf_rr_valid),
      .sbuf_rr_ready          (sbuf_rr_ready),
      .sbuf_rr_data           (sbuf_rr_data),
      .sbuf_rr_last           (sbuf_rr_last)
  );

endmodule
