// Top-level testbench that runs one vector folder of the reference model against the block.
module tb_top;
  import rwb_bfm_pkg::*;
  import tb_pkg::*;

  localparam int ADDR_W = 40;
  localparam int ID_W = 4;
  localparam int INITIAL_RESET_CYCLES = 8;
  localparam int EVENT_RESET_CYCLES = 4;
  localparam int POLL_CYCLES = 64;
  localparam int QUIET_CYCLES = 256;  // the end condition must hold this long
  localparam int IRQ_HISTORY = 4096;  // cycles, indexed by the low 12 bits
  localparam int MISMATCH_REPORTS = 16;

  // REGISTER MAP
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_RING_BASE_LO = 12'h010;
  localparam logic [11:0] REG_RING_BASE_HI = 12'h014;
  localparam logic [11:0] REG_RING_SIZE = 12'h018;
  localparam logic [11:0] REG_RING_HEAD = 12'h01C;
  localparam logic [11:0] REG_RING_TAIL = 12'h020;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h024;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h028;
  localparam logic [11:0] REG_STREAM_TIMEOUT = 12'h02C;
  localparam logic [11:0] REG_OSD_ACCEPT = 12'h080;  // threshold of class c at 8c, floor at 8c + 4
  localparam int unsigned OSD_CLASSES = 10;
  localparam int unsigned REJECT_CLASSES = 20;
  localparam logic [11:0] REG_CNT_JOBS = 12'h040;
  localparam logic [11:0] REG_CNT_RECORDS = 12'h044;
  localparam logic [11:0] REG_CNT_PASSES = 12'h048;
  localparam logic [11:0] REG_CNT_MALFORMED = 12'h04C;
  localparam logic [11:0] REG_CNT_STREAM_ERRORS = 12'h050;
  localparam logic [11:0] REG_CNT_OSD_ATTEMPTS = 12'h054;
  localparam logic [11:0] REG_CNT_OSD_PASSES = 12'h058;
  localparam logic [11:0] REG_CNT_ESCALATIONS = 12'h05C;
  localparam logic [11:0] REG_CNT_REJECTIONS = 12'h060;
  localparam logic [11:0] REG_ESC_THRESHOLD = 12'h100;  // class c at 4c
  localparam logic [11:0] REG_REJECT_THRESHOLD = 12'h140;  // class r at 4r
  localparam logic [11:0] REG_PBCH_FLOOR = 12'h190;
  localparam logic [31:0] BLOCK_ID = 32'h5257_4231;
  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] STATUS_IDLE = 32'h1;
  localparam logic [3:0] OUTCOME_PASS = 4'd1;
  localparam logic [3:0] OUTCOME_ABORTED = 4'd4;
  localparam logic [2:0] COMPLETION_MALFORMED = 3'd1;
  localparam logic [2:0] COMPLETION_ABORTED = 3'd2;

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  // CLOCK
  // 425 MHz as 1.176 ns and 1.177 ns halves.
  initial begin
    clk = 1'b0;
    forever begin
      #1.176 clk = 1'b1;
      #1.177 clk = 1'b0;
    end
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Bus span from the first descriptor request to the last write response,
  // the job time of a single-job run
  longint unsigned first_request_cycle;
  longint unsigned last_response_cycle;
  bit request_seen;
  initial request_seen = 1'b0;
  always @(posedge clk) begin
    if (m_axi_arvalid && !request_seen) begin
      request_seen <= 1'b1;
      first_request_cycle <= cycle;
    end
    if (m_axi_bvalid && m_axi_bready) last_response_cycle <= cycle;
  end

  // DUT
  logic [11:0] s_axil_awaddr;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [127:0] s_axis_tdata;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic s_axis_tlast;
  logic [8:0] s_axis_tuser;
  logic [ID_W-1:0] m_axi_awid;
  logic [ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [ID_W-1:0] m_axi_arid;
  logic [ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [ID_W-1:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic irq;

  rwb_pdcch_top #(
      .ADDR_W(ADDR_W),
      .ID_W  (ID_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .irq           (irq)
  );

  // BUS MODELS
  rwb_axil_master_bfm #(
      .ADDR_W(12)
  ) u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awaddr (s_axil_awaddr),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .bresp  (s_axil_bresp),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .araddr (s_axil_araddr),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready)
  );

  rwb_axis_source_bfm u_stream (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tdata (s_axis_tdata),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tlast (s_axis_tlast),
      .tuser (s_axis_tuser)
  );

  rwb_axi_mem_bfm #(
      .ADDR_W(ADDR_W),
      .ID_W  (ID_W)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  // RESULTS
  string vector_dir;
  string test_name;
  int unsigned seed;
  int unsigned errors;
  int unsigned load_errors;
  int unsigned memory_mismatches;
  int unsigned register_mismatches;
  int unsigned lines_compared;
  int unsigned registers_compared;
  int unsigned resets_applied;
  int unsigned writes_wanted;  // open writes a wait_writes step asked for at the next reset
  int unsigned answers_wanted;
  int unsigned reads_wanted;
  int unsigned writes_cut;  // writes open at event resets
  int unsigned release_reads;
  int unsigned release_beats;
  int unsigned release_ready;
  int unsigned irq_checks_done;
  longint unsigned longest_job;
  bit finished;
  tb_job_checker job_checker = new();

  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  // VECTOR FOLDER
  typedef struct {
    string           name;
    longint unsigned first;
    longint unsigned second;
    logic [127:0]    data;
    int unsigned     ring_index;  // job of a read placed against its end
    int unsigned     cycles;      // from that job's status response to the read's AR handshake
    int              line;
  } step_t;

  typedef struct {
    longint unsigned address;
    logic [127:0]    data;
    logic [127:0]    mask;
    logic [127:0]    other;      // OSD-skipped form of a record line
    bit              has_other;
    int unsigned     group;      // lines of one decode take the same form
    bit              cut;        // a reset in write-back may leave the line as it was
  } expect_line_t;

  typedef struct {
    logic [11:0] offset;
    logic [31:0] value;
    logic [31:0] mask;
  } expect_register_t;

  string setup_keys[$] = '{
      "ring_base",
      "ring_size",
      "stream_timeout",
      "irq_enable",
      "tail",
      "mem_latency_min",
      "mem_latency_max",
      "ar_stall",
      "aw_stall",
      "w_stall",
      "b_stall",
      "r_stall",
      "stream_stall",
      "watchdog"
  };
  string optional_keys[$] = '{
      "register_setup",
      "abortable_jobs",
      "aborted_jobs",
      "cce_check",
      "budget_check",
      "osd_threshold",
      "osd_floor",
      "esc_threshold",
      "reject_threshold",
      "pbch_floor"
  };
  longint unsigned setup[string];
  step_t steps[$];
  expect_line_t expect_lines[$];
  expect_register_t expect_registers[$];
  int expect_index[longint unsigned];
  logic [127:0] initial_lines[longint unsigned];
  int decode_number[int unsigned];  // decode of candidate c of ring index i at key 64i + c
  bit decided_by_osd[int unsigned];
  int decode_group[int unsigned];  // two-path group of the decode, where decodes.txt gives one
  int unsigned expected_head;
  bit expected_head_known;

  typedef struct {
    int unsigned index;
    int unsigned candidate;
    int          node;       // node at whose end the decode was rejected, or -1
    int unsigned nodes;
    int          line;
  } tested_decode_t;

  tested_decode_t tested_decodes[$];

  function automatic void load_error(string path, int line, string message);
    load_errors++;
    $error("%s:%0d: %s", path, line, message);
  endfunction

  function automatic int open_file(string name, bit optional = 1'b0);
    string path = {vector_dir, "/", name};
    int handle = $fopen(path, "r");
    if (handle == 0 && !optional) load_error(path, 0, "cannot open");
    return handle;
  endfunction

  function automatic bit known_setting(string key);
    foreach (setup_keys[i]) if (setup_keys[i] == key) return 1'b1;
    foreach (optional_keys[i]) if (optional_keys[i] == key) return 1'b1;
    for (int c = 0; c < OSD_CLASSES; c++) begin
      if (key == $sformatf("osd_threshold_%0d", c)) return 1'b1;
      if (key == $sformatf("osd_floor_%0d", c)) return 1'b1;
      if (key == $sformatf("esc_threshold_%0d", c)) return 1'b1;
    end
    for (int r = 0; r < REJECT_CLASSES; r++)
    if (key == $sformatf("reject_threshold_%0d", r)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit hex_setting(string key);
    return key inside {"ring_base", "irq_enable", "abortable_jobs", "aborted_jobs", "cce_check",
                       "budget_check"};
  endfunction

  function automatic void read_setup();
    string path = {vector_dir, "/setup.txt"};
    int handle = open_file("setup.txt");
    string text;
    string words[$];
    int line = 0;
    setup["register_setup"] = 1;
    setup["abortable_jobs"] = 0;
    setup["aborted_jobs"]   = 0;
    setup["cce_check"]      = 0;
    setup["budget_check"]   = 0;
    if (handle == 0) return;
    while ($fgets(
        text, handle
    ) != 0) begin
      bit hex_key;
      line++;
      split_words(text, words);
      if (words.size() == 0) continue;
      hex_key = hex_setting(words[0]);
      if (words.size() != 2 || !known_setting(words[0]))
        load_error(path, line, $sformatf("unknown setting: %s", text));
      else if (hex_key ? !is_hex(words[1], 16) : !is_decimal(words[1]))
        load_error(path, line, $sformatf("bad value: %s", text));
      else setup[words[0]] = hex_key ? longint'(hex_value(words[1])) : decimal_value(words[1]);
    end
    $fclose(handle);
    foreach (setup_keys[i])
    if (!setup.exists(setup_keys[i])) load_error(path, 0, {"missing setting ", setup_keys[i]});
  endfunction

  function automatic void read_memory();
    string path = {vector_dir, "/memory.hex"};
    int handle = open_file("memory.hex");
    string text;
    string words[$];
    int line = 0;
    if (handle == 0) return;
    while ($fgets(
        text, handle
    ) != 0) begin
      line++;
      split_words(text, words);
      if (words.size() == 0) continue;
      if (words.size() != 2 || !is_hex(
              words[0], 16
          ) || !is_hex(
              words[1]
          ) || hex_value(
              words[0]
          ) % 16 != 0)
        load_error(path, line, $sformatf("bad line: %s", text));
      else begin
        u_mem.poke(longint'(hex_value(words[0])), hex_value(words[1]));
        initial_lines[longint'(hex_value(words[0]))] = hex_value(words[1]);
      end
    end
    $fclose(handle);
  endfunction

  // Decodes of the jobs that an abort may cut, numbered in the order their outcomes become final,
  // with an optional fifth field naming the decode's two-path group
  function automatic void read_decodes();
    string path = {vector_dir, "/decodes.txt"};
    int handle = open_file("decodes.txt", 1'b1);
    string text;
    string words[$];
    int line = 0;
    if (handle == 0) return;
    while ($fgets(
        text, handle
    ) != 0) begin
      int unsigned key;
      line++;
      split_words(text, words);
      if (words.size() == 0) continue;
      if (!(words.size() inside {4, 5}) || (words.size() == 5 && !is_decimal(words[4])) || !is_decimal(
              words[0]
          ) || !is_decimal(
              words[1]
          ) || !is_decimal(
              words[2]
          ) || !(words[3] inside {"list", "osd"}) || decimal_value(
              words[0]
          ) >= 32 || decimal_value(
              words[1]
          ) >= 64'(MAX_CANDIDATES)) begin
        load_error(path, line, $sformatf("bad line: %s", text));
        continue;
      end
      key = 64 * int'(decimal_value(words[0])) + int'(decimal_value(words[1]));
      decode_number[key] = int'(decimal_value(words[2]));
      decided_by_osd[key] = words[3] == "osd";
      if (words.size() == 5) decode_group[key] = int'(decimal_value(words[4]));
    end
    $fclose(handle);
  endfunction

  // Candidates whose eight-path decode was tested for early rejection, with the node of the
  // rejection
  function automatic void read_rejections();
    string path = {vector_dir, "/rejections.txt"};
    int handle = open_file("rejections.txt", 1'b1);
    string text;
    string words[$];
    int line = 0;
    if (handle == 0) return;
    while ($fgets(
        text, handle
    ) != 0) begin
      tested_decode_t item;
      int node;
      line++;
      split_words(text, words);
      if (words.size() == 0) continue;
      // The simulator's atoi() reads "-1" as 0, so the node is scanned with its sign.
      node = -2;
      if (words.size() == 4) void'($sscanf(words[2], "%d", node));
      if (words.size() != 4 || !is_decimal(
              words[0]
          ) || !is_decimal(
              words[1]
          ) || !is_decimal(
              words[3]
          ) || node < -1 || node >= words[3].atoi() || decimal_value(
              words[0]
          ) >= 32 || decimal_value(
              words[1]
          ) >= 64'(MAX_CANDIDATES)) begin
        load_error(path, line, $sformatf("bad line: %s", text));
        continue;
      end
      item.index = int'(decimal_value(words[0]));
      item.candidate = int'(decimal_value(words[1]));
      item.node = node;
      item.nodes = int'(decimal_value(words[3]));
      item.line = line;
      tested_decodes.push_back(item);
    end
    $fclose(handle);
  endfunction

  function automatic void read_events();
    string path = {vector_dir, "/events.txt"};
    int handle = open_file("events.txt", 1'b1);
    string text;
    string words[$];
    int line = 0;
    if (handle == 0) return;
    while ($fgets(
        text, handle
    ) != 0) begin
      step_t step;
      bit ok;
      line++;
      split_words(text, words);
      if (words.size() == 0) continue;
      step.name = words[0];
      step.line = line;
      // Counts are decimal, as the model writes them; addresses and values are hex.
      case (words[0])
        "wait_beats", "wait_head", "wait_cycles", "wait_stream", "wait_writes", "wait_answers",
        "wait_reads", "wait_responses", "tail": begin
          ok = words.size() == 2 && is_decimal(words[1]);
          if (ok) step.first = decimal_value(words[1]);
        end
        "reset", "forbid_fetch", "allow_fetch": ok = words.size() == 1;
        "release_after_abort": begin
          ok = words.size() == 2 && is_decimal(words[1]);
          if (ok) step.first = decimal_value(words[1]);
        end
        "abort_before_beat": begin
          ok = words.size() == 3 && is_decimal(words[1]) && is_decimal(words[2]);
          if (ok) begin
            step.first = decimal_value(words[1]);
            step.second = decimal_value(words[2]);
            ok = step.first > step.second + 2;
          end
        end
        "slow_read": begin
          ok = words.size() == 3 && is_hex(words[1], 16) && is_decimal(words[2]);
          if (ok) begin
            step.first  = longint'(hex_value(words[1]));
            step.second = decimal_value(words[2]);
          end
        end
        "write_reg", "read_reg": begin
          ok = words.size() == 3 && is_hex(words[1], 3) && is_hex(words[2], 8);
          if (ok) begin
            step.first  = longint'(hex_value(words[1]));
            step.second = longint'(hex_value(words[2]));
          end
        end
        "write_strb": begin
          ok = words.size() == 4 && is_hex(words[1], 3) && is_hex(words[2], 8) &&
              is_hex(words[3], 1);
          if (ok) begin
            step.first  = longint'(hex_value(words[1]));
            step.second = longint'(hex_value(words[2]));
            step.data   = hex_value(words[3]);
          end
        end
        "read_at_status": begin
          ok = words.size() == 5 && is_decimal(words[1]) && is_decimal(words[2]) &&
              is_hex(words[3], 3) && is_hex(words[4], 8);
          if (ok) begin
            step.ring_index = int'(decimal_value(words[1]));
            step.cycles = int'(decimal_value(words[2]));
            step.first = longint'(hex_value(words[3]));
            step.second = longint'(hex_value(words[4]));
            ok = step.cycles >= 1;
          end
        end
        "read_held": begin
          ok = words.size() == 4 && is_decimal(words[1]) && is_hex(words[2], 3) &&
              is_hex(words[3], 8);
          if (ok) begin
            step.ring_index = int'(decimal_value(words[1]));
            step.first = longint'(hex_value(words[2]));
            step.second = longint'(hex_value(words[3]));
          end
        end
        "read_error", "write_error": begin
          ok = words.size() == 2 && is_hex(words[1], 16);
          if (ok) step.first = longint'(hex_value(words[1]));
        end
        "write_mem": begin
          ok = words.size() == 3 && is_hex(words[1], 16) && is_hex(words[2]);
          if (ok) begin
            step.first = longint'(hex_value(words[1]));
            step.data  = hex_value(words[2]);
          end
        end
        default: ok = 1'b0;
      endcase
      if (ok) steps.push_back(step);
      else load_error(path, line, $sformatf("bad step: %s", text));
    end
    $fclose(handle);
  endfunction

  function automatic void read_expect();
    string path = {vector_dir, "/expect.hex"};
    int handle = open_file("expect.hex");
    string text;
    string words[$];
    int line = 0;
    if (handle == 0) return;
    while ($fgets(
        text, handle
    ) != 0) begin
      expect_line_t item;
      line++;
      split_words(text, words);
      if (words.size() == 0) continue;
      if (!(words.size() == 3 || words.size() == 5 || (words.size() == 4 && words[3] == "cut")) || !is_hex(
              words[0], 16
          ) || !is_hex(
              words[1]
          ) || !is_hex(
              words[2]
          ) || (words.size() == 5 && (!is_hex(
              words[3]
          ) || words[4].atoi() < 0))) begin
        load_error(path, line, $sformatf("bad line: %s", text));
        continue;
      end
      item.address = longint'(hex_value(words[0]));
      item.data = hex_value(words[1]);
      item.mask = hex_value(words[2]);
      item.has_other = words.size() == 5;
      item.cut = words.size() == 4;
      if (item.has_other) begin
        item.other = hex_value(words[3]);
        item.group = words[4].atoi();
      end
      expect_index[item.address] = expect_lines.size();
      expect_lines.push_back(item);
    end
    $fclose(handle);
  endfunction

  function automatic void read_expect_registers();
    string path = {vector_dir, "/expect_regs.txt"};
    int handle = open_file("expect_regs.txt");
    string text;
    string words[$];
    int line = 0;
    if (handle == 0) return;
    while ($fgets(
        text, handle
    ) != 0) begin
      expect_register_t item;
      line++;
      split_words(text, words);
      if (words.size() == 0) continue;
      if (words.size() != 3 || !is_hex(
              words[0], 3
          ) || !is_hex(
              words[1], 8
          ) || !is_hex(
              words[2], 8
          )) begin
        load_error(path, line, $sformatf("bad line: %s", text));
        continue;
      end
      item.offset = 12'(hex_value(words[0]));
      item.value  = 32'(hex_value(words[1]));
      item.mask   = 32'(hex_value(words[2]));
      expect_registers.push_back(item);
      if (item.offset == REG_RING_HEAD) begin
        expected_head = int'(item.value & item.mask);
        expected_head_known = 1'b1;
      end
    end
    $fclose(handle);
    if (!expected_head_known) load_error(path, 0, "no RING_HEAD line, so the run has no end");
  endfunction

  function automatic void load_vectors();
    int beats;
    read_setup();
    read_memory();
    read_events();
    read_expect();
    read_expect_registers();
    read_decodes();
    read_rejections();
    beats = u_stream.load({vector_dir, "/stream.hex"});
    if (beats < 0) load_errors++;
  endfunction

  // REGISTER ACCESS
  logic [31:0] irq_enable_shadow = '0;
  longint unsigned irq_enable_changed;
  longint unsigned ring_base_shadow;
  int unsigned ring_size_shadow;
  logic [31:0] tail_shadow = '0;

  typedef struct {
    longint unsigned from_cycle;
    longint unsigned to_cycle;
    bit              level;
  } irq_check_t;

  irq_check_t irq_checks[$];

  function automatic logic [31:0] merge_lanes(logic [31:0] old_value, logic [31:0] value,
                                              logic [3:0] strobe);
    for (int lane = 0; lane < 4; lane++) if (strobe[lane]) old_value[8*lane+:8] = value[8*lane+:8];
    return old_value;
  endfunction

  // Address bits 1:0 are ignored by the block, so the shadows ignore them too.
  task automatic reg_write(logic [11:0] offset, logic [31:0] value, logic [3:0] strobe = 4'hF,
                           bit immediate = 1'b0);
    bit done;
    longint unsigned issue_cycle;
    longint unsigned answer_cycle;
    logic [11:0] register = offset & 12'hFFC;

    // The job_checker learns of a posting before the block can act on it.
    case (register)
      REG_RING_TAIL: begin
        tail_shadow = merge_lanes(tail_shadow, value, strobe);
        job_checker.post(int'(tail_shadow[15:0]));
      end
      REG_IRQ_ENABLE: irq_enable_changed = cycle + 1_000_000;
      default: ;
    endcase

    issue_cycle = cycle;
    u_axil.write(offset, value, strobe, done, answer_cycle, immediate);
    if (!done) begin
      fail($sformatf("register write %h = %h cut short by a reset", offset, value));
      return;
    end
    if (register == REG_CTRL && value[1] && strobe[0])
      $display(
          "[%0d] abort: CTRL write of %h from cycle %0d answered in cycle %0d",
          cycle,
          value,
          issue_cycle,
          answer_cycle
      );

    case (register)
      REG_RING_BASE_LO: begin
        ring_base_shadow[31:0] = merge_lanes(ring_base_shadow[31:0], value, strobe) & 32'hFFFF_FF00;
        job_checker.configure(ring_base_shadow, ring_size_shadow);
      end
      REG_RING_BASE_HI: begin
        ring_base_shadow[63:32] = merge_lanes(ring_base_shadow[63:32], value, strobe);
        job_checker.configure(ring_base_shadow, ring_size_shadow);
      end
      REG_RING_SIZE: begin
        ring_size_shadow = int'(merge_lanes(32'(ring_size_shadow), value, strobe) & 32'hF);
        job_checker.configure(ring_base_shadow, ring_size_shadow);
      end
      REG_IRQ_ENABLE: begin
        irq_enable_shadow  = merge_lanes(irq_enable_shadow, value, strobe) & 32'hF;
        irq_enable_changed = answer_cycle;
      end
      default: ;
    endcase
  endtask

  longint unsigned read_address_cycle;  // AR handshake of the last register read

  task automatic reg_read(logic [11:0] offset, output logic [31:0] value,
                          input bit immediate = 1'b0);
    bit done;
    longint unsigned address_cycle;
    longint unsigned answer_cycle;
    u_axil.read(offset, value, done, address_cycle, answer_cycle, immediate);
    read_address_cycle = address_cycle;
    if (!done) begin
      fail($sformatf("register read %h cut short by a reset", offset));
      return;
    end
    if ($isunknown(value)) fail($sformatf("register %h read %h", offset, value));
    case (offset & 12'hFFC)
      REG_RING_HEAD: job_checker.head_read(int'(value[15:0]), answer_cycle);
      REG_IRQ_STATUS: begin
        if (value[0]) job_checker.job_done_read(answer_cycle);
        if (answer_cycle > irq_enable_changed + 4 && address_cycle > irq_enable_changed + 4) begin
          irq_check_t item;
          item.from_cycle = address_cycle - 1;
          item.to_cycle = answer_cycle + 2;
          item.level = |(value & irq_enable_shadow);
          irq_checks.push_back(item);
        end
      end
      default: ;
    endcase
  endtask

  // A setting for every class goes before the settings of single classes. Registers without a
  // setting keep their reset values.
  task automatic setup_osd_registers();
    string key;
    for (int c = 0; c < OSD_CLASSES; c++) begin
      if (setup.exists("osd_threshold"))
        reg_write(REG_OSD_ACCEPT + 12'(8 * c), 32'(setup["osd_threshold"]));
      if (setup.exists("osd_floor"))
        reg_write(REG_OSD_ACCEPT + 12'(8 * c + 4), 32'(setup["osd_floor"]));
    end
    for (int c = 0; c < OSD_CLASSES; c++) begin
      key = $sformatf("osd_threshold_%0d", c);
      if (setup.exists(key)) reg_write(REG_OSD_ACCEPT + 12'(8 * c), 32'(setup[key]));
      key = $sformatf("osd_floor_%0d", c);
      if (setup.exists(key)) reg_write(REG_OSD_ACCEPT + 12'(8 * c + 4), 32'(setup[key]));
    end
  endtask

  task automatic setup_class_registers(string name, logic [11:0] base, int unsigned classes);
    string key;
    for (int c = 0; c < classes; c++) begin
      key = $sformatf("%s_%0d", name, c);
      if (setup.exists(key)) reg_write(base + 12'(4 * c), 32'(setup[key]));
      else if (setup.exists(name)) reg_write(base + 12'(4 * c), 32'(setup[name]));
    end
  endtask

  // Ring base and size go first, and the tail last, after the enable.
  task automatic setup_registers();
    reg_write(REG_RING_BASE_LO, 32'(setup["ring_base"]));
    reg_write(REG_RING_BASE_HI, 32'(setup["ring_base"] >> 32));
    reg_write(REG_RING_SIZE, 32'(setup["ring_size"]));
    reg_write(REG_STREAM_TIMEOUT, 32'(setup["stream_timeout"]));
    setup_osd_registers();
    setup_class_registers("esc_threshold", REG_ESC_THRESHOLD, OSD_CLASSES);
    setup_class_registers("reject_threshold", REG_REJECT_THRESHOLD, REJECT_CLASSES);
    if (setup.exists("pbch_floor")) reg_write(REG_PBCH_FLOOR, 32'(setup["pbch_floor"]));
    reg_write(REG_IRQ_ENABLE, 32'(setup["irq_enable"]));
    reg_write(REG_CTRL, CTRL_ENABLE);
    reg_write(REG_RING_TAIL, 32'(setup["tail"]));
  endtask

  // IRQ CHECKS
  bit irq_history[IRQ_HISTORY];

  always @(posedge clk) irq_history[12'(cycle)] <= irq;

  always @(negedge clk) begin
    while (irq_checks.size() > 0 && cycle > irq_checks[0].to_cycle + 1) begin
      automatic irq_check_t item = irq_checks.pop_front();
      automatic bit seen = 1'b0;
      irq_checks_done++;
      for (longint unsigned c = item.from_cycle; c <= item.to_cycle; c++)
      if (irq_history[12'(c)] == item.level) seen = 1'b1;
      if (!seen)
        fail($sformatf(
             "irq never %0d between cycles %0d and %0d, IRQ_STATUS & IRQ_ENABLE says so",
             item.level,
             item.from_cycle,
             item.to_cycle
             ));
    end
    if (rst_n && irq_enable_shadow == 0 && cycle > irq_enable_changed + 4 && irq !== 1'b0)
      fail($sformatf("irq is %b with IRQ_ENABLE 0", irq));
  end

  // RESET CHECKS
  // The first edge in reset is skipped. In a run from a random state, flops
  // whose reset comes through the synchronizer may see no reset edge and
  // only clear at that clock edge.
  bit reset_edge_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      reset_edge_seen <= 1'b0;
    end else begin
      reset_edge_seen <= 1'b1;
      if (reset_edge_seen && {s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid,
                              s_axil_rvalid, s_axis_tready, m_axi_awvalid, m_axi_wvalid,
                              m_axi_bready, m_axi_arvalid, m_axi_rready} !== '0)
        fail("a ready or valid output is not low in reset");
    end
  end

  // A reset from the events starts from a known state, so the outputs must
  // be low from the falling edge of rst_n on, with no edge skipped.
  function automatic void check_outputs_quiet(string when);
    logic [10:0] outputs = {
      s_axil_awready,
      s_axil_wready,
      s_axil_arready,
      s_axil_bvalid,
      s_axil_rvalid,
      s_axis_tready,
      m_axi_awvalid,
      m_axi_wvalid,
      m_axi_bready,
      m_axi_arvalid,
      m_axi_rready
    };
    if (outputs !== '0)
      fail($sformatf("ready and valid outputs %b %s, expected all low", outputs, when));
  endfunction

  // FETCH WINDOWS
  bit fetch_forbidden;
  longint unsigned fetch_forbidden_cycle;
  int unsigned forbidden_fetches;

  // BUDGET END
  // The status write request of a job in budget_check must come within cycle_budget cycles of
  // the budget's origin, the first beat of the job's occasion taken after its descriptor read
  // request. The cycle the job before left the scheduler is not seen at the ports, so where
  // that job's first write request came after the first beat, the origin is taken there, which
  // is no earlier than the exit.
  typedef struct {
    longint unsigned cycle;
    logic [7:0]      occasion;
  } first_beat_t;

  first_beat_t first_beats[$];
  bit budget_checked[int unsigned];
  int unsigned budget_checks;

  always @(posedge clk)
    if (rst_n && s_axis_tvalid && s_axis_tready && s_axis_tuser[0])
      first_beats.push_back('{cycle, s_axis_tuser[8:1]});

  function automatic void check_budget_end(job_t job, longint unsigned request_cycle);
    longint unsigned origin = 0;
    bit found = 1'b0;
    string origin_note = "its first beat";
    budget_checked[job.index] = 1'b1;
    budget_checks++;
    if (!job.header_ok) begin
      fail($sformatf("budget check of job %0d, whose header failed its checks", job.index));
      return;
    end
    foreach (first_beats[i])
    if (first_beats[i].cycle >= job.fetch_cycle && first_beats[i].occasion == job.occasion) begin
      origin = first_beats[i].cycle;
      found  = 1'b1;
      break;
    end
    if (!found) begin
      fail($sformatf(
           "budget check of job %0d: no first beat of occasion %0d after its fetch in cycle %0d",
           job.index,
           job.occasion,
           job.fetch_cycle
           ));
      return;
    end
    if (job_checker.exit_known && job_checker.exit_bound > origin) begin
      origin = job_checker.exit_bound;
      origin_note = "the write-back start of the job before";
    end
    if (request_cycle > origin + job.cycle_budget)
      fail($sformatf(
           "job %0d status write request in cycle %0d, %0d cycles after its budget origin (%s), budget %0d",
           job.index,
           request_cycle,
           request_cycle - origin,
           origin_note,
           job.cycle_budget
           ));
    else
      $display(
          "[%0d] job %0d: status write request %0d cycles after its budget origin (%s), budget %0d",
          cycle,
          job.index,
          request_cycle - origin,
          origin_note,
          job.cycle_budget
      );
  endfunction

  function automatic bit budget_end_due(bus_event_t item);
    job_t job;
    if (job_checker.posted() == 0 || !job_checker.fetched.exists(job_checker.head)) return 1'b0;
    job = job_checker.fetched[job_checker.head];
    return job.index < 32 && setup["budget_check"][job.index] && job.status_ok && !job_checker.status_issued &&
        longint'(item.address) == job.status_address;
  endfunction

  function automatic void final_budget_checks();
    for (int unsigned index = 0; index < 32; index++)
    if (setup["budget_check"][index] && !budget_checked.exists(index))
      fail($sformatf("budget check of job %0d never ran, because it wrote no status record", index
           ));
    if (budget_checks != 0) $display("budget end checked for %0d jobs", budget_checks);
  endfunction

  // ABORT TIMING
  // An abort takes effect two cycles after the later of its CTRL write's AW and W handshakes.
  // The handshakes are seen mid-cycle, so a held stream beat can be released from the next cycle
  // on, and a read that wait_reads asked for is checked to be open in the cycle the abort takes
  // effect.
  typedef struct {
    longint unsigned cycle;
    bit              first;
    logic [7:0]      occasion;
    bit              last;
  } taken_beat_t;

  typedef struct {
    int unsigned beat;   // counted from 1 over the run, as wait_stream counts
    int unsigned delay;  // cycles from the abort's handshake to the offer of that beat
    int unsigned abort;  // index into abort_cycles
    int          line;
  } beat_placement_t;

  taken_beat_t taken_beats[$];
  longint unsigned abort_cycles[$];  // later CTRL handshake of each abort
  longint unsigned read_issues[$];  // first AR valid cycle of each descriptor read
  longint unsigned release_wanted[$];  // cycle in which each held beat must first be offered
  beat_placement_t beat_placements[$];
  int unsigned release_delay;
  bit release_armed;
  int unsigned abort_reads_wanted;
  longint unsigned abort_read_cycle;
  bit ctrl_address_taken;
  bit ctrl_data_taken;
  logic [11:0] ctrl_address;
  logic [31:0] ctrl_data;
  logic [3:0] ctrl_strobe;

  always @(posedge clk)
    if (rst_n && s_axis_tvalid && s_axis_tready)
      taken_beats.push_back('{cycle, s_axis_tuser[0], s_axis_tuser[8:1], s_axis_tlast});

  function automatic void note_abort(longint unsigned handshake);
    abort_cycles.push_back(handshake);
    $display(
        "[%0d] abort: later CTRL handshake in cycle %0d, in effect from cycle %0d, %0d reads open",
        cycle, handshake, handshake + 2, u_mem.reads_open());
    if (reads_wanted != 0) begin
      abort_reads_wanted = reads_wanted;
      abort_read_cycle = handshake + 2;
      reads_wanted = 0;
    end
    if (release_armed) begin
      u_stream.release_cycle = handshake + 64'(release_delay);
      release_wanted.push_back(handshake + 64'(release_delay));
      release_armed = 1'b0;
    end
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      ctrl_address_taken = 1'b0;
      ctrl_data_taken = 1'b0;
    end else begin
      if (abort_reads_wanted != 0 && cycle == abort_read_cycle) begin
        if (u_mem.reads_open() < abort_reads_wanted)
          fail($sformatf(
               "abort missed its window: %0d reads open in cycle %0d, where it takes effect, wanted %0d",
               u_mem.reads_open(),
               cycle,
               abort_reads_wanted
               ));
        abort_reads_wanted = 0;
      end
      if (s_axil_awvalid && s_axil_awready) begin
        ctrl_address_taken = 1'b1;
        ctrl_address = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        ctrl_data_taken = 1'b1;
        ctrl_data = s_axil_wdata;
        ctrl_strobe = s_axil_wstrb;
      end
      if (ctrl_address_taken && ctrl_data_taken) begin
        ctrl_address_taken = 1'b0;
        ctrl_data_taken = 1'b0;
        if ((ctrl_address & 12'hFFC) == REG_CTRL && ctrl_strobe[0] && ctrl_data[1])
          note_abort(cycle);
      end
    end
  end

  // BUS LOG
  task automatic drain_bus_log();
    bus_event_t item;
    while (u_mem.pop_event(
        item
    )) begin
      case (item.kind)
        BUS_READ_ISSUE: begin
          read_issues.push_back(longint'(item.issue_cycle));
          if (fetch_forbidden && item.issue_cycle > fetch_forbidden_cycle) begin
            forbidden_fetches++;
            fail($sformatf(
                 "descriptor read at %h issued in cycle %0d while fetching must stay stopped",
                 item.address,
                 item.issue_cycle
                 ));
          end
          job_checker.read_issue(item, u_mem.peek(item.address), u_mem.peek(item.address + 16));
        end
        BUS_WRITE_ISSUE: begin
          if (budget_end_due(item))
            check_budget_end(job_checker.fetched[job_checker.head], longint'(item.issue_cycle));
          job_checker.write_issue(item);
        end
        default: job_checker.write_answer(item);
      endcase
    end
  endtask

  always @(negedge clk) if (rst_n) drain_bus_log();

  // RESET POINT
  // Where a reset fell in the held job, as the bus log shows it. No port
  // shows a running OSD attempt, and the reset clears the job and the
  // counters, so the point is told only as before or in write-back.
  int unsigned jobs_at_reset;  // completed jobs before the last event reset
  int unsigned resets_in_writeback;

  function automatic int unsigned status_field(job_t job, int unsigned low);
    logic [127:0] line = u_mem.peek(job.status_address);
    return int'(line[low+:8]);
  endfunction

  function automatic void report_reset_point();
    job_t job;
    if (job_checker.posted() == 0 || !job_checker.fetched.exists(job_checker.head)) begin
      $display("[%0d] reset point: no job held", cycle);
    end else begin
      job = job_checker.fetched[job_checker.head];
      if (job_checker.beat_writes.size() != 0 || job_checker.status_issued) begin
        resets_in_writeback++;
        $display("[%0d] reset point: job %0d in write-back, %0d of %0d record lines issued%s",
                 cycle, job.index, job_checker.beat_writes.size(), 2 * job.candidates,
                 job_checker.status_issued ? " and its status" : "");
      end else begin
        $display("[%0d] reset point: job %0d held before its write-back", cycle, job.index);
      end
    end
  endfunction

  // RESET
  // Reset is asserted and released between clock edges. The register read
  // is driven at the first edge after the release, where the stream and
  // memory models also act without a random stall.
  task automatic apply_reset(int unsigned cycles);
    logic [31:0] value;
    longint unsigned reads_before = u_axil.reads_done;
    longint unsigned offers_before = u_stream.release_offers;
    longint unsigned ready_before = u_mem.release_ready_cycles;
    int unsigned writes_open;
    int unsigned answers_open;
    int unsigned reads_open;
    bit read_driven = 1'b0;
    bit offer_due;

    @(negedge clk);
    drain_bus_log();
    report_reset_point();
    writes_open  = u_mem.writes_open();
    answers_open = u_mem.answers_open();
    reads_open   = u_mem.reads_open();
    writes_cut += writes_open;
    $display(
        "[%0d] reset: %0d writes open (%0d with all data in), %0d reads open (%0d beats given)",
        cycle, writes_open, answers_open, reads_open, reads_open != 0 ? u_mem.read_beat : 0);
    if (writes_open < writes_wanted || answers_open < answers_wanted || reads_open < reads_wanted)
      fail($sformatf(
           "reset missed its window: writes, answers, reads open %0d %0d %0d, wanted %0d %0d %0d",
           writes_open,
           answers_open,
           reads_open,
           writes_wanted,
           answers_wanted,
           reads_wanted
           ));
    writes_wanted = 0;
    answers_wanted = 0;
    reads_wanted = 0;
    rst_n = 1'b0;
    jobs_at_reset = job_checker.completed_jobs.size();
    job_checker.reset();
    irq_enable_shadow  = '0;
    irq_enable_changed = cycle;
    irq_checks.delete();
    ring_base_shadow = 0;
    ring_size_shadow = 0;
    tail_shadow = '0;
    #0.1;
    check_outputs_quiet("just after rst_n fell");
    repeat (cycles) begin
      @(negedge clk);
      check_outputs_quiet($sformatf("in reset at cycle %0d", cycle));
    end
    offer_due = u_stream.offer_due();
    rst_n = 1'b1;
    resets_applied++;

    fork
      begin
        reg_read(REG_ID, value, 1'b1);
        if (value !== BLOCK_ID) fail($sformatf("ID read %h after reset", value));
      end
      begin
        @(posedge clk);
        @(negedge clk);
        read_driven = s_axil_arvalid;
      end
    join

    // First cycle after release
    if (read_driven) release_reads++;
    else fail("no register read was driven in the first cycle after release");
    if (u_stream.release_offers != offers_before) release_beats++;
    else if (offer_due) fail("no stream beat was offered in the first cycle after release");
    if (u_mem.release_ready_cycles != ready_before) release_ready++;
    else fail("the memory channels were not ready in the first cycle after release");
    if (u_axil.reads_done == reads_before) fail("the register read after reset was not served");
  endtask

  // STEPS
  // The memory model changes only at clock edges. Its state is sampled just
  // after an edge, so a reset step that follows falls before the next edge
  // and meets the state that was seen.
  task automatic wait_memory();
    do begin
      @(posedge clk);
      #0.1;
    end while (u_mem.writes_open() < writes_wanted || u_mem.answers_open() < answers_wanted ||
               u_mem.reads_open() < reads_wanted);
  endtask

  task automatic wait_head(int unsigned index);
    logic [31:0] value;
    forever begin
      reg_read(REG_RING_HEAD, value);
      if (value[15:0] == 16'(index)) break;
      repeat (POLL_CYCLES) @(posedge clk);
    end
  endtask

  // READS AGAINST A JOB'S END
  function automatic void compare_read(step_t step, logic [31:0] value, string when);
    registers_compared++;
    if (value !== 32'(step.second)) begin
      register_mismatches++;
      fail($sformatf(
           "events.txt:%0d: register %h read %h %s, expected %h",
           step.line,
           12'(step.first),
           value,
           when,
           32'(step.second)
           ));
    end
  endfunction

  task automatic check_running(step_t step, output bit running);
    drain_bus_log();
    running = job_checker.posted() != 0 && job_checker.head == step.ring_index;
    if (!running)
      fail($sformatf(
           "events.txt:%0d: job %0d is not running, the head is %0d with %0d jobs posted",
           step.line,
           step.ring_index,
           job_checker.head,
           job_checker.posted()
           ));
  endtask

  // The job's status response must come after the read's AR handshake, or the read does not
  // show the registers of a running job and the step fails.
  task automatic read_held(step_t step);
    logic [31:0] value;
    int unsigned ends;
    bit running;
    check_running(step, running);
    if (!running) return;
    ends = job_checker.completions.size();
    reg_read(12'(step.first), value);
    drain_bus_log();
    if (job_checker.completions.size() > ends &&
        job_checker.completions[ends] <= read_address_cycle) begin
      fail($sformatf(
           "events.txt:%0d: read missed its window, AR in cycle %0d and job %0d answered in cycle %0d",
           step.line,
           read_address_cycle,
           step.ring_index,
           job_checker.completions[ends]
           ));
      return;
    end
    compare_read(step, value, "during its job");
  endtask

  function automatic bit status_answered(job_t job);
    longint unsigned address;
    bit offered;
    offered = u_mem.response_offered(address);
    return offered && m_axi_bready && address == job.status_address;
  endfunction

  // The response is seen mid-cycle, so the read's AR is driven from the next clock edge on and
  // its handshake can fall in cycle 1 at the earliest.
  task automatic read_at_status(step_t step);
    job_t job;
    longint unsigned response_cycle;
    logic [31:0] value;
    bit running;
    @(negedge clk);
    check_running(step, running);
    if (!running) return;
    job = ring_job(step.ring_index);
    while (!status_answered(job)) begin
      @(negedge clk);
      if (!rst_n) begin
        fail($sformatf("events.txt:%0d: reset before job %0d ended", step.line, step.ring_index));
        return;
      end
    end
    response_cycle = cycle;
    repeat (step.cycles - 1) @(posedge clk);
    reg_read(12'(step.first), value, 1'b1);
    if (read_address_cycle != response_cycle + 64'(step.cycles)) begin
      fail($sformatf(
           "events.txt:%0d: AR of %h taken in cycle %0d, %0d cycles after the status response of job %0d, wanted %0d",
           step.line,
           12'(step.first),
           read_address_cycle,
           read_address_cycle - response_cycle,
           step.ring_index,
           step.cycles
           ));
      return;
    end
    $display("[%0d] job %0d: %h read %h with AR %0d cycles after the status response",
             read_address_cycle, step.ring_index, 12'(step.first), value, step.cycles);
    compare_read(step, value, $sformatf("%0d cycles after the status response", step.cycles));
  endtask

  // The write's valids are driven from the cycle after the one in which beat BEAT - DELAY - 2 is
  // taken. With AW and W taken in their first valid cycle and one beat taken every cycle, the
  // handshake falls two cycles after that beat, beat BEAT - DELAY + 1 is taken in the cycle after
  // the handshake and beat BEAT is offered DELAY cycles after it. What the block takes from the
  // cycle in which the abort takes effect is up to the block, so the end of the run checks the
  // beat taken in the cycle after the handshake.
  task automatic abort_before_beat(step_t step);
    int unsigned aborts = abort_cycles.size();
    while (u_stream.taken < step.first - step.second - 2) @(negedge clk);
    reg_write(REG_CTRL, 32'h3, 4'hF, 1'b1);
    if (abort_cycles.size() != aborts + 1)
      fail($sformatf("events.txt:%0d: the CTRL write showed no abort handshake", step.line));
    else beat_placements.push_back('{int'(step.first), int'(step.second), aborts, step.line});
  endtask

  task automatic run_step(step_t step);
    logic [31:0] value;
    case (step.name)
      "wait_beats": begin
        longint unsigned start = u_stream.taken;
        while (u_stream.taken < start + step.first) @(posedge clk);
      end
      "wait_head": wait_head(int'(step.first));
      "wait_cycles": repeat (int'(step.first)) @(posedge clk);
      "wait_stream": while (u_stream.taken < step.first) @(posedge clk);
      "wait_writes": begin
        writes_wanted = int'(step.first);
        wait_memory();
      end
      "wait_answers": begin
        answers_wanted = int'(step.first);
        wait_memory();
      end
      "wait_reads": begin
        reads_wanted = int'(step.first);
        wait_memory();
      end
      "wait_responses": begin
        int unsigned ends = job_checker.completions.size();
        while (64'(job_checker.records_answered) < step.first) begin
          @(posedge clk);
          if (job_checker.completions.size() != ends) begin
            fail($sformatf(
                 "events.txt:%0d: the job ended before %0d record responses were seen",
                 step.line,
                 step.first
                 ));
            break;
          end
        end
      end
      "read_at_status": read_at_status(step);
      "read_held": read_held(step);
      "reset": begin
        apply_reset(EVENT_RESET_CYCLES);
        if (setup["register_setup"] != 0) setup_registers();
      end
      "write_reg": reg_write(12'(step.first), 32'(step.second));
      "write_strb": reg_write(12'(step.first), 32'(step.second), 4'(step.data));
      "forbid_fetch": begin
        drain_bus_log();
        fetch_forbidden = 1'b1;
        fetch_forbidden_cycle = cycle;
      end
      "allow_fetch": begin
        drain_bus_log();
        fetch_forbidden = 1'b0;
      end
      "read_reg": begin
        reg_read(12'(step.first), value);
        if (value !== 32'(step.second)) begin
          register_mismatches++;
          fail($sformatf(
               "events.txt:%0d: register %h read %h, expected %h",
               step.line,
               step.first,
               value,
               step.second
               ));
        end
      end
      "read_error": u_mem.set_read_error(step.first);
      "slow_read": u_mem.set_read_delay(step.first, int'(step.second));
      "release_after_abort": begin
        release_delay = int'(step.first);
        release_armed = 1'b1;
      end
      "abort_before_beat": abort_before_beat(step);
      "write_error": u_mem.set_write_error(step.first);
      "tail": reg_write(REG_RING_TAIL, 32'(step.first));
      "write_mem": u_mem.poke(step.first, step.data);
      default: fail({"unknown step ", step.name});
    endcase
  endtask

  // END OF RUN
  // The end condition must hold across a quiet interval, so that a fetch
  // that has not started yet is not mistaken for an idle block.
  task automatic wait_for_end();
    logic [31:0] head;
    logic [31:0] status;
    logic [31:0] irq_status;
    int unsigned quiet = 0;
    while (quiet < 2) begin
      reg_read(REG_RING_HEAD, head);
      reg_read(REG_STATUS, status);
      reg_read(REG_IRQ_STATUS, irq_status);
      if (head[15:0] == 16'(expected_head) && (status & STATUS_IDLE) != 0 && u_mem.outstanding() == 0)
        quiet++;
      else quiet = 0;
      repeat (quiet > 0 ? QUIET_CYCLES : POLL_CYCLES) @(posedge clk);
    end
  endtask

  // ABORT CHECKS
  // Jobs listed in abortable_jobs are checked by rule, because which of
  // their candidates end ABORTED depends on timing. The model's lines for
  // them describe the run without the abort.
  bit rule_lines[longint unsigned];
  int unsigned aborted_records;
  int unsigned aborted_jobs;

  function automatic logic [31:0] memory_word(longint unsigned address);
    logic [127:0] line = u_mem.peek(address);
    return line[32*int'((address%16)/4)+:32];
  endfunction

  function automatic longint unsigned descriptor_address(int unsigned index);
    return (setup["ring_base"] + 64'(DESCRIPTOR_BYTES) * index) & ADDRESS_MASK;
  endfunction

  function automatic job_t ring_job(int unsigned index);
    longint unsigned address = descriptor_address(index);
    return decode_descriptor(index, u_mem.peek(address), u_mem.peek(address + 16));
  endfunction

  function automatic bit expected_line(longint unsigned address, output expect_line_t item);
    if (!expect_index.exists(address)) begin
      fail($sformatf("no expected line at %h for an abortable job", address));
      return 1'b0;
    end
    item = expect_lines[expect_index[address]];
    return 1'b1;
  endfunction

  function automatic bit line_matches(expect_line_t item);
    return ((u_mem.peek(item.address) ^ item.data) & item.mask) == '0;
  endfunction

  function automatic void mark_rule_lines();
    for (int unsigned index = 0; index < 32; index++) begin
      job_t job;
      if (!setup["abortable_jobs"][index]) continue;
      job = ring_job(index);
      if (job.header_ok)
        for (int unsigned line = 0; line < 2 * job.candidates; line++)
        rule_lines[job.result_address+16*line] = 1'b1;
      rule_lines[job.status_address] = 1'b1;
      rule_lines[job.status_address+16] = 1'b1;
    end
  endfunction

  // DUPLICATE REMOVAL OVER THE RECORDS LEFT
  localparam int unsigned DUPLICATE_BIT = 37;
  localparam int unsigned KEPT_INDEX_LOW = 96;

  function automatic bit kept_before(logic [127:0] winner, logic [127:0] loser,
                                     int unsigned winner_index, int unsigned loser_index);
    if (winner[36] != loser[36]) return !winner[36];
    if (winner[91:80] != loser[91:80]) return winner[91:80] > loser[91:80];
    return winner_index < loser_index;
  endfunction

  function automatic void check_duplicate_flag(
      int unsigned index, int unsigned candidate, int unsigned candidates, bit dup_enable,
      logic [127:0] lines_seen[MAX_CANDIDATES][2], bit left[MAX_CANDIDATES]);
    logic [31:0] entry = memory_word(descriptor_address(index) + 64 + 4 * candidate);
    logic [127:0] first = lines_seen[candidate][0];
    logic [127:0] second = lines_seen[candidate][1];
    bit removed = 1'b0;
    logic [5:0] kept = '0;
    if (!left[candidate] && !second[DUPLICATE_BIT]) return;
    for (int unsigned other = 0; other < candidates && left[candidate] && dup_enable; other++) begin
      logic [31:0] other_entry = memory_word(descriptor_address(index) + 64 + 4 * other);
      int unsigned start = 32'(entry[7:0]);
      int unsigned other_start = 32'(other_entry[7:0]);
      bit ranked = kept_before(lines_seen[other][1], second, other, candidate);
      if (other == candidate || !left[other] || !ranked || other_entry[23:16] != entry[23:16] ||
          other_entry[10:8] == entry[10:8] || lines_seen[other][1][42:40] != second[42:40] ||
          lines_seen[other][0] != first || lines_seen[other][1][31:0] != second[31:0] ||
          other_start >= start + (1 << entry[10:8]) || start >= other_start + (1 << other_entry[10:8]))
        continue;
      if (!removed) kept = 6'(other);
      removed = 1'b1;
    end
    if (second[DUPLICATE_BIT] != removed || (removed && second[KEPT_INDEX_LOW+:6] != kept)) begin
      memory_mismatches++;
      fail($sformatf(
           "job %0d record %0d has duplicate %0d kept %0d, the records left give duplicate %0d kept %0d",
           index,
           candidate,
           second[DUPLICATE_BIT],
           second[KEPT_INDEX_LOW+:6],
           removed,
           kept
           ));
    end
  endfunction

  // A record matches the model or is ABORTED with only its size and level kept.
  // An outcome that was final when the abort took effect is kept: INVALID from
  // the header check, UNDERRUN once the occasion ended, a list outcome once its
  // decode's list decoding ended, and a member that OSD decides once its
  // decode's attempt reported or was skipped. List outcomes become final in the
  // model's numbering and decodes queue for OSD in that order, so the ended
  // decodes form a prefix of that order and the decodes that OSD finished a
  // prefix of those that queue. In an adaptive job the decodes of one two-path
  // group that do not escalate become final together. Only the first queued decode that OSD had not finished can
  // have its attempt abandoned, and that attempt counts once in the status.
  // ABORTED records take no part in duplicate removal, so the duplicate flag
  // and kept index are taken from the records left rather than from the model.
  localparam int unsigned OSD_SKIPPED_BIT = 39;
  localparam int unsigned TWO_PATH_BIT = 43;
  localparam int unsigned ESCALATED_BIT = 44;
  localparam int unsigned REJECTED_BIT = 45;
  localparam int unsigned STATUS_ESCALATIONS_LOW = 16;  // in the second status line
  localparam int unsigned STATUS_REJECTIONS_LOW = 24;
  localparam logic [3:0] OUTCOME_UNDERRUN = 4'd3;

  typedef struct {
    int unsigned list_kept;
    int unsigned list_aborted;
    int unsigned osd_kept;
    int unsigned osd_aborted;
    int unsigned osd_skipped;   // kept members decided by OSD, in the skipped form
    int          group;         // two-path group, -1 where decodes.txt gives none
    bit          escalated;     // the model's records carry escalated
    bit          rejected;      // and rejected
  } decode_tally_t;

  int unsigned aborts_in_attempts;
  int unsigned aborted_kept_duplicates;
  int unsigned open_count_jobs;

  function automatic void check_abortable_job(int unsigned index);
    job_t job = ring_job(index);
    bit must_abort = setup["aborted_jobs"][index];
    bit dup_enable = memory_word(descriptor_address(index) + 4) [9];
    int unsigned aborted = 0;
    int unsigned passes = 0;
    int unsigned osd_passes = 0;
    int unsigned duplicates = 0;
    int unsigned decodes = 0;
    int unsigned first_open_list;  // first decode whose list decoding had not ended
    int unsigned first_open_osd;  // first queued decode that OSD had not finished
    int last_ended = -1;
    int last_osd_final = -1;
    int unsigned attempts_done = 0;
    int unsigned kept_escalations = 0;  // decodes kept with escalated records
    int unsigned kept_rejections = 0;
    int abandoned;
    logic [127:0] lines_seen[MAX_CANDIDATES][2];
    logic [127:0] model_second[MAX_CANDIDATES];
    bit left[MAX_CANDIDATES];  // PASS records that are not ABORTED
    bit record_aborted[MAX_CANDIDATES];
    decode_tally_t tally[MAX_CANDIDATES];
    expect_line_t first;
    expect_line_t second;
    expect_line_t status_line;
    logic [127:0] status_first;
    logic [127:0] status_second;
    logic [31:0] expected_word;
    bit all_cces;

    if (!expected_line(job.status_address, status_line)) return;
    status_first = u_mem.peek(job.status_address);
    status_second = u_mem.peek(job.status_address + 16);
    all_cces = status_first[63:56] == status_line.data[63:56];
    foreach (tally[d]) tally[d] = '{0, 0, 0, 0, 0, -1, 1'b0, 1'b0};

    // RECORDS
    for (int unsigned candidate = 0; candidate < job.candidates && job.header_ok; candidate++) begin
      longint unsigned address = job.result_address + 64'(RECORD_BYTES) * candidate;
      int unsigned key = 64 * index + candidate;
      logic [31:0] entry = memory_word(descriptor_address(index) + 64 + 4 * candidate);
      // A PBCH record carries the level and size of a 32-bit DCI at AL8, not the entry's bits.
      logic [2:0] aborted_level = job.pbch ? 3'd3 : entry[10:8];
      logic [7:0] aborted_size = job.pbch ? 8'd32 : entry[23:16];
      logic [127:0] aborted_second = {
        5'b0, aborted_level, aborted_size, 16'b0, 32'b0, 28'b0, OUTCOME_ABORTED, 32'b0
      };
      logic [127:0] seen_first = u_mem.peek(address);
      logic [127:0] seen_second = u_mem.peek(address + 16);
      bit decoded = decode_number.exists(key);
      int unsigned decode = decoded ? decode_number[key] : 0;
      if (!expected_line(address, first) || !expected_line(address + 16, second)) return;
      lines_seen[candidate][0] = seen_first;
      lines_seen[candidate][1] = seen_second;
      model_second[candidate] = second.data;
      left[candidate] = 1'b0;
      record_aborted[candidate] = 1'b0;
      if (!decoded && second.data[35:32] inside {OUTCOME_PASS, 4'd0}) begin
        fail($sformatf("decodes.txt gives no decode for job %0d record %0d", index, candidate));
        return;
      end
      if (decoded && decode + 1 > decodes) decodes = decode + 1;
      if (decoded && decode_group.exists(key)) tally[decode].group = decode_group[key];
      if (decoded) tally[decode].escalated = second.data[ESCALATED_BIT];
      if (decoded) tally[decode].rejected = second.data[REJECTED_BIT];
      second.mask[DUPLICATE_BIT] = 1'b0;
      second.mask[KEPT_INDEX_LOW+:6] = '0;
      if (expected_form(first, seen_first) && expected_form(second, seen_second)) begin
        left[candidate] = seen_second[35:32] == OUTCOME_PASS;
        if (seen_second[35:32] == OUTCOME_PASS) passes++;
        if (seen_second[35:32] == OUTCOME_PASS && seen_second[36]) osd_passes++;
        if (seen_second[DUPLICATE_BIT]) duplicates++;
        if (decoded && decided_by_osd[key]) begin
          tally[decode].osd_kept++;
          tally[decode].osd_skipped += int'(seen_second[OSD_SKIPPED_BIT]);
        end else if (decoded) begin
          tally[decode].list_kept++;
        end
      end else if (seen_first == '0 && seen_second == aborted_second) begin
        aborted++;
        record_aborted[candidate] = 1'b1;
        if (decoded && decided_by_osd[key]) tally[decode].osd_aborted++;
        else if (decoded) tally[decode].list_aborted++;
        else if (!(second.data[35:32] == OUTCOME_UNDERRUN && !all_cces)) begin
          memory_mismatches++;
          fail($sformatf(
               "job %0d record %0d is ABORTED, but its outcome %0d was final before the abort",
               index,
               candidate,
               second.data[35:32]
               ));
        end
      end else begin
        memory_mismatches++;
        fail($sformatf(
             "job %0d record %0d is %h %h, neither the model's %h %h nor ABORTED",
             index,
             candidate,
             seen_second,
             seen_first,
             second.data,
             first.data
             ));
      end
    end
    aborted_records += aborted;
    for (int unsigned candidate = 0; candidate < job.candidates && job.header_ok; candidate++) begin
      check_duplicate_flag(index, candidate, job.candidates, dup_enable, lines_seen, left);
    end

    // ORDER OF FINAL OUTCOMES
    first_open_list = decodes;
    first_open_osd  = decodes;
    for (int unsigned d = 0; d < decodes; d++) begin
      decode_tally_t t = tally[d];
      if ((t.list_kept != 0 && t.list_aborted != 0) || (t.osd_kept != 0 && t.osd_aborted != 0))
        fail($sformatf("job %0d decode %0d has members both kept and ABORTED", index, d));
      if (t.osd_kept != 0 && t.list_aborted != 0)
        fail($sformatf(
             "job %0d decode %0d has OSD outcomes final before its list outcomes", index, d));
      if (t.osd_skipped != 0 && t.osd_skipped != t.osd_kept)
        fail($sformatf("job %0d decode %0d mixes attempted and skipped records", index, d));
      if (t.list_aborted != 0 && first_open_list == decodes) first_open_list = d;
      if (t.osd_aborted != 0 && first_open_osd == decodes) first_open_osd = d;
      if (t.list_kept != 0 || t.osd_kept != 0) last_ended = int'(d);
      if (t.osd_kept != 0) last_osd_final = int'(d);
      if (t.osd_kept != 0 && t.osd_skipped == 0) attempts_done++;
    end
    for (int unsigned d = 0; d < decodes; d++) begin
      if (tally[d].escalated && (tally[d].list_kept != 0 || tally[d].osd_kept != 0))
        kept_escalations++;
      if (tally[d].rejected && (tally[d].list_kept != 0 || tally[d].osd_kept != 0))
        kept_rejections++;
      if (tally[d].group < 0 || tally[d].escalated || tally[d].list_aborted == 0) continue;
      for (int unsigned other = 0; other < decodes; other++) begin
        if (tally[other].group != tally[d].group || tally[other].escalated ||
            (tally[other].list_kept == 0 && tally[other].osd_kept == 0))
          continue;
        memory_mismatches++;
        fail($sformatf(
             "job %0d decodes %0d and %0d of two-path group %0d do not escalate, but only decode %0d is ABORTED",
             index,
             other,
             d,
             tally[d].group,
             d
             ));
      end
    end
    if (last_ended > int'(first_open_list)) begin
      memory_mismatches++;
      fail($sformatf(
           "job %0d decode %0d kept its outcomes, but decode %0d before it is ABORTED in list decoding",
           index,
           last_ended,
           first_open_list
           ));
    end
    if (last_osd_final > int'(first_open_osd)) begin
      memory_mismatches++;
      fail($sformatf(
           "job %0d decode %0d kept its OSD outcomes, but decode %0d queued before it is ABORTED",
           index,
           last_osd_final,
           first_open_osd
           ));
    end
    for (int unsigned candidate = 0; candidate < job.candidates && job.header_ok; candidate++) begin
      int unsigned kept = int'(model_second[candidate][KEPT_INDEX_LOW+:6]);
      if (!record_aborted[candidate] && model_second[candidate][DUPLICATE_BIT] &&
          kept < job.candidates && record_aborted[kept]) begin
        aborted_kept_duplicates++;
        $display(
            "job %0d record %0d keeps its PASS while record %0d, kept over it without the abort, is ABORTED",
            index, candidate, kept);
      end
    end

    // STATUS
    if (!expected_line(job.status_address + 16, second)) return;
    first = status_line;
    if (status_first[18:16] == COMPLETION_ABORTED) begin
      aborted_jobs++;
      abandoned = int'(status_first[79:72]) - int'(attempts_done);
      expected_word = first.data[31:0];
      expected_word[18:16] = COMPLETION_ABORTED;
      second.mask[STATUS_ESCALATIONS_LOW+:8] = '0;
      second.mask[STATUS_REJECTIONS_LOW+:8] = '0;
      if (status_first[31:0] !== expected_word || status_first[55:32] !== first.data[55:32] ||
          status_first[63:56] > first.data[63:56] || status_first[71:64] != 8'(passes) ||
          abandoned < 0 || abandoned > 1 || status_first[87:80] != 8'(osd_passes) ||
          status_first[95:88] != 8'(duplicates) ||
          status_second[STATUS_ESCALATIONS_LOW+:8] < 8'(kept_escalations) ||
          status_second[STATUS_ESCALATIONS_LOW+:8] > second.data[STATUS_ESCALATIONS_LOW+:8] ||
          status_second[STATUS_REJECTIONS_LOW+:8] < 8'(kept_rejections) ||
          status_second[STATUS_REJECTIONS_LOW+:8] > second.data[STATUS_REJECTIONS_LOW+:8] ||
          ((status_second ^ second.data) & second.mask) != '0) begin
        memory_mismatches++;
        fail($sformatf(
             "job %0d aborted status %h %h, expected %h %h with %0d passes, %0d OSD passes, %0d duplicates, at most %0d CCEs, %0d or %0d OSD attempts, %0d to %0d escalations and %0d to %0d rejections",
             index,
             status_second,
             status_first,
             second.data,
             first.data,
             passes,
             osd_passes,
             duplicates,
             first.data[63:56],
             attempts_done,
             attempts_done + 1,
             kept_escalations,
             second.data[STATUS_ESCALATIONS_LOW+:8],
             kept_rejections,
             second.data[STATUS_REJECTIONS_LOW+:8]
             ));
      end else if (abandoned == 1 && (first_open_osd == decodes || first_open_list <= first_open_osd)) begin
        memory_mismatches++;
        fail($sformatf(
             "job %0d counts an abandoned OSD attempt, but no decode was queued for one when the abort came",
             index
             ));
      end
      if (abandoned == 1) aborts_in_attempts++;
      $display(
          "job %0d aborted: decodes %0d of %0d ended list decoding, %0d OSD attempts reported, %0d abandoned, %0d records ABORTED",
          index, first_open_list, decodes, attempts_done, abandoned, aborted);
    end else if (must_abort || aborted != 0 || !line_matches(first) || !line_matches(second)) begin
      memory_mismatches++;
      fail($sformatf(
           "job %0d status %h %h with %0d ABORTED records, expected %s",
           index,
           status_second,
           status_first,
           aborted,
           must_abort ? "completion ABORTED" : "ABORTED or the model's status"
           ));
    end
  endfunction

  // Every counter is checked against the status records in memory of the jobs completed since
  // the last reset. A job whose header failed its checks adds only to CNT_JOBS and, when it
  // completed MALFORMED, to CNT_MALFORMED. WRITE_ERROR is no stream flag.
  task automatic check_counts();
    int unsigned jobs = 0;
    int unsigned records = 0;
    int unsigned passes = 0;
    int unsigned malformed = 0;
    int unsigned stream_errors = 0;
    int unsigned attempts = 0;
    int unsigned osd_passes = 0;
    int unsigned escalations = 0;
    int unsigned rejections = 0;
    for (int i = jobs_at_reset; i < job_checker.completed_jobs.size(); i++) begin
      job_t job = job_checker.completed_jobs[i];
      logic [127:0] status = u_mem.peek(job.status_address);
      jobs++;
      if (status[18:16] == COMPLETION_MALFORMED) malformed++;
      if (!job.header_ok) continue;
      records += status_field(job, 48);
      passes += status_field(job, 64);
      attempts += status_field(job, 72);
      osd_passes += status_field(job, 80);
      escalations += int'(u_mem.peek(job.status_address + 16) [STATUS_ESCALATIONS_LOW+:8]);
      rejections += int'(u_mem.peek(job.status_address + 16) [STATUS_REJECTIONS_LOW+:8]);
      if (status[27:24] != '0) stream_errors++;
    end
    check_count(REG_CNT_JOBS, "CNT_JOBS", jobs, "status records are");
    check_count(REG_CNT_RECORDS, "CNT_RECORDS", records, "records are counted");
    check_count(REG_CNT_PASSES, "CNT_PASSES", passes, "PASS records are counted");
    check_count(REG_CNT_MALFORMED, "CNT_MALFORMED", malformed, "MALFORMED completions are");
    check_count(REG_CNT_STREAM_ERRORS, "CNT_STREAM_ERRORS", stream_errors,
                "status records with a stream flag are");
    check_count(REG_CNT_OSD_ATTEMPTS, "CNT_OSD_ATTEMPTS", attempts, "OSD attempts are counted");
    check_count(REG_CNT_OSD_PASSES, "CNT_OSD_PASSES", osd_passes, "OSD passes are counted");
    check_count(REG_CNT_ESCALATIONS, "CNT_ESCALATIONS", escalations, "escalations are counted");
    check_count(REG_CNT_REJECTIONS, "CNT_REJECTIONS", rejections, "rejections are counted");
  endtask

  task automatic check_count(logic [11:0] offset, string name, int unsigned expected, string what);
    logic [31:0] value;
    reg_read(offset, value);
    registers_compared++;
    if (value != expected) begin
      register_mismatches++;
      fail($sformatf("%s is %0d, %0d %s in memory", name, value, expected, what));
    end
  endtask

  // Where the OSD budget decides, a line may match its other form, and every line of one decode
  // must then take the form its first telling line took.
  bit other_form[int unsigned];

  function automatic bit expected_form(expect_line_t item, logic [127:0] seen);
    bit first = ((seen ^ item.data) & item.mask) == '0;
    bit second = item.has_other && ((seen ^ item.other) & item.mask) == '0;
    if (!item.has_other || first == second) return first;
    if (!other_form.exists(item.group)) other_form[item.group] = second;
    return other_form[item.group] == second;
  endfunction

  // A line of a job that a reset may have cut holds the job's line when the
  // memory stored a W beat in it, and its contents from before the run
  // otherwise.
  int unsigned cut_lines;
  int unsigned cut_lines_stored;

  function automatic bit cut_line_matches(expect_line_t item, logic [127:0] seen);
    cut_lines++;
    if (u_mem.stored_cycle.exists(item.address)) begin
      cut_lines_stored++;
      return ((seen ^ item.data) & item.mask) == '0;
    end
    return seen === (initial_lines.exists(item.address) ? initial_lines[item.address] : '0);
  endfunction

  // COUNTS OF A JOB WHOSE FORMS THE BUDGET DECIDES
  // The model leaves the status counts of such a job open, so they are checked against its
  // records as found: the PASS records, the OSD passes, one attempt per decode in the attempted
  // form and, where that is open too, the duplicates.
  localparam int unsigned STATUS_COUNTS_LOW = 64;

  function automatic void check_open_counts(job_t job);
    expect_line_t status_line;
    logic [127:0] status;
    logic [127:0] second;
    int unsigned passes = 0;
    int unsigned osd_passes = 0;
    int unsigned duplicates = 0;
    bit attempted[int unsigned];
    bit open_duplicates;
    if (!job.header_ok || !job.status_ok || setup["abortable_jobs"][job.index] ||
        !expect_index.exists(
            job.status_address
        ))
      return;
    status_line = expect_lines[expect_index[job.status_address]];
    if (status_line.cut || status_line.mask[STATUS_COUNTS_LOW+:24] != '0 || !line_matches(
            status_line
        ))
      return;
    status = u_mem.peek(job.status_address);
    open_duplicates = status_line.mask[STATUS_COUNTS_LOW+24+:8] == '0;
    for (int unsigned candidate = 0; candidate < job.candidates; candidate++) begin
      longint unsigned address = job.result_address + 64'(RECORD_BYTES) * candidate;
      second = u_mem.peek(address + 16);
      if (second[35:32] == OUTCOME_PASS) passes++;
      if (second[35:32] == OUTCOME_PASS && second[36]) osd_passes++;
      if (second[DUPLICATE_BIT]) duplicates++;
      for (int unsigned half = 0; half < 2; half++) begin
        expect_line_t item;
        if (!expect_index.exists(address + 16 * half)) continue;
        item = expect_lines[expect_index[address+16*half]];
        if (item.has_other && other_form.exists(item.group) && !other_form[item.group])
          attempted[item.group] = 1'b1;
      end
    end
    if (status[STATUS_COUNTS_LOW+:8] != 8'(passes) ||
        status[STATUS_COUNTS_LOW+8+:8] != 8'(attempted.size()) ||
        status[STATUS_COUNTS_LOW+16+:8] != 8'(osd_passes) ||
        (open_duplicates && status[STATUS_COUNTS_LOW+24+:8] != 8'(duplicates))) begin
      memory_mismatches++;
      fail($sformatf(
           "job %0d status counts %0d passes, %0d OSD attempts, %0d OSD passes and %0d duplicates, its records give %0d, %0d, %0d and %0d",
           job.index,
           status[STATUS_COUNTS_LOW+:8],
           status[STATUS_COUNTS_LOW+8+:8],
           status[STATUS_COUNTS_LOW+16+:8],
           status[STATUS_COUNTS_LOW+24+:8],
           passes,
           attempted.size(),
           osd_passes,
           duplicates
           ));
    end
    open_count_jobs++;
  endfunction

  // True when the model leaves a counter of check_counts open
  function automatic bit counters_open();
    foreach (expect_registers[i])
    if (expect_registers[i].offset inside {REG_CNT_PASSES, REG_CNT_OSD_ATTEMPTS, REG_CNT_OSD_PASSES} &&
        expect_registers[i].mask == '0)
      return 1'b1;
    return 1'b0;
  endfunction

  task automatic compare_memory();
    if (setup["abortable_jobs"] != 0) mark_rule_lines();
    foreach (expect_lines[i]) begin
      logic [127:0] seen = u_mem.peek(expect_lines[i].address);
      if (rule_lines.exists(expect_lines[i].address)) continue;
      lines_compared++;
      if (expect_lines[i].cut) begin
        if (!cut_line_matches(expect_lines[i], seen)) begin
          memory_mismatches++;
          fail($sformatf(
               "memory %h is %h, expected %s",
               expect_lines[i].address,
               seen,
               u_mem.stored_cycle.exists(
                   expect_lines[i].address
               ) ? $sformatf(
                   "%h under mask %h, because a W beat was stored there",
                   expect_lines[i].data,
                   expect_lines[i].mask
               ) : "its contents from before the run, because no W beat was stored there"
               ));
        end
      end else if (!expected_form(expect_lines[i], seen)) begin
        memory_mismatches++;
        if (memory_mismatches <= MISMATCH_REPORTS)
          fail($sformatf(
               "memory %h is %h, expected %h under mask %h%s",
               expect_lines[i].address,
               seen,
               expect_lines[i].data,
               expect_lines[i].mask,
               expect_lines[i].has_other ? $sformatf(
                   " or its skipped form %h in group %0d",
                   expect_lines[i].other,
                   expect_lines[i].group
               ) : ""
               ));
      end
    end
    if (memory_mismatches > MISMATCH_REPORTS)
      $display("%0d more memory lines differ", memory_mismatches - MISMATCH_REPORTS);
    if (cut_lines != 0)
      $display("lines of a job cut by a reset: %0d of %0d written", cut_lines_stored, cut_lines);
    foreach (job_checker.completed_jobs[i]) check_open_counts(job_checker.completed_jobs[i]);
    if (open_count_jobs != 0)
      $display("status counts of %0d jobs checked against their records", open_count_jobs);
    for (int unsigned index = 0; index < 32; index++)
      if (setup["abortable_jobs"][index]) check_abortable_job(index);
    if (setup["abortable_jobs"] != 0 || counters_open()) check_counts();
    if (setup["abortable_jobs"] != 0)
      $display(
          "abortable jobs: %0d ended ABORTED, %0d records ABORTED", aborted_jobs, aborted_records
      );
  endtask

  // CCES ARRIVED AT AN ABORT
  // A job in cce_check owns the beats of the run that starts with the first beat of its occasion
  // taken after its descriptor read request, up to its tlast or the next first beat. Only beats
  // taken before the first abort after that request takes effect count, and the status record
  // must report exactly the CCEs that they complete.
  function automatic void check_abort_cces(int unsigned index);
    logic [31:0] word_0 = memory_word(descriptor_address(index));
    int unsigned cces = int'(word_0[23:16]);
    int unsigned beats = 0;
    int unsigned expected;
    int unsigned seen;
    int start = -1;
    longint unsigned effect = 0;
    bit found = 1'b0;
    job_t job;
    if (!job_checker.fetched.exists(index)) begin
      fail($sformatf("CCE check of job %0d, which was never fetched", index));
      return;
    end
    job = job_checker.fetched[index];
    foreach (abort_cycles[i])
    if (abort_cycles[i] + 2 > job.fetch_cycle) begin
      effect = abort_cycles[i] + 2;
      found  = 1'b1;
      break;
    end
    if (!found) begin
      fail($sformatf("CCE check of job %0d, which no abort met", index));
      return;
    end
    foreach (taken_beats[i])
    if (taken_beats[i].cycle >= job.fetch_cycle && taken_beats[i].cycle < effect &&
        taken_beats[i].first && taken_beats[i].occasion == job.occasion) begin
      start = i;
      break;
    end
    if (start >= 0)
      for (int i = start; i < taken_beats.size() && taken_beats[i].cycle < effect; i++) begin
        if (i > start && taken_beats[i].first) break;
        beats++;
        if (taken_beats[i].last) break;
      end
    expected = 16 * beats / 108;
    if (expected > cces) expected = cces;
    seen = status_field(job, 56);
    if (seen != expected) begin
      memory_mismatches++;
      fail($sformatf(
           "job %0d reports %0d CCEs arrived, but %0d beats of occasion %0d came before the abort took effect in cycle %0d, %0d CCEs",
           index,
           seen,
           beats,
           job.occasion,
           effect,
           expected
           ));
    end else begin
      $display(
          "job %0d: %0d beats of occasion %0d before the abort took effect in cycle %0d, %0d CCEs",
          index, beats, job.occasion, effect, expected);
    end
  endfunction

  // FIRST BEAT AFTER AN ABORT
  // Every job held when an abort takes effect is ended, a read in flight included, so the first
  // first beat taken from that cycle on is compared with a job whose descriptor read was issued
  // in that cycle or later, and is taken after the read's request.

  function automatic void check_first_beats_after_aborts();
    foreach (abort_cycles[a]) begin
      longint unsigned effect = abort_cycles[a] + 2;
      longint unsigned read_cycle = 0;
      bit read_found = 1'b0;
      foreach (taken_beats[i]) begin
        if (taken_beats[i].cycle < effect || !taken_beats[i].first) continue;
        foreach (read_issues[r])
        if (read_issues[r] >= effect && read_issues[r] < taken_beats[i].cycle) begin
          read_cycle = read_issues[r];
          read_found = 1'b1;
          break;
        end
        if (!read_found)
          fail($sformatf(
               "first beat of occasion %0d taken in cycle %0d, after the abort took effect in cycle %0d and before any descriptor read issued from then on",
               taken_beats[i].occasion,
               taken_beats[i].cycle,
               effect
               ));
        else
          $display(
              "abort: first beat of occasion %0d taken in cycle %0d, after a descriptor read issued in cycle %0d",
              taken_beats[i].occasion,
              taken_beats[i].cycle,
              read_cycle
          );
        break;
      end
    end
  endfunction

  function automatic void check_abort_timing();
    foreach (beat_placements[i]) begin
      beat_placement_t item = beat_placements[i];
      longint unsigned handshake = abort_cycles[item.abort];
      int unsigned anchor = item.beat - item.delay + 1;
      if (anchor > taken_beats.size())
        fail($sformatf("events.txt:%0d: beat %0d was never taken", item.line, anchor));
      else if (taken_beats[anchor-1].cycle != handshake + 1)
        fail($sformatf(
             "events.txt:%0d: abort placement missed, beat %0d taken in cycle %0d with the abort's handshake in cycle %0d, wanted in the cycle after it",
             item.line,
             anchor,
             taken_beats[anchor-1].cycle,
             handshake
             ));
      else
        $display(
            "abort: beat %0d taken in cycle %0d, so beat %0d is offered %0d cycles after the abort's handshake",
            anchor,
            handshake + 1,
            item.beat,
            item.delay
        );
    end
    check_first_beats_after_aborts();
    if (release_armed) fail("release_after_abort met no abort");
    if (u_stream.held_offers.size() != release_wanted.size())
      fail($sformatf(
           "%0d held beats were offered, %0d releases were set",
           u_stream.held_offers.size(),
           release_wanted.size()
           ));
    foreach (release_wanted[i])
    if (i < u_stream.held_offers.size()) begin
      if (u_stream.held_offers[i] != release_wanted[i])
        fail($sformatf(
             "held beat %0d first offered in cycle %0d, wanted %0d",
             i,
             u_stream.held_offers[i],
             release_wanted[i]
             ));
      else $display("abort: held beat %0d first offered in cycle %0d", i, release_wanted[i]);
    end
    for (int unsigned index = 0; index < 32; index++)
    if (setup["cce_check"][index]) check_abort_cces(index);
  endfunction

  // REJECTED FLAGS
  // Each tested candidate's record carries rejected exactly when the model rejected its decode,
  // unless the record is ABORTED or a reset may have cut it. expect.hex compares the records in
  // full, and this check ties each flag to its node for the run's report.
  function automatic void check_rejections();
    int unsigned rejected = 0;
    int unsigned first = 0;
    int unsigned last = 0;
    foreach (tested_decodes[i]) begin
      tested_decode_t item = tested_decodes[i];
      job_t job = ring_job(item.index);
      longint unsigned address = job.result_address + 64'(RECORD_BYTES) * item.candidate + 16;
      logic [127:0] seen = u_mem.peek(address);
      if (!job.header_ok || item.candidate >= job.candidates) begin
        fail($sformatf(
             "rejections.txt:%0d: job %0d has no record %0d", item.line, item.index, item.candidate
             ));
        continue;
      end
      if (seen[35:32] == OUTCOME_ABORTED) continue;
      if (expect_index.exists(address) && expect_lines[expect_index[address]].cut) continue;
      if (seen[REJECTED_BIT] != (item.node >= 0)) begin
        memory_mismatches++;
        fail($sformatf(
             "job %0d record %0d has rejected %0d, the model %s",
             item.index,
             item.candidate,
             seen[REJECTED_BIT],
             item.node >= 0 ? $sformatf(
                 "rejects its decode at node %0d of %0d", item.node, item.nodes
             ) : "does not reject its decode"
             ));
      end
      if (item.node < 0) continue;
      rejected++;
      if (item.node == 0) first++;
      if (item.node == int'(item.nodes) - 1) last++;
    end
    if (tested_decodes.size() != 0)
      $display(
          "early rejection: the model rejects %0d of %0d tested records, %0d at the first node end and %0d at the last",
          rejected,
          tested_decodes.size(),
          first,
          last
      );
  endfunction

  task automatic compare_registers();
    logic [31:0] value;
    foreach (expect_registers[i]) begin
      reg_read(expect_registers[i].offset, value);
      registers_compared++;
      if (((value ^ expect_registers[i].value) & expect_registers[i].mask) != '0) begin
        register_mismatches++;
        fail($sformatf(
             "register %h is %h, expected %h under mask %h",
             expect_registers[i].offset,
             value,
             expect_registers[i].value,
             expect_registers[i].mask
             ));
      end
    end
    reg_read(REG_RING_HEAD, value);
    job_checker.final_check(int'(value[15:0]));
  endtask

  // Word 3 of each status record holds the job's cycle count. The OSD attempts, records with
  // osd_skipped and rejections follow for the performance report.
  task automatic report_job_cycles();
    foreach (job_checker.completed_jobs[i]) begin
      job_t job = job_checker.completed_jobs[i];
      logic [127:0] first = u_mem.peek(job.status_address);
      logic [127:0] second = u_mem.peek(job.status_address + 16);
      logic [31:0] cycles = first[127:96];
      int unsigned skipped = 0;
      if (!job.status_ok || cycles == 32'hA5A5_A5A5) continue;
      if (job.header_ok)
        for (int unsigned r = 0; r < job.candidates; r++) begin
          logic [127:0] line = u_mem.peek(job.result_address + 64'(RECORD_BYTES * r) + 16);
          skipped += int'(line[OSD_SKIPPED_BIT]);
        end
      $display("job %0d tag %h took %0d cycles, osd_attempts=%0d osd_skipped=%0d rejections=%0d",
               job.index, job.tag, cycles, first[79:72], skipped,
               second[STATUS_REJECTIONS_LOW+:8]);
      if (longint'(cycles) > longest_job) longest_job = longint'(cycles);
    end
  endtask

  function automatic int unsigned total_errors();
    return errors + load_errors + job_checker.errors + u_mem.violations + u_axil.violations +
        u_stream.parse_errors;
  endfunction

  task automatic finish_test(string reason = "");
    if (finished) return;
    finished = 1'b1;
    if (u_stream.beats.size() != 0)
      $display("note: %0d stream beats were never taken", u_stream.beats.size());
    $display("%s %s seed=%0d cycles=%0d %s %s %s", total_errors() == 0 ? "PASS" : "FAIL",
             test_name, seed, cycle,
             $sformatf("jobs=%0d records=%0d longest_job=%0d lines=%0d regs=%0d beats=%0d",
                       job_checker.jobs_done, job_checker.records_done, longest_job,
                       lines_compared, registers_compared, u_stream.taken),
             $sformatf("irq_checks=%0d resets=%0d dropped=%0d writes_cut=%0d release=%0d/%0d/%0d",
                       irq_checks_done, resets_applied, u_mem.dropped, writes_cut, release_reads,
                       release_beats, release_ready),
             $sformatf("span=%0d errors=%0d mem_diff=%0d reg_diff=%0d%s%s",
                       request_seen ? last_response_cycle - first_request_cycle : 0,
                       total_errors(), memory_mismatches, register_mismatches,
                       $sformatf(" abort_in_attempt=%0d aborted_kept=%0d", aborts_in_attempts,
                                 aborted_kept_duplicates),
                       $sformatf(" reset_in_writeback=%0d cut_lines=%0d/%0d%s",
                                 resets_in_writeback, cut_lines_stored, cut_lines, reason)));
    if (total_errors() != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endtask

  // COVER POINTS OF THE CHECKS
  // Most counts grow in the checks after the last job, and Verilator did not
  // see a cover of the step from one cycle to the next there, so each point
  // is hit in every cycle from the one after its count leaves zero.
  cp_abort_abandons_attempt :
  cover property (@(posedge clk) aborts_in_attempts != 0);

  cp_abort_kept_duplicate :
  cover property (@(posedge clk) aborted_kept_duplicates != 0);

  cp_reset_cuts_writeback :
  cover property (@(posedge clk) resets_in_writeback != 0);

  // The model marks the lines of a reset job as cut wherever the reset falls,
  // so stored lines count only in a run whose reset met write-back.
  cp_reset_leaves_lines :
  cover property (@(posedge clk) cut_lines_stored != 0 && resets_in_writeback != 0);

  // WATCHDOG
  task automatic watchdog(longint unsigned limit);
    while (cycle < limit) @(posedge clk);
    fail($sformatf(
         "watchdog: no end after %0d cycles, head %0d of %0d, %0d bus requests open, %0d beats taken",
         limit,
         job_checker.head,
         expected_head,
         u_mem.outstanding(),
         u_stream.taken
         ));
    finish_test(" reason=watchdog");
  endtask

  // MAIN
  // The reset falls before the first clock edge, so the asynchronous reset
  // also acts in a run that starts from a random state, where a reset held
  // low from time 0 would give no edge.
  initial begin
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
  end

  initial begin
    if (!$value$plusargs("VEC=%s", vector_dir)) $fatal(1, "tb_top needs +VEC=<vector folder>");
    if (!$value$plusargs("NAME=%s", test_name)) begin
      test_name = vector_dir;
      for (int i = vector_dir.len() - 1; i >= 0; i--)
      if (vector_dir[i] == "/" && i < vector_dir.len() - 1) begin
        test_name = vector_dir.substr(i + 1, vector_dir.len() - 1);
        break;
      end
    end
    if (!$value$plusargs("SEED=%d", seed)) seed = 0;

    load_vectors();
    if (load_errors != 0) finish_test(" reason=vectors");
    fork
      watchdog(setup["watchdog"]);
    join_none

    u_mem.latency_min = int'(setup["mem_latency_min"]);
    u_mem.latency_max = int'(setup["mem_latency_max"]);
    u_mem.ar_stall = int'(setup["ar_stall"]);
    u_mem.aw_stall = int'(setup["aw_stall"]);
    u_mem.w_stall = int'(setup["w_stall"]);
    u_mem.b_stall = int'(setup["b_stall"]);
    u_mem.r_stall = int'(setup["r_stall"]);
    u_mem.w_after_aw = 1'b1;
    u_stream.stall = int'(setup["stream_stall"]);
    u_axil.stall = 20;
    job_checker.reset();
    job_checker.check_split = 1'b1;

    // The stream is offered from the first cycle after the release.
    u_stream.running = 1'b1;
    repeat (INITIAL_RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        logic [31:0] value;
        reg_read(REG_ID, value, 1'b1);
        if (value !== BLOCK_ID) fail($sformatf("ID read %h after reset", value));
      end
      begin
        @(posedge clk);
        @(negedge clk);
        if (s_axil_arvalid) release_reads++;
        if (s_axis_tvalid) release_beats++;
        if (m_axi_arready && m_axi_awready && m_axi_wready) release_ready++;
      end
    join

    if (setup["register_setup"] != 0) setup_registers();
    foreach (steps[i]) run_step(steps[i]);
    wait_for_end();
    compare_memory();
    check_abort_timing();
    check_rejections();
    final_budget_checks();
    compare_registers();
    repeat (8) @(posedge clk);
    drain_bus_log();
    report_job_cycles();
    finish_test();
  end

endmodule
