// Loopback bench of the bus models: register model, stream checker and a small AXI4 master.
module tb_bfm;
  import rwb_bfm_pkg::*;

  localparam int ADDR_W = 40;
  localparam int ID_W = 4;
  localparam int REGISTERS = 16;
  localparam logic [11:0] LITE_ERROR_ADDRESS = 12'h0F0;
  localparam int STREAM_BEATS = 300;
  localparam int STREAM_RESET_AT = 150;
  localparam longint unsigned MEM_WINDOW = 64'h1_0000;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int unsigned errors;
  int unsigned passed;
  int unsigned failed;

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever begin
      #1.176 clk = 1'b1;
      #1.177 clk = 1'b0;
    end
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  function automatic bit draw(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Resets are asserted and released between clock edges.
  task automatic pulse_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic judge(input string name, input bit ok);
    if (ok) passed++;
    else failed++;
    $display("%s %s", ok ? "PASS" : "FAIL", name);
  endtask

  // AXI4-LITE MASTER AND REGISTER MODEL
  logic [11:0] l_awaddr;
  logic l_awvalid;
  logic l_awready;
  logic [31:0] l_wdata;
  logic [3:0] l_wstrb;
  logic l_wvalid;
  logic l_wready;
  logic [1:0] l_bresp;
  logic l_bvalid;
  logic l_bready;
  logic [11:0] l_araddr;
  logic l_arvalid;
  logic l_arready;
  logic [31:0] l_rdata;
  logic [1:0] l_rresp;
  logic l_rvalid;
  logic l_rready;

  rwb_axil_master_bfm #(
      .ADDR_W(12)
  ) u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awaddr (l_awaddr),
      .awvalid(l_awvalid),
      .awready(l_awready),
      .wdata  (l_wdata),
      .wstrb  (l_wstrb),
      .wvalid (l_wvalid),
      .wready (l_wready),
      .bresp  (l_bresp),
      .bvalid (l_bvalid),
      .bready (l_bready),
      .araddr (l_araddr),
      .arvalid(l_arvalid),
      .arready(l_arready),
      .rdata  (l_rdata),
      .rresp  (l_rresp),
      .rvalid (l_rvalid),
      .rready (l_rready)
  );

  logic [31:0] registers[REGISTERS];
  bit lite_hold;  // register model answers nothing while set
  bit lite_aw_have;
  bit lite_w_have;
  bit lite_ar_have;
  logic [11:0] lite_aw_address;
  logic [11:0] lite_ar_address;
  logic [31:0] lite_w_data;
  logic [3:0] lite_w_strobe;
  int unsigned lite_model_errors;
  bit lite_ar_waiting;
  logic [11:0] lite_ar_held;

  function automatic int register_index(logic [11:0] address);
    return int'(address[5:2]);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l_awready <= 1'b0;
      l_wready  <= 1'b0;
      l_bvalid  <= 1'b0;
      l_arready <= 1'b0;
      l_rvalid  <= 1'b0;
      lite_aw_have = 1'b0;
      lite_w_have = 1'b0;
      lite_ar_have = 1'b0;
      lite_ar_waiting = 1'b0;
    end else begin
      automatic bit b_busy = l_bvalid && !l_bready;
      automatic bit r_busy = l_rvalid && !l_rready;

      if (lite_ar_waiting && (!l_arvalid || l_araddr != lite_ar_held)) lite_model_errors++;
      lite_ar_waiting = l_arvalid && !l_arready;
      lite_ar_held = l_araddr;

      if (l_awvalid && l_awready) begin
        lite_aw_have = 1'b1;
        lite_aw_address = l_awaddr;
      end
      if (l_wvalid && l_wready) begin
        lite_w_have   = 1'b1;
        lite_w_data   = l_wdata;
        lite_w_strobe = l_wstrb;
      end
      if (l_arvalid && l_arready) begin
        lite_ar_have = 1'b1;
        lite_ar_address = l_araddr;
      end

      if (!b_busy) begin
        if (lite_aw_have && lite_w_have && !lite_hold && draw(60)) begin
          for (int i = 0; i < 4; i++)
          if (lite_w_strobe[i] && lite_aw_address != LITE_ERROR_ADDRESS)
            registers[register_index(lite_aw_address)][8*i+:8] = lite_w_data[8*i+:8];
          l_bvalid <= 1'b1;
          l_bresp  <= lite_aw_address == LITE_ERROR_ADDRESS ? RESP_SLVERR : RESP_OKAY;
          lite_aw_have = 1'b0;
          lite_w_have  = 1'b0;
        end else begin
          l_bvalid <= 1'b0;
        end
      end
      if (!r_busy) begin
        if (lite_ar_have && !lite_hold && draw(60)) begin
          l_rvalid <= 1'b1;
          l_rdata  <= registers[register_index(lite_ar_address)];
          l_rresp  <= lite_ar_address == LITE_ERROR_ADDRESS ? RESP_SLVERR : RESP_OKAY;
          lite_ar_have = 1'b0;
        end else begin
          l_rvalid <= 1'b0;
        end
      end

      l_awready <= !lite_aw_have && !lite_hold && draw(60);
      l_wready  <= !lite_w_have && !lite_hold && draw(60);
      l_arready <= !lite_ar_have && !lite_hold && draw(60);
    end
  end

  task automatic test_axil();
    logic [31:0] shadow[REGISTERS];
    logic [31:0] data;
    logic [31:0] value;
    logic [3:0] strobe;
    logic [11:0] address;
    longint unsigned stamp;
    longint unsigned read_stamp;
    bit done;
    int unsigned start_errors = errors;
    int unsigned violations;
    longint unsigned aborted;

    // Random accesses
    u_axil.stall = 40;
    for (int i = 0; i < REGISTERS; i++) begin
      u_axil.write(12'(4 * i), 32'(i), 4'hF, done, stamp);
      shadow[i] = 32'(i);
    end
    for (int n = 0; n < 300; n++) begin
      int index = $urandom_range(REGISTERS - 1);
      address = 12'(4 * index);
      if (address == LITE_ERROR_ADDRESS) continue;
      if (draw(50)) begin
        value  = $urandom;
        strobe = 4'($urandom_range(1, 15));
        u_axil.write(address, value, strobe, done, stamp);
        if (!done) fail("register write did not finish");
        for (int b = 0; b < 4; b++) if (strobe[b]) shadow[index][8*b+:8] = value[8*b+:8];
      end else begin
        u_axil.read(address, data, done, stamp, read_stamp);
        if (!done || data !== shadow[index])
          fail($sformatf("register %h read %h, expected %h", address, data, shadow[index]));
        if (read_stamp <= stamp) fail("read answered before its address was taken");
      end
    end

    // Error responses are flagged
    violations = u_axil.violations;
    u_axil.quiet_violations = 1'b1;
    u_axil.write(LITE_ERROR_ADDRESS, 32'h1, 4'hF, done, stamp);
    u_axil.read(LITE_ERROR_ADDRESS, data, done, stamp, read_stamp);
    u_axil.quiet_violations = 1'b0;
    if (u_axil.violations != violations + 2) fail("SLVERR on AXI-Lite was not flagged twice");

    // Reset during an access, then a read in the first cycle after release
    aborted   = u_axil.aborted;
    lite_hold = 1'b1;
    fork
      u_axil.read(12'h004, data, done, stamp, read_stamp);
      begin
        repeat (6) @(posedge clk);
        pulse_reset(4);
      end
    join
    lite_hold = 1'b0;
    if (done || u_axil.aborted != aborted + 1) fail("read across a reset was not cut short");
    if (l_arvalid || l_awvalid || l_wvalid) fail("valid left high after reset");
    fork
      u_axil.read(12'h008, data, done, stamp, read_stamp, 1'b1);
      begin
        @(posedge clk);
        @(negedge clk);
        if (!l_arvalid) fail("read not driven in the first cycle after release");
      end
    join
    if (!done || data !== shadow[2]) fail("first read after reset failed");
    if (lite_model_errors != 0) fail("register model saw AR dropped or changed");
    judge("axil master",
          errors == start_errors && u_axil.reads_done > 100 && u_axil.writes_done > 100);
  endtask

  // AXI4-STREAM SOURCE AND CHECKER
  logic [127:0] s_tdata;
  logic s_tvalid;
  logic s_tready;
  logic s_tlast;
  logic [8:0] s_tuser;

  rwb_axis_source_bfm u_stream (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tdata (s_tdata),
      .tvalid(s_tvalid),
      .tready(s_tready),
      .tlast (s_tlast),
      .tuser (s_tuser)
  );

  typedef struct {
    int unsigned  gap;
    logic [8:0]   user;
    logic         last;
    logic [127:0] data;
  } expect_beat_t;

  expect_beat_t stream_expect[$];
  int unsigned stream_taken;
  int unsigned stream_idle;
  int unsigned stream_offered_cycles;
  int unsigned stream_wait_cycles;
  bit stream_waiting;
  logic [137:0] stream_held;
  int unsigned sink_ready_percent = 70;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_tready <= 1'b0;
      stream_waiting = 1'b0;
    end else begin
      if (stream_waiting && (!s_tvalid || {s_tuser, s_tlast, s_tdata} != stream_held))
        fail("stream beat dropped or changed before tready");
      if (s_tvalid && !stream_waiting) begin
        if (stream_expect.size() > 0 && stream_idle < stream_expect[0].gap)
          fail($sformatf(
               "beat %0d came after %0d idle cycles, gap is %0d",
               stream_taken,
               stream_idle,
               stream_expect[0].gap
               ));
      end
      if (s_tvalid) stream_offered_cycles++;
      if (s_tvalid && s_tready) begin
        if (stream_expect.size() == 0) begin
          fail("stream beat beyond the list");
        end else begin
          automatic expect_beat_t item = stream_expect.pop_front();
          if ({s_tuser, s_tlast, s_tdata} != {item.user, item.last, item.data})
            fail($sformatf("stream beat %0d differs", stream_taken));
        end
        stream_taken++;
        stream_idle = 0;
      end else if (!s_tvalid) begin
        stream_idle++;
      end
      stream_waiting = s_tvalid && !s_tready;
      stream_held = {s_tuser, s_tlast, s_tdata};
      s_tready <= draw(sink_ready_percent);
    end
  end

  task automatic test_stream();
    int unsigned start_errors = errors;
    int unsigned gap = 0;
    longint unsigned offers;
    bit first_offered;
    bit parse_ok = 1'b1;

    // Parser
    parse_ok &= u_stream.add_line("# comment line");
    parse_ok &= u_stream.add_line("   ");
    parse_ok &= !u_stream.add_line("200 0 00");
    parse_ok &= !u_stream.add_line("1 0");
    parse_ok &= !u_stream.add_line("gap");
    parse_ok &= !u_stream.add_line("1 1 0 extra");
    if (!u_stream.done()) fail("rejected lines left beats behind");

    for (int i = 0; i < STREAM_BEATS; i++) begin
      expect_beat_t item;
      if (draw(10) && (i < STREAM_RESET_AT || i > STREAM_RESET_AT + 3)) begin
        int unsigned part = $urandom_range(1, 6);
        parse_ok &= u_stream.add_line($sformatf("gap %0d", part));
        gap += part;
        if (draw(30)) begin
          parse_ok &= u_stream.add_line($sformatf("gap %0d  # more", 2));
          gap += 2;
        end
      end
      item.gap  = gap;
      item.user = {8'($urandom), i % 20 == 0};
      item.last = i % 20 == 19;
      item.data = {$urandom, $urandom, $urandom, $urandom};
      parse_ok &= u_stream.add_line(
          $sformatf("%0h %0d %032h # beat %0d", item.user, item.last, item.data, i)
      );
      stream_expect.push_back(item);
      gap = 0;
    end
    if (!parse_ok) fail("stream parser accepted a bad line or refused a good one");

    u_stream.stall   = 30;
    u_stream.running = 1'b1;
    while (stream_taken != STREAM_RESET_AT) @(posedge clk);

    // Reset with a beat pending, then the first cycle after release
    offers = u_stream.release_offers;
    sink_ready_percent = 0;
    @(posedge clk);
    pulse_reset(4);
    sink_ready_percent = 70;
    @(posedge clk);
    @(negedge clk);
    first_offered = s_tvalid;
    if (!first_offered || u_stream.release_offers != offers + 1)
      fail("no stream beat in the first cycle after release");

    while (!u_stream.done()) @(posedge clk);
    repeat (4) @(posedge clk);
    if (stream_expect.size() != 0)
      fail($sformatf("%0d stream beats never arrived", stream_expect.size()));
    judge("stream source",
          errors == start_errors && stream_taken == STREAM_BEATS &&
          u_stream.taken == longint'(STREAM_BEATS));
  endtask

  // AXI4 MEMORY AND A SMALL MASTER
  logic [ID_W-1:0] m_awid;
  logic [ADDR_W-1:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic m_awvalid;
  logic m_awready;
  logic [127:0] m_wdata;
  logic [15:0] m_wstrb;
  logic m_wlast;
  logic m_wvalid;
  logic m_wready;
  logic [ID_W-1:0] m_bid;
  logic [1:0] m_bresp;
  logic m_bvalid;
  logic m_bready;
  logic [ID_W-1:0] m_arid;
  logic [ADDR_W-1:0] m_araddr;
  logic [7:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic m_arvalid;
  logic m_arready;
  logic [ID_W-1:0] m_rid;
  logic [127:0] m_rdata;
  logic [1:0] m_rresp;
  logic m_rlast;
  logic m_rvalid;
  logic m_rready;

  rwb_axi_mem_bfm #(
      .ADDR_W(ADDR_W),
      .ID_W  (ID_W)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awid   (m_awid),
      .awaddr (m_awaddr),
      .awlen  (m_awlen),
      .awsize (m_awsize),
      .awburst(m_awburst),
      .awvalid(m_awvalid),
      .awready(m_awready),
      .wdata  (m_wdata),
      .wstrb  (m_wstrb),
      .wlast  (m_wlast),
      .wvalid (m_wvalid),
      .wready (m_wready),
      .bid    (m_bid),
      .bresp  (m_bresp),
      .bvalid (m_bvalid),
      .bready (m_bready),
      .arid   (m_arid),
      .araddr (m_araddr),
      .arlen  (m_arlen),
      .arsize (m_arsize),
      .arburst(m_arburst),
      .arvalid(m_arvalid),
      .arready(m_arready),
      .rid    (m_rid),
      .rdata  (m_rdata),
      .rresp  (m_rresp),
      .rlast  (m_rlast),
      .rvalid (m_rvalid),
      .rready (m_rready)
  );

  typedef struct {
    longint unsigned address;
    int unsigned     beats;
    logic [2:0]      size;
    logic [ID_W-1:0] id;
  } request_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strobe;
    logic         last;
  } write_beat_t;

  typedef struct {
    logic [127:0] data;
    logic [1:0]   response;
    logic         last;
    bit           first;
  } read_beat_t;

  request_t aw_queue[$];
  request_t ar_queue[$];
  write_beat_t w_queue[$];
  logic [1:0] b_expect[$];
  read_beat_t r_expect[$];
  longint unsigned ar_stamps[$];
  logic [127:0] shadow[longint unsigned];
  int unsigned master_stall = 25;
  int unsigned writes_open;
  int unsigned reads_open;
  int unsigned writes_answered;
  int unsigned reads_answered;
  int unsigned master_errors;
  int unsigned read_latency_low;
  int unsigned exact_latency = 0;  // when set, every read must answer in exactly this many cycles
  int unsigned aw_glitch;  // drives one AW that is withdrawn before it is taken

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_awvalid <= 1'b0;
      m_wvalid  <= 1'b0;
      m_arvalid <= 1'b0;
      m_bready  <= 1'b0;
      m_rready  <= 1'b0;
      aw_queue.delete();
      ar_queue.delete();
      w_queue.delete();
      b_expect.delete();
      r_expect.delete();
      ar_stamps.delete();
      writes_open = 0;
      reads_open  = 0;
    end else begin
      // AW
      if (aw_glitch != 0) begin
        aw_glitch--;
        m_awvalid <= aw_glitch != 0;
        m_awaddr <= ADDR_W'(64'h4000_6000);
        m_awlen <= 8'd0;
        m_awsize <= 3'd4;
        m_awburst <= BURST_INCR;
        m_awid <= '0;
      end else begin
        if (m_awvalid && m_awready) void'(aw_queue.pop_front());
        if (!(m_awvalid && !m_awready)) begin
          if (aw_queue.size() > 0 && !draw(master_stall)) begin
            m_awvalid <= 1'b1;
            m_awaddr <= ADDR_W'(aw_queue[0].address);
            m_awlen <= 8'(aw_queue[0].beats - 1);
            m_awsize <= aw_queue[0].size;
            m_awburst <= BURST_INCR;
            m_awid <= aw_queue[0].id;
          end else begin
            m_awvalid <= 1'b0;
          end
        end
      end

      // W
      if (m_wvalid && m_wready) void'(w_queue.pop_front());
      if (!(m_wvalid && !m_wready)) begin
        if (w_queue.size() > 0 && !draw(master_stall)) begin
          m_wvalid <= 1'b1;
          m_wdata  <= w_queue[0].data;
          m_wstrb  <= w_queue[0].strobe;
          m_wlast  <= w_queue[0].last;
        end else begin
          m_wvalid <= 1'b0;
        end
      end

      // AR
      if (m_arvalid && m_arready) begin
        void'(ar_queue.pop_front());
        ar_stamps.push_back(cycle);
      end
      if (!(m_arvalid && !m_arready)) begin
        if (ar_queue.size() > 0 && !draw(master_stall)) begin
          m_arvalid <= 1'b1;
          m_araddr <= ADDR_W'(ar_queue[0].address);
          m_arlen <= 8'(ar_queue[0].beats - 1);
          m_arsize <= ar_queue[0].size;
          m_arburst <= BURST_INCR;
          m_arid <= ar_queue[0].id;
        end else begin
          m_arvalid <= 1'b0;
        end
      end

      // B
      if (m_bvalid && m_bready) begin
        if (b_expect.size() == 0) begin
          master_errors++;
          fail("write answer with no write open");
        end else begin
          automatic logic [1:0] response = b_expect.pop_front();
          if (m_bresp != response) fail($sformatf("bresp %0d, expected %0d", m_bresp, response));
          writes_open--;
          writes_answered++;
        end
      end
      m_bready <= !draw(master_stall);

      // R
      if (m_rvalid && m_rready) begin
        if (r_expect.size() == 0) begin
          master_errors++;
          fail("read beat with no read open");
        end else begin
          automatic read_beat_t item = r_expect.pop_front();
          if (item.first) begin
            automatic longint unsigned stamp = ar_stamps.pop_front();
            if (cycle - stamp < longint'(u_mem.latency_min) + 1) read_latency_low++;
            if (exact_latency != 0 && cycle - stamp != longint'(exact_latency) + 1)
              fail($sformatf(
                   "read answered after %0d cycles, expected %0d", cycle - stamp - 1, exact_latency
                   ));
          end
          if (m_rresp != item.response)
            fail($sformatf("rresp %0d, expected %0d", m_rresp, item.response));
          else if (item.response == RESP_OKAY && m_rdata != item.data)
            fail($sformatf("read data %h, expected %h", m_rdata, item.data));
          if (m_rlast != item.last) fail("rlast on the wrong beat");
          if (item.last) begin
            reads_open--;
            reads_answered++;
          end
        end
      end
      m_rready <= !draw(master_stall);
    end
  end

  function automatic logic [127:0] shadow_line(longint unsigned address);
    return shadow.exists(address) ? shadow[address] : '0;
  endfunction

  task automatic issue_write(longint unsigned address, int unsigned beats,
                             logic [1:0] response = RESP_OKAY, logic [15:0] strobe = '1,
                             logic [2:0] size = 3'd4, logic [ID_W-1:0] id = '0);
    request_t request;
    while (writes_open >= 6) @(posedge clk);
    for (int b = 0; b < beats; b++) begin
      write_beat_t item;
      longint unsigned line = address + 16 * b;
      item.data   = {$urandom, $urandom, $urandom, $urandom};
      item.strobe = strobe;
      item.last   = b == beats - 1;
      w_queue.push_back(item);
      if (!u_mem.write_error_lines.exists(line)) shadow[line] = item.data;
    end
    request.address = address;
    request.beats = beats;
    request.size = size;
    request.id = id;
    aw_queue.push_back(request);
    b_expect.push_back(response);
    writes_open++;
  endtask

  task automatic issue_read(longint unsigned address, int unsigned beats, logic [2:0] size = 3'd4,
                            logic [ID_W-1:0] id = '0);
    request_t request;
    while (reads_open >= 6) @(posedge clk);
    for (int b = 0; b < beats; b++) begin
      read_beat_t item;
      longint unsigned line = address + 16 * b;
      item.data = shadow_line(line);
      item.response = u_mem.read_error_lines.exists(line) ? RESP_SLVERR : RESP_OKAY;
      item.last = b == beats - 1;
      item.first = b == 0;
      r_expect.push_back(item);
    end
    request.address = address;
    request.beats = beats;
    request.size = size;
    request.id = id;
    ar_queue.push_back(request);
    reads_open++;
  endtask

  task automatic wait_quiet();
    while (writes_open != 0 || reads_open != 0) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  function automatic longint unsigned random_burst_address(int unsigned beats);
    longint unsigned address;
    do
    address = 64'h4000_0000 + 16 * longint'($urandom_range(int'(MEM_WINDOW / 16) - 1));
    while ((address & 64'hFFF) + 16 * beats > 4096);
    return address;
  endfunction

  task automatic test_memory();
    int unsigned start_errors = errors;
    int unsigned violations;
    int unsigned reads_issued = 0;
    int unsigned writes_issued = 0;
    int unsigned counted_reads = 0;
    int unsigned counted_writes = 0;
    int unsigned counted_answers = 0;
    longint unsigned addresses[$];
    int unsigned lengths[$];
    longint unsigned released;
    longint unsigned dropped;
    bus_event_t item;

    // Random traffic with backpressure
    u_mem.latency_min = 3;
    u_mem.latency_max = 12;
    u_mem.ar_stall = 25;
    u_mem.aw_stall = 25;
    u_mem.w_stall = 25;
    u_mem.b_stall = 25;
    u_mem.r_stall = 25;
    u_mem.max_outstanding = 4;
    for (int n = 0; n < 80; n++) begin
      int unsigned beats = $urandom_range(1, 16);
      longint unsigned address = random_burst_address(beats);
      issue_write(address, beats);
      addresses.push_back(address);
      lengths.push_back(beats);
      writes_issued++;
    end
    wait_quiet();
    for (int n = 0; n < 80; n++) begin
      int unsigned beats = $urandom_range(1, 16);
      if (n % 2 == 0) issue_read(addresses[n], lengths[n]);
      else issue_read(random_burst_address(beats), beats);
      reads_issued++;
    end
    wait_quiet();
    if (read_latency_low != 0)
      fail($sformatf("%0d reads answered under the minimum latency", read_latency_low));

    // Exact latency without backpressure
    master_stall = 0;
    u_mem.ar_stall = 0;
    u_mem.aw_stall = 0;
    u_mem.w_stall = 0;
    u_mem.b_stall = 0;
    u_mem.r_stall = 0;
    u_mem.latency_min = 5;
    u_mem.latency_max = 5;
    exact_latency = 5;
    for (int n = 0; n < 4; n++) begin
      issue_read(addresses[n], 1);
      reads_issued++;
      wait_quiet();
    end
    exact_latency = 0;
    master_stall  = 25;

    // Error injection
    u_mem.set_write_error(64'h5000_2010);
    u_mem.set_read_error(64'h5000_3020);
    issue_write(64'h5000_2000, 4, RESP_SLVERR);
    issue_write(64'h5000_3000, 4);
    writes_issued += 2;
    wait_quiet();
    issue_read(64'h5000_2000, 4);
    issue_read(64'h5000_3000, 4);
    reads_issued += 2;
    wait_quiet();
    if (u_mem.peek(64'h5000_2010) != '0) fail("a write answered SLVERR was stored");

    // Bus log
    while (u_mem.pop_event(
        item
    )) begin
      if (item.issue_cycle > item.cycle) fail("logged issue cycle after the event");
      case (item.kind)
        BUS_READ_ISSUE: counted_reads++;
        BUS_WRITE_ISSUE: counted_writes++;
        default: counted_answers++;
      endcase
    end
    if (counted_reads != reads_issued || counted_writes != writes_issued || counted_answers != writes_issued)
      fail($sformatf(
           "bus log holds %0d reads, %0d writes, %0d answers, expected %0d, %0d, %0d",
           counted_reads,
           counted_writes,
           counted_answers,
           reads_issued,
           writes_issued,
           writes_issued
           ));

    // Reset with requests in flight, then the first cycle after release
    u_mem.latency_min = 20;
    u_mem.latency_max = 30;
    for (int n = 0; n < 3; n++) begin
      issue_write(addresses[n], 1);
      issue_read(addresses[n+10], 1);
    end
    while (aw_queue.size() != 0 || ar_queue.size() != 0 || w_queue.size() != 0) @(posedge clk);
    repeat (3) @(posedge clk);
    released = u_mem.release_ready_cycles;
    dropped  = u_mem.dropped;
    pulse_reset(4);
    @(posedge clk);
    @(negedge clk);
    if (!(m_arready && m_awready && m_wready) || u_mem.release_ready_cycles != released + 1)
      fail("memory not ready in the first cycle after release");
    if (u_mem.dropped < dropped + 6) fail("reset did not drop every request in flight");
    repeat (60) begin
      @(negedge clk);
      if (m_bvalid || m_rvalid) fail("memory answered a request made before the reset");
    end
    while (u_mem.pop_event(item)) continue;
    issue_write(addresses[20], 1);
    issue_read(addresses[20], 1);
    wait_quiet();

    // Protocol faults are caught
    violations = u_mem.violations;
    u_mem.quiet_violations = 1'b1;
    issue_read(64'h4000_0FF0, 2);  // crosses 4 KiB
    issue_read(64'h4000_1000, 1, 3'd3);
    issue_read(64'h4000_1000, 1, 3'd4, 4'd1);
    issue_write(64'h4000_5000, 1, RESP_OKAY, 16'h00FF);
    wait_quiet();
    u_mem.aw_stall = 100;
    @(posedge clk);
    aw_glitch = 3;
    while (aw_glitch != 0) @(posedge clk);
    repeat (3) @(posedge clk);
    u_mem.aw_stall = 0;
    u_mem.quiet_violations = 1'b0;
    if (u_mem.violations != violations + 5)
      fail($sformatf("memory flagged %0d of 5 protocol faults", u_mem.violations - violations));

    judge("memory",
          errors == start_errors && master_errors == 0 && u_mem.reads_done >= 80 &&
          u_mem.writes_done >= 80);
  endtask

  // JOB CHECKER OF THE TOP-LEVEL BENCH
  function automatic bus_event_t bus_item(bus_kind_e kind, int unsigned serial,
                                          longint unsigned address, int unsigned beats,
                                          longint unsigned issue_cycle, longint unsigned at);
    bus_event_t item;
    item.kind = kind;
    item.serial = serial;
    item.address = address;
    item.beats = 9'(beats);
    item.issue_cycle = issue_cycle;
    item.cycle = at;
    item.response = RESP_OKAY;
    return item;
  endfunction

  // Header of a job with two candidates, records at 'h8000 + 'h100 * index
  // and status at 'h9000 + 'h100 * index.
  function automatic logic [127:0] job_words_0_3();
    return {32'h0, 32'h0, 32'h1, 32'h0208_0001};
  endfunction

  function automatic logic [127:0] job_words_4_7(int unsigned index);
    return {32'h0, 32'(32'h9000 + 32'h100 * index), 32'h0, 32'(32'h8000 + 32'h100 * index)};
  endfunction

  task automatic check_faults(tb_pkg::tb_job_checker jobs, int unsigned expected, string name);
    if (jobs.errors != expected)
      fail($sformatf("job checker: %s gave %0d faults, expected %0d", name, jobs.errors, expected));
  endtask

  task automatic test_job_checker();
    tb_pkg::tb_job_checker jobs = new();
    int unsigned start_errors = errors;
    int unsigned expected = 0;

    jobs.quiet_violations = 1'b1;
    jobs.reset();
    jobs.configure(64'h1000, 3);
    jobs.post(5);

    // Clean job: two records, then the status after their answer
    jobs.read_issue(bus_item(BUS_READ_ISSUE, 1, 64'h1000, 16, 10, 10), job_words_0_3(),
                    job_words_4_7(0));
    jobs.write_issue(bus_item(BUS_WRITE_ISSUE, 2, 64'h8000, 4, 100, 101));
    jobs.head_read(0, 102);
    jobs.write_answer(bus_item(BUS_WRITE_ANSWER, 2, 64'h8000, 4, 100, 120));
    jobs.write_issue(bus_item(BUS_WRITE_ISSUE, 3, 64'h9000, 2, 121, 122));
    jobs.write_answer(bus_item(BUS_WRITE_ANSWER, 3, 64'h9000, 2, 121, 130));
    jobs.head_read(1, 131);
    check_faults(jobs, expected, "a clean job");

    // Head shown before the status answer
    jobs.read_issue(bus_item(BUS_READ_ISSUE, 4, 64'h1100, 16, 140, 140), job_words_0_3(),
                    job_words_4_7(1));
    jobs.head_read(2, 150);
    expected += 1;
    check_faults(jobs, expected, "an early head");

    // Third fetch while two jobs are held, and a fetch past the tail
    jobs.read_issue(bus_item(BUS_READ_ISSUE, 5, 64'h1200, 16, 150, 150), job_words_0_3(),
                    job_words_4_7(2));
    jobs.read_issue(bus_item(BUS_READ_ISSUE, 6, 64'h1300, 16, 151, 151), job_words_0_3(),
                    job_words_4_7(3));
    jobs.read_issue(bus_item(BUS_READ_ISSUE, 14, 64'h1600, 16, 152, 152), job_words_0_3(),
                    job_words_4_7(6));
    expected += 2;
    check_faults(jobs, expected, "fetches beyond the window");

    // Record line written twice, a write outside the areas, the status
    // issued before a record answer
    jobs.write_issue(bus_item(BUS_WRITE_ISSUE, 7, 64'h8100, 2, 160, 160));
    jobs.write_issue(bus_item(BUS_WRITE_ISSUE, 8, 64'h8110, 3, 161, 161));
    jobs.write_issue(bus_item(BUS_WRITE_ISSUE, 9, 64'hA000, 1, 162, 162));
    jobs.write_answer(bus_item(BUS_WRITE_ANSWER, 7, 64'h8100, 2, 160, 170));
    jobs.write_issue(bus_item(BUS_WRITE_ISSUE, 10, 64'h9100, 2, 171, 172));
    expected += 3;
    check_faults(jobs, expected, "a doubled record, a stray write and an early status");
    jobs.write_answer(bus_item(BUS_WRITE_ANSWER, 8, 64'h8110, 3, 161, 173));
    jobs.write_answer(bus_item(BUS_WRITE_ANSWER, 9, 64'hA000, 1, 162, 174));
    jobs.write_answer(bus_item(BUS_WRITE_ANSWER, 10, 64'h9100, 2, 171, 180));

    // Status with a record missing, then a write into the next job's area
    jobs.write_issue(bus_item(BUS_WRITE_ISSUE, 11, 64'h8200, 2, 190, 190));
    jobs.write_issue(bus_item(BUS_WRITE_ISSUE, 12, 64'h8300, 2, 191, 191));
    jobs.write_answer(bus_item(BUS_WRITE_ANSWER, 11, 64'h8200, 2, 190, 200));
    jobs.write_issue(bus_item(BUS_WRITE_ISSUE, 13, 64'h9200, 2, 201, 201));
    expected += 2;
    check_faults(jobs, expected, "a missing record and a write ahead of the head job");
    jobs.write_answer(bus_item(BUS_WRITE_ANSWER, 12, 64'h8300, 2, 191, 205));
    jobs.write_answer(bus_item(BUS_WRITE_ANSWER, 13, 64'h9200, 2, 201, 210));
    jobs.head_read(3, 211);
    jobs.final_check(3);
    check_faults(jobs, expected, "the end of the run");

    judge("job checker", errors == start_errors && jobs.jobs_done == 3);
  endtask

  // Record bursts must follow the fixed split, and the status must be one
  // burst of two beats.
  task automatic test_burst_split();
    tb_pkg::tb_job_checker jobs = new();
    int unsigned start_errors = errors;
    int unsigned expected = 0;
    logic [127:0] page_job = {32'h0, 32'h0000_A000, 32'h0, 32'h0000_7FE0};

    jobs.quiet_violations = 1'b1;
    jobs.check_split = 1'b1;
    jobs.reset();
    jobs.configure(64'h1000, 3);
    jobs.post(3);

    // Clean job: both records in one burst
    jobs.read_issue(bus_item(BUS_READ_ISSUE, 1, 64'h1000, 16, 10, 10), job_words_0_3(),
                    job_words_4_7(0));
    jobs.write_issue(bus_item(BUS_WRITE_ISSUE, 2, 64'h8000, 4, 100, 101));
    jobs.write_answer(bus_item(BUS_WRITE_ANSWER, 2, 64'h8000, 4, 100, 120));
    jobs.write_issue(bus_item(BUS_WRITE_ISSUE, 3, 64'h9000, 2, 121, 122));
    jobs.write_answer(bus_item(BUS_WRITE_ANSWER, 3, 64'h9000, 2, 121, 130));
    check_faults(jobs, expected, "a clean split");

    // Records cut short, then the status as two single beats
    jobs.read_issue(bus_item(BUS_READ_ISSUE, 4, 64'h1100, 16, 140, 140), job_words_0_3(),
                    job_words_4_7(1));
    jobs.write_issue(bus_item(BUS_WRITE_ISSUE, 5, 64'h8100, 2, 150, 150));
    jobs.write_issue(bus_item(BUS_WRITE_ISSUE, 6, 64'h8120, 2, 151, 151));
    jobs.write_answer(bus_item(BUS_WRITE_ANSWER, 5, 64'h8100, 2, 150, 160));
    jobs.write_answer(bus_item(BUS_WRITE_ANSWER, 6, 64'h8120, 2, 151, 161));
    jobs.write_issue(bus_item(BUS_WRITE_ISSUE, 7, 64'h9100, 1, 162, 162));
    jobs.write_issue(bus_item(BUS_WRITE_ISSUE, 8, 64'h9110, 1, 163, 163));
    jobs.write_answer(bus_item(BUS_WRITE_ANSWER, 7, 64'h9100, 1, 162, 170));
    jobs.write_answer(bus_item(BUS_WRITE_ANSWER, 8, 64'h9110, 1, 163, 171));
    expected += 3;
    check_faults(jobs, expected, "a short record burst and a split status");

    // Records at 7FE0 must be cut at the 4 KiB boundary
    jobs.read_issue(bus_item(BUS_READ_ISSUE, 9, 64'h1200, 16, 180, 180), job_words_0_3(), page_job);
    jobs.write_issue(bus_item(BUS_WRITE_ISSUE, 10, 64'h7FE0, 4, 190, 190));
    jobs.write_answer(bus_item(BUS_WRITE_ANSWER, 10, 64'h7FE0, 4, 190, 200));
    jobs.write_issue(bus_item(BUS_WRITE_ISSUE, 11, 64'hA000, 2, 201, 201));
    jobs.write_answer(bus_item(BUS_WRITE_ANSWER, 11, 64'hA000, 2, 201, 210));
    expected += 1;
    check_faults(jobs, expected, "a record burst across 4 KiB");
    jobs.final_check(3);
    check_faults(jobs, expected, "the end of the split run");

    judge("burst split", errors == start_errors && jobs.jobs_done == 3);
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    test_axil();
    test_stream();
    test_memory();
    test_job_checker();
    test_burst_split();

    $display("axil %0d reads %0d writes, stream %0d beats, memory %0d reads %0d writes",
             u_axil.reads_done, u_axil.writes_done, stream_taken, u_mem.reads_done,
             u_mem.writes_done);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_bfm: %0d checks failed", failed);
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "tb_bfm: timeout");
  end

endmodule
