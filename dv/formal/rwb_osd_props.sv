// Formal form of the winner parity property of rwb_osd_chk, with its proof aids.
module rwb_osd_props
  import rwb_pkg::*;
#(
    parameter int unsigned MsgRows     = 4,
    parameter int unsigned Positions   = 8,
    parameter int unsigned PositionW   = $clog2(Positions),
    parameter int unsigned MsgCountW   = $clog2(MsgRows + 1),
    parameter int unsigned MsgIndexW   = $clog2(MsgRows),
    parameter int unsigned ScoreIndexW = $clog2(MsgRows + 1)
) (
    input logic clk,
    input logic rst_n,

    // ENGINE
    input logic [           2:0] state_q,
    input logic                  unit_clear,
    input logic                  table_open_q,
    input logic                  osd_otab_req_valid,
    input logic [        PosW:0] issue_q,
    input logic [           2:0] flight_q,
    input logic [OsdCrcRows-1:0] constant_q,
    input logic [ MsgCountW-1:0] msg_bits,
    input logic                  osd_sort_start_valid,
    input logic                  sort_feed_q,
    input logic                  sort_fed_q,
    input logic                  sort_done_q,
    input logic                  osd_sched_rnti_valid,
    input logic                  result_pass,
    input logic [   OsdMaxA-1:0] result_payload,

    // TABLE AND COLUMNS
    input logic                          col_osd_params_valid,
    input code_params_t                  col_osd_params,
    input logic                          col_osd_ready,
    input logic                          col_req_valid,
    input logic         [      PosW-1:0] col_req_pos,
    input logic         [OsdCrcRows-1:0] col_req_constant,
    input logic                          col_osd_valid,
    input logic         [   MsgRows-1:0] col_osd_column,
    input logic         [OsdCrcRows-1:0] col_osd_hits,
    input logic                          col_osd_constant,
    input logic         [      LlrW-1:0] read_llr,
    input logic                          sort_osd_rank_valid,
    input logic         [      PosW-1:0] sort_osd_rank_pos,
    input logic         [      PosW-1:0] side_pos_q,
    input logic                          side_hard_q,
    input logic                          side_last_q,

    // BASIS
    input logic bas_quiet_q,  // no column since the last clear
    input logic bas_valid_q1,
    input logic [PosW-1:0] bas_pos_q1,
    input logic bas_hard_q1,
    input logic [OsdCrcRows-1:0] bas_hits_q1,
    input logic [MsgRows-1:0] bas_given_column_q1,
    input logic [MsgRows-1:0] bas_given_column_q2,
    input logic bas_last_q1,
    input logic [MsgRows-1:0] bas_pivoted_q,
    input logic bas_osd_taken_valid,
    input logic bas_scr_column_valid,
    input logic bas_scr_pivot_valid,
    input logic [MsgIndexW-1:0] bas_scr_pivot_row,
    input logic [PosW-1:0] bas_scr_pos,
    input logic bas_scr_hard,
    input logic [OsdCrcRows-1:0] bas_scr_hits,
    input logic [MsgRows-1:0] bas_scr_product,
    input logic bas_scr_last,
    input logic [MsgRows-1:0][MsgRows-1:0] bas_scr_transform,

    // SCORE
    input logic [            2:0]                 scr_state_q,
    input logic                                   scr_osd_result_valid,
    input logic [       MaxN-1:0]                 scr_basis_map_q,
    input logic [    MsgRows-1:0]                 scr_pivot_hard_q,
    input logic [    MsgRows-1:0][OsdCrcRows-1:0] scr_pivot_hits_q,
    input logic [    MsgRows-1:0]                 scr_base_q,
    input logic [       CrcW-1:0]                 scr_constant_q,
    input logic [    MsgRows-1:0]                 scr_message0,
    input logic [    MsgRows-1:0]                 scr_message0_q,
    input logic [    MsgRows-1:0]                 scr_message_q,
    input logic [    OsdMaxA-1:0]                 scr_payload_q,
    input logic [    OsdMaxA-1:0]                 scr_result_payload,
    input logic [ScoreIndexW-1:0]                 scr_winner_index,
    input logic                                   scr_valid_q1,
    input logic                                   scr_counted_q1,
    input logic                                   scr_discrepancy_q1,
    input logic [    MsgRows-1:0]                 scr_product_q1,
    input logic                                   scr_last_q1
);

  // Encodings of the engine's and the score unit's states
  localparam logic [2:0] OsdIdle = 3'd0;
  localparam logic [2:0] OsdLoad = 3'd1;
  localparam logic [2:0] OsdBasis = 3'd2;
  localparam logic [2:0] OsdDrain = 3'd3;
  localparam logic [2:0] OsdSetup = 3'd4;
  localparam logic [2:0] OsdStream = 3'd5;
  localparam logic [2:0] OsdWait = 3'd6;
  localparam logic [2:0] OsdDone = 3'd7;
  localparam logic [2:0] ScoreIdle = 3'd0;
  localparam logic [2:0] ScoreStream = 3'd1;
  localparam logic [2:0] ScoreReduce = 3'd2;
  localparam logic [2:0] ScoreFlip = 3'd3;
  localparam logic [2:0] ScoreAlign = 3'd4;
  localparam logic [2:0] ScoreCheck = 3'd5;

  // COLUMN FEED
  logic [Positions-1:0][   MsgRows-1:0] generator_q;
  logic [Positions-1:0][OsdCrcRows-1:0] hits_q;
  logic [Positions-1:0]                 signs_q;
  logic                                 params_seen_q;
  logic                                 table_open_last_q;

  rwb_osd_env #(
      .MsgRows  (MsgRows),
      .Positions(Positions)
  ) u_env (
      .clk                 (clk),
      .rst_n               (rst_n),
      .unit_clear          (unit_clear),
      .table_open_q        (table_open_q),
      .col_osd_params_valid(col_osd_params_valid),
      .col_osd_params      (col_osd_params),
      .col_osd_ready       (col_osd_ready),
      .col_req_valid       (col_req_valid),
      .col_req_pos         (col_req_pos),
      .col_req_constant    (col_req_constant),
      .col_osd_valid       (col_osd_valid),
      .col_osd_column      (col_osd_column),
      .col_osd_hits        (col_osd_hits),
      .col_osd_constant    (col_osd_constant),
      .read_llr            (read_llr),
      .sort_osd_rank_valid (sort_osd_rank_valid),
      .sort_osd_rank_pos   (sort_osd_rank_pos),
      .generator_q         (generator_q),
      .hits_q              (hits_q),
      .signs_q             (signs_q),
      .params_seen_q       (params_seen_q),
      .table_open_last_q   (table_open_last_q)
  );

  // FOLLOWED POSITION
  // The solver picks the start value of followed_pos, which then never changes, so the checks
  // below cover every position of the code while they keep the records of one.
  logic [PositionW-1:0] followed_pos;

  always_ff @(posedge clk) followed_pos <= followed_pos;

  logic [MsgRows-1:0] followed_column;
  logic               followed_sign;
  logic               followed_constant;

  assign followed_column   = generator_q[followed_pos];
  assign followed_sign     = signs_q[followed_pos];
  assign followed_constant = ^(hits_q[followed_pos] & constant_q);

  // RECORDS
  // The followed position's pivot row in the attempt, and what the score unit counted for it in
  // the second pass of the current RNTI.
  logic                 basis_q;
  logic [MsgIndexW-1:0] basis_row_q;
  logic [     PosW-1:0] score_pos_q;
  logic [  PositionW:0] score_next_q;  // positions below it have reached the sums
  logic                 scored_q;
  logic                 counted_q;
  logic                 discrepancy_q;
  logic [  MsgRows-1:0] product_q;
  logic                 rnti_open_q;
  logic                 constants_set_q;
  logic                 followed_at_score;

  assign followed_at_score = scr_valid_q1 && (score_pos_q == PosW'(followed_pos));

  always_ff @(posedge clk) begin
    if (bas_scr_column_valid) score_pos_q <= bas_scr_pos;
    if (bas_scr_pivot_valid && (bas_scr_pos == PosW'(followed_pos))) begin
      basis_row_q <= bas_scr_pivot_row;
    end
    if (followed_at_score) begin
      counted_q     <= scr_counted_q1;
      discrepancy_q <= scr_discrepancy_q1;
      product_q     <= scr_product_q1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      basis_q         <= 1'b0;
      scored_q        <= 1'b0;
      score_next_q    <= '0;
      rnti_open_q     <= 1'b0;
      constants_set_q <= 1'b0;
    end else begin
      if (state_q == OsdSetup) constants_set_q <= 1'b1;
      if (unit_clear) begin
        basis_q     <= 1'b0;
        rnti_open_q <= 1'b0;
      end else begin
        if (bas_scr_pivot_valid && (bas_scr_pos == PosW'(followed_pos))) basis_q <= 1'b1;
        if (state_q == OsdSetup) rnti_open_q <= 1'b1;
      end
      if (unit_clear || (state_q == OsdSetup)) begin
        scored_q     <= 1'b0;
        score_next_q <= '0;
      end else if (scr_valid_q1) begin
        if (followed_at_score) scored_q <= 1'b1;
        score_next_q <= score_next_q + 1'b1;
      end
    end
  end

  // WINNER PARITY
  logic [MsgRows-1:0] winner_flip;
  logic               winner_error;
  logic               counted_error;
  logic               flip_error;

  always_comb begin
    winner_flip   = '0;
    counted_error = discrepancy_q;
    flip_error    = 1'b0;
    for (int unsigned row = 0; row < MsgRows; row++) begin
      if (32'(scr_winner_index) == row + 1) begin
        winner_flip   = bas_scr_transform[row];
        counted_error = discrepancy_q ^ product_q[row];
        flip_error    = (32'(basis_row_q) == row);
      end
    end
    winner_error = (^(scr_message_q & followed_column)) ^ followed_constant ^ followed_sign;
  end

  // The reported payload is the winner's message below A.
  logic [OsdMaxA-1:0] winner_payload;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < OsdMaxA; bit_index++) begin
      winner_payload[bit_index] = (bit_index < MsgRows) &&
          (bit_index < 32'(col_osd_params.dci_size)) && scr_message_q[bit_index%MsgRows];
    end
  end

  always_comb begin
    if (rst_n && osd_sched_rnti_valid) begin
      a_winner_parity :
      assert (scored_q && (counted_q ? (winner_error == counted_error) :
          (basis_q && (winner_error == flip_error))) && (result_payload == winner_payload));
    end
  end

  // PROOF AIDS
  logic               first_pass;
  logic               rnti_pass;
  logic               scoring;
  logic [MsgRows-1:0] transformed;
  logic [MsgRows-1:0] pivot_row_onehot;
  logic [        3:0] in_flight;
  logic [MsgRows-1:0] score_product;

  always_comb begin
    first_pass = (state_q == OsdBasis) || (state_q == OsdDrain);
    rnti_pass  = (state_q == OsdStream) || (state_q == OsdWait);
    scoring    = (scr_state_q != ScoreIdle) || scr_osd_result_valid || osd_sched_rnti_valid;
    for (int unsigned row = 0; row < MsgRows; row++) begin
      transformed[row]   = ^(bas_scr_transform[row] & followed_column);
      score_product[row] = ^(bas_scr_transform[row] & generator_q[score_pos_q[PositionW-1:0]]);
    end
    pivot_row_onehot = MsgRows'(1) << basis_row_q;
    in_flight = 4'(col_osd_valid) + 4'(bas_valid_q1) + 4'(bas_scr_column_valid) + 4'(scr_valid_q1);
  end

  always_comb begin
    if (rst_n) begin
      // table load and quiet basis
      if (table_open_q || osd_otab_req_valid) begin
        f_table_quiet :
        assert (bas_quiet_q && !col_osd_valid && ((state_q == OsdIdle) || (state_q == OsdLoad)));
      end
      if (osd_otab_req_valid) begin
        f_table_request :
        assert ((state_q == OsdLoad) && !table_open_q && !table_open_last_q && !params_seen_q);
      end
      if (osd_sort_start_valid || sort_feed_q || sort_fed_q || sort_done_q) begin
        f_sort_after_params : assert (params_seen_q);
      end
      if ((state_q == OsdLoad) && (params_seen_q || table_open_q)) begin
        f_load_empty :
        assert (!sort_osd_rank_valid && !col_osd_valid && !bas_valid_q1 && !bas_osd_taken_valid &&
            !bas_scr_pivot_valid && (flight_q == '0));
      end

      // first pass
      if (first_pass) begin
        f_flight :
        assert (flight_q == 3'(sort_osd_rank_valid) + 3'(col_osd_valid) + 3'(bas_valid_q1) +
            3'(bas_osd_taken_valid));
        f_first_pass_score_idle : assert (scr_state_q == ScoreIdle);
      end else begin
        f_flight_empty : assert (flight_q == '0);
      end
      if ((state_q == OsdSetup) || (state_q == OsdDone) || ((state_q == OsdIdle) && rnti_open_q)) begin
        f_pipeline_empty :
        assert (!sort_osd_rank_valid && !col_osd_valid && !bas_valid_q1 &&
            !bas_osd_taken_valid && !bas_scr_pivot_valid && !bas_scr_column_valid &&
            !scr_valid_q1);
      end

      // columns in flight match the feed
      if (first_pass || rnti_pass) begin
        if (col_osd_valid) begin
          f_feed_stage :
          assert ((side_pos_q < PosW'(Positions)) && (side_hard_q == signs_q[side_pos_q]) &&
              (col_osd_column == generator_q[side_pos_q]) &&
              (col_osd_hits == hits_q[side_pos_q]) &&
              (col_osd_constant == (rnti_pass && (^(hits_q[side_pos_q] & constant_q)))));
        end
        if (bas_valid_q1) begin
          f_product_stage :
          assert ((bas_pos_q1 < PosW'(Positions)) &&
              (bas_given_column_q1 == generator_q[bas_pos_q1]) &&
              (bas_hits_q1 == hits_q[bas_pos_q1]) &&
              (bas_hard_q1 == (signs_q[bas_pos_q1] ^
              (rnti_pass && (^(hits_q[bas_pos_q1] & constant_q))))));
        end
        if (bas_osd_taken_valid) begin
          f_output_stage :
          assert ((bas_scr_pos < PosW'(Positions)) &&
              (bas_given_column_q2 == generator_q[bas_scr_pos]) &&
              (bas_scr_hits == hits_q[bas_scr_pos]) &&
              (bas_scr_hard == (signs_q[bas_scr_pos] ^
              (rnti_pass && (^(hits_q[bas_scr_pos] & constant_q))))));
        end
      end
      if (rnti_pass && scr_valid_q1) begin
        f_score_stage :
        assert ((score_pos_q < PosW'(Positions)) && (score_product == scr_product_q1) &&
            (scr_counted_q1 == !scr_basis_map_q[score_pos_q]) &&
            (scr_discrepancy_q1 == ((^(scr_base_q & scr_product_q1)) ^ signs_q[score_pos_q] ^
            (^(hits_q[score_pos_q] & constant_q)))));
      end

      // engine and score in step
      if (scr_valid_q1) begin
        f_score_valid : assert (rnti_pass && (scr_state_q == ScoreStream));
      end
      if (!rnti_pass) begin
        f_score_idle : assert (scr_state_q == ScoreIdle);
      end
      if (state_q == OsdStream) begin
        f_score_streams :
        assert ((scr_state_q == ScoreStream) && (issue_q < (PosW + 1)'(Positions)));
      end
      if (state_q == OsdWait) begin
        f_score_waits :
        assert (((scr_state_q != ScoreIdle) || scr_osd_result_valid) &&
            (issue_q == (PosW + 1)'(Positions)));
      end
      if (scr_osd_result_valid) begin
        f_result_waits : assert ((state_q == OsdWait) && (scr_state_q == ScoreIdle));
      end
      if (osd_sched_rnti_valid) begin
        f_report_state :
        assert (((state_q == OsdSetup) || (state_q == OsdDone)) && (scr_state_q == ScoreIdle));
      end
      if (scoring || rnti_pass) begin
        f_rnti_open : assert (rnti_open_q && constants_set_q);
      end
      if (rnti_open_q) begin
        f_no_pivots :
        assert ((state_q != OsdLoad) && (state_q != OsdBasis) && (state_q != OsdDrain));
      end

      // second-pass stream, in order and without gaps
      if (rnti_pass && (scr_state_q == ScoreStream)) begin
        f_stream_count : assert (32'(in_flight) + 32'(score_next_q) == 32'(issue_q));
        f_stream_gapless :
        assert (!(scr_valid_q1 && !bas_scr_column_valid && (bas_valid_q1 || col_osd_valid)) &&
            !(bas_scr_column_valid && !bas_valid_q1 && col_osd_valid) &&
            !(scr_valid_q1 && bas_scr_column_valid && !bas_valid_q1 && col_osd_valid));
        if (scr_valid_q1) begin
          f_score_position : assert (score_pos_q == PosW'(score_next_q));
        end
        if (bas_scr_column_valid) begin
          f_output_position : assert (bas_scr_pos == PosW'(score_next_q) + PosW'(scr_valid_q1));
        end
        if (bas_valid_q1) begin
          f_product_position :
          assert (bas_pos_q1 == PosW'(score_next_q) + PosW'(scr_valid_q1) +
              PosW'(bas_scr_column_valid));
        end
        if (col_osd_valid) begin
          f_column_position :
          assert (side_pos_q == PosW'(score_next_q) + PosW'(scr_valid_q1) +
              PosW'(bas_scr_column_valid) + PosW'(bas_valid_q1));
        end
      end
      if (rnti_pass) begin
        if (scr_valid_q1) begin
          f_score_last : assert (scr_last_q1 == (score_pos_q == PosW'(Positions - 1)));
        end
        if (bas_scr_column_valid) begin
          f_output_last : assert (bas_scr_last == (bas_scr_pos == PosW'(Positions - 1)));
        end
        if (bas_valid_q1) begin
          f_product_last : assert (bas_last_q1 == (bas_pos_q1 == PosW'(Positions - 1)));
        end
        if (col_osd_valid) begin
          f_column_last : assert (side_last_q == (side_pos_q == PosW'(Positions - 1)));
        end
      end
      if (rnti_pass && (scr_state_q == ScoreStream)) begin
        f_scored_below : assert (scored_q == (32'(followed_pos) < 32'(score_next_q)));
      end
      if (scoring && (scr_state_q != ScoreStream)) begin
        f_all_scored :
        assert ((score_next_q == (PositionW + 1)'(Positions)) && scored_q && (in_flight == '0));
      end

      // the followed pivot
      if (basis_q) begin
        f_basis_inverse : assert (transformed == pivot_row_onehot);
        f_basis_row : assert (bas_pivoted_q[basis_row_q] && (32'(basis_row_q) < 32'(msg_bits)));
        f_pivot_store :
        assert ((scr_pivot_hard_q[basis_row_q] == followed_sign) &&
            (scr_pivot_hits_q[basis_row_q] == hits_q[followed_pos]));
      end
      f_basis_map : assert (scr_basis_map_q[followed_pos] == basis_q);

      // the current RNTI
      if (constants_set_q) begin
        f_constants : assert (scr_constant_q[OsdCrcRows-1:0] == constant_q);
      end
      if (rnti_open_q && basis_q) begin
        f_base_pivot : assert (scr_base_q[basis_row_q] == (followed_sign ^ followed_constant));
      end
      if (scored_q) begin
        f_scored_open : assert (rnti_open_q);
        f_counted : assert (counted_q == !basis_q);
        if (counted_q) begin
          f_counted_product : assert (product_q == transformed);
          f_counted_discrepancy :
          assert (discrepancy_q == ((^(scr_base_q & product_q)) ^ followed_sign ^
              followed_constant));
        end
      end
      if ((scr_state_q == ScoreReduce) || (scr_state_q == ScoreFlip) ||
          (scr_state_q == ScoreAlign) || (scr_state_q == ScoreCheck) || scr_osd_result_valid ||
          osd_sched_rnti_valid) begin
        f_message0 : assert (scr_message0_q == scr_message0);
      end
      if ((scr_state_q == ScoreAlign) || (scr_state_q == ScoreCheck) || scr_osd_result_valid ||
          osd_sched_rnti_valid) begin
        f_message : assert (scr_message_q == (scr_message0_q ^ winner_flip));
      end
      if (scr_state_q == ScoreCheck) begin
        f_payload_aligned : assert (scr_payload_q == winner_payload);
      end
      if (scr_osd_result_valid) begin
        f_payload_result : assert (scr_result_payload == winner_payload);
      end
    end
  end

  // REACHABILITY
  // An order-0 winner counts only with at least one message row, as M_b is never 0 in use.
  always_comb begin
    if (rst_n && osd_sched_rnti_valid) begin
      c_order0_accepted : cover ((scr_winner_index == '0) && (msg_bits != '0) && result_pass);
      c_order0_rejected : cover ((scr_winner_index == '0) && (msg_bits != '0) && !result_pass);
      f_four_rows : cover (msg_bits == MsgCountW'(MsgRows));
      c_flip_accepted : cover ((scr_winner_index != '0) && result_pass);
      c_flip_rejected : cover ((scr_winner_index != '0) && !result_pass);
    end
  end

endmodule
