// Descriptor beat capture, header checks and the pipelined candidate checks.
module rwb_desc_check
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // BEATS FROM THE ENGINE
    input logic             eng_check_start,
    input logic             eng_check_beat_valid,
    input logic [BeatW-1:0] eng_check_beat_data,
    input logic             eng_check_beat_error,

    // REGISTERED BEAT FOR THE HEADER FIELDS
    output logic             check_eng_beat_valid,
    output logic [      3:0] check_eng_beat_index,
    output logic [BeatW-1:0] check_eng_beat_data,

    // CHECKED CANDIDATE ROWS
    output logic                          check_eng_row_valid,
    output logic        [            3:0] check_eng_row_index,
    output cand_entry_t [CandPerBeat-1:0] check_eng_row,

    output logic        check_eng_done_valid,
    output desc_check_t check_eng_done
);

  localparam int unsigned HeaderBeats = 4;
  localparam int unsigned LastRow = DescBeats - HeaderBeats - 1;
  localparam int unsigned MaxAlLevel = 4;
  localparam int unsigned MaxDciSize = 140;

  // K = max(A, 12) + 24 exceeds E = 108 << al_log2 only at AL1, where it means A over 84.
  localparam int unsigned MaxDciSizeAl1 = 84;

  // BEAT REGISTER
  logic [3:0] beat_count_q;
  logic       read_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
    end else if (eng_check_start || eng_check_beat_valid) begin
      beat_count_q <= eng_check_start ? '0 : beat_count_q + 4'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_eng_beat_valid <= 1'b0;
      check_eng_beat_index <= '0;
    end else begin
      check_eng_beat_valid <= eng_check_beat_valid;
      if (eng_check_beat_valid) check_eng_beat_index <= beat_count_q;
    end
  end

  always_ff @(posedge clk) begin
    if (eng_check_beat_valid) check_eng_beat_data <= eng_check_beat_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_error_q <= 1'b0;
    end else if (eng_check_start || (eng_check_beat_valid && eng_check_beat_error)) begin
      read_error_q <= !eng_check_start;
    end
  end

  // HEADER FIELDS AND CHECKS
  logic       header_beat;
  logic       address_beat;
  logic [7:0] num_cce;
  logic [7:0] num_cand;
  logic [3:0] num_rnti;
  logic       pbch;
  logic [7:0] num_cce_q;
  logic [7:0] num_cand_q;
  logic [7:0] rnti_allowed_q;
  logic       pbch_q;
  logic       cand_count_bad_q;
  logic       rnti_count_bad_q;
  logic       cce_count_bad_q;
  logic       result_misaligned_q;
  logic       status_misaligned_q;
  logic [7:0] header_code;

  assign header_beat  = check_eng_beat_valid && (check_eng_beat_index == 4'd0);
  assign address_beat = check_eng_beat_valid && (check_eng_beat_index == 4'd1);
  assign num_cce      = check_eng_beat_data[23:16];
  assign num_cand     = check_eng_beat_data[31:24];
  assign num_rnti     = check_eng_beat_data[35:32];
  assign pbch         = check_eng_beat_data[44];

  always_ff @(posedge clk) begin
    if (header_beat) begin
      num_cce_q        <= num_cce;
      num_cand_q       <= num_cand;
      rnti_allowed_q   <= ~(8'hFF << num_rnti);
      pbch_q           <= pbch;
      cand_count_bad_q <= (num_cand == '0) || (num_cand > 8'(MaxCand));
      rnti_count_bad_q <= !pbch && ((num_rnti == '0) || (num_rnti > 4'(MaxRnti)));
      cce_count_bad_q  <= (num_cce == '0) || (9'(num_cce) > 9'(MaxCce));
    end
  end

  always_ff @(posedge clk) begin
    if (address_beat) begin
      result_misaligned_q <= |check_eng_beat_data[4:0];
      status_misaligned_q <= |check_eng_beat_data[68:64];
    end
  end

  always_comb begin
    if (cand_count_bad_q) header_code = CheckCandCount;
    else if (rnti_count_bad_q) header_code = CheckRntiCount;
    else if (cce_count_bad_q) header_code = CheckCceCount;
    else if (result_misaligned_q) header_code = CheckResultAlign;
    else header_code = CheckNone;
  end

  // STAGE 1: ENTRY CHECKS
  logic                                           row_beat;
  logic        [            3:0]                  row_index;
  cand_entry_t [CandPerBeat-1:0]                  entry;
  logic        [CandPerBeat-1:0]                  entry_in_range;
  logic        [CandPerBeat-1:0][            8:0] cce_end;
  logic                                           s1_valid_q;
  logic        [            3:0]                  s1_row_q;
  cand_entry_t [CandPerBeat-1:0]                  s1_entry_q;
  logic        [CandPerBeat-1:0]                  s1_in_range_q;
  logic        [CandPerBeat-1:0]                  s1_eligible_q;
  logic        [CandPerBeat-1:0][CandPerBeat-1:0] s1_same_size_q;
  logic        [CandPerBeat-1:0][CandPerBeat-1:0] s1_same_slot_q;
  logic        [CandPerBeat-1:0][CandPerBeat-1:0] s1_same_block_q;

  assign row_beat  = check_eng_beat_valid && (check_eng_beat_index >= 4'(HeaderBeats));
  assign row_index = check_eng_beat_index - 4'(HeaderBeats);

  always_comb begin
    for (int lane = 0; lane < CandPerBeat; lane++) begin
      entry[lane].first_cce = check_eng_beat_data[32*lane+:8];
      entry[lane].al_log2 = check_eng_beat_data[32*lane+8+:AlW];
      entry[lane].dci_size = check_eng_beat_data[32*lane+16+:SizeW];
      entry[lane].rnti_mask = check_eng_beat_data[32*lane+24+:MaxRnti];
      entry[lane].cell_id = '0;
      entry[lane].lmax64 = 1'b0;

      // PBCH block as a 32-bit candidate at AL8
      if (pbch_q) begin
        entry[lane].al_log2 = PbchAlLog2;
        entry[lane].dci_size = SizeW'(PbchA);
        entry[lane].rnti_mask = MaxRnti'(1);
        entry[lane].cell_id = check_eng_beat_data[32*lane+16+:CellIdW];
        entry[lane].lmax64 = check_eng_beat_data[32*lane+31];
      end

      cce_end[lane] = 9'(entry[lane].first_cce) + (9'd1 << entry[lane].al_log2);
      entry_in_range[lane] = 8'({row_index, 2'(lane)}) < num_cand_q;

      if (pbch_q) begin
        if (cce_end[lane] > 9'(num_cce_q)) begin
          entry[lane].check_code = CheckCceRange;
        end else if (entry[lane].cell_id > CellIdW'(MaxCellId)) begin
          entry[lane].check_code = CheckCellId;
        end else begin
          entry[lane].check_code = CheckNone;
        end
      end else if (entry[lane].al_log2 > AlW'(MaxAlLevel)) begin
        entry[lane].check_code = CheckLevel;
      end else if (entry[lane].dci_size == '0 || entry[lane].dci_size > SizeW'(MaxDciSize)) begin
        entry[lane].check_code = CheckSize;
      end else if (cce_end[lane] > 9'(num_cce_q)) begin
        entry[lane].check_code = CheckCceRange;
      end else if (entry[lane].rnti_mask == '0 || |(entry[lane].rnti_mask & ~rnti_allowed_q)) begin
        entry[lane].check_code = CheckRntiMask;
      end else if (entry[lane].al_log2 == '0 && entry[lane].dci_size > SizeW'(MaxDciSizeAl1)) begin
        entry[lane].check_code = CheckKOverE;
      end else begin
        entry[lane].check_code = CheckNone;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= row_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (row_beat) begin
      s1_row_q      <= row_index;
      s1_entry_q    <= entry;
      s1_in_range_q <= entry_in_range;
      for (int lane = 0; lane < CandPerBeat; lane++) begin
        s1_eligible_q[lane] <= entry_in_range[lane] && (entry[lane].check_code == CheckNone);
        for (int other = 0; other < CandPerBeat; other++) begin
          s1_same_size_q[lane][other] <= entry[lane].dci_size == entry[other].dci_size;
          s1_same_slot_q[lane][other] <= entry[lane].first_cce == entry[other].first_cce;
          s1_same_block_q[lane][other] <= (entry[lane].cell_id == entry[other].cell_id) &&
              (entry[lane].lmax64 == entry[other].lmax64);
        end
      end
    end
  end

  // STAGE 2: DISTINCT SIZES
  // The size set is the only loop, so each beat compares its four sizes against the set and
  // against its own earlier lanes in one cycle.
  logic        [   MaxSizes-1:0][SizeW-1:0] size_set_q;
  logic        [   MaxSizes-1:0]            size_set_valid_q;
  logic        [CandPerBeat-1:0]            in_set;
  logic        [CandPerBeat-1:0]            earlier_same;
  logic        [CandPerBeat-1:0]            new_size;
  logic        [CandPerBeat-1:0]            new_rejected;
  logic        [CandPerBeat-1:0]            fifth_size;
  logic        [CandPerBeat-1:0][      2:0] new_rank;
  logic        [   MaxSizes-1:0][SizeW-1:0] size_set_d;
  logic        [   MaxSizes-1:0]            size_set_valid_d;
  cand_entry_t [CandPerBeat-1:0]            final_entry;

  always_comb begin
    logic [2:0] rank;
    rank = 3'($countones(size_set_valid_q));
    for (int lane = 0; lane < CandPerBeat; lane++) begin
      in_set[lane] = 1'b0;
      for (int slot = 0; slot < MaxSizes; slot++) begin
        in_set[lane] |= size_set_valid_q[slot] && (size_set_q[slot] == s1_entry_q[lane].dci_size);
      end
      earlier_same[lane] = 1'b0;
      for (int other = 0; other < lane; other++) begin
        earlier_same[lane] |= s1_eligible_q[other] && s1_same_size_q[other][lane];
      end
      new_size[lane] = s1_eligible_q[lane] && !in_set[lane] && !earlier_same[lane];
      new_rank[lane] = rank;
      new_rejected[lane] = new_size[lane] && (rank >= 3'(MaxSizes));
      rank = rank + 3'(new_size[lane]);
    end

    // A later lane of a rejected new size is rejected with it.
    for (int lane = 0; lane < CandPerBeat; lane++) begin
      fifth_size[lane] = new_rejected[lane];
      for (int other = 0; other < lane; other++) begin
        fifth_size[lane] |= s1_eligible_q[lane] && new_rejected[other] &&
            s1_same_size_q[other][lane];
      end
    end

    size_set_d = size_set_q;
    size_set_valid_d = size_set_valid_q;
    for (int lane = 0; lane < CandPerBeat; lane++) begin
      if (new_size[lane] && !new_rejected[lane]) begin
        size_set_d[new_rank[lane][1:0]] = s1_entry_q[lane].dci_size;
        size_set_valid_d[new_rank[lane][1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_set_valid_q <= '0;
    end else if (eng_check_start || s1_valid_q) begin
      size_set_valid_q <= eng_check_start ? '0 : size_set_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) size_set_q <= size_set_d;
  end

  // STAGE 2: REPEATED PBCH SLOTS
  // Every valid block of the job is kept by its entry index, and each entry of a beat is compared
  // with all of them at once and with the valid blocks of its own earlier lanes.
  logic [    MaxCand-1:0]              block_valid_q;
  logic [    MaxCand-1:0][        7:0] block_slot_q;
  logic [    MaxCand-1:0][CellIdW-1:0] block_cell_id_q;
  logic [    MaxCand-1:0]              block_lmax64_q;
  logic [CandPerBeat-1:0]              block_clash;
  logic [CandPerBeat-1:0]              block_repeat;
  logic [CandPerBeat-1:0]              block_kept;

  always_comb begin
    logic [CandPerBeat-1:0] kept;
    kept = '0;
    for (int lane = 0; lane < CandPerBeat; lane++) begin
      block_clash[lane] = 1'b0;
      for (int index = 0; index < MaxCand; index++) begin
        block_clash[lane] |= block_valid_q[index] &&
            (block_slot_q[index] == s1_entry_q[lane].first_cce) &&
            ((block_cell_id_q[index] != s1_entry_q[lane].cell_id) ||
             (block_lmax64_q[index] != s1_entry_q[lane].lmax64));
      end
      for (int other = 0; other < lane; other++) begin
        block_clash[lane] |= kept[other] && s1_same_slot_q[other][lane] &&
            !s1_same_block_q[other][lane];
      end
      block_repeat[lane] = pbch_q && s1_eligible_q[lane] && block_clash[lane];
      kept[lane] = pbch_q && s1_eligible_q[lane] && !block_clash[lane];
    end
    block_kept = kept;
  end

  for (genvar row = 0; row < MaxCand / CandPerBeat; row++) begin : g_block_row
    for (genvar lane = 0; lane < CandPerBeat; lane++) begin : g_block_lane
      localparam int unsigned Index = CandPerBeat * row + lane;
      logic block_write;

      assign block_write = s1_valid_q && (s1_row_q == 4'(row)) && block_kept[lane];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          block_valid_q[Index] <= 1'b0;
        end else if (eng_check_start || block_write) begin
          block_valid_q[Index] <= !eng_check_start;
        end
      end

      always_ff @(posedge clk) begin
        if (block_write) begin
          block_slot_q[Index]    <= s1_entry_q[lane].first_cce;
          block_cell_id_q[Index] <= s1_entry_q[lane].cell_id;
          block_lmax64_q[Index]  <= s1_entry_q[lane].lmax64;
        end
      end
    end
  end

  // ENTRY CODES
  always_comb begin
    for (int lane = 0; lane < CandPerBeat; lane++) begin
      final_entry[lane] = s1_entry_q[lane];
      if (fifth_size[lane]) final_entry[lane].check_code = CheckFifthSize;
      if (block_repeat[lane]) final_entry[lane].check_code = CheckPbchRepeat;
    end
  end

  // LOWEST INVALID CANDIDATE
  logic             invalid_found_q;
  logic [      7:0] invalid_code_q;
  logic [CandW-1:0] invalid_index_q;
  logic             row_invalid;
  logic [      7:0] row_invalid_code;
  logic [CandW-1:0] row_invalid_index;
  logic             invalid_found_d;
  logic [      7:0] invalid_code_d;
  logic [CandW-1:0] invalid_index_d;

  always_comb begin
    row_invalid = 1'b0;
    row_invalid_code = CheckNone;
    row_invalid_index = '0;
    for (int lane = CandPerBeat - 1; lane >= 0; lane--) begin
      if (s1_in_range_q[lane] && (final_entry[lane].check_code != CheckNone)) begin
        row_invalid = 1'b1;
        row_invalid_code = final_entry[lane].check_code;
        row_invalid_index = {s1_row_q, 2'(lane)};
      end
    end

    invalid_found_d = invalid_found_q;
    invalid_code_d  = invalid_code_q;
    invalid_index_d = invalid_index_q;
    if (s1_valid_q && row_invalid && !invalid_found_q) begin
      invalid_found_d = 1'b1;
      invalid_code_d  = row_invalid_code;
      invalid_index_d = row_invalid_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      invalid_found_q <= 1'b0;
    end else if (eng_check_start || s1_valid_q) begin
      invalid_found_q <= !eng_check_start && invalid_found_d;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      invalid_code_q  <= invalid_code_d;
      invalid_index_q <= invalid_index_d;
    end
  end

  // OUTPUTS
  logic last_row;

  assign last_row = s1_valid_q && (s1_row_q == 4'(LastRow));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_eng_row_valid  <= 1'b0;
      check_eng_done_valid <= 1'b0;
    end else begin
      check_eng_row_valid  <= s1_valid_q;
      check_eng_done_valid <= last_row;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      check_eng_row_index <= s1_row_q;
      check_eng_row       <= final_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (last_row) begin
      check_eng_done.read_error        <= read_error_q;
      check_eng_done.status_misaligned <= status_misaligned_q;
      check_eng_done.header_code       <= header_code;
      check_eng_done.cand_code         <= invalid_found_d ? invalid_code_d : CheckNone;
      check_eng_done.cand_index        <= invalid_found_d ? 8'(invalid_index_d) : NoCandidate;
    end
  end

endmodule
