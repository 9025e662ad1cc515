// Unit bench for code construction and rate recovery against vectors from construct_vectors.py.
module tb_construct;
  import rwb_pkg::*;

  localparam int unsigned STALL_PERCENT = 30;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned CASE_CYCLES = 2000;
  localparam int unsigned BUILD_LIMIT = 1000;  // one decode takes longer
  localparam int unsigned RESET_AT = 60;
  localparam int unsigned EntryW = $bits(pos_entry_t);
  localparam int unsigned READY_PERCENT = 40;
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

  // The watchdog grows with the number of pairs, because every pair is built and read once.
  bit vectors_loaded;

  initial begin
    cycle = 0;
    wait (vectors_loaded);
    repeat (WATCHDOG_CYCLES + CASE_CYCLES * construct_cases.size()) @(posedge clk);
    $fatal(1, "tb_construct: watchdog expired");
  end

  // DEVICES
  logic sched_cc_req_valid;
  logic sched_cc_req_ready;
  construct_req_t sched_cc_req;
  logic cc_sched_done_valid;
  construct_done_t cc_sched_done;
  logic cc_otab_wr_valid;
  logic cc_otab_wr_ready;
  osd_table_wr_t cc_otab_wr_dest;
  osd_table_t cc_otab_wr;
  logic dec_cc_node_req_valid;
  logic [SlotW-1:0] dec_cc_node_req_slot;
  logic [NodeIndexW-1:0] dec_cc_node_req_index;
  logic cc_dec_node_valid;
  node_entry_t cc_dec_node;
  logic dec_cc_pos_req_valid;
  logic [SlotW-1:0] dec_cc_pos_req_slot;
  logic [PosW-3:0] dec_cc_pos_req_word;
  logic cc_dec_pos_valid;
  pos_row_t [PosLanes-1:0] cc_dec_pos;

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
  logic [SoftSumW-1:0] rr_sched_done_sum;

  rwb_code_construct u_code_construct (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sched_cc_req_valid   (sched_cc_req_valid),
      .sched_cc_req_ready   (sched_cc_req_ready),
      .sched_cc_req         (sched_cc_req),
      .cc_sched_done_valid  (cc_sched_done_valid),
      .cc_sched_done        (cc_sched_done),
      .cc_otab_wr_valid     (cc_otab_wr_valid),
      .cc_otab_wr_ready     (cc_otab_wr_ready),
      .cc_otab_wr_dest      (cc_otab_wr_dest),
      .cc_otab_wr           (cc_otab_wr),
      .dec_cc_node_req_valid(dec_cc_node_req_valid),
      .dec_cc_node_req_slot (dec_cc_node_req_slot),
      .dec_cc_node_req_index(dec_cc_node_req_index),
      .cc_dec_node_valid    (cc_dec_node_valid),
      .cc_dec_node          (cc_dec_node),
      .dec_cc_pos_req_valid (dec_cc_pos_req_valid),
      .dec_cc_pos_req_slot  (dec_cc_pos_req_slot),
      .dec_cc_pos_req_word  (dec_cc_pos_req_word),
      .cc_dec_pos_valid     (cc_dec_pos_valid),
      .cc_dec_pos           (cc_dec_pos)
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
      .rr_sched_done_half (rr_sched_done_half),
      .rr_sched_done_sum  (rr_sched_done_sum)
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
    bit osd_write;
    bit zero_preset;
    logic [EntryW-1:0] map[$];
    logic [CrcW-1:0] rows[$];
    node_entry_t nodes[$];
    logic [PosW-1:0] table_pos[$];
    logic [EntryW-1:0] table_kind[$];
    logic [OsdCrcRows-1:0][OsdMaxA-1:0] table_rows;
  endclass

  class recover_vector;
    int dci_size;
    int al_log2;
    int half;
    int e;
    int n_log2;
    int rm_mode;
    int beats;
    int soft_sum;
    logic [SoftWordW-1:0] data[$];
    logic [WordW-1:0] words[$];
  endclass

  construct_vector construct_cases[$];
  recover_vector   recover_cases  [$];

  task automatic load_vectors();
    string folder;
    string unit_dir;
    string python;
    int seed;
    int fd;
    int count;
    int kind;
    int index;
    int status;
    int nodes;

    if (!$value$plusargs("vectors=%s", folder)) begin
      if (!$value$plusargs("unit_dir=%s", unit_dir)) begin
        $fatal(1, "tb_construct: no +unit_dir or +vectors");
      end
      folder = {unit_dir, "/vectors"};
    end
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
          "%d %d %d %d %d %d %d %h %d %d",
          vector.dci_size,
          vector.al_log2,
          vector.a_padded,
          vector.k,
          vector.e,
          vector.n_log2,
          vector.rm_mode,
          vector.offset,
          vector.osd_write,
          vector.zero_preset
      );
      if (status != 10) $fatal(1, "tb_construct: bad case header in construct.txt");
      repeat (1 << vector.n_log2) begin
        status = $fscanf(fd, "%d %d", kind, index);
        vector.map.push_back({2'(kind), 8'(index)});
      end
      repeat (vector.a_padded) begin
        logic [CrcW-1:0] row;
        status = $fscanf(fd, "%h", row);
        vector.rows.push_back(row);
      end
      status = $fscanf(fd, "%d", nodes);
      if (status != 1 || nodes < 1 || nodes > MaxNodes) $fatal(1, "tb_construct: bad node count");
      for (int node = 0; node < nodes; node++) begin
        int size_log2;
        int first;
        int frozen_count;
        status = $fscanf(fd, "%d %d %d %d", kind, size_log2, first, frozen_count);
        if (status != 4) $fatal(1, "tb_construct: bad node line");
        vector.nodes.push_back('{frozen_count: FrozenCountW'(frozen_count),
                               kind: node_kind_e'(kind), size_log2: NLog2W'(size_log2),
                               first: PosW'(first), last: (node == nodes - 1)});
      end
      if (vector.osd_write) begin
        repeat (vector.k) begin
          int position;
          status = $fscanf(fd, "%d %d %d", position, kind, index);
          if (status != 3) $fatal(1, "tb_construct: bad OSD table line");
          vector.table_pos.push_back(PosW'(position));
          vector.table_kind.push_back({2'(kind), 8'(index)});
        end
        for (int row = 0; row < OsdCrcRows; row++) begin
          logic [OsdMaxA-1:0] bits;
          status = $fscanf(fd, "%h", bits);
          if (status != 1) $fatal(1, "tb_construct: bad OSD row line");
          vector.table_rows[row] = bits;
        end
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
          "%d %d %d %d %d %d %d %d",
          vector.dci_size,
          vector.al_log2,
          vector.half,
          vector.e,
          vector.n_log2,
          vector.rm_mode,
          vector.beats,
          vector.soft_sum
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
      if ($test$plusargs("stop_on_failure")) begin
        $fatal(1, "tb_construct: stopped at the first failed check");
      end
    end
  endtask

  // READ PORT MONITORS
  // Each request pushes its expected answer. The node answer must come one cycle after the
  // request and the position answer two, so each valid is compared with a delayed request.
  node_entry_t node_expected[$];
  pos_row_t [PosLanes-1:0] pos_expected[$];
  logic node_req_d1;
  logic pos_req_d1;
  logic pos_req_d2;
  int unsigned node_errors;
  int unsigned frozen_errors;
  int unsigned pos_errors;

  always @(posedge clk) begin
    if (!rst_n) begin
      node_req_d1 <= 1'b0;
      pos_req_d1  <= 1'b0;
      pos_req_d2  <= 1'b0;
    end else begin
      node_req_d1 <= dec_cc_node_req_valid;
      pos_req_d1  <= dec_cc_pos_req_valid;
      pos_req_d2  <= pos_req_d1;
      if (cc_dec_node_valid !== node_req_d1) node_errors++;
      if (cc_dec_pos_valid !== pos_req_d2) pos_errors++;
      if (cc_dec_node_valid) begin
        if (node_expected.size() == 0) begin
          node_errors++;
        end else begin
          node_entry_t expected;
          expected = node_expected.pop_front();
          if (cc_dec_node.frozen_count !== expected.frozen_count) begin
            frozen_errors++;
            if (frozen_errors <= 20) begin
              $display("node at %0d: frozen_count %0d, model %0d", expected.first,
                       cc_dec_node.frozen_count, expected.frozen_count);
            end
          end
          expected.frozen_count = cc_dec_node.frozen_count;
          if (cc_dec_node !== expected) node_errors++;
        end
      end
      if (cc_dec_pos_valid) begin
        if (pos_expected.size() == 0) begin
          pos_errors++;
        end else if (cc_dec_pos !== pos_expected.pop_front()) begin
          pos_errors++;
        end
      end
    end
  end

  // OSD TABLE MONITOR
  // Ready is random, and a table must be taken once, before its build reports done.
  construct_vector table_vector;
  bit hold_ready;
  osd_table_wr_t table_dest;
  bit table_taken;
  int unsigned table_errors;

  function automatic bit params_match(input code_params_t params, input construct_vector vector);
    return (params.dci_size == SizeW'(vector.dci_size)) &&
        (params.al_log2 == AlW'(vector.al_log2)) &&
        (params.a_padded == SizeW'(vector.a_padded)) && (params.k == KW'(vector.k)) &&
        (params.e == EW'(vector.e)) && (params.n_log2 == NLog2W'(vector.n_log2)) &&
        (params.rm_mode == rm_mode_e'(vector.rm_mode)) && (params.crc_offset == vector.offset);
  endfunction

  function automatic bit table_matches(input osd_table_t table_got, input construct_vector vector);
    bit ok;
    ok = params_match(table_got.params, vector) && (table_got.crc_rows == vector.table_rows);
    for (int entry = 0; entry < OsdMaxK; entry++) begin
      if (entry < vector.k) begin
        ok = ok && (table_got.info_pos[entry] == vector.table_pos[entry]) &&
            (EntryW'(table_got.info_kind[entry]) == vector.table_kind[entry]);
      end else begin
        ok = ok && (table_got.info_pos[entry] == '0) && (table_got.info_kind[entry] == '0);
      end
    end
    return ok;
  endfunction

  always @(posedge clk) begin
    cc_otab_wr_ready <= !hold_ready && ($urandom_range(99) < READY_PERCENT);
    if (rst_n && cc_otab_wr_valid && cc_otab_wr_ready) begin
      if (table_vector == null || table_taken) begin
        table_errors++;
      end else if (!table_matches(cc_otab_wr, table_vector) || cc_otab_wr_dest !== table_dest) begin
        table_errors++;
      end
      table_taken = 1'b1;
    end
  end

  // CONSTRUCTION
  int unsigned build_cycles[$];

  task automatic build(input construct_vector vector, input int slot, output bit ok);
    longint unsigned start;
    int unsigned table_errors_before;

    table_errors_before = table_errors;
    table_vector = vector.osd_write ? vector : null;
    table_dest = '{entry: OsdEntryW'($urandom_range(OsdEntries / 2 - 1)), parity: 1'($urandom)};
    table_taken = 1'b0;
    sched_cc_req_valid <= 1'b1;
    sched_cc_req <= '{
        osd_parity: table_dest.parity,
        osd_entry: table_dest.entry,
        osd_write: vector.osd_write,
        zero_preset: vector.zero_preset,
        al_log2: AlW'(vector.al_log2),
        dci_size: SizeW'(vector.dci_size),
        slot: SlotW'(slot)
    };
    do @(posedge clk); while (!sched_cc_req_ready);
    start = cycle;
    sched_cc_req_valid <= 1'b0;
    do @(posedge clk); while (!cc_sched_done_valid);
    build_cycles.push_back(int'(cycle - start));

    ok = (cc_sched_done.slot == SlotW'(slot)) && params_match(cc_sched_done.params, vector) &&
        (table_taken == vector.osd_write) && (table_errors == table_errors_before);
    @(posedge clk);
    ok = ok && !cc_sched_done_valid;
    table_vector = null;
  endtask

  function automatic pos_row_t [PosLanes-1:0] expected_word(input construct_vector vector,
                                                            input int word);
    pos_row_t [PosLanes-1:0] lanes;
    for (int lane = 0; lane < PosLanes; lane++) begin
      pos_entry_t entry;
      entry = pos_entry_t'(vector.map[PosLanes*word+lane]);
      lanes[lane].entry = entry;
      unique case (entry.kind)
        POS_PAYLOAD: lanes[lane].row = vector.rows[entry.index];
        POS_CRC: lanes[lane].row = CrcW'(1) << entry.index;
        default: lanes[lane].row = '0;
      endcase
    end
    return lanes;
  endfunction

  task automatic read_slot(input construct_vector vector, input int slot, input bit stalls,
                           output bit ok);
    int unsigned node_errors_before;
    int unsigned frozen_errors_before;
    int unsigned pos_errors_before;

    node_errors_before = node_errors;
    frozen_errors_before = frozen_errors;
    pos_errors_before = pos_errors;
    fork
      begin
        for (int word = 0; word < vector.map.size() / PosLanes; word++) begin
          while (stalls && ($urandom_range(
              99
          ) < STALL_PERCENT)) begin
            dec_cc_pos_req_valid <= 1'b0;
            @(posedge clk);
          end
          dec_cc_pos_req_valid <= 1'b1;
          dec_cc_pos_req_slot  <= SlotW'(slot);
          dec_cc_pos_req_word  <= (PosW - 2)'(word);
          pos_expected.push_back(expected_word(vector, word));
          @(posedge clk);
        end
        dec_cc_pos_req_valid <= 1'b0;
      end
      begin
        for (int index = 0; index < vector.nodes.size(); index++) begin
          while (stalls && ($urandom_range(
              99
          ) < STALL_PERCENT)) begin
            dec_cc_node_req_valid <= 1'b0;
            @(posedge clk);
          end
          dec_cc_node_req_valid <= 1'b1;
          dec_cc_node_req_slot  <= SlotW'(slot);
          dec_cc_node_req_index <= NodeIndexW'(index);
          node_expected.push_back(vector.nodes[index]);
          @(posedge clk);
        end
        dec_cc_node_req_valid <= 1'b0;
      end
    join
    repeat (3) @(posedge clk);
    ok = (node_errors == node_errors_before) && (pos_errors == pos_errors_before) &&
        (node_expected.size() == 0) && (pos_expected.size() == 0);
    judge($sformatf(
          "frozen counts A=%0d AL%0d%s",
          vector.dci_size,
          1 << vector.al_log2,
          vector.zero_preset ? " zero preset" : ""
          ), frozen_errors == frozen_errors_before);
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
      judge($sformatf(
            "slot readback A=%0d AL%0d%s",
            previous.dci_size,
            1 << previous.al_log2,
            previous.zero_preset ? " zero preset" : ""
            ), read_ok);
      if (number < construct_cases.size()) begin
        judge($sformatf(
              "build A=%0d AL%0d%s",
              construct_cases[number].dci_size,
              1 << construct_cases[number].al_log2,
              construct_cases[number].zero_preset ? " zero preset" : ""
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
  logic [SoftSumW-1:0] llr_soft_sum;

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
      if (llr_done || llr_expected.size() != 0 || rr_sched_done_half != llr_half ||
          rr_sched_done_sum !== llr_soft_sum) begin
        llr_errors++;
      end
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
    llr_soft_sum = SoftSumW'(vector.soft_sum);
    llr_osd = !llr_osd;
    foreach (vector.words[index]) llr_expected.push_back(vector.words[index]);

    sched_rr_req_valid <= 1'b1;
    sched_rr_req <= '{
        lane: '0,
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
        osd_write: build_vector.osd_write,
        default: '0
    };
    sched_rr_req_valid <= 1'b1;
    sched_rr_req <= '{
        lane: '0,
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
    node_expected.delete();
    pos_expected.delete();
    llr_expected.delete();
    quiet = 1'b1;
    repeat (3) begin
      @(posedge clk);
      quiet = quiet && !sched_cc_req_ready && !sched_rr_req_ready && !sbuf_rr_ready &&
          !cc_sched_done_valid && !rr_sched_done_valid && !rr_dec_llr_valid &&
          !cc_dec_node_valid && !cc_dec_pos_valid && !cc_otab_wr_valid;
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

  // RESET WITH A TABLE WAITING
  // The store holds ready low, so the build waits with its table offered when the reset comes.
  // The table must drop in reset and no done may follow, and the next build must run in full.
  task automatic check_reset_table();
    construct_vector table_case;
    bit quiet;
    bit build_ok;
    bit read_ok;
    int unsigned waited;

    table_case = null;
    foreach (construct_cases[number]) begin
      if (construct_cases[number].osd_write &&
          (table_case == null || construct_cases[number].k > table_case.k)) begin
        table_case = construct_cases[number];
      end
    end
    if (table_case == null) $fatal(1, "tb_construct: no pair with an OSD table");

    hold_ready   = 1'b1;
    table_vector = table_case;
    table_taken  = 1'b0;
    sched_cc_req_valid <= 1'b1;
    sched_cc_req <= '{
        al_log2: AlW'(table_case.al_log2),
        dci_size: SizeW'(table_case.dci_size),
        osd_write: 1'b1,
        default: '0
    };
    do @(posedge clk); while (!sched_cc_req_ready);
    sched_cc_req_valid <= 1'b0;
    waited = 0;
    while (!cc_otab_wr_valid && waited < BUILD_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    quiet = cc_otab_wr_valid;
    repeat (5) begin
      @(posedge clk);
      quiet = quiet && cc_otab_wr_valid && !cc_sched_done_valid;
    end
    judge("table held while the store is not ready", quiet);

    #0.4 rst_n = 1'b0;
    quiet = 1'b1;
    repeat (3) begin
      @(posedge clk);
      quiet = quiet && !cc_otab_wr_valid && !cc_sched_done_valid && !sched_cc_req_ready;
    end
    judge("table dropped in reset", quiet);
    hold_ready = 1'b0;
    #0.6 rst_n = 1'b1;

    build(table_case, 1, build_ok);
    read_slot(table_case, 1, 1'b0, read_ok);
    judge("table build after reset", build_ok && read_ok);
  endtask

  // SEQUENCE
  // The reset falls just after time 0, so a random start state sees a reset edge before the first
  // clock, as the chip does at power-up.
  initial begin
    rst_n = 1'b1;
    #0.1 rst_n = 1'b0;
    sched_cc_req_valid = 1'b0;
    sched_cc_req = '0;
    dec_cc_node_req_valid = 1'b0;
    dec_cc_node_req_slot = '0;
    dec_cc_node_req_index = '0;
    dec_cc_pos_req_valid = 1'b0;
    dec_cc_pos_req_slot = '0;
    dec_cc_pos_req_word = '0;
    cc_otab_wr_ready = 1'b0;
    sched_rr_req_valid = 1'b0;
    sched_rr_req = '0;
    sbuf_rr_valid = 1'b0;
    sbuf_rr_data = '0;
    sbuf_rr_last = 1'b0;
    passed = 0;
    failed = 0;
    node_errors = 0;
    frozen_errors = 0;
    pos_errors = 0;
    table_errors = 0;
    hold_ready = 1'b0;
    llr_errors = 0;

    load_vectors();
    vectors_loaded = 1'b1;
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
    check_reset_table();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "tb_construct: %0d checks failed", failed);
    $finish;
  end

endmodule
