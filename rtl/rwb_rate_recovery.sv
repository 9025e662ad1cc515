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
    output logic                              rr_sched_done_half
);

  localparam int unsigned Rows = MaxN / Lanes;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned Blocks = 32;
  localparam int unsigned BlockW = $clog2(Blocks);
  localparam int unsigned BeatIndexW = 7;  // up to 108 beats
  localparam int unsigned WordW = Lanes * LlrW;
  localparam logic signed [LlrW-1:0] ShortenLlr = LlrW'(LlrMax);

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
  logic [Lanes-1:0][LlrW-1:0] spill_q;
  logic [Lanes-1:0][LlrW-1:0] accumulate_rdata;
  logic [Lanes-1:0][LlrW-1:0] load_wdata_l1;
  logic [WordW-1:0]           array_rdata;

  assign accumulate_rdata = array_rdata;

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

  // READOUT, FIRST STAGE
  // Position block q of N/32 positions holds k-block P^-1(q), so one block is read a cycle.
  logic [BlockW-1:0] read_block_q;
  logic [BlockW-1:0] read_block_inverse;
  logic [  PosW-1:0] read_k_start;
  logic [  PosW-1:0] read_k_start_r1;
  logic [BlockW-1:0] read_block_r1;
  logic              read_re;
  logic              read_start;
  logic              read_issue_en;

  assign read_start = (state_q == RECOVER_DRAIN) && !load_valid_l1;
  assign read_issue_en = read_start || read_issue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issue_q <= 1'b0;
    end else if (read_issue_en) begin
      read_issue_q <= read_start || (read_block_q != BlockW'(Blocks - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (read_start) begin
      read_block_q <= '0;
    end else if (read_issue_q) begin
      read_block_q <= read_block_q + BlockW'(1);
    end
  end

  rwb_construct_rom #(
      .TABLE(ROM_SUBBLOCK_INVERSE),
      .PORTS(1),
      .WIDTH(BlockW)
  ) u_subblock_rom (
      .index(read_block_q),
      .value(read_block_inverse)
  );

  assign read_k_start = PosW'(read_block_inverse) << block_shift_q;
  assign read_re = read_issue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_r1 <= 1'b0;
    end else begin
      read_valid_r1 <= read_issue_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue_q) begin
      read_k_start_r1 <= read_k_start;
      read_block_r1   <= read_block_q;
    end
  end

  assign read_last_r1 = read_valid_r1 && (read_block_r1 == BlockW'(Blocks - 1));

  // ACCUMULATION ARRAY
  // 32 rows of 16 values in rate-matched order. Repeated passes of one row are N/16 beats apart,
  // so a read never meets the write of the same row.
  logic [RowW-1:0] array_raddr;

  assign array_raddr = read_issue_q ? RowW'(read_k_start >> LaneW) : load_row;

  rwb_ram_1r1w #(
      .DEPTH(Rows),
      .WIDTH(WordW)
  ) u_array (
      .clk  (clk),
      .we   (load_valid_l1),
      .waddr(load_row_l1),
      .wdata(load_wdata_l1),
      .re   (load_re || read_re),
      .raddr(array_raddr),
      .rdata(array_rdata)
  );

  // READOUT, SECOND STAGE
  logic [Lanes-1:0][LlrW-1:0] read_row_r1;
  logic [Lanes-1:0][LlrW-1:0] read_block_values_r1;
  logic [Lanes-1:0][LlrW-1:0] read_filled_r1;
  logic [Lanes-1:0][LlrW-1:0] read_placed_r1;
  logic [Lanes-1:0]           read_lane_en_r1;
  logic [LaneW-1:0]           read_source_lane_r1;
  logic [ PosW-1:0]           read_position_r1;
  logic [LaneW-1:0]           read_dest_lane_r1;
  logic [   PosW:0]           block_size_r1;
  logic                       read_word_end_r1;

  assign read_row_r1 = array_rdata;
  assign read_source_lane_r1 = LaneW'(read_k_start_r1);
  assign read_position_r1 = PosW'(read_block_r1) << block_shift_q;
  assign read_dest_lane_r1 = LaneW'(read_position_r1);
  assign block_size_r1 = (PosW + 1)'(1) << block_shift_q;
  assign read_word_end_r1 = (LaneW'(read_position_r1 + PosW'(block_size_r1)) == '0);

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic [PosW:0] k;

      read_block_values_r1[lane] = read_row_r1[LaneW'(lane+read_source_lane_r1)];
      k = (PosW + 1)'(read_k_start_r1) + (PosW + 1)'(lane);
      if (k < (PosW + 1)'(puncture_count_q)) begin
        read_filled_r1[lane] = '0;
      end else if ((req_q.rm_mode == RM_SHORTEN) && (EW'(k) >= req_q.e)) begin
        read_filled_r1[lane] = ShortenLlr;
      end else begin
        read_filled_r1[lane] = read_block_values_r1[lane];
      end
    end

    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic [LaneW:0] offset;

      offset = (LaneW + 1)'(lane) - (LaneW + 1)'(read_dest_lane_r1);
      read_placed_r1[lane] = read_filled_r1[LaneW'(offset)];
      read_lane_en_r1[lane] = read_valid_r1 && !offset[LaneW] &&
          ((PosW + 1)'(offset) < block_size_r1);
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
      rr_dec_llr_addr <= lane_word_q + LlrWordAddrW'(read_position_r1 >> LaneW);
      rr_dec_llr_half <= req_q.half;
    end
  end

  always_ff @(posedge clk) begin
    if (req_accept) rr_sched_done_half <= sched_rr_req.half;
  end

endmodule
