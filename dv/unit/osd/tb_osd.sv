// Unit bench of the OSD engine against the reference model's attempts.
module tb_osd;
  import rwb_pkg::*;

  localparam int unsigned WordW = 256;
  localparam int unsigned TableWords = ($bits(osd_table_t) + WordW - 1) / WordW;
  localparam int unsigned StallLimit = 50_000;

  class osd_case;
    string name;
    int dci_size;
    int al_log2;
    int n_log2;
    int message_bits;
    osd_table_t table_value;
    logic [LlrW-1:0] llr[$];
    int threshold;
    int floor;
    logic [MaxRnti-1:0] attempt_mask;
    logic [RntiW-1:0] rnti[MaxRnti];
    int total;
    int pivot_row[$];
    int pivot_column[$];
    osd_rnti_result_t expected[$];
  endclass

  logic                                          clk;
  logic                                          rst_n;

  // DUT PORTS
  osd_accept_t      [  OsdClasses-1:0]           regs_osd_accept;
  logic                                          rr_osd_llr_valid;
  logic             [LlrWordAddrW-1:0]           rr_osd_llr_addr;
  logic             [       Lanes-1:0][LlrW-1:0] rr_osd_llr_data;
  logic                                          sched_osd_start_valid;
  logic                                          sched_osd_start_ready;
  osd_start_t                                    sched_osd_start;
  logic                                          sched_osd_start_parity;
  logic                                          sched_osd_flush_valid;
  logic                                          osd_sched_rnti_valid;
  osd_rnti_result_t                              osd_sched_rnti;
  logic                                          osd_sched_done_valid;
  logic                                          osd_otab_req_valid;
  logic                                          osd_otab_req_ready;
  osd_table_wr_t                                 osd_otab_req;
  logic                                          otab_osd_word_valid;
  logic             [             3:0]           otab_osd_word_index;
  logic             [       WordW-1:0]           otab_osd_word;

  // BENCH STATE
  osd_case                                       cases                  [$];
  osd_table_wr_t                                 table_key;
  osd_table_t                                    table_served;
  int unsigned                                   cycle;
  int unsigned                                   progress_cycle;
  int unsigned                                   failures;
  int unsigned                                   case_failures;
  int unsigned                                   passed_cases;
  int unsigned                                   failed_cases;
  int unsigned                                   worst_margin;
  int unsigned                                   most_cycles;
  string                                         vector_path;
  string                                         unit_dir;
  bit                                            flush_on_start;

  rwb_osd u_dut (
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
      .otab_osd_word         (otab_osd_word)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle - progress_cycle > StallLimit) begin
      $fatal(1, "watchdog: no case finished for %0d cycles", StallLimit);
    end
  end

  function automatic void fail(string message);
    $error("%s", message);
    failures++;
    case_failures++;
  endfunction

  // TABLE STORE
  // The store answers a request with the words in index order after a short random delay. The
  // key is checked against the attempt's entry and parity.
  initial begin
    osd_otab_req_ready  = 1'b0;
    otab_osd_word_valid = 1'b0;
    otab_osd_word_index = '0;
    otab_osd_word       = 'x;
    forever begin
      @(posedge clk);
      osd_otab_req_ready <= 1'b0;
      if (osd_otab_req_valid && osd_otab_req_ready) begin
        logic [TableWords*WordW-1:0] padded;
        if (osd_otab_req !== table_key) begin
          fail($sformatf("table request %p, expected %p", osd_otab_req, table_key));
        end
        padded = '0;
        padded[$bits(osd_table_t)-1:0] = table_served;
        repeat ($urandom_range(2)) @(posedge clk);
        for (int word = 0; word < TableWords; word++) begin
          otab_osd_word_valid <= 1'b1;
          otab_osd_word_index <= 4'(word);
          otab_osd_word       <= padded[word*WordW+:WordW];
          @(posedge clk);
        end
        otab_osd_word_valid <= 1'b0;
        otab_osd_word       <= 'x;
      end else if (osd_otab_req_valid && rst_n) begin
        osd_otab_req_ready <= ($urandom_range(2) != 0);
      end
    end
  end

  // FIRST PASS MONITOR
  int pivot_seen;
  int pivot_errors;
  osd_case pivot_case;
  always @(posedge clk) begin
    if (rst_n && u_dut.bas_scr_pivot_valid && pivot_case != null) begin
      if (pivot_seen >= pivot_case.pivot_row.size()) begin
        pivot_errors++;
      end else if ((int'(u_dut.bas_scr_pivot_row) != pivot_case.pivot_row[pivot_seen]) ||
                   (int'(u_dut.bas_scr_pos) != pivot_case.pivot_column[pivot_seen])) begin
        if (pivot_errors == 0) begin
          $display("%s: pivot %0d is row %0d column %0d, model row %0d column %0d",
                   pivot_case.name, pivot_seen, u_dut.bas_scr_pivot_row, u_dut.bas_scr_pos,
                   pivot_case.pivot_row[pivot_seen], pivot_case.pivot_column[pivot_seen]);
        end
        pivot_errors++;
      end
      pivot_seen++;
    end
  end

  // THROUGHPUT MONITOR
  // Both passes must take one column a cycle: the first pass asks for a rank every cycle until it
  // stops, and the second pass streams N columns a RNTI.
  localparam int unsigned StateLoad = 1;
  localparam int unsigned StateBasis = 2;
  localparam int unsigned StateStream = 5;
  localparam int unsigned StateWait = 6;
  int unsigned basis_cycles;
  int unsigned basis_requests;
  int unsigned stream_cycles;
  int unsigned stream_columns;
  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(u_dut.state_q) == StateBasis) basis_cycles++;
      if (u_dut.osd_sort_rank_req_valid) basis_requests++;
      if (int'(u_dut.state_q) == StateStream) stream_cycles++;
      if (u_dut.bas_scr_column_valid) stream_columns++;
    end
  end

  // VECTOR FILE
  task automatic expect_word(int fd, string keyword);
    string word;
    int values;
    values = $fscanf(fd, " %s", word);
    if (values != 1 || word != keyword) begin
      $fatal(1, "vector file: expected %s, found %s", keyword, word);
    end
  endtask

  task automatic read_cases(string path);
    int fd;
    string word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      osd_case item;
      int values;
      int count;
      int field[8];
      logic [63:0] value;
      values = $fscanf(fd, " %s", word);
      if (values != 1) $fatal(1, "vector file ends without done");
      if (word == "done") break;
      if (word != "attempt") $fatal(1, "vector file: expected attempt, found %s", word);
      item = new();
      item.table_value = '0;
      values = $fscanf(
          fd,
          " %s %d %d %d %d",
          item.name,
          item.dci_size,
          item.al_log2,
          item.n_log2,
          item.message_bits
      );
      if (values != 5) $fatal(1, "vector file: bad attempt line");

      expect_word(fd, "params");
      values = $fscanf(
          fd,
          " %h %d %d %d %d %d %d %d",
          value,
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          field[6]
      );
      if (values != 8) $fatal(1, "%s: bad params line", item.name);
      item.table_value.params.crc_offset = CrcW'(value);
      item.table_value.params.rm_mode    = rm_mode_e'(field[0]);
      item.table_value.params.n_log2     = NLog2W'(field[1]);
      item.table_value.params.e          = EW'(field[2]);
      item.table_value.params.k          = KW'(field[3]);
      item.table_value.params.a_padded   = SizeW'(field[4]);
      item.table_value.params.dci_size   = SizeW'(field[5]);
      item.table_value.params.al_log2    = AlW'(field[6]);

      expect_word(fd, "info");
      values = $fscanf(fd, " %d", count);
      if (values != 1 || count > OsdMaxK) $fatal(1, "%s: bad info line", item.name);
      for (int entry = 0; entry < count; entry++) begin
        values = $fscanf(fd, " %d %d %d", field[0], field[1], field[2]);
        if (values != 3) $fatal(1, "%s: bad info entry", item.name);
        item.table_value.info_pos[entry]        = PosW'(field[0]);
        item.table_value.info_kind[entry].kind  = pos_kind_e'(field[1]);
        item.table_value.info_kind[entry].index = 8'(field[2]);
      end

      expect_word(fd, "crc_rows");
      values = $fscanf(fd, " %d", count);
      if (values != 1 || count != OsdCrcRows) $fatal(1, "%s: bad crc_rows line", item.name);
      for (int row = 0; row < OsdCrcRows; row++) begin
        values = $fscanf(fd, " %h", value);
        if (values != 1) $fatal(1, "%s: bad CRC row", item.name);
        item.table_value.crc_rows[row] = OsdMaxA'(value);
      end

      expect_word(fd, "llr");
      values = $fscanf(fd, " %d", count);
      if (values != 1 || count != (1 << item.n_log2)) $fatal(1, "%s: bad llr line", item.name);
      for (int position = 0; position < count; position++) begin
        values = $fscanf(fd, " %h", value);
        if (values != 1) $fatal(1, "%s: bad LLR", item.name);
        item.llr.push_back(LlrW'(value));
      end

      expect_word(fd, "start");
      values = $fscanf(fd, " %d %d %h", item.threshold, item.floor, value);
      if (values != 3) $fatal(1, "%s: bad start line", item.name);
      item.attempt_mask = MaxRnti'(value);
      for (int r = 0; r < MaxRnti; r++) begin
        values = $fscanf(fd, " %h", value);
        if (values != 1) $fatal(1, "%s: bad RNTI", item.name);
        item.rnti[r] = RntiW'(value);
      end

      expect_word(fd, "total");
      values = $fscanf(fd, " %d", item.total);
      if (values != 1) $fatal(1, "%s: bad total line", item.name);

      expect_word(fd, "sorted");
      values = $fscanf(fd, " %d", count);
      if (values != 1) $fatal(1, "%s: bad sorted line", item.name);
      for (int rank = 0; rank < count; rank++) begin
        values = $fscanf(fd, " %d", field[0]);
        if (values != 1) $fatal(1, "%s: bad sorted entry", item.name);
      end

      expect_word(fd, "pivots");
      values = $fscanf(fd, " %d", count);
      if (values != 1) $fatal(1, "%s: bad pivots line", item.name);
      for (int pivot = 0; pivot < count; pivot++) begin
        values = $fscanf(fd, " %d %d", field[0], field[1]);
        if (values != 2) $fatal(1, "%s: bad pivot", item.name);
        item.pivot_row.push_back(field[0]);
        item.pivot_column.push_back(field[1]);
      end

      for (int r = 0; r < MaxRnti; r++) begin
        osd_rnti_result_t result;
        if (!item.attempt_mask[r]) continue;
        expect_word(fd, "result");
        values = $fscanf(fd, " %d %d %d %h %d %d", field[0], field[1], field[2], value, field[3],
                         field[4]);
        if (values != 6) $fatal(1, "%s: bad result line", item.name);
        result.rnti_index = RntiIndexW'(field[0]);
        result.pass       = field[1][0];
        result.score      = ScoreW'(field[2]);
        result.payload    = OsdMaxA'(value);
        item.expected.push_back(result);
      end
      expect_word(fd, "end");
      cases.push_back(item);
    end
    $fclose(fd);
  endtask

  // TRANSFORM CHECK
  // With the model's pivots, R * G_(b_p) must be the unit vector of row p for every pivot, which
  // fixes R on the message rows, and the rows from M_b up stay those of the identity.
  function automatic logic [OsdMsgW-1:0] generator_column(osd_case item, int column);
    logic [OsdMsgW-1:0] result;
    result = '0;
    for (int entry = 0; entry < int'(item.table_value.params.k); entry++) begin
      int position;
      int index;
      position = int'(item.table_value.info_pos[entry]);
      index = int'(item.table_value.info_kind[entry].index);
      if ((position & column) != column) continue;
      case (item.table_value.info_kind[entry].kind)
        POS_PAYLOAD: result[index] = result[index] ^ 1'b1;
        POS_CRC: begin
          if (index < OsdCrcRows) begin
            for (int k = 0; k < item.dci_size; k++) begin
              result[k] = result[k] ^ item.table_value.crc_rows[index][k];
            end
          end else begin
            result[item.dci_size+index-OsdCrcRows] = result[item.dci_size+index-OsdCrcRows] ^ 1'b1;
          end
        end
        default: ;
      endcase
    end
    return result;
  endfunction

  function automatic void check_transform(osd_case item);
    logic [OsdMsgW-1:0][OsdMsgW-1:0] transform;
    transform = u_dut.bas_scr_transform;
    for (int pivot = 0; pivot < item.pivot_row.size(); pivot++) begin
      logic [OsdMsgW-1:0] column;
      logic [OsdMsgW-1:0] product;
      column = generator_column(item, item.pivot_column[pivot]);
      for (int row = 0; row < OsdMsgW; row++) product[row] = ^(transform[row] & column);
      if (product != (OsdMsgW'(1) << item.pivot_row[pivot])) begin
        fail($sformatf(
             "%s: R * G_%0d is %h, pivot row %0d",
             item.name,
             item.pivot_column[pivot],
             product,
             item.pivot_row[pivot]
             ));
        return;
      end
    end
    for (int row = item.message_bits; row < OsdMsgW; row++) begin
      if (transform[row] != (OsdMsgW'(1) << row)) begin
        fail($sformatf("%s: transform row %0d is %h", item.name, row, transform[row]));
        return;
      end
    end
  endfunction

  // DRIVERS
  task automatic write_llrs(osd_case item);
    for (int word = 0; word < (1 << item.n_log2) / Lanes; word++) begin
      while ($urandom_range(
          3
      ) == 0) begin
        rr_osd_llr_valid <= 1'b0;
        rr_osd_llr_data  <= 'x;
        @(posedge clk);
      end
      rr_osd_llr_valid <= 1'b1;
      rr_osd_llr_addr  <= LlrWordAddrW'(word);
      for (int lane = 0; lane < Lanes; lane++) rr_osd_llr_data[lane] <= item.llr[Lanes*word+lane];
      @(posedge clk);
    end
    rr_osd_llr_valid <= 1'b0;
    rr_osd_llr_data  <= 'x;
  endtask

  // ACCEPTANCE TABLE
  // The case's threshold and floor sit in the entry of its class, 2 log2(AL) + (A > 40). Every
  // other entry holds their complements, which turn most outcomes around if the wrong entry is
  // taken.
  function automatic osd_accept_t decoy(osd_case item);
    return '{threshold: ~OsdThresholdW'(item.threshold), floor: ~OsdFloorW'(item.floor)};
  endfunction

  task automatic load_accept(osd_case item);
    int unsigned own;
    own = 2 * item.al_log2 + ((item.dci_size > 40) ? 1 : 0);
    for (int unsigned c = 0; c < OsdClasses; c++) begin
      regs_osd_accept[c] <= (c == own) ?
          '{threshold: OsdThresholdW'(item.threshold), floor: OsdFloorW'(item.floor)} : decoy(item);
    end
  endtask

  // A write in mid-attempt must not reach the attempt once its entry is taken.
  task automatic scramble_accept(osd_case item);
    for (int unsigned c = 0; c < OsdClasses; c++) regs_osd_accept[c] <= decoy(item);
  endtask

  task automatic start_attempt(osd_case item, output int unsigned start);
    osd_start_t request;
    load_accept(item);
    for (int r = 0; r < MaxRnti; r++) request.rnti[r] = item.rnti[r];
    request.rnti_mask = item.attempt_mask;
    request.entry     = OsdEntryW'($urandom_range(OsdEntries / 2 - 1));
    table_key.entry   = request.entry;
    table_key.parity  = 1'($urandom_range(1));
    table_served      = item.table_value;
    while ($urandom_range(2) == 0) @(posedge clk);

    // A flush in the cycle of the start must not touch the new attempt.
    if (flush_on_start) begin
      while (!sched_osd_start_ready) @(posedge clk);
      sched_osd_flush_valid <= 1'b1;
    end
    sched_osd_start_valid  <= 1'b1;
    sched_osd_start        <= request;
    sched_osd_start_parity <= table_key.parity;
    do @(posedge clk); while (!sched_osd_start_ready);
    start = cycle;
    sched_osd_flush_valid  <= 1'b0;
    sched_osd_start_valid  <= 1'b0;
    sched_osd_start        <= 'x;
    sched_osd_start_parity <= 1'bx;
  endtask

  // ONE ATTEMPT
  // A flushed attempt must report nothing after the flush, and the same attempt then runs again
  // in full.
  task automatic run_case(int number, int flush_state);
    osd_case item;
    int unsigned start;
    int unsigned bound;
    int unsigned flush_cycle;
    int results;
    bit done;
    bit checked;
    item = cases[number];
    case_failures = 0;
    write_llrs(item);

    if (flush_state > 0) begin
      start_attempt(item, start);
      while (int'(u_dut.state_q) != flush_state) @(posedge clk);
      repeat ($urandom_range(20)) @(posedge clk);
      sched_osd_flush_valid <= 1'b1;
      @(posedge clk);
      sched_osd_flush_valid <= 1'b0;
      flush_cycle = cycle;
      repeat (50) begin
        @(posedge clk);
        if (osd_sched_rnti_valid || osd_sched_done_valid) begin
          fail($sformatf("%s: output after the flush", item.name));
        end
      end
      $display("case %0d %s: flushed in state %0d, %0d cycles after the start", number, item.name,
               flush_state, flush_cycle - start);
    end

    pivot_case     = item;
    pivot_seen     = 0;
    pivot_errors   = 0;
    basis_cycles   = 0;
    basis_requests = 0;
    stream_cycles  = 0;
    stream_columns = 0;
    start_attempt(item, start);
    results = 0;
    done    = 1'b0;
    checked = 1'b0;
    while (!done) begin
      @(posedge clk);
      if (!checked && (int'(u_dut.state_q) inside {StateStream, StateWait})) begin
        check_transform(item);
        checked = 1'b1;
      end
      if (osd_sched_rnti_valid) begin
        if (results == 0) scramble_accept(item);
        if (results >= item.expected.size()) begin
          fail($sformatf("%s: extra result %p", item.name, osd_sched_rnti));
        end else begin
          osd_rnti_result_t expected;
          expected = item.expected[results];
          if (osd_sched_rnti !== expected) begin
            fail($sformatf(
                 "%s: RNTI %0d result pass %0b score %0d payload %h, model RNTI %0d pass %0b score %0d payload %h",
                 item.name,
                 osd_sched_rnti.rnti_index,
                 osd_sched_rnti.pass,
                 osd_sched_rnti.score,
                 osd_sched_rnti.payload,
                 expected.rnti_index,
                 expected.pass,
                 expected.score,
                 expected.payload
                 ));
          end
        end
        results++;
      end
      if (osd_sched_done_valid) done = 1'b1;
    end
    if (results != item.expected.size()) begin
      fail($sformatf("%s: %0d results, model %0d", item.name, results, item.expected.size()));
    end
    if (!checked && item.expected.size() != 0)
      fail($sformatf("%s: transform not checked", item.name));
    if (pivot_errors != 0 || pivot_seen != item.pivot_row.size()) begin
      fail($sformatf(
           "%s: %0d pivots with %0d mismatches, model %0d",
           item.name,
           pivot_seen,
           pivot_errors,
           item.pivot_row.size()
           ));
    end
    pivot_case = null;
    if (basis_cycles > basis_requests + 1) begin
      fail($sformatf(
           "%s: first pass took %0d cycles for %0d columns", item.name, basis_cycles, basis_requests
           ));
    end
    if ((stream_cycles != item.expected.size() * (1 << item.n_log2)) ||
        (stream_columns != stream_cycles)) begin
      fail($sformatf(
           "%s: second pass took %0d cycles for %0d columns",
           item.name,
           stream_cycles,
           stream_columns
           ));
    end

    bound = 256 + 2 * (1 << item.n_log2) + item.expected.size() * ((1 << item.n_log2) + 64);
    if (cycle - start > bound) begin
      fail($sformatf("%s: %0d cycles, bound %0d", item.name, cycle - start, bound));
    end else if (bound - (cycle - start) < worst_margin) begin
      worst_margin = bound - (cycle - start);
    end
    if (cycle - start > most_cycles) most_cycles = cycle - start;

    if (case_failures == 0) passed_cases++;
    else failed_cases++;
    progress_cycle = cycle;
    $display("case %0d %s: N=%0d A=%0d R=%0d first pass %0d columns, cycles=%0d bound=%0d %s",
             number, item.name, 1 << item.n_log2, item.dci_size, item.expected.size(),
             basis_requests, cycle - start, bound, (case_failures == 0) ? "ok" : "FAILED");
  endtask

  // Reset in mid-attempt. The start that follows is driven in the first cycle after release, and
  // ready must hold it off until the block is out of reset.
  task automatic reset_midway(osd_case item);
    int unsigned start;
    write_llrs(item);
    start_attempt(item, start);
    repeat ($urandom_range(300, 20)) @(posedge clk);
    rst_n <= 1'b0;
    sched_osd_start_valid <= 1'b0;
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b1;
    if (sched_osd_start_ready) fail("start ready in the first cycle after reset");
    repeat (12) @(posedge clk);
    if (osd_sched_rnti_valid || osd_sched_done_valid) fail("output after reset");
  endtask

  // MAIN
  initial begin
    int seed;
    int reset_case;
    rst_n = 1'b1;
    #0.1 rst_n = 1'b0;
    cycle                  = 0;
    progress_cycle         = 0;
    failures               = 0;
    passed_cases           = 0;
    failed_cases           = 0;
    worst_margin           = '1;
    most_cycles            = 0;
    pivot_case             = null;
    rr_osd_llr_valid       = 1'b0;
    rr_osd_llr_addr        = '0;
    rr_osd_llr_data        = 'x;
    sched_osd_start_valid  = 1'b0;
    sched_osd_start        = 'x;
    sched_osd_start_parity = 1'bx;
    sched_osd_flush_valid  = 1'b0;
    flush_on_start         = 1'b0;

    if (!$value$plusargs("vectors=%s", vector_path)) begin
      if (!$value$plusargs("unit_dir=%s", unit_dir)) $fatal(1, "tb_osd: no +unit_dir or +vectors");
      vector_path = {unit_dir, "/osd_vectors.txt"};
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$test$plusargs("no_gen")) begin
      if ($system(
              $sformatf("python3 dv/unit/osd/gen_osd.py --out %s --seed %0d", vector_path, seed)
          ) != 0) begin
        $fatal(1, "vector generator failed");
      end
    end
    read_cases(vector_path);
    $display("tb_osd: %0d attempts from %s", cases.size(), vector_path);

    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;

    // Flushes fall in the load, the first pass and the second pass of three attempts.
    reset_case = (2 * cases.size()) / 3;
    for (int number = 0; number < cases.size(); number++) begin
      int flush_state;
      flush_state = 0;
      if (number == cases.size() / 4) flush_state = StateLoad;
      if (number == cases.size() / 3) flush_state = StateBasis;
      if (number == cases.size() / 2) flush_state = StateStream;
      if (number == reset_case) reset_midway(cases[number]);
      flush_on_start = (number == cases.size() / 5);
      run_case(number, flush_state);
    end

    repeat (10) @(posedge clk);
    $display("PERF osd_most_cycles=%0d osd_least_margin=%0d", most_cycles, worst_margin);
    if (failures != 0) $error("tb_osd: %0d mismatches", failures);
    $display("%0d passed, %0d failed", passed_cases, failed_cases);
    $finish;
  end

endmodule
