// Rate recovery of one candidate into a half of the decoder channel buffer.
module rwb_rate_recovery
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REQUEST
    input  logic         sched_rr_req_valid,
    output logic         sched_rr_req_ready,
    input  recover_req_t sched_rr_req,

    // GATHERED SOFT VALUES
    input  logic                 sbuf_rr_valid,
    output logic                 sbuf_rr_ready,
    input  logic [SoftWordW-1:0] sbuf_rr_data,
    input  logic                 sbuf_rr_last,

    // CHANNEL LLRS AND DONE
    output logic                              rr_dec_llr_valid,
    output logic                              rr_dec_llr_half,
    output logic [LlrWordAddrW-1:0]           rr_dec_llr_addr,
    output logic [       Lanes-1:0][LlrW-1:0] rr_dec_llr_data,
    output logic                              rr_osd_llr_valid,
    output logic [LlrWordAddrW-1:0]           rr_osd_llr_addr,
    output logic [       Lanes-1:0][LlrW-1:0] rr_osd_llr_data,
    output logic                              rr_sched_done_valid,
    output logic                              rr_sched_done_half,
    output logic [    SoftSumW-1:0]           rr_sched_done_sum
);

  localparam int unsigned Rows = MaxN / Lanes;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned Blocks = 32;
  localparam int unsigned BlockW = $clog2(Blocks);
  localparam int unsigned BeatIndexW = 7;  // up to 108 beats
  localparam int unsigned WordW = Lanes * LlrW;
  localparam logic signed [LlrW-1:0] ShortenLlr = LlrW'(LlrMax);
  localparam int unsigned Banks = 2;
  localparam int unsigned BankRowW = RowW - 1;
  localparam int unsigned ReadBlocks = 2;
  localparam int unsigned PairReadMaxNLog2 = 8;

  typedef enum logic [2:0] {
    RECOVER_IDLE  = 3'd0,
    RECOVER_SETUP = 3'd1,
    RECOVER_LOAD  = 3'd2,
    RECOVER_DRAIN = 3'd3,
    RECOVER_READ  = 3'd4,
    RECOVER_FLUSH = 3'd5
  } recover_state_e;

  function automatic logic signed [LlrW-1:0] saturating_add(input logic signed [LlrW-1:0] left,
                                                            input logic signed [LlrW-1:0] right);
    logic signed [LlrW:0] sum;
    sum = {left[LlrW-1], left} + {right[LlrW-1], right};
    if (sum > (LlrW + 1)'(LlrMax)) return LlrW'(LlrMax);
    if (sum < -(LlrW + 1)'(LlrMax)) return LlrW'(-LlrMax);
    return sum[LlrW-1:0];
  endfunction

  // CONTROL
  recover_state_e state_q;
  recover_state_e state_d;
  logic           state_en;
  recover_req_t   req_q;
  logic           req_accept;
  logic           beat_accept;
  logic           beat_last_accept;
  logic           load_valid_l1;
  logic           read_issue_q;
  logic           read_valid_r1;
  logic           read_last_r1;
  logic           out_last_q;

  assign req_accept = sched_rr_req_valid && sched_rr_req_ready;
  assign beat_accept = sbuf_rr_valid && sbuf_rr_ready;
  assign beat_last_accept = beat_accept && sbuf_rr_last;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      RECOVER_IDLE:  if (req_accept) state_d = RECOVER_SETUP;
      RECOVER_SETUP: state_d = RECOVER_LOAD;
      RECOVER_LOAD:  if (beat_last_accept) state_d = RECOVER_DRAIN;
      // The last row write lands one cycle after the last beat, and the readout may read it.
      RECOVER_DRAIN: if (!load_valid_l1) state_d = RECOVER_READ;
      RECOVER_READ:  if (read_last_r1) state_d = RECOVER_FLUSH;
      RECOVER_FLUSH: if (rr_sched_done_valid) state_d = RECOVER_IDLE;
      default:       state_d = RECOVER_IDLE;
    endcase
  end

  assign state_en = (state_d != state_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RECOVER_IDLE;
    end else if (state_en) begin
      state_q <= state_d;
    end
  end

  // Both readies are flops of their own, low in reset and dropped in the cycle after the
  // transfer that ends their phase.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_rr_req_ready <= 1'b0;
      sbuf_rr_ready      <= 1'b0;
    end else begin
      sched_rr_req_ready <= (state_d == RECOVER_IDLE);
      sbuf_rr_ready      <= (state_d == RECOVER_LOAD);
    end
  end

  always_ff @(posedge clk) begin
    if (req_accept) req_q <= sched_rr_req;
  end

  // SETUP
  logic [          PosW:0] n_size;
  logic [          PosW:0] puncture_count;
  logic [        RowW-1:0] row_base_q;  // first row of a punctured candidate
  logic [       LaneW-1:0] rotate_q;  // lane of y_0 in that row
  logic [        RowW-1:0] row_mask_q;
  logic [             2:0] wrap_shift_q;  // log2(N/16)
  logic [             2:0] block_shift_q;  // log2(N/32)
  logic [        PosW-1:0] puncture_count_q;
  logic [LlrWordAddrW-1:0] lane_word_q;  // first word of the lane, 0 for OSD
  logic [LlrWordAddrW-1:0] lane_word;
  logic                    pair_read_q;  // two blocks a cycle
  logic                    setup_en;

  assign setup_en = (state_q == RECOVER_SETUP);
  assign n_size = (PosW + 1)'(1) << req_q.n_log2;
  assign puncture_count = (req_q.rm_mode == RM_PUNCTURE) ? n_size - (PosW + 1)'(req_q.e) : '0;
  assign lane_word = req_q.osd ? '0 : LlrWordAddrW'(req_q.lane) << (req_q.n_log2 - NLog2W'(LaneW));

  always_ff @(posedge clk) begin
    if (setup_en) begin
      puncture_count_q <= PosW'(puncture_count);
      row_base_q       <= RowW'(puncture_count >> LaneW);
      rotate_q         <= LaneW'(puncture_count);
      row_mask_q       <= RowW'((n_size >> LaneW) - (PosW + 1)'(1));
      wrap_shift_q     <= 3'(req_q.n_log2 - NLog2W'(LaneW));
      block_shift_q    <= 3'(req_q.n_log2 - NLog2W'(BlockW));
      lane_word_q      <= lane_word;
      pair_read_q      <= (req_q.n_log2 <= NLog2W'(PairReadMaxNLog2));
    end
  end

  // LOAD, FIRST STAGE
  // The beat is rotated so that every value sits in the lane of its k modulo 16.
  logic [BeatIndexW-1:0]           beat_index_q;
  logic [        EW-1:0]           values_left_q;
  logic [      RowW-1:0]           load_row;
  logic                            load_accumulate;
  logic [     Lanes-1:0][LlrW-1:0] beat_values;
  logic [     Lanes-1:0][LlrW-1:0] beat_rotated;
  logic [      RowW-1:0]           load_row_l1;
  logic                            load_accumulate_l1;
  logic [     Lanes-1:0][LlrW-1:0] beat_l1;
  logic                            load_re;

  always_ff @(posedge clk) begin
    if (setup_en) begin
      beat_index_q  <= '0;
      values_left_q <= req_q.e;
    end else if (beat_accept) begin
      beat_index_q  <= beat_index_q + BeatIndexW'(1);
      values_left_q <= (values_left_q > EW'(Lanes)) ? values_left_q - EW'(Lanes) : '0;
    end
  end

  assign load_row = (row_base_q + RowW'(beat_index_q)) & row_mask_q;
  assign load_accumulate = (req_q.rm_mode == RM_REPETITION) &&
      ((beat_index_q >> wrap_shift_q) != '0);
  assign load_re = beat_accept && load_accumulate;

  // Lanes past E are zeroed so a short last beat adds nothing when repeated.
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_beat_lane
    logic [SoftW-1:0] soft_value;

    assign soft_value = sbuf_rr_data[lane*SoftW+:SoftW];
    assign beat_values[lane] = (values_left_q > EW'(lane)) ?
        {{(LlrW - SoftW) {soft_value[SoftW-1]}}, soft_value} : '0;
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      beat_rotated[lane] = beat_values[LaneW'(lane-rotate_q)];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_l1 <= 1'b0;
    end else begin
      load_valid_l1 <= beat_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept) begin
      load_row_l1        <= load_row;
      load_accumulate_l1 <= load_accumulate;
      beat_l1            <= beat_rotated;
    end
  end

  // LOAD, SECOND STAGE
  // A repeated pass adds to the row read in the first stage. Otherwise lanes below the rotation
  // come from the previous beat, whose values spilled into this row.
  logic [Lanes-1:0][ LlrW-1:0] spill_q;
  logic [Lanes-1:0][ LlrW-1:0] accumulate_rdata;
  logic [Lanes-1:0][ LlrW-1:0] load_wdata_l1;
  logic [Banks-1:0][WordW-1:0] bank_rdata;

  assign accumulate_rdata = bank_rdata[load_row_l1[0]];

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (load_accumulate_l1) begin
        load_wdata_l1[lane] = saturating_add(accumulate_rdata[lane], beat_l1[lane]);
      end else if (LaneW'(lane) < rotate_q) begin
        load_wdata_l1[lane] = spill_q[lane];
      end else begin
        load_wdata_l1[lane] = beat_l1[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid_l1) spill_q <= beat_l1;
  end

  // SOFT-VALUE SUM
  // S adds the magnitudes of the E values as they arrive, before any repetition is combined.
  // Lanes past E are already 0, and the rotation does not change the sum. The beat's sum is
  // registered before it is added so that the adder tree has a cycle of its own.
  localparam int unsigned BeatSumW = $clog2(Lanes * (2 ** (SoftW - 1)) + 1);

  logic [BeatSumW-1:0] beat_sum;
  logic [BeatSumW-1:0] beat_sum_l2;
  logic                beat_sum_valid_l2;
  logic [SoftSumW-1:0] soft_sum_q;

  always_comb begin
    beat_sum = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic [LlrW-1:0] magnitude;

      magnitude = beat_l1[lane][LlrW-1] ? -beat_l1[lane] : beat_l1[lane];
      beat_sum += BeatSumW'(magnitude);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_sum_valid_l2 <= 1'b0;
    end else begin
      beat_sum_valid_l2 <= load_valid_l1;
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid_l1) beat_sum_l2 <= beat_sum;
  end

  always_ff @(posedge clk) begin
    if (setup_en) begin
      soft_sum_q <= '0;
    end else if (beat_sum_valid_l2) begin
      soft_sum_q <= soft_sum_q + SoftSumW'(beat_sum_l2);
    end
  end

  assign rr_sched_done_sum = soft_sum_q;

  // READOUT, FIRST STAGE
  // Position block q of N/32 positions holds k-block P^-1(q). Up to N = 256 two blocks fit in
  // one output word, so blocks 2m and 2m+1 are read together, one from each bank.
  logic [    BlockW-1:0]             read_block_q;
  logic [    BlockW-1:0]             read_block_step;
  logic [    BlockW-1:0]             read_block_final;  // first block of the last read
  logic [ReadBlocks-1:0][BlockW-1:0] read_blocks;
  logic [ReadBlocks-1:0][BlockW-1:0] read_block_inverse;
  logic [ReadBlocks-1:0][  PosW-1:0] read_k_start;
  logic [ReadBlocks-1:0][  RowW-1:0] read_row;
  logic [ReadBlocks-1:0]             read_bank_r1;
  logic [    BlockW-1:0]             read_block_r1;
  logic                              read_re;
  logic                              read_start;
  logic                              read_issue_en;

  assign read_start = (state_q == RECOVER_DRAIN) && !load_valid_l1;
  assign read_issue_en = read_start || read_issue_q;
  assign read_block_step = pair_read_q ? BlockW'(2) : BlockW'(1);
  assign read_block_final = BlockW'(Blocks) - read_block_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issue_q <= 1'b0;
    end else if (read_issue_en) begin
      read_issue_q <= read_start || (read_block_q != read_block_final);
    end
  end

  always_ff @(posedge clk) begin
    if (read_start) begin
      read_block_q <= '0;
    end else if (read_issue_q) begin
      read_block_q <= read_block_q + read_block_step;
    end
  end

  assign read_blocks[0] = read_block_q;
  assign read_blocks[1] = read_block_q | BlockW'(1);

  rwb_construct_rom #(
      .TABLE(ROM_SUBBLOCK_INVERSE),
      .PORTS(ReadBlocks),
      .WIDTH(BlockW)
  ) u_subblock_rom (
      .index(read_blocks),
      .value(read_block_inverse)
  );

  for (genvar block = 0; block < ReadBlocks; block++) begin : g_read_block
    assign read_k_start[block] = PosW'(read_block_inverse[block]) << block_shift_q;
    assign read_row[block] = RowW'(read_k_start[block] >> LaneW);
  end

  assign read_re = read_issue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_r1 <= 1'b0;
    end else begin
      read_valid_r1 <= read_issue_q;
    end
  end

  // The fill and the placement of each lane depend only on the blocks read, so they are decided
  // here and registered with the read. The second stage then only selects data, because the block
  // size fans out to every lane and was the critical path there.
  logic [  ReadBlocks-1:0][Lanes-1:0] read_zero;
  logic [  ReadBlocks-1:0][Lanes-1:0] read_short;
  logic [  ReadBlocks-1:0][LaneW-1:0] read_source_lane;
  logic [       Lanes-1:0]            read_second;
  logic [       Lanes-1:0][LaneW-1:0] read_pick;
  logic [       Lanes-1:0]            read_lane_used;
  logic [        PosW-1:0]            read_position;
  logic [          PosW:0]            block_size;
  logic [          PosW:0]            read_size;
  logic                               read_word_end;

  logic [  ReadBlocks-1:0][Lanes-1:0] read_zero_r1;
  logic [  ReadBlocks-1:0][Lanes-1:0] read_short_r1;
  logic [  ReadBlocks-1:0][LaneW-1:0] read_source_lane_r1;
  logic [       Lanes-1:0]            read_second_r1;
  logic [       Lanes-1:0][LaneW-1:0] read_pick_r1;
  logic [       Lanes-1:0]            read_lane_used_r1;
  logic [LlrWordAddrW-1:0]            read_word_r1;
  logic                               read_word_end_r1;

  assign read_position = PosW'(read_block_q) << block_shift_q;
  assign block_size = (PosW + 1)'(1) << block_shift_q;
  assign read_size = pair_read_q ? block_size << 1 : block_size;
  assign read_word_end = (LaneW'(read_position + PosW'(read_size)) == '0);

  always_comb begin
    for (int unsigned block = 0; block < ReadBlocks; block++) begin
      read_source_lane[block] = LaneW'(read_k_start[block]);
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        logic [PosW:0] k;

        k = (PosW + 1)'(read_k_start[block]) + (PosW + 1)'(lane);
        read_zero[block][lane] = k < (PosW + 1)'(puncture_count_q);
        read_short[block][lane] = (req_q.rm_mode == RM_SHORTEN) && (EW'(k) >= req_q.e);
      end
    end

    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic [LaneW:0] offset;

      offset = (LaneW + 1)'(lane) - (LaneW + 1)'(LaneW'(read_position));
      read_second[lane] = !((PosW + 1)'(offset) < block_size);
      read_pick[lane] = read_second[lane] ? LaneW'(offset - (LaneW + 1)'(block_size)) :
          LaneW'(offset);
      read_lane_used[lane] = !offset[LaneW] && ((PosW + 1)'(offset) < read_size);
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue_q) begin
      read_block_r1       <= read_block_q;
      read_zero_r1        <= read_zero;
      read_short_r1       <= read_short;
      read_source_lane_r1 <= read_source_lane;
      read_second_r1      <= read_second;
      read_pick_r1        <= read_pick;
      read_lane_used_r1   <= read_lane_used;
      read_word_r1        <= LlrWordAddrW'(read_position >> LaneW);
      read_word_end_r1    <= read_word_end;
      for (int unsigned block = 0; block < ReadBlocks; block++) begin
        read_bank_r1[block] <= read_row[block][0];
      end
    end
  end

  assign read_last_r1 = read_valid_r1 && (read_block_r1 == read_block_final);

  // ACCUMULATION ARRAY
  // 32 rows of 16 values in rate-matched order, even rows in bank 0 and odd rows in bank 1. The
  // two rows of a paired read differ by 1 or 3 for N = 32 to 256, so they are never in one bank.
  // Repeated passes of one row are N/16 beats apart, so a read never meets the write of the same
  // row.
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic                bank_we;
    logic                bank_re;
    logic [BankRowW-1:0] bank_raddr;

    assign bank_we = load_valid_l1 && (load_row_l1[0] == 1'(bank));

    always_comb begin
      bank_re    = load_re && (load_row[0] == 1'(bank));
      bank_raddr = load_row[RowW-1:1];
      if (read_re) begin
        bank_re    = 1'b1;
        bank_raddr = read_row[0][RowW-1:1];
        if (pair_read_q && (read_row[0][0] != 1'(bank))) begin
          bank_raddr = read_row[1][RowW-1:1];
        end
      end
    end

    rwb_ram_1r1w #(
        .DEPTH(Rows / Banks),
        .WIDTH(WordW)
    ) u_array (
        .clk  (clk),
        .we   (bank_we),
        .waddr(load_row_l1[RowW-1:1]),
        .wdata(load_wdata_l1),
        .re   (bank_re),
        .raddr(bank_raddr),
        .rdata(bank_rdata[bank])
    );
  end

  // READOUT, SECOND STAGE
  // Each block is taken from its row and filled, and the blocks are then placed side by side in
  // the output word.
  logic [ReadBlocks-1:0][Lanes-1:0][LlrW-1:0] read_filled_r1;
  logic [     Lanes-1:0][ LlrW-1:0]           read_placed_r1;
  logic [     Lanes-1:0]                      read_lane_en_r1;

  always_comb begin
    for (int unsigned block = 0; block < ReadBlocks; block++) begin
      logic [Lanes-1:0][LlrW-1:0] row;

      row = bank_rdata[read_bank_r1[block]];
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (read_zero_r1[block][lane]) begin
          read_filled_r1[block][lane] = '0;
        end else if (read_short_r1[block][lane]) begin
          read_filled_r1[block][lane] = ShortenLlr;
        end else begin
          read_filled_r1[block][lane] = row[LaneW'(lane+read_source_lane_r1[block])];
        end
      end
    end

    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      read_placed_r1[lane] = read_second_r1[lane] ? read_filled_r1[1][read_pick_r1[lane]] :
          read_filled_r1[0][read_pick_r1[lane]];
      read_lane_en_r1[lane] = read_valid_r1 && read_lane_used_r1[lane];
    end
  end

  // OUTPUT
  // The word is filled in place, and valid rises once its last block is in.
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (read_lane_en_r1[lane]) rr_dec_llr_data[lane] <= read_placed_r1[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_dec_llr_valid    <= 1'b0;
      rr_osd_llr_valid    <= 1'b0;
      out_last_q          <= 1'b0;
      rr_sched_done_valid <= 1'b0;
    end else begin
      rr_dec_llr_valid    <= read_valid_r1 && read_word_end_r1 && !req_q.osd;
      rr_osd_llr_valid    <= read_valid_r1 && read_word_end_r1 && req_q.osd;
      out_last_q          <= read_last_r1;
      rr_sched_done_valid <= out_last_q;
    end
  end

  // The OSD buffer takes the same words, so both ports share the address and data flops.
  assign rr_osd_llr_addr = rr_dec_llr_addr;
  assign rr_osd_llr_data = rr_dec_llr_data;

  always_ff @(posedge clk) begin
    if (read_valid_r1) begin
      rr_dec_llr_addr <= lane_word_q + read_word_r1;
      rr_dec_llr_half <= req_q.half;
    end
  end

  always_ff @(posedge clk) begin
    if (req_accept) rr_sched_done_half <= sched_rr_req.half;
  end

endmodule
