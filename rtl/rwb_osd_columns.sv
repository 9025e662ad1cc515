// OSD generator columns and their per-RNTI constants from a flop copy of one pair's table.
module rwb_osd_columns
  import rwb_pkg::*;
#(
    parameter int unsigned WordW      = 256,
    parameter int unsigned WordIndexW = 4,
    parameter int unsigned MsgRows    = OsdMsgW
) (
    input logic clk,
    input logic rst_n,

    // TABLE LOAD
    input  logic                          osd_col_load_valid,
    input  logic                          otab_osd_word_valid,
    input  logic         [WordIndexW-1:0] otab_osd_word_index,
    input  logic         [     WordW-1:0] otab_osd_word,
    output logic                          col_osd_params_valid,
    output code_params_t                  col_osd_params,
    output logic                          col_osd_ready,

    // COLUMNS
    input  logic                  osd_col_req_valid,
    input  logic [      PosW-1:0] osd_col_req_pos,
    input  logic [OsdCrcRows-1:0] osd_col_req_constant,
    output logic                  col_osd_valid,
    output logic [   MsgRows-1:0] col_osd_column,
    output logic [OsdCrcRows-1:0] col_osd_hits,
    output logic                  col_osd_constant
);

  localparam int unsigned TableW = $bits(osd_table_t);
  localparam int unsigned TableWords = (TableW + WordW - 1) / WordW;
  localparam int unsigned WordCountW = $clog2(TableWords + 1);
  localparam int unsigned EntryW = $clog2(OsdMaxK + 1);
  localparam int unsigned MsgIndexW = $clog2(OsdMsgW);

  typedef enum logic [1:0] {
    COL_IDLE    = 2'd0,
    COL_LOAD    = 2'd1,
    COL_CONVERT = 2'd2,
    COL_READY   = 2'd3
  } column_state_e;

  column_state_e                            state_q;
  logic          [    TableW-1:0]           table_q;
  osd_table_t                               table_view;
  logic          [WordCountW-1:0]           words_q;
  logic                                     word_take;
  logic          [    EntryW-1:0]           entry_q;
  logic                                     convert_last;

  // COMPACT TABLE
  logic          [   OsdMsgW-1:0][PosW-1:0] msg_pos_q;
  logic          [   OsdMsgW-1:0]           msg_valid_q;
  logic          [OsdCrcRows-1:0][PosW-1:0] crc_pos_q;
  logic          [OsdCrcRows-1:0]           crc_valid_q;
  logic          [   OsdMaxA-1:0]           payload_mask_q;

  // CURRENT ENTRY
  pos_entry_t                               entry_kind;
  logic          [      PosW-1:0]           entry_pos;
  logic                                     entry_msg;
  logic                                     entry_crc;
  logic          [ MsgIndexW-1:0]           entry_msg_index;
  logic          [           3:0]           entry_crc_index;

  // COLUMN
  logic          [   OsdMsgW-1:0]           unit_hits;
  logic          [OsdCrcRows-1:0]           crc_hits;
  logic          [   OsdMaxA-1:0]           crc_part;

  assign word_take = otab_osd_word_valid && (state_q == COL_LOAD);
  assign table_view = osd_table_t'(table_q);
  assign convert_last = (state_q == COL_CONVERT) && (32'(entry_q) + 1 >= 32'(table_view.params.k));

  // LOAD AND CONVERT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q              <= COL_IDLE;
      words_q              <= '0;
      entry_q              <= '0;
      col_osd_params_valid <= 1'b0;
    end else begin
      col_osd_params_valid <= word_take && (otab_osd_word_index == '0);
      if (osd_col_load_valid) begin
        state_q <= COL_LOAD;
        words_q <= '0;
        entry_q <= '0;
      end else begin
        case (state_q)
          COL_LOAD: begin
            if (word_take) words_q <= words_q + 1'b1;
            if (word_take && (32'(words_q) + 1 == TableWords)) state_q <= COL_CONVERT;
          end
          COL_CONVERT: begin
            entry_q <= entry_q + 1'b1;
            if (convert_last) state_q <= COL_READY;
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned word = 0; word < TableWords; word++) begin
      for (int unsigned bit_index = 0; bit_index < WordW; bit_index++) begin
        if (word_take && (32'(otab_osd_word_index) == word) && (word * WordW + bit_index < TableW))
        begin
          table_q[word*WordW+bit_index] <= otab_osd_word[bit_index];
        end
      end
    end
  end

  assign col_osd_params = table_view.params;
  assign col_osd_ready  = (state_q == COL_READY);

  // ENTRY DECODE
  // Padding bits of A' are FROZEN in the table, and free CRC bit t lands on message bit
  // A + t - 16.
  always_comb begin
    entry_kind = '0;
    entry_pos  = '0;
    for (int unsigned entry = 0; entry < OsdMaxK; entry++) begin
      if (32'(entry_q) == entry) begin
        entry_kind = table_view.info_kind[entry];
        entry_pos  = table_view.info_pos[entry];
      end
    end
    entry_msg       = 1'b0;
    entry_crc       = 1'b0;
    entry_msg_index = '0;
    entry_crc_index = entry_kind.index[3:0];
    if (entry_kind.kind == POS_PAYLOAD) begin
      entry_msg       = (entry_kind.index < table_view.params.dci_size);
      entry_msg_index = MsgIndexW'(entry_kind.index);
    end else if (entry_kind.kind == POS_CRC) begin
      entry_crc = (entry_kind.index < 8'(OsdCrcRows));
      entry_msg = (entry_kind.index >= 8'(OsdCrcRows)) && (entry_kind.index < 8'(CrcW));
      entry_msg_index = MsgIndexW'(table_view.params.dci_size + entry_kind.index - 8'(OsdCrcRows));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_valid_q <= '0;
      crc_valid_q <= '0;
    end else if (osd_col_load_valid) begin
      msg_valid_q <= '0;
      crc_valid_q <= '0;
    end else if (state_q == COL_CONVERT) begin
      for (int unsigned bit_index = 0; bit_index < OsdMsgW; bit_index++) begin
        if (entry_msg && (32'(entry_msg_index) == bit_index)) msg_valid_q[bit_index] <= 1'b1;
      end
      for (int unsigned row = 0; row < OsdCrcRows; row++) begin
        if (entry_crc && (32'(entry_crc_index) == row)) crc_valid_q[row] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == COL_CONVERT) begin
      for (int unsigned bit_index = 0; bit_index < OsdMsgW; bit_index++) begin
        if (entry_msg && (32'(entry_msg_index) == bit_index)) msg_pos_q[bit_index] <= entry_pos;
      end
      for (int unsigned row = 0; row < OsdCrcRows; row++) begin
        if (entry_crc && (32'(entry_crc_index) == row)) crc_pos_q[row] <= entry_pos;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == COL_CONVERT) begin
      for (int unsigned bit_index = 0; bit_index < OsdMaxA; bit_index++) begin
        payload_mask_q[bit_index] <= (bit_index < 32'(table_view.params.dci_size));
      end
    end
  end

  // COLUMN
  // Row i takes part in column j when (i & j) == j.
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < OsdMsgW; bit_index++) begin
      unit_hits[bit_index] = msg_valid_q[bit_index] &&
          ((~msg_pos_q[bit_index] & osd_col_req_pos) == '0);
    end
    for (int unsigned row = 0; row < OsdCrcRows; row++) begin
      crc_hits[row] = crc_valid_q[row] && ((~crc_pos_q[row] & osd_col_req_pos) == '0);
    end
    crc_part = '0;
    for (int unsigned row = 0; row < OsdCrcRows; row++) begin
      if (crc_hits[row]) crc_part = crc_part ^ table_view.crc_rows[row];
    end
    crc_part = crc_part & payload_mask_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_osd_valid <= 1'b0;
    end else begin
      col_osd_valid <= osd_col_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (osd_col_req_valid) begin
      col_osd_column   <= MsgRows'(unit_hits ^ OsdMsgW'(crc_part));
      col_osd_hits     <= crc_hits;
      col_osd_constant <= ^(crc_hits & osd_col_req_constant);
    end
  end

endmodule
