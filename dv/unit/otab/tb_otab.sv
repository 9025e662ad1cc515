// Unit bench for the OSD table store against a reference array of the tables written.
module tb_otab;
  import rwb_pkg::*;

  localparam int unsigned TableW = $bits(osd_table_t);
  localparam int unsigned TableWords = (TableW + OsdTableWordW - 1) / OsdTableWordW;
  localparam int unsigned ImageW = TableWords * OsdTableWordW;
  localparam int unsigned Entries = OsdEntries / 2;
  localparam int unsigned WaitBound = 24;
  localparam int unsigned Watchdog = 100000;
  localparam int unsigned ErrorLimit = 50;

  typedef struct {
    osd_table_wr_t     dest;
    bit                known;
    logic [ImageW-1:0] image;
  } read_t;

  logic                              clk;
  logic                              rst_n;
  logic                              cc_otab_wr_valid;
  logic                              cc_otab_wr_ready;
  osd_table_wr_t                     cc_otab_wr_dest;
  osd_table_t                        cc_otab_wr;
  logic                              osd_otab_req_valid;
  logic                              osd_otab_req_ready;
  osd_table_wr_t                     osd_otab_req;
  logic                              otab_osd_word_valid;
  logic          [              3:0] otab_osd_word_index;
  logic          [OsdTableWordW-1:0] otab_osd_word;

  // DUT
  rwb_osd_table_store u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cc_otab_wr_valid   (cc_otab_wr_valid),
      .cc_otab_wr_ready   (cc_otab_wr_ready),
      .cc_otab_wr_dest    (cc_otab_wr_dest),
      .cc_otab_wr         (cc_otab_wr),
      .osd_otab_req_valid (osd_otab_req_valid),
      .osd_otab_req_ready (osd_otab_req_ready),
      .osd_otab_req       (osd_otab_req),
      .otab_osd_word_valid(otab_osd_word_valid),
      .otab_osd_word_index(otab_osd_word_index),
      .otab_osd_word      (otab_osd_word)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1.1765 clk = !clk;
  end

  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= ErrorLimit) $fatal(1, "tb_otab: stopped after %0d errors", errors);
  endfunction

  function automatic osd_table_t random_table();
    logic [ImageW-1:0] image;
    for (int unsigned word = 0; word < ImageW / 32; word++) image[32*word+:32] = $urandom();
    return osd_table_t'(image[TableW-1:0]);
  endfunction

  function automatic osd_table_wr_t random_dest();
    osd_table_wr_t dest;
    dest.entry  = OsdEntryW'($urandom_range(Entries - 1));
    dest.parity = 1'($urandom_range(1));
    return dest;
  endfunction

  // REFERENCE
  // An entry is known once its write handshake is seen. A reset in mid-write leaves that entry
  // unknown, because some of its words may be new and some old.
  logic          [ImageW-1:0] reference                                             [2] [Entries];
  bit                         known                                                 [2] [Entries];

  // SETTINGS
  int unsigned                write_gap;  // percent of cycles the writer holds back
  int unsigned                read_gap;
  bit                         writer_on;
  bit                         reader_on;
  bit                         reader_known_only;

  // WRITER
  int unsigned                writes_done;
  int unsigned                write_wait;
  int unsigned                write_wait_max;
  osd_table_wr_t              write_list                                            [$];

  initial begin
    cc_otab_wr_valid = 1'b0;
    cc_otab_wr_dest  = '0;
    cc_otab_wr       = '0;
    writes_done      = 0;
    write_wait_max   = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (cc_otab_wr_valid) known[cc_otab_wr_dest.parity][int'(cc_otab_wr_dest.entry)] = 1'b0;
      cc_otab_wr_valid <= 1'b0;
    end else begin
      if (cc_otab_wr_valid && cc_otab_wr_ready) begin
        reference[cc_otab_wr_dest.parity][int'(cc_otab_wr_dest.entry)] = ImageW'(cc_otab_wr);
        known[cc_otab_wr_dest.parity][int'(cc_otab_wr_dest.entry)] = 1'b1;
        writes_done++;
        if (write_wait > write_wait_max) write_wait_max = write_wait;
        cc_otab_wr_valid <= 1'b0;
      end else if (cc_otab_wr_valid) begin
        write_wait++;
      end
      if ((!cc_otab_wr_valid || cc_otab_wr_ready) && writer_on && $urandom_range(
              99
          ) >= write_gap) begin
        cc_otab_wr_valid <= 1'b1;
        cc_otab_wr_dest  <= (write_list.size() > 0) ? write_list.pop_front() : random_dest();
        cc_otab_wr       <= random_table();
        write_wait = 0;
      end
    end
  end

  // READER
  read_t         reads_open    [$];
  int unsigned   reads_done;
  int unsigned   words_checked;
  int unsigned   read_wait;
  int unsigned   read_wait_max;
  osd_table_wr_t read_list     [$];

  initial begin
    osd_otab_req_valid = 1'b0;
    osd_otab_req       = '0;
    reads_done         = 0;
    words_checked      = 0;
    read_wait_max      = 0;
  end

  function automatic osd_table_wr_t pick_read();
    osd_table_wr_t dest;
    if (read_list.size() > 0) return read_list.pop_front();
    for (int unsigned attempt = 0; attempt < 16; attempt++) begin
      dest = random_dest();
      if (!reader_known_only || known[dest.parity][int'(dest.entry)]) return dest;
    end
    return dest;
  endfunction

  always @(posedge clk) begin
    read_t read;
    if (!rst_n) begin
      osd_otab_req_valid <= 1'b0;
      reads_open.delete();
    end else begin
      if (osd_otab_req_valid && osd_otab_req_ready) begin
        read.dest  = osd_otab_req;
        read.known = known[osd_otab_req.parity][int'(osd_otab_req.entry)];
        read.image = reference[osd_otab_req.parity][int'(osd_otab_req.entry)];
        reads_open.push_back(read);
        if (read_wait > read_wait_max) read_wait_max = read_wait;
        osd_otab_req_valid <= 1'b0;
      end else if (osd_otab_req_valid) begin
        read_wait++;
      end
      if ((!osd_otab_req_valid || osd_otab_req_ready) && reader_on && $urandom_range(
              99
          ) >= read_gap) begin
        osd_otab_req_valid <= 1'b1;
        osd_otab_req       <= pick_read();
        read_wait = 0;
      end
    end
  end

  // WORD CHECK
  int unsigned word_expected;

  initial word_expected = 0;

  always @(posedge clk) begin
    logic [OsdTableWordW-1:0] expected;
    if (!rst_n) begin
      word_expected = 0;
    end else if (otab_osd_word_valid) begin
      if (reads_open.size() == 0) begin
        fail("table word with no read open");
      end else begin
        if (otab_osd_word_index != 4'(word_expected)) begin
          fail($sformatf("word index %0d, expected %0d", otab_osd_word_index, word_expected));
        end
        if (reads_open[0].known) begin
          expected = reads_open[0].image[OsdTableWordW*word_expected+:OsdTableWordW];
          if (otab_osd_word !== expected) begin
            fail($sformatf(
                 "entry %0d parity %0d word %0d: %h, expected %h",
                 reads_open[0].dest.entry,
                 reads_open[0].dest.parity,
                 word_expected,
                 otab_osd_word,
                 expected
                 ));
          end
          words_checked++;
        end
        word_expected++;
        if (word_expected == TableWords) begin
          void'(reads_open.pop_front());
          reads_done++;
          word_expected = 0;
        end
      end
    end
  end

  // SCENARIO HELPERS
  int unsigned passed;
  int unsigned failed;

  task automatic judge(input string name, input bit ok);
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $error("FAIL %s", name);
    end
  endtask

  task automatic wait_quiet();
    int unsigned waited;
    waited = 0;
    while ((cc_otab_wr_valid || osd_otab_req_valid || reads_open.size() > 0 ||
            write_list.size() > 0 || read_list.size() > 0) && waited < Watchdog) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    if (waited >= Watchdog) fail("traffic did not drain");
  endtask

  task automatic reset_block(input int unsigned cycles);
    #0.5 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.3 rst_n = 1'b1;
  endtask

  // SCENARIOS
  task automatic run_fill_and_read();
    int unsigned   start_errors;
    int unsigned   start_words;
    osd_table_wr_t dest;
    start_errors = errors;
    start_words = words_checked;
    write_gap = 0;
    read_gap = 0;
    for (int unsigned parity = 0; parity < 2; parity++) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        dest.entry  = OsdEntryW'(entry);
        dest.parity = 1'(parity);
        write_list.push_back(dest);
      end
    end
    writer_on = 1'b1;
    while (write_list.size() > 0) @(posedge clk);
    writer_on = 1'b0;
    wait_quiet();

    // Read back in the reverse order, so that neighbouring slots of the two parities meet.
    for (int parity = 1; parity >= 0; parity--) begin
      for (int entry = Entries - 1; entry >= 0; entry--) begin
        dest.entry  = OsdEntryW'(entry);
        dest.parity = 1'(parity);
        read_list.push_back(dest);
      end
    end
    reader_on = 1'b1;
    while (read_list.size() > 0) @(posedge clk);
    reader_on = 1'b0;
    wait_quiet();
    judge("every entry of both parities written and read back",
          errors == start_errors && words_checked - start_words == OsdEntries * TableWords);
  endtask

  task automatic run_contention();
    int unsigned start_errors;
    int unsigned start_writes;
    int unsigned start_reads;
    start_errors = errors;
    start_writes = writes_done;
    start_reads = reads_done;
    write_wait_max = 0;
    read_wait_max = 0;
    write_gap = 0;
    read_gap = 0;
    reader_known_only = 1'b1;
    writer_on = 1'b1;
    reader_on = 1'b1;
    repeat (3000) @(posedge clk);
    writer_on = 1'b0;
    reader_on = 1'b0;
    wait_quiet();
    $display("contention: %0d writes, %0d reads, longest waits %0d and %0d cycles",
             writes_done - start_writes, reads_done - start_reads, write_wait_max, read_wait_max);
    judge("both sides always waiting, neither starves",
          errors == start_errors && write_wait_max <= WaitBound && read_wait_max <= WaitBound &&
          writes_done - start_writes > 100 && reads_done - start_reads > 100);
  endtask

  task automatic run_random(input int unsigned cycles, input string name);
    int unsigned start_errors;
    int unsigned start_words;
    start_errors = errors;
    start_words = words_checked;
    write_gap = 70;
    read_gap = 60;
    reader_known_only = 1'b0;
    writer_on = 1'b1;
    reader_on = 1'b1;
    repeat (cycles) @(posedge clk);
    writer_on = 1'b0;
    reader_on = 1'b0;
    wait_quiet();
    judge(name, errors == start_errors && words_checked > start_words);
  endtask

  // A reset lands in a write and then in a read, and both sides ask in the first cycle after
  // the release.
  task automatic run_reset();
    int unsigned   start_errors;
    int unsigned   start_reads;
    int unsigned   start_writes;
    osd_table_wr_t dest;
    start_errors = errors;
    write_gap = 0;
    read_gap = 0;
    reader_known_only = 1'b1;

    writer_on = 1'b1;
    while (!cc_otab_wr_valid) @(posedge clk);
    writer_on = 1'b0;
    repeat (5) @(posedge clk);
    reset_block(3);
    if (cc_otab_wr_ready || osd_otab_req_ready) fail("ready high right after reset");

    start_reads = reads_done;
    reader_on   = 1'b1;
    while (!osd_otab_req_valid) @(posedge clk);
    reader_on = 1'b0;
    repeat (6) @(posedge clk);
    reset_block(2);

    // Both ask for one entry in the first cycle, and the read must see the new table.
    start_reads = reads_done;
    start_writes = writes_done;
    dest.entry = OsdEntryW'(7);
    dest.parity = 1'b1;
    cc_otab_wr_valid = 1'b1;
    cc_otab_wr_dest = dest;
    cc_otab_wr = random_table();
    osd_otab_req_valid = 1'b1;
    osd_otab_req = dest;
    write_wait = 0;
    read_wait = 0;
    wait_quiet();
    judge(
        "reset in a write and in a read, then an access in the first cycle",
        errors == start_errors && reads_done == start_reads + 1 && writes_done == start_writes + 1);
  endtask

  // SEQUENCE
  initial begin
    rst_n             = 1'b1;
    cycle             = 0;
    errors            = 0;
    passed            = 0;
    failed            = 0;
    write_gap         = 0;
    read_gap          = 0;
    writer_on         = 1'b0;
    reader_on         = 1'b0;
    reader_known_only = 1'b1;
    foreach (known[parity, entry]) known[parity][entry] = 1'b0;
    #0.2 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;

    run_fill_and_read();
    run_contention();
    run_random(20000, "random writes and reads with gaps");
    run_reset();
    run_random(5000, "random traffic after the resets");

    $display("cycles %0d, writes %0d, reads %0d, words checked %0d, errors %0d", cycle,
             writes_done, reads_done, words_checked, errors);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || errors != 0) $fatal(1, "tb_otab: %0d checks failed", failed);
    $finish;
  end

endmodule
