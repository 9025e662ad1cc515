// Duplicate removal over one job's final records, keys in parallel and payloads confirmed by a read.
module rwb_dup_filter
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // RECORD WRITES
    // Only the key fields of a written record are kept.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                       sched_rbuf_wr_valid,
    input logic           [CandW-1:0] sched_rbuf_wr_index,
    input result_record_t             sched_rbuf_wr_record,
    input logic           [ CceW-1:0] sched_dup_wr_cce,
    input logic                       osdq_dup_wr_valid,
    input logic           [CandW-1:0] osdq_dup_wr_index,
    input result_record_t             osdq_dup_wr_record,
    /* verilator lint_on UNUSEDSIGNAL */

    // JOB
    input  logic             sched_dup_start_valid,
    input  dup_start_t       sched_dup_start,
    output logic             dup_sched_done_valid,
    output logic       [7:0] dup_sched_done_count,

    // RESULT BUFFER
    output logic                         dup_rbuf_req_valid,
    input  logic                         dup_rbuf_req_ready,
    output logic                         dup_rbuf_req_write,
    output logic                         dup_rbuf_req_half,
    output logic           [  CandW-1:0] dup_rbuf_req_index,
    output result_record_t               dup_rbuf_req_record,
    input  logic           [RecordW-1:0] rbuf_dup_rd_data
);

  typedef enum logic [3:0] {
    DUP_IDLE,
    DUP_PICK,
    DUP_ROW,
    DUP_COMPARE,
    DUP_CHECK,
    DUP_READ_ROW,
    DUP_ROW_DATA,
    DUP_READ_OTHER,
    DUP_OTHER_DATA,
    DUP_WRITE,
    DUP_FINISH
  } dup_state_e;

  function automatic dup_key_t pick_key(input logic [MaxCand-1:0] one_hot,
                                        input dup_key_t [MaxCand-1:0] keys);
    dup_key_t key;
    key = '0;
    for (int unsigned i = 0; i < MaxCand; i++) begin
      key |= keys[i] & {$bits(dup_key_t) {one_hot[i]}};
    end
    return key;
  endfunction

  // A record j beats record i when it is a list pass against an OSD pass, then on higher
  // confidence, then on the lower index.
  function automatic logic key_beats(input dup_key_t key, input logic [CandW-1:0] index,
                                     input dup_key_t row, input logic [CandW-1:0] row_index);
    logic same_message;
    logic overlap;
    logic wins;
    same_message = key.pass && row.pass && (key.dci_size == row.dci_size) &&
        (key.rnti_index == row.rnti_index) && (key.hash == row.hash) &&
        (key.al_log2 != row.al_log2);
    overlap = (key.first_cce < row.cce_end) && (row.first_cce < key.cce_end);
    if (key.osd != row.osd) wins = !key.osd;
    else if (key.confidence != row.confidence) wins = key.confidence > row.confidence;
    else wins = index < row_index;
    return same_message && overlap && wins;
  endfunction

  dup_state_e                   state_q;
  dup_key_t       [MaxCand-1:0] key;
  logic                         job_parity_q;
  logic           [MaxCand-1:0] rows_left_q;
  logic           [MaxCand-1:0] row_one_hot_q;
  logic           [  CandW-1:0] row_index_q;
  dup_key_t                     row_key_q;
  logic           [MaxCand-1:0] beaters_q;
  logic           [MaxCand-1:0] beaters_d;
  logic           [MaxCand-1:0] other_one_hot_q;
  logic           [  CandW-1:0] other_index_q;
  result_record_t               row_record_q;
  result_record_t               read_record;
  result_record_t               removed_record;
  logic                         request_issue;
  logic                         request_accept;
  logic                         payload_match;
  logic                         row_removed;
  logic           [        7:0] count_q;

  // KEY TABLE
  // The scheduler writes every record once and the OSD queue later rewrites some of them, so
  // the CCE range is taken from the scheduler's write only.
  for (genvar c = 0; c < MaxCand; c++) begin : g_key
    logic sched_hit;
    logic osdq_hit;
    /* verilator lint_off UNUSEDSIGNAL */
    result_record_t record;
    /* verilator lint_on UNUSEDSIGNAL */
    logic pass_q;
    logic [CceW-1:0] first_cce_q;
    logic [CceW-1:0] cce_end_q;
    dup_key_t body_q;  // pass and CCE range unused

    assign sched_hit = sched_rbuf_wr_valid && (sched_rbuf_wr_index == CandW'(c));
    assign osdq_hit = osdq_dup_wr_valid && (osdq_dup_wr_index == CandW'(c));
    assign record = sched_hit ? sched_rbuf_wr_record : osdq_dup_wr_record;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pass_q <= 1'b0;
      end else if (sched_hit || osdq_hit || (state_q == DUP_FINISH)) begin
        pass_q <= (sched_hit || osdq_hit) && (record.outcome == OUTCOME_PASS);
      end
    end

    always_ff @(posedge clk) begin
      if (sched_hit) begin
        first_cce_q <= sched_dup_wr_cce;
        cce_end_q   <= sched_dup_wr_cce + (CceW'(1) << sched_rbuf_wr_record.al_log2);
      end
    end

    always_ff @(posedge clk) begin
      if (sched_hit || osdq_hit) begin
        body_q <= '{
            hash: payload_hash(record.payload),
            confidence: record.confidence,
            rnti_index: record.rnti_index,
            cce_end: '0,
            first_cce: '0,
            al_log2: record.al_log2,
            dci_size: record.dci_size,
            osd: record.osd,
            pass: 1'b0
        };
      end
    end

    always_comb begin
      key[c]           = body_q;
      key[c].pass      = pass_q;
      key[c].first_cce = first_cce_q;
      key[c].cce_end   = cce_end_q;
    end
  end

  // SEQUENCE
  assign request_accept = dup_rbuf_req_valid && dup_rbuf_req_ready;
  assign read_record = result_record_t'(rbuf_dup_rd_data);
  assign payload_match = (read_record.payload == row_record_q.payload);
  assign row_removed = (state_q == DUP_OTHER_DATA) && payload_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DUP_IDLE;
    end else begin
      unique case (state_q)
        DUP_IDLE: begin
          if (sched_dup_start_valid) state_q <= sched_dup_start.enable ? DUP_PICK : DUP_FINISH;
        end
        DUP_PICK: state_q <= (rows_left_q == '0) ? DUP_FINISH : DUP_ROW;
        DUP_ROW: state_q <= DUP_COMPARE;
        DUP_COMPARE: state_q <= DUP_CHECK;
        DUP_CHECK: state_q <= (beaters_q == '0) ? DUP_PICK : DUP_READ_ROW;
        DUP_READ_ROW: if (request_accept) state_q <= DUP_ROW_DATA;
        DUP_ROW_DATA: state_q <= DUP_READ_OTHER;
        DUP_READ_OTHER: if (request_accept) state_q <= DUP_OTHER_DATA;
        DUP_OTHER_DATA: state_q <= payload_match ? DUP_WRITE : DUP_CHECK;
        DUP_WRITE: if (request_accept) state_q <= DUP_PICK;
        DUP_FINISH: state_q <= DUP_IDLE;
        default: state_q <= DUP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_parity_q <= 1'b0;
    end else if ((state_q == DUP_IDLE) && sched_dup_start_valid) begin
      job_parity_q <= sched_dup_start.parity;
    end
  end

  // ROW SELECT
  // Only PASS records can be duplicates, so the rows are the pass bits at the start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_left_q   <= '0;
      row_one_hot_q <= '0;
    end else if ((state_q == DUP_IDLE) && sched_dup_start_valid) begin
      for (int unsigned i = 0; i < MaxCand; i++) begin
        rows_left_q[i] <= key[i].pass;
      end
    end else if (state_q == DUP_PICK) begin
      rows_left_q   <= rows_left_q & ~lowest_one(rows_left_q);
      row_one_hot_q <= lowest_one(rows_left_q);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == DUP_ROW) begin
      row_key_q   <= pick_key(row_one_hot_q, key);
      row_index_q <= one_hot_index(row_one_hot_q);
    end
  end

  // COMPARE
  always_comb begin
    beaters_d = beaters_q;
    if (state_q == DUP_COMPARE) begin
      for (int unsigned j = 0; j < MaxCand; j++) begin
        beaters_d[j] = key_beats(key[j], CandW'(j), row_key_q, row_index_q);
      end
    end else if ((state_q == DUP_OTHER_DATA) && !payload_match) begin
      beaters_d = beaters_q & ~other_one_hot_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beaters_q <= '0;
    end else if ((state_q == DUP_COMPARE) || (state_q == DUP_OTHER_DATA)) begin
      beaters_q <= beaters_d;
    end
  end

  // The lowest beater is read first, so the first payload match is the kept index.
  always_ff @(posedge clk) begin
    if (state_q == DUP_CHECK) begin
      other_one_hot_q <= lowest_one(beaters_q);
      other_index_q   <= one_hot_index(lowest_one(beaters_q));
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == DUP_ROW_DATA) row_record_q <= read_record;
  end

  // RESULT BUFFER REQUESTS
  // A row is read again after a hash collision, which keeps the request sources to three.
  assign request_issue = ((state_q == DUP_CHECK) && (beaters_q != '0)) ||
      (state_q == DUP_ROW_DATA) || row_removed;

  always_comb begin
    removed_record            = row_record_q;
    removed_record.duplicate  = 1'b1;
    removed_record.kept_index = other_index_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dup_rbuf_req_valid <= 1'b0;
    end else if (request_accept || request_issue) begin
      dup_rbuf_req_valid <= request_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (request_issue) begin
      dup_rbuf_req_write  <= row_removed;
      dup_rbuf_req_half   <= job_parity_q;
      dup_rbuf_req_index  <= (state_q == DUP_ROW_DATA) ? other_index_q : row_index_q;
      dup_rbuf_req_record <= removed_record;
    end
  end

  // COUNT AND DONE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (((state_q == DUP_IDLE) && sched_dup_start_valid) || row_removed) begin
      count_q <= row_removed ? count_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dup_sched_done_valid <= 1'b0;
    end else begin
      dup_sched_done_valid <= (state_q == DUP_FINISH);
    end
  end

  assign dup_sched_done_count = count_q;

endmodule
