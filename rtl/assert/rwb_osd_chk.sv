// Handshake, cycle bound and codeword checks for rwb_osd.
module rwb_osd_chk
  import rwb_pkg::*;
#(
    parameter int unsigned WordW       = 256,
    parameter int unsigned WordIndexW  = 4,
    parameter int unsigned MsgRows     = OsdMsgW,
    parameter int unsigned ScoreIndexW = $clog2(MsgRows + 1)
) (
    input logic clk,
    input logic rst_n,
    input osd_accept_t [OsdClasses-1:0] regs_osd_accept,
    input logic rr_osd_llr_valid,
    input logic [LlrWordAddrW-1:0] rr_osd_llr_addr,
    input logic [Lanes-1:0][LlrW-1:0] rr_osd_llr_data,
    input logic sched_osd_start_valid,
    input logic sched_osd_start_ready,
    input osd_start_t sched_osd_start,
    input logic sched_osd_start_parity,
    input logic sched_osd_flush_valid,
    input logic osd_sched_rnti_valid,
    input osd_rnti_result_t osd_sched_rnti,
    input logic osd_sched_done_valid,
    input logic osd_otab_req_valid,
    input logic osd_otab_req_ready,
    input osd_table_wr_t osd_otab_req,
    input logic otab_osd_word_valid,
    input logic [WordIndexW-1:0] otab_osd_word_index,
    input logic [WordW-1:0] otab_osd_word,
    input logic [OsdMsgW-1:0] scr_message,  // winning message of the last RNTI
    input logic accept_load,  // the attempt takes its class entry

    // COLUMN FEED AND SCORE
    input logic                       unit_clear,
    input logic                       scr_start_valid,       // an RNTI's second pass starts
    input logic                       stream_request,        // second-pass column request
    input logic                       col_osd_valid,
    input logic [        MsgRows-1:0] col_osd_column,
    input logic                       col_osd_constant,
    input logic [           PosW-1:0] side_pos_q,
    input logic                       side_hard_q,
    input logic                       bas_scr_pivot_valid,
    input logic [$clog2(MsgRows)-1:0] bas_scr_pivot_row,
    input logic                       bas_scr_column_valid,
    input logic [           PosW-1:0] bas_scr_pos,
    input logic                       scr_valid_q1,          // a column reaches the score sums
    input logic                       scr_counted_q1,
    input logic                       scr_discrepancy_q1,
    input logic [        MsgRows-1:0] scr_product_q1,
    input logic [    ScoreIndexW-1:0] scr_winner_index
);

  localparam int unsigned TableW = $bits(osd_table_t);
  localparam int unsigned TableWords = (TableW + WordW - 1) / WordW;
  localparam logic [CrcW-1:0] CrcPoly = 24'hB2B117;
  localparam int SubBlock[32] = '{
      0,
      1,
      2,
      4,
      3,
      5,
      6,
      7,
      8,
      16,
      9,
      17,
      10,
      18,
      11,
      19,
      12,
      20,
      13,
      21,
      14,
      22,
      15,
      23,
      24,
      25,
      26,
      28,
      27,
      29,
      30,
      31
  };

  logic       start_take;
  osd_table_t table_view;
  logic       fields_unused;
  assign start_take = sched_osd_start_valid && sched_osd_start_ready;

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !sched_osd_start_ready &&
      !osd_sched_rnti_valid && !osd_sched_done_valid && !osd_otab_req_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sched_osd_start_ready, osd_sched_rnti_valid, osd_sched_done_valid, osd_otab_req_valid}
  ));

  // HANDSHAKES
  a_start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_osd_start_valid && !sched_osd_start_ready && !sched_osd_flush_valid |=>
      sched_osd_start_valid && $stable(
      sched_osd_start
  ) && $stable(
      sched_osd_start_parity
  ));

  a_table_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      osd_otab_req_valid && !osd_otab_req_ready && !sched_osd_flush_valid |=>
      osd_otab_req_valid && $stable(
      osd_otab_req
  ));

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) osd_sched_rnti_valid |-> !$isunknown(
      osd_sched_rnti
  ));

  // ATTEMPT TRACKING
  logic                                   active_q;
  logic        [   MaxRnti-1:0]           pending_q;
  int unsigned                            cycles_q;
  int unsigned                            words_q;
  int unsigned                            results_q;
  int unsigned                            rnti_count_q;
  logic        [    TableW-1:0]           table_q;
  osd_start_t                             start_q;
  logic        [      MaxN-1:0][LlrW-1:0] llr_q;
  osd_accept_t [OsdClasses-1:0]           accept_table_q;
  logic                                   accept_seen_q;

  assign table_view    = osd_table_t'(table_q);
  assign fields_unused = ^{table_view, start_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      pending_q <= '0;
      cycles_q  <= 0;
      words_q   <= 0;
      results_q <= 0;
    end else begin
      cycles_q <= cycles_q + 1;
      if (start_take) begin
        active_q     <= 1'b1;
        pending_q    <= sched_osd_start.rnti_mask;
        cycles_q     <= 1;
        results_q    <= 0;
        rnti_count_q <= $countones(sched_osd_start.rnti_mask);
        start_q      <= sched_osd_start;
      end else if (sched_osd_flush_valid) begin
        active_q <= 1'b0;
      end else begin
        if (osd_sched_rnti_valid) begin
          pending_q[osd_sched_rnti.rnti_index] <= 1'b0;
          results_q <= results_q + 1;
        end
        if (osd_sched_done_valid) active_q <= 1'b0;
      end
      if (start_take) words_q <= 0;
      else if (otab_osd_word_valid) words_q <= words_q + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (rr_osd_llr_valid) llr_q[Lanes*rr_osd_llr_addr+:Lanes] <= rr_osd_llr_data;
    if (otab_osd_word_valid) begin
      for (int unsigned bit_index = 0; bit_index < WordW; bit_index++) begin
        if (WordW * otab_osd_word_index + bit_index < TableW) begin
          table_q[WordW*otab_osd_word_index+bit_index] <= otab_osd_word[bit_index];
        end
      end
    end
  end

  // ACCEPTANCE SAMPLE
  // The whole table is kept from the cycle in which the attempt takes its entry, and the class is
  // worked out again from the table's parameters when a result is checked.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_seen_q <= 1'b0;
    end else if (start_take) begin
      accept_seen_q <= 1'b0;
    end else if (accept_load) begin
      accept_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_load) accept_table_q <= regs_osd_accept;
  end

  a_accept_once :
  assert property (@(posedge clk) disable iff (!rst_n) accept_load |-> active_q && !accept_seen_q);

  a_accept_before_result :
  assert property (@(posedge clk) disable iff (!rst_n) osd_sched_rnti_valid |-> accept_seen_q);

  a_llr_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rr_osd_llr_valid |-> !active_q);

  a_result_in_attempt :
  assert property (@(posedge clk) disable iff (!rst_n) osd_sched_rnti_valid |-> active_q);

  // Results come in ascending RNTI index, so each is the lowest index still pending.
  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      osd_sched_rnti_valid |-> pending_q[osd_sched_rnti.rnti_index] &&
      ((pending_q & ((MaxRnti'(1) << osd_sched_rnti.rnti_index) - 1'b1)) == '0));

  a_done_after_results :
  assert property (@(posedge clk) disable iff (!rst_n)
      osd_sched_done_valid |-> active_q && (pending_q == '0) && !osd_sched_rnti_valid);

  a_table_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      otab_osd_word_valid |-> (otab_osd_word_index < WordIndexW'(TableWords)));

  // CYCLE BOUND
  // The budget admits an attempt of R RNTIs on length N for 256 + 2N + R * (N + 64) cycles.
  function automatic int unsigned cycle_bound(logic [NLog2W-1:0] n_log2, int unsigned rntis);
    int unsigned size;
    size = 1 << n_log2;
    return 256 + 2 * size + rntis * (size + 64);
  endfunction

  a_cycle_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && (words_q >= TableWords) |-> cycles_q <= cycle_bound(
      table_view.params.n_log2, rnti_count_q
  ));

  // CODEWORD
  // The winning message is encoded through the generator columns built here from the table.
  // Its polar transform must hold 0 on every frozen position, and for a pass the CRC of its
  // payload on the CRC positions. Its score is the weighted discrepancy against the hard
  // decisions over the transmitted positions.
  function automatic string codeword_fault(
      logic [TableW-1:0] table_bits, logic [RntiW-1:0] rnti, logic [OsdThresholdW-1:0] threshold,
      logic [OsdFloorW-1:0] floor, logic [MaxN-1:0][LlrW-1:0] llr, logic [OsdMsgW-1:0] message,
      osd_rnti_result_t result);
    osd_table_t table_value;
    code_params_t params;
    int size;
    int dci_size;
    logic [OsdMsgW-1:0] rows[MaxN];
    logic constants[MaxN];
    logic code_bit[MaxN];
    logic [CrcW-1:0] crc;
    logic [CrcW-1:0] remainder;
    logic [CrcW-1:0] fixed;
    int kind[MaxN];
    int index[MaxN];
    longint score;
    longint total;
    bit crc_ok;
    table_value = osd_table_t'(table_bits);
    params = table_value.params;
    if (int'(params.e) != ValuesPerCce << params.al_log2) return "E does not match the level";
    size = 1 << params.n_log2;
    dci_size = int'(params.dci_size);

    // payload CRC for the RNTI
    // A PBCH table holds the zero preset's offset of 0, which the ones preset gives for no size
    // from 12 to 140 bits, so the preset is told from the table's offset.
    remainder = '0;
    for (int step = 0; step < CrcW + int'(params.a_padded); step++) begin
      logic data_bit;
      logic feedback;
      data_bit  = (step < CrcW) ? (params.crc_offset != '0) :
          ((step - CrcW < dci_size) ? message[step-CrcW] : 1'b0);
      feedback  = remainder[CrcW-1] ^ data_bit;
      remainder = remainder << 1;
      if (feedback) remainder = remainder ^ CrcPoly;
    end
    for (int t = 0; t < CrcW; t++) begin
      crc[t] = remainder[CrcW-1-t] ^ ((t >= 8) ? rnti[CrcW-1-t] : 1'b0);
    end
    fixed = params.crc_offset;
    for (int t = 8; t < CrcW; t++) fixed[t] = fixed[t] ^ rnti[CrcW-1-t];

    // rows and constants by position
    for (int position = 0; position < size; position++) begin
      rows[position] = '0;
      constants[position] = 1'b0;
      kind[position] = -1;
      index[position] = 0;
    end
    for (int entry = 0; entry < int'(params.k); entry++) begin
      logic [PosW-1:0] position;
      int bit_index;
      position = table_value.info_pos[entry];
      bit_index = int'(table_value.info_kind[entry].index);
      kind[position] = int'(table_value.info_kind[entry].kind);
      index[position] = bit_index;
      if (table_value.info_kind[entry].kind == POS_PAYLOAD) begin
        rows[position][bit_index] = 1'b1;
      end else if (table_value.info_kind[entry].kind == POS_CRC && bit_index < OsdCrcRows) begin
        for (int k = 0; k < dci_size; k++) begin
          rows[position][k] = table_value.crc_rows[bit_index][k];
        end
        constants[position] = fixed[bit_index];
      end else if (table_value.info_kind[entry].kind == POS_CRC) begin
        rows[position][dci_size+bit_index-OsdCrcRows] = 1'b1;
      end
    end

    // columns, then the codeword
    for (int span = 1; span < size; span = span * 2) begin
      for (int position = 0; position < size; position++) begin
        if ((position & span) == 0) begin
          rows[position] = rows[position] ^ rows[position+span];
          constants[position] = constants[position] ^ constants[position+span];
        end
      end
    end
    for (int position = 0; position < size; position++) begin
      code_bit[position] = (^(message & rows[position])) ^ constants[position];
    end

    // score over the transmitted positions
    score = 0;
    total = 0;
    for (int rate_index = 0; rate_index < size; rate_index++) begin
      logic [PosW-1:0] position;
      logic [LlrW-1:0] value;
      int weight;
      bit sent;
      position = PosW'(SubBlock[rate_index/(size/32)] * (size / 32) + (rate_index % (size / 32)));
      case (params.rm_mode)
        RM_PUNCTURE: sent = (rate_index >= size - int'(params.e));
        RM_SHORTEN:  sent = (rate_index < int'(params.e));
        default:     sent = 1'b1;
      endcase
      value  = llr[position];
      weight = value[LlrW-1] ? -int'($signed(value)) : int'(value);
      if (weight > LlrMax) weight = LlrMax;
      if (sent) begin
        total += longint'(weight);
        if (code_bit[position] != value[LlrW-1]) score += longint'(weight);
      end
    end
    if (score != longint'(result.score)) begin
      return $sformatf("RNTI %0d score %0d, codeword discrepancy %0d", result.rnti_index,
                       result.score, score);
    end

    // back through the transform
    for (int span = 1; span < size; span = span * 2) begin
      for (int position = 0; position < size; position++) begin
        if ((position & span) == 0)
          code_bit[position] = code_bit[position] ^ code_bit[position+span];
      end
    end
    crc_ok = 1'b1;
    for (int position = 0; position < size; position++) begin
      if (kind[position] == int'(POS_PAYLOAD)) begin
        if (code_bit[position] != message[index[position]] ||
            code_bit[position] != result.payload[index[position]]) begin
          return $sformatf("payload bit %0d at position %0d differs", index[position], position);
        end
      end else if (kind[position] == int'(POS_CRC)) begin
        if (code_bit[position] != crc[index[position]]) crc_ok = 1'b0;
      end else if (code_bit[position] != 1'b0) begin
        return $sformatf("frozen position %0d is 1", position);
      end
    end
    if (result.pass != (crc_ok && (longint'(result.score) * 65536 <= longint'(threshold) * total)
        && (total >= longint'(floor)))) begin
      return $sformatf("pass %0b, CRC %0b, score %0d, total %0d", result.pass, crc_ok, result.score,
                       total);
    end
    return "";
  endfunction

  // WINNER PARITY
  // The word the winner was scored against is the hard decisions with every counted discrepancy
  // flipped: d_j XOR v_j[p] at a non-basis position, and the flipped pivot's own position. It must
  // equal the winner re-encoded through the columns fed in the second pass, with their constants,
  // at every position of the code, so it is a codeword and meets every parity check. The reported
  // payload must be the winner's message below A.
  logic [MaxN-1:0][MsgRows-1:0] fed_column_q;
  logic [MaxN-1:0]              fed_constant_q;
  logic [MaxN-1:0]              fed_sign_q;
  logic [MaxN-1:0]              scored_q;
  logic [MaxN-1:0]              counted_q;
  logic [MaxN-1:0]              discrepancy_q;
  logic [MaxN-1:0][MsgRows-1:0] product_q;
  logic [MaxN-1:0]              basis_q;
  logic [MaxN-1:0][        7:0] basis_row_q;
  logic                         stream_feed_q;
  logic [PosW-1:0]              score_pos_q;
  logic                         winner_parity_holds;

  always_ff @(posedge clk) begin
    stream_feed_q <= stream_request;
    if (bas_scr_column_valid) score_pos_q <= bas_scr_pos;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      basis_q  <= '0;
      scored_q <= '0;
    end else begin
      if (unit_clear) begin
        basis_q <= '0;
      end else if (bas_scr_pivot_valid) begin
        basis_q[bas_scr_pos] <= 1'b1;
      end
      if (unit_clear || scr_start_valid) begin
        scored_q <= '0;
      end else if (scr_valid_q1) begin
        scored_q[score_pos_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bas_scr_pivot_valid) basis_row_q[bas_scr_pos] <= 8'(bas_scr_pivot_row);
    if (col_osd_valid && stream_feed_q) begin
      fed_column_q[side_pos_q]   <= col_osd_column;
      fed_constant_q[side_pos_q] <= col_osd_constant;
      fed_sign_q[side_pos_q]     <= side_hard_q;
    end
    if (scr_valid_q1) begin
      counted_q[score_pos_q]     <= scr_counted_q1;
      discrepancy_q[score_pos_q] <= scr_discrepancy_q1;
      product_q[score_pos_q]     <= scr_product_q1;
    end
  end

  always_comb begin
    logic error;
    logic counted_error;
    logic flip_error;
    winner_parity_holds = 1'b1;
    error = 1'b0;
    counted_error = 1'b0;
    flip_error = 1'b0;
    if (osd_sched_rnti_valid) begin
      for (int unsigned bit_index = 0; bit_index < OsdMaxA; bit_index++) begin
        if (osd_sched_rnti.payload[bit_index] !=
            ((bit_index < 32'(table_view.params.dci_size)) && scr_message[bit_index])) begin
          winner_parity_holds = 1'b0;
        end
      end
      for (int unsigned position = 0; position < (1 << table_view.params.n_log2); position++) begin
        error = (^(MsgRows'(scr_message) & fed_column_q[position])) ^ fed_constant_q[position] ^
            fed_sign_q[position];
        counted_error = discrepancy_q[position];
        flip_error = 1'b0;
        for (int unsigned row = 0; row < MsgRows; row++) begin
          if (32'(scr_winner_index) == row + 1) begin
            counted_error = discrepancy_q[position] ^ product_q[position][row];
            flip_error    = (32'(basis_row_q[position]) == row);
          end
        end
        if (!scored_q[position]) begin
          winner_parity_holds = 1'b0;
        end else if (counted_q[position]) begin
          if (error != counted_error) winner_parity_holds = 1'b0;
        end else if (!basis_q[position] || (error != flip_error)) begin
          winner_parity_holds = 1'b0;
        end
      end
    end
  end

  a_winner_parity :
  assert property (@(posedge clk) disable iff (!rst_n) osd_sched_rnti_valid |-> winner_parity_holds);

  c_order0_accepted :
  cover property (@(posedge clk) disable iff (!rst_n)
      osd_sched_rnti_valid && (scr_winner_index == '0) && osd_sched_rnti.pass);

  c_order0_rejected :
  cover property (@(posedge clk) disable iff (!rst_n)
      osd_sched_rnti_valid && (scr_winner_index == '0) && !osd_sched_rnti.pass);

  c_flip_accepted :
  cover property (@(posedge clk) disable iff (!rst_n)
      osd_sched_rnti_valid && (scr_winner_index != '0) && osd_sched_rnti.pass);

  c_flip_rejected :
  cover property (@(posedge clk) disable iff (!rst_n)
      osd_sched_rnti_valid && (scr_winner_index != '0) && !osd_sched_rnti.pass);

  always @(posedge clk) begin
    if (rst_n && osd_sched_rnti_valid && active_q) begin
      string fault;
      int level;
      int size;
      osd_accept_t entry;
      level = int'(table_view.params.al_log2);
      size = int'(table_view.params.dci_size);
      entry = accept_table_q[2*level+int'(size>40)];
      fault = codeword_fault(
        table_q,
        start_q.rnti[osd_sched_rnti.rnti_index],
        entry.threshold,
        entry.floor,
        llr_q,
        scr_message,
        osd_sched_rnti
      );
      a_codeword :
      assert (fault == "")
      else $error("OSD result: %s", fault);
    end
  end

endmodule

bind rwb_osd rwb_osd_chk #(
    .WordW     (WordW),
    .WordIndexW(WordIndexW),
    .MsgRows   (MsgRows)
) u_rwb_osd_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .regs_osd_accept       (regs_osd_accept),
    .rr_osd_llr_valid      (rr_osd_llr_valid),
    .rr_osd_llr_addr       (rr_osd_llr_addr),
    .rr_osd_llr_data       (rr_osd_llr_data),
    .sched_osd_start_valid (sched_osd_start_valid),
    .sched_osd_start_ready (sched_osd_start_ready),
    .sched_osd_start       (sched_osd_start),
    .sched_osd_start_parity(sched_osd_start_parity),
    .sched_osd_flush_valid (sched_osd_flush_valid),
    .osd_sched_rnti_valid  (osd_sched_rnti_valid),
    .osd_sched_rnti        (osd_sched_rnti),
    .osd_sched_done_valid  (osd_sched_done_valid),
    .osd_otab_req_valid    (osd_otab_req_valid),
    .osd_otab_req_ready    (osd_otab_req_ready),
    .osd_otab_req          (osd_otab_req),
    .otab_osd_word_valid   (otab_osd_word_valid),
    .otab_osd_word_index   (otab_osd_word_index),
    .otab_osd_word         (otab_osd_word),
    .scr_message           (u_score.message_q),
    .accept_load           (accept_load),
    .unit_clear            (unit_clear),
    .scr_start_valid       (scr_start_valid),
    .stream_request        (state_q == OSD_STREAM),
    .col_osd_valid         (col_osd_valid),
    .col_osd_column        (col_osd_column),
    .col_osd_constant      (col_osd_constant),
    .side_pos_q            (side_pos_q),
    .side_hard_q           (side_hard_q),
    .bas_scr_pivot_valid   (bas_scr_pivot_valid),
    .bas_scr_pivot_row     (bas_scr_pivot_row),
    .bas_scr_column_valid  (bas_scr_column_valid),
    .bas_scr_pos           (bas_scr_pos),
    .scr_valid_q1          (u_score.valid_q1),
    .scr_counted_q1        (u_score.counted_q1),
    .scr_discrepancy_q1    (u_score.discrepancy_q1),
    .scr_product_q1        (u_score.product_q1),
    .scr_winner_index      (u_score.candidate_q[0].index)
);
