// Unit bench for duplicate removal against a behavioural model of the pairwise rule.
module tb_dup_filter;
  import rwb_pkg::*;

  localparam int unsigned Jobs = 300;
  localparam int unsigned Watchdog = 20000;

  logic                         clk;
  logic                         rst_n;
  logic                         sched_rbuf_wr_valid;
  logic                         sched_rbuf_wr_half;
  logic           [  CandW-1:0] sched_rbuf_wr_index;
  result_record_t               sched_rbuf_wr_record;
  logic           [   CceW-1:0] sched_dup_wr_cce;
  logic                         osdq_rbuf_req_valid;
  logic                         osdq_rbuf_req_ready;
  logic                         osdq_rbuf_req_write;
  logic                         osdq_rbuf_req_half;
  logic           [  CandW-1:0] osdq_rbuf_req_index;
  result_record_t               osdq_rbuf_req_record;
  logic           [RecordW-1:0] rbuf_osdq_rd_data;
  logic                         osdq_dup_wr_valid;
  logic                         sched_dup_start_valid;
  dup_start_t                   sched_dup_start;
  logic                         dup_sched_done_valid;
  logic           [        7:0] dup_sched_done_count;
  logic                         dup_rbuf_req_valid;
  logic                         dup_rbuf_req_ready;
  logic                         dup_rbuf_req_write;
  logic                         dup_rbuf_req_half;
  logic           [  CandW-1:0] dup_rbuf_req_index;
  result_record_t               dup_rbuf_req_record;
  logic           [RecordW-1:0] rbuf_dup_rd_data;
  logic                         wr_rbuf_rd_valid;
  logic                         wr_rbuf_rd_half;
  logic           [  CandW-1:0] wr_rbuf_rd_index;
  logic           [RecordW-1:0] rbuf_wr_rd_data;

  result_record_t               records               [MaxCand];
  int unsigned                  cces                  [MaxCand];
  int unsigned                  errors;
  int unsigned                  removed_total;

  // DESIGN
  rwb_result_buffer u_result_buffer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sched_rbuf_wr_valid (sched_rbuf_wr_valid),
      .sched_rbuf_wr_half  (sched_rbuf_wr_half),
      .sched_rbuf_wr_index (sched_rbuf_wr_index),
      .sched_rbuf_wr_record(sched_rbuf_wr_record),
      .osdq_rbuf_req_valid (osdq_rbuf_req_valid),
      .osdq_rbuf_req_ready (osdq_rbuf_req_ready),
      .osdq_rbuf_req_write (osdq_rbuf_req_write),
      .osdq_rbuf_req_half  (osdq_rbuf_req_half),
      .osdq_rbuf_req_index (osdq_rbuf_req_index),
      .osdq_rbuf_req_record(osdq_rbuf_req_record),
      .rbuf_osdq_rd_data   (rbuf_osdq_rd_data),
      .dup_rbuf_req_valid  (dup_rbuf_req_valid),
      .dup_rbuf_req_ready  (dup_rbuf_req_ready),
      .dup_rbuf_req_write  (dup_rbuf_req_write),
      .dup_rbuf_req_half   (dup_rbuf_req_half),
      .dup_rbuf_req_index  (dup_rbuf_req_index),
      .dup_rbuf_req_record (dup_rbuf_req_record),
      .rbuf_dup_rd_data    (rbuf_dup_rd_data),
      .wr_rbuf_rd_valid    (wr_rbuf_rd_valid),
      .wr_rbuf_rd_half     (wr_rbuf_rd_half),
      .wr_rbuf_rd_index    (wr_rbuf_rd_index),
      .rbuf_wr_rd_data     (rbuf_wr_rd_data)
  );

  rwb_dup_filter u_dup_filter (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sched_rbuf_wr_valid  (sched_rbuf_wr_valid),
      .sched_rbuf_wr_index  (sched_rbuf_wr_index),
      .sched_rbuf_wr_record (sched_rbuf_wr_record),
      .sched_dup_wr_cce     (sched_dup_wr_cce),
      .osdq_dup_wr_valid    (osdq_dup_wr_valid),
      .osdq_dup_wr_index    (osdq_rbuf_req_index),
      .osdq_dup_wr_record   (osdq_rbuf_req_record),
      .sched_dup_start_valid(sched_dup_start_valid),
      .sched_dup_start      (sched_dup_start),
      .dup_sched_done_valid (dup_sched_done_valid),
      .dup_sched_done_count (dup_sched_done_count),
      .dup_rbuf_req_valid   (dup_rbuf_req_valid),
      .dup_rbuf_req_ready   (dup_rbuf_req_ready),
      .dup_rbuf_req_write   (dup_rbuf_req_write),
      .dup_rbuf_req_half    (dup_rbuf_req_half),
      .dup_rbuf_req_index   (dup_rbuf_req_index),
      .dup_rbuf_req_record  (dup_rbuf_req_record),
      .rbuf_dup_rd_data     (rbuf_dup_rd_data)
  );

  assign osdq_dup_wr_valid = osdq_rbuf_req_valid && osdq_rbuf_req_ready && osdq_rbuf_req_write;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // REFERENCE
  // Record j beats record i under Decoder algorithm, section Duplicate removal.
  function automatic bit beats(input int unsigned j, input int unsigned i);
    result_record_t a;
    result_record_t b;
    bit overlap;
    a = records[j];
    b = records[i];
    if (i == j || a.outcome != OUTCOME_PASS || b.outcome != OUTCOME_PASS) return 0;
    if (a.dci_size != b.dci_size || a.rnti_index != b.rnti_index || a.payload != b.payload)
      return 0;
    if (a.al_log2 == b.al_log2) return 0;
    overlap = (cces[j] < cces[i] + (1 << b.al_log2)) && (cces[i] < cces[j] + (1 << a.al_log2));
    if (!overlap) return 0;
    if (a.osd != b.osd) return !a.osd;
    if (a.confidence != b.confidence) return a.confidence > b.confidence;
    return j < i;
  endfunction

  // STIMULUS
  // Small pools of sizes, payloads, CCEs and confidences make duplicates and ties common. Two
  // payloads that differ in bits 0 and 16 fold to the same key and force the payload check.
  function automatic result_record_t random_record(output int unsigned cce);
    result_record_t record;
    int unsigned    pick;
    record = '0;
    pick = $urandom_range(9);
    record.dci_size = (pick < 5) ? SizeW'(40) : SizeW'(56);
    record.al_log2 = AlW'($urandom_range(MaxAlLog2));
    cce = $urandom_range(MaxCce - (1 << record.al_log2)) % 24;
    if ($urandom_range(9) < 7) begin
      record.outcome    = OUTCOME_PASS;
      record.rnti_index = RntiIndexW'($urandom_range(1));
      record.rnti_value = 16'h1000 + 16'(record.rnti_index);
      record.confidence = ConfidenceW'($urandom_range(3));
      record.osd        = ($urandom_range(3) == 0);
      unique case ($urandom_range(
          3
      ))
        0: record.payload = PayloadW'(40'hA5_5A00_1234);
        1: record.payload = PayloadW'(40'hA5_5A01_1235);
        2: record.payload = PayloadW'(40'h00_0000_0001);
        default: record.payload = PayloadW'(40'h12_3456_789A);
      endcase
      if (record.osd) record.confidence = '0;
    end else begin
      record.outcome = OUTCOME_FAIL;
      record.metric  = RecordMetricW'($urandom_range(500));
    end
    return record;
  endfunction

  // The write and rewrite tasks leave valid high, and the caller drops it before an idle cycle.
  // Two non-blocking writes of one signal in one time step land in source order in Verilator,
  // so a drop at the end of one call would cancel the raise at the start of the next.
  task automatic write_record(input bit half, input int unsigned index);
    sched_rbuf_wr_valid  <= 1'b1;
    sched_rbuf_wr_half   <= half;
    sched_rbuf_wr_index  <= CandW'(index);
    sched_rbuf_wr_record <= records[index];
    sched_dup_wr_cce     <= CceW'(cces[index]);
    @(posedge clk);
  endtask

  // An OSD rewrite of a FAIL record into an OSD pass, through the OSD queue's port.
  task automatic rewrite_record(input bit half, input int unsigned index);
    records[index].outcome    = OUTCOME_PASS;
    records[index].osd        = 1'b1;
    records[index].metric     = RecordMetricW'($urandom_range(900));
    records[index].confidence = '0;
    records[index].rnti_index = RntiIndexW'($urandom_range(1));
    records[index].rnti_value = 16'h1000 + 16'(records[index].rnti_index);
    records[index].payload    = PayloadW'(40'hA5_5A00_1234);
    osdq_rbuf_req_valid  <= 1'b1;
    osdq_rbuf_req_write  <= 1'b1;
    osdq_rbuf_req_half   <= half;
    osdq_rbuf_req_index  <= CandW'(index);
    osdq_rbuf_req_record <= records[index];
    do @(posedge clk); while (!osdq_rbuf_req_ready);
  endtask

  // Every record is written before the filter starts, as the scheduler does, so the filter's
  // requests are never refused here.
  task automatic run_job(input int unsigned job);
    int unsigned num_cand;
    bit half;
    bit enable;
    int unsigned expected_count;
    int unsigned cycles;
    result_record_t expected;
    result_record_t seen;

    num_cand = (job % 5 == 0) ? MaxCand : 1 + $urandom_range(MaxCand - 1);
    half = job[0];
    enable = ($urandom_range(7) != 0);
    for (int unsigned i = 0; i < num_cand; i++) records[i] = random_record(cces[i]);
    for (int unsigned i = 0; i < num_cand; i++) begin
      write_record(half, i);
      if ($urandom_range(3) == 0) begin
        sched_rbuf_wr_valid <= 1'b0;
        @(posedge clk);
      end
    end
    sched_rbuf_wr_valid <= 1'b0;
    for (int unsigned i = 0; i < num_cand; i++) begin
      if (records[i].outcome == OUTCOME_FAIL && $urandom_range(2) == 0) rewrite_record(half, i);
    end
    osdq_rbuf_req_valid   <= 1'b0;

    sched_dup_start_valid <= 1'b1;
    sched_dup_start       <= '{enable: enable, parity: half};
    @(posedge clk);
    sched_dup_start_valid <= 1'b0;
    cycles = 0;
    while (!dup_sched_done_valid) begin
      @(posedge clk);
      cycles++;
      if (cycles > Watchdog) $fatal(1, "tb_dup_filter: job %0d has no done", job);
    end

    expected_count = 0;
    for (int unsigned i = 0; i < num_cand; i++) begin
      expected = records[i];
      if (enable) begin
        for (int unsigned j = 0; j < num_cand; j++) begin
          if (beats(j, i)) begin
            expected.duplicate  = 1'b1;
            expected.kept_index = CandW'(j);
            break;
          end
        end
      end
      if (expected.duplicate) expected_count++;
      wr_rbuf_rd_valid <= 1'b1;
      wr_rbuf_rd_half  <= half;
      wr_rbuf_rd_index <= CandW'(i);
      @(posedge clk);
      wr_rbuf_rd_valid <= 1'b0;
      @(posedge clk);
      seen = result_record_t'(rbuf_wr_rd_data);
      if (seen !== expected) begin
        fail($sformatf(
             "job %0d record %0d: got dup %0b kept %0d, expected dup %0b kept %0d",
             job,
             i,
             seen.duplicate,
             seen.kept_index,
             expected.duplicate,
             expected.kept_index
             ));
      end
    end
    if (dup_sched_done_count != 8'(expected_count)) begin
      fail($sformatf("job %0d: count %0d, expected %0d", job, dup_sched_done_count, expected_count
           ));
    end
    removed_total += expected_count;
  endtask

  initial begin
    errors                = 0;
    removed_total         = 0;
    rst_n                 = 1'b0;
    sched_rbuf_wr_valid   = 1'b0;
    osdq_rbuf_req_valid   = 1'b0;
    sched_dup_start_valid = 1'b0;
    wr_rbuf_rd_valid      = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int unsigned job = 0; job < Jobs; job++) run_job(job);
    if (removed_total == 0) fail("no duplicate was removed");
    $display("tb_dup_filter: %0d jobs, %0d duplicates removed", Jobs, removed_total);
    if (errors != 0) $fatal(1, "tb_dup_filter: %0d errors", errors);
    $display("1 passed, 0 failed");
    $finish;
  end

endmodule
