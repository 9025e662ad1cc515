// Column feed, table and sort contracts of the whole OSD engine proof.
module rwb_osd_env
  import rwb_pkg::*;
#(
    parameter int unsigned MsgRows   = 4,
    parameter int unsigned Positions = 8,
    parameter int unsigned PositionW = $clog2(Positions)
) (
    input logic clk,
    input logic rst_n,

    // ENGINE
    input logic unit_clear,
    input logic table_open_q,

    // TABLE
    input logic         col_osd_params_valid,
    input code_params_t col_osd_params,
    input logic         col_osd_ready,

    // COLUMNS
    input logic                  col_req_valid,
    input logic [      PosW-1:0] col_req_pos,
    input logic [OsdCrcRows-1:0] col_req_constant,
    input logic                  col_osd_valid,
    input logic [   MsgRows-1:0] col_osd_column,
    input logic [OsdCrcRows-1:0] col_osd_hits,
    input logic                  col_osd_constant,
    input logic [      LlrW-1:0] read_llr,

    // SORT
    input logic            sort_osd_rank_valid,
    input logic [PosW-1:0] sort_osd_rank_pos,

    // GENERATOR
    output logic [Positions-1:0][   MsgRows-1:0] generator_q,
    output logic [Positions-1:0][OsdCrcRows-1:0] hits_q,
    output logic [Positions-1:0]                 signs_q,
    output logic                                 params_seen_q,
    output logic                                 table_open_last_q
);

  localparam logic [NLog2W-1:0] CodeLog2 = NLog2W'(PositionW);

  // GENERATOR
  // The solver picks a new generator, new CRC hit rows and new hard decisions at every clear, and
  // they hold to the next one, as the table copy and the LLR buffer do through an attempt.
  (* anyseq *)
  logic [Positions-1:0][   MsgRows-1:0] next_generator;
  (* anyseq *)
  logic [Positions-1:0][OsdCrcRows-1:0] next_hits;
  (* anyseq *)
  logic [Positions-1:0]                 next_signs;

  always_ff @(posedge clk) begin
    if (unit_clear) begin
      generator_q <= next_generator;
      hits_q      <= next_hits;
      signs_q     <= next_signs;
    end
  end

  // COLUMN ANSWER
  // A column answers its request one cycle later from the generator as it stood at the request.
  logic [   MsgRows-1:0] answer_column_q;
  logic [OsdCrcRows-1:0] answer_hits_q;
  logic                  answer_constant_q;
  logic [ PositionW-1:0] request_pos;

  assign request_pos = col_req_pos[PositionW-1:0];

  always_ff @(posedge clk) begin
    if (col_req_valid) begin
      answer_column_q   <= generator_q[request_pos];
      answer_hits_q     <= hits_q[request_pos];
      answer_constant_q <= ^(hits_q[request_pos] & col_req_constant);
    end
  end

  always_comb begin
    if (rst_n && col_osd_valid) begin
      f_column_fed : assume (col_osd_column == answer_column_q);
      f_hits_fed : assume (col_osd_hits == answer_hits_q);
      f_constant_fed : assume (col_osd_constant == answer_constant_q);
    end
    if (rst_n && col_req_valid) begin
      f_sign_fed : assume (read_llr[LlrW-1] == signs_q[request_pos]);
    end
  end

  // TABLE
  // The parameters change only with the first table word, which arrives once after a clear and
  // only while a table request is open. The columns are ready only once the last word is in.
  code_params_t params_q;

  always_ff @(posedge clk) begin
    params_q          <= col_osd_params;
    table_open_last_q <= table_open_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      params_seen_q <= 1'b0;
    end else if (unit_clear) begin
      params_seen_q <= 1'b0;
    end else if (col_osd_params_valid) begin
      params_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      f_eight_columns : assume (col_osd_params.n_log2 == CodeLog2);
      if (!col_osd_params_valid) begin
        f_params_held : assume (col_osd_params == params_q);
      end else begin
        f_params_loaded : assume (table_open_last_q && !params_seen_q);
      end
      if (col_osd_ready) begin
        f_ready_after_table : assume (params_seen_q && !table_open_q);
      end
      if (sort_osd_rank_valid) begin
        f_rank_in_code : assume (sort_osd_rank_pos < PosW'(Positions));
      end
    end
  end

endmodule
