// Beat and row sequence checks for rwb_desc_check.
module rwb_desc_check_chk
  import rwb_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          eng_check_start,
    input logic                          eng_check_beat_valid,
    input logic                          check_eng_row_valid,
    input logic        [            3:0] check_eng_row_index,
    input logic                          check_eng_done_valid,
    input cand_entry_t [CandPerBeat-1:0] check_eng_row,
    input logic        [            3:0] beat_count_q,
    input logic                          pbch_q,
    input logic        [            7:0] num_cce_q,
    input logic        [            7:0] num_cand_q
);

  logic [4:0] beats_q;
  logic [3:0] next_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q <= '0;
    end else if (eng_check_start || eng_check_beat_valid) begin
      beats_q <= eng_check_start ? '0 : beats_q + 5'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_row_q <= '0;
    end else if (eng_check_start || check_eng_row_valid) begin
      next_row_q <= eng_check_start ? '0 : check_eng_row_index + 4'd1;
    end
  end

  a_start_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(eng_check_start && eng_check_beat_valid));

  a_beat_limit :
  assert property (@(posedge clk) disable iff (!rst_n) eng_check_beat_valid |-> beats_q < 5'(
      DescBeats) && beat_count_q == beats_q[3:0]);

  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) check_eng_row_valid |->
      check_eng_row_index == next_row_q);

  a_done_with_last_row :
  assert property (@(posedge clk) disable iff (!rst_n) check_eng_done_valid |->
      check_eng_row_valid && check_eng_row_index == 4'(MaxCand / CandPerBeat - 1));


  // PBCH ENTRY CODES
  // A table of the valid blocks by first slot, filled in entry order, gives each entry's
  // expected code independently of the design's parallel compares.
  logic [          255:0]              slot_taken_q;
  logic [          255:0][CellIdW-1:0] slot_cell_id_q;
  logic [          255:0]              slot_lmax64_q;
  logic [          255:0]              slot_taken_d;
  logic [          255:0][CellIdW-1:0] slot_cell_id_d;
  logic [          255:0]              slot_lmax64_d;
  logic [CandPerBeat-1:0][        7:0] expected_code;
  logic [CandPerBeat-1:0]              in_range;

  always_comb begin
    slot_taken_d   = slot_taken_q;
    slot_cell_id_d = slot_cell_id_q;
    slot_lmax64_d  = slot_lmax64_q;
    for (int lane = 0; lane < CandPerBeat; lane++) begin
      logic [7:0] slot;
      logic [CellIdW-1:0] cell_id;
      logic lmax64;
      slot = check_eng_row[lane].first_cce;
      cell_id = check_eng_row[lane].cell_id;
      lmax64 = check_eng_row[lane].lmax64;
      in_range[lane] = 8'({check_eng_row_index, 2'(lane)}) < num_cand_q;
      if (9'(slot) + 9'(PbchSlots) > 9'(num_cce_q)) begin
        expected_code[lane] = CheckCceRange;
      end else if (int'(cell_id) > MaxCellId) begin
        expected_code[lane] = CheckCellId;
      end else if (slot_taken_d[slot] &&
                   (slot_cell_id_d[slot] != cell_id ||
                    slot_lmax64_d[slot] != lmax64)) begin
        expected_code[lane] = CheckPbchRepeat;
      end else begin
        expected_code[lane] = CheckNone;
      end
      if (in_range[lane] && expected_code[lane] == CheckNone) begin
        slot_taken_d[slot]   = 1'b1;
        slot_cell_id_d[slot] = cell_id;
        slot_lmax64_d[slot]  = lmax64;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_taken_q <= '0;
    end else if (eng_check_start || (check_eng_row_valid && pbch_q)) begin
      slot_taken_q <= eng_check_start ? '0 : slot_taken_d;
    end
  end

  always_ff @(posedge clk) begin
    if (check_eng_row_valid && pbch_q) begin
      slot_cell_id_q <= slot_cell_id_d;
      slot_lmax64_q  <= slot_lmax64_d;
    end
  end

  for (genvar lane = 0; lane < CandPerBeat; lane++) begin : g_lane
    a_pbch_entry_code :
    assert property (@(posedge clk) disable iff (!rst_n)
        check_eng_row_valid && pbch_q && in_range[lane] |->
        check_eng_row[lane].check_code == expected_code[lane]);

    a_pbch_entry_code_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        check_eng_row_valid && pbch_q && in_range[lane] |->
        check_eng_row[lane].al_log2 == PbchAlLog2 &&
        check_eng_row[lane].dci_size == SizeW'(PbchA) &&
        check_eng_row[lane].rnti_mask == MaxRnti'(1));

    a_pdcch_no_block_fields :
    assert property (@(posedge clk) disable iff (!rst_n) check_eng_row_valid && !pbch_q |->
        check_eng_row[lane].cell_id == '0 && !check_eng_row[lane].lmax64 &&
        check_eng_row[lane].check_code != CheckCellId &&
        check_eng_row[lane].check_code != CheckPbchRepeat);

    c_pbch_repeat :
    cover property (@(posedge clk) check_eng_row_valid && pbch_q && in_range[lane] &&
        check_eng_row[lane].check_code == CheckPbchRepeat);
  end

endmodule

bind rwb_desc_check rwb_desc_check_chk u_rwb_desc_check_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .eng_check_start     (eng_check_start),
    .eng_check_beat_valid(eng_check_beat_valid),
    .check_eng_row_valid (check_eng_row_valid),
    .check_eng_row_index (check_eng_row_index),
    .check_eng_done_valid(check_eng_done_valid),
    .check_eng_row       (check_eng_row),
    .beat_count_q        (beat_count_q),
    .pbch_q              (pbch_q),
    .num_cce_q           (num_cce_q),
    .num_cand_q          (num_cand_q)
);
