// Order-1 OSD engine: LLR buffer, table load, sort, first pass and one second pass per RNTI.
module rwb_osd
  import rwb_pkg::*;
#(
    parameter int unsigned WordW      = 256,
    parameter int unsigned WordIndexW = 4,
    parameter int unsigned MsgRows    = OsdMsgW
) (
    input logic clk,
    input logic rst_n,

    // REGISTERS
    input osd_accept_t [OsdClasses-1:0] regs_osd_accept,

    // RATE RECOVERY
    input logic                              rr_osd_llr_valid,
    input logic [LlrWordAddrW-1:0]           rr_osd_llr_addr,
    input logic [       Lanes-1:0][LlrW-1:0] rr_osd_llr_data,

    // SCHEDULER
    input  logic             sched_osd_start_valid,
    output logic             sched_osd_start_ready,
    input  osd_start_t       sched_osd_start,
    input  logic             sched_osd_start_parity,
    input  logic             sched_osd_flush_valid,
    output logic             osd_sched_rnti_valid,
    output osd_rnti_result_t osd_sched_rnti,
    output logic             osd_sched_done_valid,

    // TABLE STORE
    output logic                           osd_otab_req_valid,
    input  logic                           osd_otab_req_ready,
    output osd_table_wr_t                  osd_otab_req,
    input  logic                           otab_osd_word_valid,
    input  logic          [WordIndexW-1:0] otab_osd_word_index,
    input  logic          [     WordW-1:0] otab_osd_word
);

  localparam int unsigned MsgCountW = $clog2(MsgRows + 1);
  localparam int unsigned MsgIndexW = $clog2(MsgRows);
  localparam int unsigned SortLanes = 4;
  localparam int unsigned SortBeatW = PosW - 2;
  localparam int unsigned FlightW = 3;
  localparam int unsigned TableWords = ($bits(osd_table_t) + WordW - 1) / WordW;
  localparam int unsigned BlockW = 5;  // 32 sub-blocks of the rate-matching interleaver

  typedef enum logic [2:0] {
    OSD_IDLE   = 3'd0,
    OSD_LOAD   = 3'd1,
    OSD_BASIS  = 3'd2,
    OSD_DRAIN  = 3'd3,
    OSD_SETUP  = 3'd4,
    OSD_STREAM = 3'd5,
    OSD_WAIT   = 3'd6,
    OSD_DONE   = 3'd7
  } osd_state_e;

  // Inverse of the sub-block pattern P of TS 38.212 table 5.4.1.1-1
  localparam logic [31:0][BlockW-1:0] BlockInverse = {
    5'd31,
    5'd30,
    5'd29,
    5'd27,
    5'd28,
    5'd26,
    5'd25,
    5'd24,
    5'd23,
    5'd21,
    5'd19,
    5'd17,
    5'd15,
    5'd13,
    5'd11,
    5'd9,
    5'd22,
    5'd20,
    5'd18,
    5'd16,
    5'd14,
    5'd12,
    5'd10,
    5'd8,
    5'd7,
    5'd6,
    5'd5,
    5'd3,
    5'd4,
    5'd2,
    5'd1,
    5'd0
  };

  osd_state_e                                               state_q;
  logic                                                     start_take;
  logic                                                     unit_clear;
  logic                                                     table_open_q;
  logic                                                     awake_q;
  logic                                                     accept_load;
  logic             [ OsdClassW-1:0]                        accept_class;
  osd_accept_t                                              accept;
  osd_accept_t                                              accept_q;
  logic             [   MaxRnti-1:0][  RntiW-1:0]           rnti_q;
  logic                                                     params_unused;
  logic             [   MaxRnti-1:0]                        rnti_left_q;
  logic             [RntiIndexW-1:0]                        rnti_index;
  logic             [      CrcW-1:0]                        rnti_constant;
  logic             [OsdCrcRows-1:0]                        constant_q;

  // LLR BUFFER
  logic             [MaxN/Lanes-1:0][  Lanes-1:0][LlrW-1:0] llr_q;
  logic             [      MaxN-1:0][   LlrW-1:0]           llr_flat;

  // TABLE AND PARAMETERS
  logic                                                     col_osd_params_valid;
  code_params_t                                             col_osd_params;
  logic                                                     col_osd_ready;
  logic             [ MsgCountW-1:0]                        msg_bits;
  logic             [        PosW:0]                        code_size;

  // SORT
  logic                                                     osd_sort_start_valid;
  logic             [    NLog2W-1:0]                        osd_sort_start_n_log2;
  logic                                                     osd_sort_mag_valid;
  logic                                                     osd_sort_mag_ready;
  logic             [ SortLanes-1:0][   MagW-1:0]           osd_sort_mag;
  logic                                                     sort_osd_done_valid;
  logic                                                     osd_sort_rank_req_valid;
  logic             [      PosW-1:0]                        osd_sort_rank_req_index;
  logic                                                     sort_osd_rank_valid;
  logic             [      PosW-1:0]                        sort_osd_rank_pos;
  logic                                                     sort_feed_q;
  logic                                                     sort_fed_q;
  logic                                                     sort_done_q;
  logic             [ SortBeatW-1:0]                        beat_q;
  logic                                                     beat_take;
  logic                                                     beat_last;

  // COLUMN REQUESTS
  logic             [        PosW:0]                        issue_q;
  logic             [   FlightW-1:0]                        flight_q;
  logic                                                     col_req_valid;
  logic             [      PosW-1:0]                        col_req_pos;
  logic                                                     col_req_last;
  logic                                                     col_osd_valid;
  logic             [   MsgRows-1:0]                        col_osd_column;
  logic             [OsdCrcRows-1:0]                        col_osd_hits;
  logic                                                     col_osd_constant;
  logic             [      PosW-1:0]                        side_pos_q;
  logic                                                     side_hard_q;
  logic             [      MagW-1:0]                        side_weight_q;
  logic                                                     side_last_q;
  logic             [      LlrW-1:0]                        read_llr;
  logic             [      MagW-1:0]                        read_magnitude;
  logic                                                     read_sent;

  // FIRST AND SECOND PASS
  logic                                                     bas_osd_full;
  logic                                                     bas_osd_taken_valid;
  logic                                                     bas_scr_column_valid;
  logic                                                     bas_scr_pivot_valid;
  logic             [ MsgIndexW-1:0]                        bas_scr_pivot_row;
  logic             [   MsgRows-1:0]                        bas_scr_product;
  logic             [      PosW-1:0]                        bas_scr_pos;
  logic                                                     bas_scr_hard;
  logic             [      MagW-1:0]                        bas_scr_weight;
  logic             [OsdCrcRows-1:0]                        bas_scr_hits;
  logic                                                     bas_scr_last;
  logic             [   MsgRows-1:0][MsgRows-1:0]           bas_scr_transform;
  logic                                                     scr_start_valid;
  logic                                                     scr_osd_result_valid;
  osd_rnti_result_t                                         scr_osd_result;

  function automatic logic [MagW-1:0] magnitude(logic [LlrW-1:0] llr);
    logic [LlrW-1:0] absolute;
    absolute = llr[LlrW-1] ? (~llr + 1'b1) : llr;
    return absolute[LlrW-1] ? MagW'(LlrMax) : absolute[MagW-1:0];
  endfunction

  // CONTROL
  assign start_take = sched_osd_start_valid && sched_osd_start_ready;
  assign unit_clear = start_take || sched_osd_flush_valid;
  assign sched_osd_start_ready = (state_q == OSD_IDLE) && !table_open_q && awake_q;

  // Start is held off in reset and in the first cycle after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) awake_q <= 1'b0;
    else awake_q <= 1'b1;
  end

  always_comb begin
    rnti_index = '0;
    for (int unsigned index = MaxRnti; index > 0; index--) begin
      if (rnti_left_q[index-1]) rnti_index = RntiIndexW'(index - 1);
    end
    rnti_constant = col_osd_params.crc_offset;
    for (int unsigned t = 8; t < CrcW; t++) begin
      rnti_constant[t] = col_osd_params.crc_offset[t] ^ rnti_q[rnti_index][CrcW-1-t];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q              <= OSD_IDLE;
      rnti_left_q          <= '0;
      issue_q              <= '0;
      osd_sched_done_valid <= 1'b0;
    end else begin
      osd_sched_done_valid <= 1'b0;
      // A flush in the cycle of a start ends the attempt before it, so the new one runs.
      if (sched_osd_flush_valid && (state_q != OSD_IDLE)) begin
        state_q <= OSD_IDLE;
      end else begin
        case (state_q)
          OSD_IDLE: begin
            if (start_take) begin
              state_q     <= OSD_LOAD;
              rnti_left_q <= sched_osd_start.rnti_mask;
            end
          end
          OSD_LOAD: begin
            issue_q <= '0;
            if (col_osd_ready && sort_done_q) state_q <= OSD_BASIS;
          end
          OSD_BASIS: begin
            if (osd_sort_rank_req_valid) issue_q <= issue_q + 1'b1;
            if (bas_osd_full || (issue_q == code_size)) state_q <= OSD_DRAIN;
          end
          OSD_DRAIN: begin
            if ((flight_q == '0) && !sort_osd_rank_valid) begin
              state_q <= (rnti_left_q == '0) ? OSD_DONE : OSD_SETUP;
            end
          end
          OSD_SETUP: begin
            issue_q <= '0;
            state_q <= OSD_STREAM;
          end
          OSD_STREAM: begin
            issue_q <= issue_q + 1'b1;
            if (col_req_last) state_q <= OSD_WAIT;
          end
          OSD_WAIT: begin
            if (scr_osd_result_valid) begin
              rnti_left_q[rnti_index] <= 1'b0;
              state_q <= ((rnti_left_q & ~(MaxRnti'(1) << rnti_index)) == '0) ? OSD_DONE :
                  OSD_SETUP;
            end
          end
          OSD_DONE: begin
            osd_sched_done_valid <= 1'b1;
            state_q              <= OSD_IDLE;
          end
          default: state_q <= OSD_IDLE;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_take) rnti_q <= sched_osd_start.rnti;
  end

  // ACCEPTANCE
  // The class entry is taken once per attempt, when the code parameters arrive, and held to its
  // end, so every RNTI of the attempt sees the same setting.
  assign accept_load  = col_osd_params_valid && (state_q == OSD_LOAD);
  assign accept_class = osd_class(col_osd_params.al_log2, col_osd_params.dci_size);

  always_comb begin
    accept = '0;
    for (int unsigned c = 0; c < OsdClasses; c++) begin
      if (32'(accept_class) == c) accept = regs_osd_accept[c];
    end
  end

  always_ff @(posedge clk) begin
    if (accept_load) accept_q <= accept;
  end

  always_ff @(posedge clk) begin
    if (state_q == OSD_SETUP) constant_q <= rnti_constant[OsdCrcRows-1:0];
  end

  assign params_unused = ^col_osd_params.k;
  assign msg_bits = MsgCountW'(col_osd_params.dci_size) + MsgCountW'(OsdFreeBits);
  assign code_size = (PosW + 1)'(1) << col_osd_params.n_log2;

  // RESULTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      osd_sched_rnti_valid <= 1'b0;
    end else begin
      osd_sched_rnti_valid <= scr_osd_result_valid && (state_q == OSD_WAIT) &&
          !sched_osd_flush_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (scr_osd_result_valid) osd_sched_rnti <= scr_osd_result;
  end

  // TABLE REQUEST
  // A flushed load still receives its words, so a new start waits for the last of them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      osd_otab_req_valid <= 1'b0;
      table_open_q       <= 1'b0;
    end else begin
      if (start_take) begin
        osd_otab_req_valid <= 1'b1;
      end else if (osd_otab_req_ready || sched_osd_flush_valid) begin
        osd_otab_req_valid <= 1'b0;
      end
      if (osd_otab_req_valid && osd_otab_req_ready) begin
        table_open_q <= 1'b1;
      end else if (otab_osd_word_valid && (32'(otab_osd_word_index) == TableWords - 1)) begin
        table_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_take) begin
      osd_otab_req.entry  <= sched_osd_start.entry;
      osd_otab_req.parity <= sched_osd_start_parity;
    end
  end

  // LLR BUFFER
  always_ff @(posedge clk) begin
    for (int unsigned word = 0; word < MaxN / Lanes; word++) begin
      if (rr_osd_llr_valid && (32'(rr_osd_llr_addr) == word)) llr_q[word] <= rr_osd_llr_data;
    end
  end

  assign llr_flat  = llr_q;

  // SORT FEED
  assign beat_take = osd_sort_mag_valid && osd_sort_mag_ready;
  assign beat_last = (32'(beat_q) + 1) * SortLanes == 32'(code_size);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      osd_sort_start_valid <= 1'b0;
      sort_feed_q          <= 1'b0;
      sort_fed_q           <= 1'b0;
      sort_done_q          <= 1'b0;
      beat_q               <= '0;
    end else begin
      osd_sort_start_valid <= col_osd_params_valid && (state_q == OSD_LOAD) && !unit_clear;
      if (unit_clear) begin
        sort_feed_q <= 1'b0;
        sort_fed_q  <= 1'b0;
        sort_done_q <= 1'b0;
        beat_q      <= '0;
      end else begin
        if (osd_sort_start_valid) sort_feed_q <= 1'b1;
        if (beat_take) beat_q <= beat_q + 1'b1;
        if (beat_take && beat_last) begin
          sort_feed_q <= 1'b0;
          sort_fed_q  <= 1'b1;
        end
        if (sort_osd_done_valid && sort_fed_q) sort_done_q <= 1'b1;
      end
    end
  end

  assign osd_sort_start_n_log2 = col_osd_params.n_log2;
  assign osd_sort_mag_valid    = sort_feed_q;

  always_comb begin
    for (int unsigned lane = 0; lane < SortLanes; lane++) begin
      osd_sort_mag[lane] = magnitude(llr_flat[{beat_q, 2'(lane)}]);
    end
  end

  rwb_reliability_sort u_sort (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .osd_sort_start_valid   (osd_sort_start_valid),
      .osd_sort_start_n_log2  (osd_sort_start_n_log2),
      .osd_sort_mag_valid     (osd_sort_mag_valid),
      .osd_sort_mag_ready     (osd_sort_mag_ready),
      .osd_sort_mag           (osd_sort_mag),
      .sort_osd_done_valid    (sort_osd_done_valid),
      .osd_sort_rank_req_valid(osd_sort_rank_req_valid),
      .osd_sort_rank_req_index(osd_sort_rank_req_index),
      .sort_osd_rank_valid    (sort_osd_rank_valid),
      .sort_osd_rank_pos      (sort_osd_rank_pos)
  );

  // COLUMN REQUESTS
  // The first pass asks the sorter for ranks and the column follows one cycle later. The second
  // pass walks every position in order and the score skips the basis columns.
  assign osd_sort_rank_req_valid = (state_q == OSD_BASIS) && !bas_osd_full &&
      (issue_q != code_size);
  assign osd_sort_rank_req_index = PosW'(issue_q);

  always_comb begin
    if (state_q == OSD_STREAM) begin
      col_req_valid = 1'b1;
      col_req_pos   = PosW'(issue_q);
      col_req_last  = (issue_q + 1'b1 == code_size);
    end else begin
      col_req_valid = sort_osd_rank_valid && (state_q inside {OSD_BASIS, OSD_DRAIN});
      col_req_pos   = sort_osd_rank_pos;
      col_req_last  = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else if (unit_clear) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + FlightW'(osd_sort_rank_req_valid) - FlightW'(bas_osd_taken_valid &&
          (state_q inside {OSD_BASIS, OSD_DRAIN}));
    end
  end

  // Position j is sent when the rate-matched index k with J(k) = j is kept by puncturing or
  // shortening.
  always_comb begin
    logic [NLog2W-1:0] block_log2;
    logic [  PosW-1:0] block_size;
    logic [BlockW-1:0] sub_block;
    logic [  PosW-1:0] rate_index;
    logic [      EW:0] first_sent;
    block_log2 = col_osd_params.n_log2 - NLog2W'(BlockW);
    block_size = PosW'(code_size >> BlockW);
    sub_block = BlockW'(col_req_pos >> block_log2);
    rate_index = (PosW'(BlockInverse[sub_block]) << block_log2) |
        (col_req_pos & (block_size - 1'b1));
    first_sent = (EW + 1)'(code_size) - (EW + 1)'(col_osd_params.e);
    case (col_osd_params.rm_mode)
      RM_PUNCTURE: read_sent = ((EW + 1)'(rate_index) >= first_sent);
      RM_SHORTEN:  read_sent = (EW'(rate_index) < col_osd_params.e);
      default:     read_sent = 1'b1;
    endcase
    read_llr       = llr_flat[col_req_pos];
    read_magnitude = magnitude(read_llr);
  end

  always_ff @(posedge clk) begin
    if (col_req_valid) begin
      side_pos_q    <= col_req_pos;
      side_hard_q   <= read_llr[LlrW-1];
      side_weight_q <= read_sent ? read_magnitude : '0;
      side_last_q   <= col_req_last;
    end
  end

  rwb_osd_columns #(
      .WordW     (WordW),
      .WordIndexW(WordIndexW),
      .MsgRows   (MsgRows)
  ) u_columns (
      .clk                 (clk),
      .rst_n               (rst_n),
      .osd_col_load_valid  (unit_clear),
      .otab_osd_word_valid (otab_osd_word_valid && table_open_q),
      .otab_osd_word_index (otab_osd_word_index),
      .otab_osd_word       (otab_osd_word),
      .col_osd_params_valid(col_osd_params_valid),
      .col_osd_params      (col_osd_params),
      .col_osd_ready       (col_osd_ready),
      .osd_col_req_valid   (col_req_valid),
      .osd_col_req_pos     (col_req_pos),
      .osd_col_req_constant(constant_q & {OsdCrcRows{state_q == OSD_STREAM}}),
      .col_osd_valid       (col_osd_valid),
      .col_osd_column      (col_osd_column),
      .col_osd_hits        (col_osd_hits),
      .col_osd_constant    (col_osd_constant)
  );

  rwb_osd_basis #(
      .MsgRows(MsgRows)
  ) u_basis (
      .clk                 (clk),
      .rst_n               (rst_n),
      .osd_bas_clear       (unit_clear),
      .osd_bas_pivot_enable(state_q inside {OSD_BASIS, OSD_DRAIN}),
      .osd_bas_msg_bits    (msg_bits),
      .bas_osd_full        (bas_osd_full),
      .bas_osd_taken_valid (bas_osd_taken_valid),
      .osd_bas_valid       (col_osd_valid),
      .osd_bas_column      (col_osd_column),
      .osd_bas_pos         (side_pos_q),
      .osd_bas_hard        (side_hard_q ^ col_osd_constant),
      .osd_bas_weight      (side_weight_q),
      .osd_bas_hits        (col_osd_hits),
      .osd_bas_last        (side_last_q),
      .bas_scr_column_valid(bas_scr_column_valid),
      .bas_scr_pivot_valid (bas_scr_pivot_valid),
      .bas_scr_pivot_row   (bas_scr_pivot_row),
      .bas_scr_product     (bas_scr_product),
      .bas_scr_pos         (bas_scr_pos),
      .bas_scr_hard        (bas_scr_hard),
      .bas_scr_weight      (bas_scr_weight),
      .bas_scr_hits        (bas_scr_hits),
      .bas_scr_last        (bas_scr_last),
      .bas_scr_transform   (bas_scr_transform)
  );

  assign scr_start_valid = (state_q == OSD_SETUP);

  rwb_osd_score #(
      .MsgRows(MsgRows)
  ) u_score (
      .clk                 (clk),
      .rst_n               (rst_n),
      .osd_scr_clear       (unit_clear),
      .osd_scr_msg_bits    (msg_bits),
      .osd_scr_dci_size    (col_osd_params.dci_size),
      .osd_scr_a_padded    (col_osd_params.a_padded),
      .osd_scr_threshold   (accept_q.threshold),
      .osd_scr_floor       (accept_q.floor),
      .bas_scr_pivot_valid (bas_scr_pivot_valid),
      .bas_scr_pivot_row   (bas_scr_pivot_row),
      .bas_scr_pos         (bas_scr_pos),
      .bas_scr_hard        (bas_scr_hard),
      .bas_scr_weight      (bas_scr_weight),
      .bas_scr_hits        (bas_scr_hits),
      .osd_scr_start_valid (scr_start_valid),
      .osd_scr_rnti_index  (rnti_index),
      .osd_scr_constant    (rnti_constant),
      .bas_scr_column_valid(bas_scr_column_valid),
      .bas_scr_product     (bas_scr_product),
      .bas_scr_last        (bas_scr_last),
      .bas_scr_transform   (bas_scr_transform),
      .scr_osd_result_valid(scr_osd_result_valid),
      .scr_osd_result      (scr_osd_result)
  );

endmodule
