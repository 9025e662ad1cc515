// OSD second pass: order-0 and single-flip scores, winner, free CRC check and acceptance.
module rwb_osd_score
  import rwb_pkg::*;
#(
    parameter int unsigned MsgRows   = OsdMsgW,
    parameter int unsigned MsgCountW = $clog2(MsgRows + 1),
    parameter int unsigned MsgIndexW = $clog2(MsgRows)
) (
    input logic clk,
    input logic rst_n,

    // ATTEMPT
    input logic                 osd_scr_clear,
    input logic [MsgCountW-1:0] osd_scr_msg_bits,
    input logic [    SizeW-1:0] osd_scr_dci_size,
    input logic [    SizeW-1:0] osd_scr_a_padded,
    input logic [         15:0] osd_scr_threshold,
    input logic [         19:0] osd_scr_floor,

    // PIVOTS
    input logic                  bas_scr_pivot_valid,
    input logic [ MsgIndexW-1:0] bas_scr_pivot_row,
    input logic [      PosW-1:0] bas_scr_pos,
    input logic                  bas_scr_hard,
    input logic [      MagW-1:0] bas_scr_weight,
    input logic [OsdCrcRows-1:0] bas_scr_hits,

    // RNTI
    input logic                  osd_scr_start_valid,
    input logic [RntiIndexW-1:0] osd_scr_rnti_index,
    input logic [      CrcW-1:0] osd_scr_constant,

    // COLUMNS
    input logic                            bas_scr_column_valid,
    input logic [MsgRows-1:0]              bas_scr_product,
    input logic                            bas_scr_last,
    input logic [MsgRows-1:0][MsgRows-1:0] bas_scr_transform,

    // RESULT
    output logic             scr_osd_result_valid,
    output osd_rnti_result_t scr_osd_result
);

  localparam int unsigned Scores = MsgRows + 1;  // order 0, then one flip per pivot row
  localparam int unsigned ScoreIndexW = $clog2(Scores);
  localparam int unsigned ReduceRounds = $clog2(Scores);
  localparam int unsigned RoundW = $clog2(ReduceRounds + 1);
  localparam int unsigned TotalW = ScoreW;
  localparam int unsigned RatioW = ScoreW + 16;
  localparam int unsigned AlignW = OsdMaxA;
  localparam int unsigned LimitRounds = 4;
  localparam int unsigned PartialW = TotalW + 4;

  typedef enum logic [2:0] {
    SCORE_IDLE   = 3'd0,
    SCORE_STREAM = 3'd1,
    SCORE_REDUCE = 3'd2,
    SCORE_FLIP   = 3'd3,
    SCORE_ALIGN  = 3'd4,
    SCORE_CHECK  = 3'd5
  } score_state_e;

  typedef struct packed {
    logic [ScoreW-1:0]      score;
    logic [ScoreIndexW-1:0] index;
    logic                   valid;
  } candidate_t;

  score_state_e                                   state_q;
  logic         [     RoundW-1:0]                 round_q;

  // PIVOT STORE
  logic         [       MaxN-1:0]                 basis_map_q;
  logic         [    MsgRows-1:0]                 pivot_hard_q;
  logic         [    MsgRows-1:0][      MagW-1:0] pivot_weight_q;
  logic         [    MsgRows-1:0][OsdCrcRows-1:0] pivot_hits_q;

  // RNTI
  logic         [    MsgRows-1:0]                 base_q;  // z, the order-0 pivot values
  logic         [    MsgRows-1:0]                 message0;
  logic         [    MsgRows-1:0]                 message0_q;
  logic         [       CrcW-1:0]                 constant_q;
  logic         [ RntiIndexW-1:0]                 rnti_index_q;

  // STREAM
  logic                                           valid_q1;
  logic                                           counted_q1;
  logic                                           discrepancy_q1;
  logic         [    MsgRows-1:0]                 product_q1;
  logic         [       MagW-1:0]                 weight_q1;
  logic                                           last_q1;
  logic                                           column_basis;
  candidate_t   [     Scores-1:0]                 candidate_q;
  logic         [     TotalW-1:0]                 total_q;

  // WINNER
  logic         [    MsgRows-1:0]                 flip_row;
  logic         [    MsgRows-1:0]                 message_q;
  logic         [     ScoreW-1:0]                 score_q;
  logic         [           15:0]                 threshold_q;
  logic         [           19:0]                 floor_q;
  logic         [           15:0]                 digits_q;
  logic         [   PartialW-1:0]                 partial_q;
  logic         [     RatioW-1:0]                 limit_q;
  logic         [OsdFreeBits-1:0]                 free_shift;
  logic         [     AlignW-1:0]                 payload_mask;
  logic         [     AlignW-1:0]                 payload;
  logic         [     AlignW-1:0]                 reversed;
  logic         [     AlignW-1:0]                 aligned_q;
  logic         [     AlignW-1:0]                 payload_q;
  logic         [OsdFreeBits-1:0]                 free_q;
  logic         [OsdFreeBits-1:0]                 tail;
  logic                                           ratio_ok_q;
  logic                                           floor_ok_q;

  // CRC TAIL
  // Column d of row f is the coefficient of D^(7-f) in D^(24+d) mod g(D), so the tail bits
  // p16..p23 of a payload come from one AND-XOR once it is aligned to end at degree 0.
  localparam logic [CrcW-1:0] CrcPoly = 24'hB2B117;

  function automatic logic [OsdFreeBits-1:0][AlignW-1:0] tail_rows();
    logic [CrcW-1:0] remainder;
    logic [OsdFreeBits-1:0][AlignW-1:0] rows;
    remainder = CrcPoly;
    rows = '0;
    for (int unsigned degree = 0; degree < AlignW; degree++) begin
      for (int unsigned free = 0; free < OsdFreeBits; free++) begin
        rows[free][degree] = remainder[OsdFreeBits-1-free];
      end
      remainder = remainder[CrcW-1] ? ((remainder << 1) ^ CrcPoly) : (remainder << 1);
    end
    return rows;
  endfunction

  localparam logic [OsdFreeBits-1:0][AlignW-1:0] TailRows = tail_rows();

  function automatic candidate_t better(candidate_t left, candidate_t right);
    if (!right.valid || (left.valid && (left.score <= right.score))) return left;
    return right;
  endfunction

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q              <= SCORE_IDLE;
      round_q              <= '0;
      scr_osd_result_valid <= 1'b0;
    end else begin
      scr_osd_result_valid <= 1'b0;
      if (osd_scr_clear) begin
        state_q <= SCORE_IDLE;
      end else begin
        case (state_q)
          SCORE_IDLE:  if (osd_scr_start_valid) state_q <= SCORE_STREAM;
          SCORE_STREAM: begin
            round_q <= '0;
            if (valid_q1 && last_q1) state_q <= SCORE_REDUCE;
          end
          SCORE_REDUCE: begin
            round_q <= round_q + 1'b1;
            if (32'(round_q) + 1 == ReduceRounds) state_q <= SCORE_FLIP;
          end
          SCORE_FLIP:  state_q <= SCORE_ALIGN;
          SCORE_ALIGN: state_q <= SCORE_CHECK;
          SCORE_CHECK: begin
            state_q              <= SCORE_IDLE;
            scr_osd_result_valid <= 1'b1;
          end
          default:     state_q <= SCORE_IDLE;
        endcase
      end
    end
  end

  // PIVOT STORE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      basis_map_q <= '0;
    end else if (osd_scr_clear) begin
      basis_map_q <= '0;
    end else if (bas_scr_pivot_valid) begin
      basis_map_q[bas_scr_pos] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (bas_scr_pivot_valid) begin
      pivot_hard_q[bas_scr_pivot_row]   <= bas_scr_hard;
      pivot_weight_q[bas_scr_pivot_row] <= bas_scr_weight;
      pivot_hits_q[bas_scr_pivot_row]   <= bas_scr_hits;
    end
  end

  // RNTI START
  always_ff @(posedge clk) begin
    if (osd_scr_start_valid) begin
      for (int unsigned row = 0; row < MsgRows; row++) begin
        base_q[row] <= (row < 32'(osd_scr_msg_bits)) &&
            (pivot_hard_q[row] ^ (^(pivot_hits_q[row] & osd_scr_constant[OsdCrcRows-1:0])));
      end
      constant_q   <= osd_scr_constant;
      rnti_index_q <= osd_scr_rnti_index;
    end
  end

  always_comb begin
    message0 = '0;
    for (int unsigned row = 0; row < MsgRows; row++) begin
      if (base_q[row]) message0 = message0 ^ bas_scr_transform[row];
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SCORE_STREAM) message0_q <= message0;
  end

  // DISCREPANCY
  assign column_basis = basis_map_q[bas_scr_pos];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= bas_scr_column_valid && (state_q == SCORE_STREAM) && !osd_scr_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (bas_scr_column_valid) begin
      counted_q1     <= !column_basis;
      discrepancy_q1 <= (^(base_q & bas_scr_product)) ^ bas_scr_hard;
      product_q1     <= bas_scr_product;
      weight_q1      <= bas_scr_weight;
      last_q1        <= bas_scr_last;
    end
  end

  // ACCUMULATE AND REDUCE
  // The minimum is found in place over the accumulators, halving them each round, and a tie
  // keeps the left entry, which is order 0 or the lower pivot row.
  always_ff @(posedge clk) begin
    if (osd_scr_start_valid) begin
      candidate_q[0] <= '{score: '0, index: '0, valid: 1'b1};
      for (int unsigned row = 0; row < MsgRows; row++) begin
        candidate_q[row+1] <= '{
            score: ScoreW'(pivot_weight_q[row]),
            index: ScoreIndexW'(row + 1),
            valid: (row < 32'(osd_scr_msg_bits))
        };
      end
      total_q <= '0;
    end else if ((state_q == SCORE_STREAM) && valid_q1) begin
      total_q <= total_q + TotalW'(weight_q1);
      if (counted_q1) begin
        if (discrepancy_q1) begin
          candidate_q[0].score <= candidate_q[0].score + ScoreW'(weight_q1);
        end
        for (int unsigned row = 0; row < MsgRows; row++) begin
          if (discrepancy_q1 ^ product_q1[row]) begin
            candidate_q[row+1].score <= candidate_q[row+1].score + ScoreW'(weight_q1);
          end
        end
      end
    end else if (state_q == SCORE_REDUCE) begin
      for (int unsigned entry = 0; entry < Scores; entry++) begin
        if (2 * entry + 1 < Scores) begin
          candidate_q[entry] <= better(candidate_q[2*entry], candidate_q[2*entry+1]);
        end else if (2 * entry + 1 == Scores) begin
          candidate_q[entry] <= candidate_q[2*entry];
        end else begin
          candidate_q[entry].valid <= 1'b0;
        end
      end
    end
  end

  // WINNER
  always_comb begin
    flip_row = '0;
    for (int unsigned row = 0; row < MsgRows; row++) begin
      if (32'(candidate_q[0].index) == row + 1) flip_row = bas_scr_transform[row];
    end
  end

  // The acceptance limit is multiplied four threshold bits a round, top bits first, while the
  // minimum is found, because a whole 16 x 17 product does not fit in one cycle. Each digit's
  // product is registered before it is added.
  always_ff @(posedge clk) begin
    if (osd_scr_start_valid) begin
      threshold_q <= osd_scr_threshold;
      floor_q     <= osd_scr_floor;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SCORE_STREAM) begin
      digits_q <= threshold_q;
      limit_q  <= '0;
    end else if (state_q == SCORE_REDUCE) begin
      if (32'(round_q) < LimitRounds) begin
        digits_q  <= digits_q << 4;
        partial_q <= PartialW'(digits_q[15:12]) * PartialW'(total_q);
      end
      if ((32'(round_q) >= 1) && (32'(round_q) <= LimitRounds)) begin
        limit_q <= (limit_q << 4) + RatioW'(partial_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SCORE_FLIP) begin
      message_q <= message0_q ^ flip_row;
      score_q   <= candidate_q[0].score;
    end
  end

  // ALIGN
  // Payload bit k of A' bits has degree A'-1-k, so the reversed payload is shifted down by
  // 56 - A' to end at degree 0.
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < AlignW; bit_index++) begin
      payload_mask[bit_index] = (bit_index < 32'(osd_scr_dci_size));
    end
    payload    = AlignW'(message_q) & payload_mask;
    free_shift = OsdFreeBits'(message_q >> osd_scr_dci_size);
    for (int unsigned bit_index = 0; bit_index < AlignW; bit_index++) begin
      reversed[bit_index] = payload[AlignW-1-bit_index];
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SCORE_ALIGN) begin
      payload_q  <= payload;
      free_q     <= free_shift;
      aligned_q  <= reversed >> (8'(AlignW) - osd_scr_a_padded);
      ratio_ok_q <= ({score_q, 16'd0} <= RatioW'(limit_q));
      floor_ok_q <= (20'(total_q) >= floor_q);
    end
  end

  // CHECK
  always_comb begin
    for (int unsigned free = 0; free < OsdFreeBits; free++) begin
      tail[free] = (^(aligned_q & TailRows[free])) ^ constant_q[OsdCrcRows+free];
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SCORE_CHECK) begin
      scr_osd_result.payload    <= payload_q;
      scr_osd_result.score      <= score_q;
      scr_osd_result.rnti_index <= rnti_index_q;
      scr_osd_result.pass       <= (free_q == tail) && ratio_ok_q && floor_ok_q;
    end
  end

endmodule
