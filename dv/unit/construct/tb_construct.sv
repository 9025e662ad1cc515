// Unit bench for code construction and rate recovery against vectors from construct_vectors.py.
module tb_construct;
  import rwb_pkg::*;

  localparam int unsigned STALL_PERCENT = 30;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned BUILD_LIMIT = 1000;  // one decode takes longer
  localparam int unsigned RESET_AT = 60;
  localparam int unsigned EntryW = $bits(pos_entry_t);
  localparam int unsigned WordW = Lanes * LlrW;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1.1765 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_construct: watchdog expired");
  end

  // DEVICES
  logic sched_cc_req_valid;
  logic sched_cc_req_ready;
  construct_req_t sched_cc_req;
  logic cc_sched_done_valid;
  construct_done_t cc_sched_done;
  logic dec_cc_map_req_valid;
  logic [SlotW-1:0] dec_cc_map_req_slot;
  logic [PosW-1:0] dec_cc_map_req_pos;
  logic cc_dec_map_valid;
  pos_entry_t cc_dec_map;
  logic dec_cc_row_req_valid;
  logic [SlotW-1:0] dec_cc_row_req_slot;
  logic [KW-1:0] dec_cc_row_req_index;
  logic cc_dec_row_valid;
  logic [CrcW-1:0] cc_dec_row;

  logic sched_rr_req_valid;
  logic sched_rr_req_ready;
  recover_req_t sched_rr_req;
  logic sbuf_rr_valid;
  logic sbuf_rr_ready;
  logic [SoftWordW-1:0] sbuf_rr_data;
  logic sbuf_rr_last;
  logic rr_dec_llr_valid;
  logic rr_dec_llr_half;
  logic [LlrWordAddrW-1:0] rr_dec_llr_addr;
  logic [Lanes-1:0][LlrW-1:0] rr_dec_llr_data;
  logic rr_osd_llr_valid;
  logic [LlrWordAddrW-1:0] rr_osd_llr_addr;
  logic [Lanes-1:0][LlrW-1:0] rr_osd_llr_data;
  logic rr_sched_done_valid;
  logic rr_sched_done_half;

  rwb_code_construct u_code_construct (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sched_cc_req_valid  (sched_cc_req_valid),
      .sched_cc_req_ready  (sched_cc_req_ready),
      .sched_cc_req        (sched_cc_req),
      .cc_sched_done_valid (cc_sched_done_valid),
      .cc_sched_done       (cc_sched_done),
      .dec_cc_map_req_valid(dec_cc_map_req_valid),
      .dec_cc_map_req_slot (dec_cc_map_req_slot),
      .dec_cc_map_req_pos  (dec_cc_map_req_pos),
      .cc_dec_map_valid    (cc_dec_map_valid),
      .cc_dec_map          (cc_dec_map),
      .dec_cc_row_req_valid(dec_cc_row_req_valid),
      .dec_cc_row_req_slot (dec_cc_row_req_slot),
      .dec_cc_row_req_index(dec_cc_row_req_index),
      .cc_dec_row_valid    (cc_dec_row_valid),
      .cc_dec_row          (cc_dec_row)
  );

  rwb_rate_recovery u_rate_recovery (
      .clk                (clk),
      .rst_n              (rst_n),
      .sched_rr_req_valid (sched_rr_req_valid),
      .sched_rr_req_ready (sched_rr_req_ready),
      .sched_rr_req       (sched_rr_req),
      .sbuf_rr_valid      (sbuf_rr_valid),
      .sbuf_rr_ready      (sbuf_rr_ready),
      .sbuf_rr_data       (sbuf_rr_data),
      .sbuf_rr_last       (sbuf_rr_last),
      .rr_dec_llr_valid   (rr_dec_llr_valid),
      .rr_dec_llr_half    (rr_dec_llr_half),
      .rr_dec_llr_addr    (rr_dec_llr_addr),
      .rr_dec_llr_data    (rr_dec_llr_data),
      .rr_osd_llr_valid   (rr_osd_llr_valid),
      .rr_osd_llr_addr    (rr_osd_llr_addr),
      .rr_osd_llr_data    (rr_osd_llr_data),
      .rr_sched_done_valid(rr_sched_done_valid),
      .rr_sched_done_half (rr_sched_done_half)
  );

  // VECTORS
  class construct_vector;
    int dci_size;
    int al_log2;
    int a_padded;
    int k;
    int e;
    int n_log2;
    int rm_mode;
    logic [CrcW-1:0] offset;
    logic [EntryW-1:0] map[$];
    logic [CrcW-1:0] rows[$];
  endclass

  class recover_vector;
    int dci_size;
    int al_log2;
    int half;
    int e;
    int n_log2;
    int rm_mode;
    int beats;
    logic [SoftWordW-1:0] data[$];
    logic [WordW-1:0] words[$];
  endclass

  construct_vector construct_cases[$];
  recover_vector   recover_cases  [$];

  task automatic load_vectors();
    string folder;
    string python;
    int seed;
    int fd;
    int count;
    int kind;
    int index;
    int status;

    if (!$value$plusargs("vectors=%s", folder)) folder = "build/unit/construct/vectors";
    if (!$value$plusargs("python=%s", python)) python = "python3";
    if (!$value$plusargs("vector_seed=%d", seed)) seed = 1;
    status = $system(
        $sformatf("%s dv/unit/construct/construct_vectors.py %s --seed %0d", python, folder, seed));
    if (status != 0) $fatal(1, "tb_construct: vector script failed with %0d", status);

    fd = $fopen({folder, "/construct.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_construct: no construct.txt in %s", folder);
    status = $fscanf(fd, "%d", count);
    repeat (count) begin
      construct_vector vector = new();
      status = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %h",
          vector.dci_size,
          vector.al_log2,
          vector.a_padded,
          vector.k,
          vector.e,
          vector.n_log2,
          vector.rm_mode,
          vector.offset
      );
      repeat (1 << vector.n_log2) begin
        status = $fscanf(fd, "%d %d", kind, index);
        vector.map.push_back({2'(kind), 8'(index)});
      end
      repeat (vector.a_padded) begin
        logic [CrcW-1:0] row;
        status = $fscanf(fd, "%h", row);
        vector.rows.push_back(row);
      end
      construct_cases.push_back(vector);
    end
    $fclose(fd);

    fd = $fopen({folder, "/recover.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_construct: no recover.txt in %s", folder);
    status = $fscanf(fd, "%d", count);
    repeat (count) begin
      recover_vector vector = new();
      status = $fscanf(
          fd,
          "%d %d %d %d %d %d %d",
          vector.dci_size,
          vector.al_log2,
          vector.half,
          vector.e,
          vector.n_log2,
          vector.rm_mode,
          vector.beats
      );
      repeat (vector.beats) begin
        logic [SoftWordW-1:0] beat;
        status = $fscanf(fd, "%h", beat);
        vector.data.push_back(beat);
      end
      repeat ((1 << vector.n_log2) / Lanes) begin
        logic [WordW-1:0] word;
        status = $fscanf(fd, "%h", word);
        vector.words.push_back(word);
      end
      recover_cases.push_back(vector);
    end
    $fclose(fd);
    if (construct_cases.size() == 0 || recover_cases.size() == 0) begin
      $fatal(1, "tb_construct: empty vector files");
    end
  endtask

  // RESULTS
  int unsigned passed;
  int unsigned failed;

  task automatic judge(input string name, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s failed", name);
    end
  endtask

  // READ PORT MONITORS
  // Each request pushes its expected answer, and the answer must arrive in the next cycle.
  logic [EntryW-1:0] map_expected[$];
  logic [CrcW-1:0] row_expected[$];
  int unsigned map_errors;
  int unsigned row_errors;

  always @(posedge clk) begin
    if (rst_n && cc_dec_map_valid) begin
      if (map_expected.size() == 0) begin
        map_errors++;
      end else if (EntryW'(cc_dec_map) !== map_expected.pop_front()) begin
        map_errors++;
      end
    end
    if (rst_n && cc_dec_row_valid) begin
      if (row_expected.size() == 0) begin
        row_errors++;
      end else if (cc_dec_row !== row_expected.pop_front()) begin
        row_errors++;
      end
    end
  end

  // CONSTRUCTION
  int unsigned build_cycles[$];

  task automatic build(input construct_vector vector, input int slot, output bit ok);
    longint unsigned start;

    sched_cc_req_valid <= 1'b1;
    sched_cc_req <= '{
        al_log2: AlW'(vector.al_log2),
        dci_size: SizeW'(vector.dci_size),
        slot: SlotW'(slot)
    };
    do @(posedge clk); while (!sched_cc_req_ready);
    start = cycle;
    sched_cc_req_valid <= 1'b0;
    do @(posedge clk); while (!cc_sched_done_valid);
    build_cycles.push_back(int'(cycle - start));

    ok = (cc_sched_done.slot == SlotW'(slot)) &&
        (cc_sched_done.params.dci_size == SizeW'(vector.dci_size)) &&
        (cc_sched_done.params.al_log2 == AlW'(vector.al_log2)) &&
        (cc_sched_done.params.a_padded == SizeW'(vector.a_padded)) &&
        (cc_sched_done.params.k == KW'(vector.k)) && (cc_sched_done.params.e == EW'(vector.e)) &&
        (cc_sched_done.params.n_log2 == NLog2W'(vector.n_log2)) &&
        (cc_sched_done.params.rm_mode == rm_mode_e'(vector.rm_mode)) &&
        (cc_sched_done.params.crc_offset == vector.offset);
    @(posedge clk);
    ok = ok && !cc_sched_done_valid;
  endtask

  task automatic read_slot(input construct_vector vector, input int slot, input bit stalls,
                           output bit ok);
    int unsigned map_errors_before;
    int unsigned row_errors_before;

    map_errors_before = map_errors;
    row_errors_before = row_errors;
    fork
      begin
        for (int position = 0; position < vector.map.size(); position++) begin
          while (stalls && ($urandom_range(
              99
          ) < STALL_PERCENT)) begin
            dec_cc_map_req_valid <= 1'b0;
            @(posedge clk);
          end
          dec_cc_map_req_valid <= 1'b1;
          dec_cc_map_req_slot  <= SlotW'(slot);
          dec_cc_map_req_pos   <= PosW'(position);
          map_expected.push_back(vector.map[position]);
          @(posedge clk);
        end
        dec_cc_map_req_valid <= 1'b0;
      end
      begin
        for (int index = 0; index < vector.rows.size(); index++) begin
          while (stalls && ($urandom_range(
              99
          ) < STALL_PERCENT)) begin
            dec_cc_row_req_valid <= 1'b0;
            @(posedge clk);
          end
          dec_cc_row_req_valid <= 1'b1;
          dec_cc_row_req_slot  <= SlotW'(slot);
          dec_cc_row_req_index <= KW'(index);
          row_expected.push_back(vector.rows[index]);
          @(posedge clk);
        end
        dec_cc_row_req_valid <= 1'b0;
      end
    join
    repeat (2) @(posedge clk);
    ok = (map_errors == map_errors_before) && (row_errors == row_errors_before) &&
        (map_expected.size() == 0) && (row_expected.size() == 0);
  endtask

  task automatic check_construction();
    bit build_ok;
    bit read_ok;
    int slot;

    build(construct_cases[0], 0, build_ok);
    judge($sformatf(
          "build A=%0d AL%0d", construct_cases[0].dci_size, 1 << construct_cases[0].al_log2),
          build_ok);

    // Every build overlaps the readback of the previous pair from the other slot.
    for (int number = 1; number <= construct_cases.size(); number++) begin
      construct_vector previous = construct_cases[number-1];
      slot = number % 2;
      fork
        if (number < construct_cases.size()) build(construct_cases[number], slot, build_ok);
        read_slot(previous, 1 - slot, (number % 3) != 0, read_ok);
      join
      judge($sformatf("slot readback A=%0d AL%0d", previous.dci_size, 1 << previous.al_log2),
            read_ok);
      if (number < construct_cases.size()) begin
        judge($sformatf(
              "build A=%0d AL%0d",
              construct_cases[number].dci_size,
              1 << construct_cases[number].al_log2
              ), build_ok);
      end
    end
  endtask

  // RATE RECOVERY
  logic [WordW-1:0] llr_expected[$];
  int unsigned llr_writes;
  int unsigned llr_errors;
  bit llr_half;
  bit llr_done;
  bit llr_osd;  // every other recovery goes to the OSD port

  initial llr_osd = 1'b1;

  always @(posedge clk) begin
    if (rst_n && (rr_dec_llr_valid || rr_osd_llr_valid)) begin
      if (llr_expected.size() == 0 || llr_done || rr_osd_llr_valid != llr_osd ||
          rr_dec_llr_valid == llr_osd) begin
        llr_errors++;
      end else if (llr_osd && (rr_osd_llr_addr != LlrWordAddrW'(llr_writes) ||
                               rr_osd_llr_data !== llr_expected.pop_front())) begin
        llr_errors++;
      end else if (!llr_osd && (rr_dec_llr_addr != LlrWordAddrW'(llr_writes) ||
                                rr_dec_llr_half != llr_half ||
                                rr_dec_llr_data !== llr_expected.pop_front())) begin
        llr_errors++;
      end
      llr_writes++;
    end
    if (rst_n && rr_sched_done_valid) begin
      if (llr_done || llr_expected.size() != 0 || rr_sched_done_half != llr_half) llr_errors++;
      llr_done = 1'b1;
    end
  end

  task automatic recover(input recover_vector vector, input bit stalls, output bit ok,
                         output int unsigned load_cycles, output int unsigned total_cycles);
    longint unsigned first_beat;
    longint unsigned start;
    int unsigned llr_errors_before;

    llr_errors_before = llr_errors;
    llr_writes = 0;
    llr_done = 1'b0;
    llr_half = vector.half[0];
    llr_osd = !llr_osd;
    foreach (vector.words[index]) llr_expected.push_back(vector.words[index]);

    sched_rr_req_valid <= 1'b1;
    sched_rr_req <= '{
        osd: llr_osd,
        rm_mode: rm_mode_e'(vector.rm_mode),
        n_log2: NLog2W'(vector.n_log2),
        e: EW'(vector.e),
        half: vector.half[0]
    };
    fork
      begin
        do @(posedge clk); while (!sched_rr_req_ready);
        start = cycle;
        sched_rr_req_valid <= 1'b0;
      end
      begin
        for (int beat = 0; beat < vector.beats; beat++) begin
          while (stalls && ($urandom_range(
              99
          ) < STALL_PERCENT)) begin
            sbuf_rr_valid <= 1'b0;
            @(posedge clk);
          end
          sbuf_rr_valid <= 1'b1;
          sbuf_rr_data  <= vector.data[beat];
          sbuf_rr_last  <= (beat == vector.beats - 1);
          do @(posedge clk); while (!sbuf_rr_ready);
          if (beat == 0) first_beat = cycle;
        end
        sbuf_rr_valid <= 1'b0;
        sbuf_rr_last  <= 1'b0;
        load_cycles = int'(cycle - first_beat) + 1;
      end
    join
    while (!llr_done) @(posedge clk);
    total_cycles = int'(cycle - start);
    @(posedge clk);
    ok = (llr_errors == llr_errors_before) && (llr_writes == vector.words.size()) &&
        !rr_sched_done_valid;
  endtask

  task automatic check_recovery(input bit stalls);
    bit ok;
    int unsigned load_cycles;
    int unsigned total_cycles;
    string name;

    foreach (recover_cases[number]) begin
      recover_vector vector = recover_cases[number];
      recover(vector, stalls, ok, load_cycles, total_cycles);
      name =
          $sformatf("recover A=%0d AL%0d case %0d", vector.dci_size, 1 << vector.al_log2, number);
      if (!stalls) begin
        ok = ok && (load_cycles == vector.beats);
        $display("%s: %0d beats, %0d cycles from request to done", name, vector.beats,
                 total_cycles);
      end
      judge({name, stalls ? " with stalls" : ""}, ok);
    end
  endtask

  // RESET IN MID-TRAFFIC
  // A build and a recovery are cut by a reset, the readies must be low through it, and requests
  // waiting from the first cycle after release must be served in full.
  task automatic check_reset();
    construct_vector build_vector;
    recover_vector recover_vector_cut;
    bit quiet;
    int beat;
    int unsigned total_cycles;
    bit build_ok;
    bit read_ok;
    bit recover_ok;
    int unsigned load_cycles;

    build_vector = construct_cases[0];
    foreach (construct_cases[number]) begin
      if (construct_cases[number].k > build_vector.k) build_vector = construct_cases[number];
    end
    recover_vector_cut = recover_cases[0];
    foreach (recover_cases[number]) begin
      if (recover_cases[number].beats > recover_vector_cut.beats) begin
        recover_vector_cut = recover_cases[number];
      end
    end

    sched_cc_req_valid <= 1'b1;
    sched_cc_req <= '{
        al_log2: AlW'(build_vector.al_log2),
        dci_size: SizeW'(build_vector.dci_size),
        slot: '0
    };
    sched_rr_req_valid <= 1'b1;
    sched_rr_req <= '{
        osd: 1'b0,
        rm_mode: rm_mode_e'(recover_vector_cut.rm_mode),
        n_log2: NLog2W'(recover_vector_cut.n_log2),
        e: EW'(recover_vector_cut.e),
        half: 1'b0
    };
    sbuf_rr_valid <= 1'b1;
    sbuf_rr_last <= 1'b0;
    sbuf_rr_data <= recover_vector_cut.data[0];
    beat = 0;
    repeat (RESET_AT) begin
      @(posedge clk);
      if (sched_cc_req_ready) sched_cc_req_valid <= 1'b0;
      if (sched_rr_req_ready) sched_rr_req_valid <= 1'b0;
      if (sbuf_rr_ready) begin
        beat++;
        sbuf_rr_data <= recover_vector_cut.data[beat];
      end
    end
    if (beat + 1 >= recover_vector_cut.beats) $fatal(1, "tb_construct: reset comes after the load");

    #0.4 rst_n = 1'b0;
    sched_cc_req_valid <= 1'b0;
    sched_rr_req_valid <= 1'b0;
    sbuf_rr_valid <= 1'b0;
    map_expected.delete();
    row_expected.delete();
    llr_expected.delete();
    quiet = 1'b1;
    repeat (3) begin
      @(posedge clk);
      quiet = quiet && !sched_cc_req_ready && !sched_rr_req_ready && !sbuf_rr_ready &&
          !cc_sched_done_valid && !rr_sched_done_valid && !rr_dec_llr_valid &&
          !cc_dec_map_valid && !cc_dec_row_valid;
    end
    judge("readies and valids low in reset", quiet);
    #0.6 rst_n = 1'b1;

    fork
      begin
        build(build_vector, 0, build_ok);
        read_slot(build_vector, 0, 1'b0, read_ok);
      end
      recover(recover_vector_cut, 1'b0, recover_ok, load_cycles, total_cycles);
    join
    judge("build after reset", build_ok && read_ok);
    judge("recovery after reset", recover_ok);
  endtask

  // SEQUENCE
  // The reset falls just after time 0, so a random start state sees a reset edge before the first
  // clock, as the chip does at power-up.
  initial begin
    rst_n = 1'b1;
    #0.1 rst_n = 1'b0;
    sched_cc_req_valid = 1'b0;
    sched_cc_req = '0;
    dec_cc_map_req_valid = 1'b0;
    dec_cc_map_req_slot = '0;
    dec_cc_map_req_pos = '0;
    dec_cc_row_req_valid = 1'b0;
    dec_cc_row_req_slot = '0;
    dec_cc_row_req_index = '0;
    sched_rr_req_valid = 1'b0;
    sched_rr_req = '0;
    sbuf_rr_valid = 1'b0;
    sbuf_rr_data = '0;
    sbuf_rr_last = 1'b0;
    passed = 0;
    failed = 0;
    map_errors = 0;
    row_errors = 0;
    llr_errors = 0;

    load_vectors();
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;

    check_construction();
    foreach (construct_cases[number]) begin
      if (construct_cases[number].n_log2 == MaxNLog2 && construct_cases[number].k == MaxK) begin
        $display("build of N=512 K=164 (A=%0d AL%0d): %0d cycles", construct_cases[number].dci_size,
                 1 << construct_cases[number].al_log2, build_cycles[number]);
        judge("build time N=512 K=164", build_cycles[number] < BUILD_LIMIT);
      end
    end

    check_recovery(1'b0);
    check_recovery(1'b1);
    check_reset();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "tb_construct: %0d checks failed", failed);
    $finish;
  end

endmodule
