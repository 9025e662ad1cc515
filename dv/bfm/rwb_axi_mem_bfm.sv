// AXI4 memory slave with random latency, backpressure and error injection.
module rwb_axi_mem_bfm
  import rwb_bfm_pkg::*;
#(
    parameter int ADDR_W = 40,
    parameter int ID_W   = 4
) (
    input logic            clk,
    input logic            rst_n,
    input longint unsigned cycle,

    input  logic [  ID_W-1:0] awid,
    input  logic [ADDR_W-1:0] awaddr,
    input  logic [       7:0] awlen,
    input  logic [       2:0] awsize,
    input  logic [       1:0] awburst,
    input  logic              awvalid,
    output logic              awready,

    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,

    output logic [ID_W-1:0] bid,
    output logic [     1:0] bresp,
    output logic            bvalid,
    input  logic            bready,

    input  logic [  ID_W-1:0] arid,
    input  logic [ADDR_W-1:0] araddr,
    input  logic [       7:0] arlen,
    input  logic [       2:0] arsize,
    input  logic [       1:0] arburst,
    input  logic              arvalid,
    output logic              arready,

    output logic [ID_W-1:0] rid,
    output logic [   127:0] rdata,
    output logic [     1:0] rresp,
    output logic            rlast,
    output logic            rvalid,
    input  logic            rready
);

  // SETTINGS
  int unsigned latency_min = 1;
  int unsigned latency_max = 1;
  int unsigned ar_stall = 0;  // percent of cycles held low
  int unsigned aw_stall = 0;
  int unsigned w_stall = 0;
  int unsigned b_stall = 0;
  int unsigned r_stall = 0;
  int unsigned max_outstanding = 8;  // per direction
  bit quiet_violations = 0;  // count protocol faults without $error
  bit w_after_aw = 0;  // a W beat must be valid only after its burst's AW handshake

  // STATE
  typedef struct {
    longint unsigned address;
    int unsigned     beats;
    int unsigned     serial;
    longint unsigned issue_cycle;
    longint unsigned accept_cycle;
    longint unsigned ready_cycle;
    logic [1:0]      response;
  } burst_t;

  typedef struct {
    logic [127:0]    data;
    logic [15:0]     strobe;
    logic            last;
    longint unsigned valid_cycle;
  } beat_t;

  logic [127:0] lines[longint unsigned];
  longint unsigned stored_cycle[longint unsigned];  // last cycle a W beat was stored in the line
  bit read_error_lines[longint unsigned];
  int unsigned read_delays[longint unsigned];  // cycles to the first R beat of a read at the line
  bit write_error_lines[longint unsigned];

  burst_t read_queue[$];
  burst_t write_queue[$];
  burst_t answer_queue[$];
  beat_t write_beats[$];
  bus_event_t events[$];
  int unsigned read_beat;
  int unsigned serial_next;
  int unsigned reset_serial;  // first serial issued after the last reset

  int unsigned violations;
  longint unsigned reads_done;
  longint unsigned writes_done;
  longint unsigned dropped;  // requests lost to resets
  longint unsigned release_ready_cycles;  // first cycles after a release with every ready high

  longint unsigned ar_valid_cycle;
  longint unsigned aw_valid_cycle;
  longint unsigned w_valid_cycle;
  bit ar_waiting;
  bit aw_waiting;
  bit w_waiting;
  logic [ID_W+ADDR_W+8+3+2-1:0] ar_held;
  logic [ID_W+ADDR_W+8+3+2-1:0] aw_held;
  logic [128+16+1-1:0] w_held;
  bit first_cycle;
  bit reset_seen;  // the model acts only after the first reset

  // ACCESS FROM THE TESTBENCH
  function automatic longint unsigned line_of(longint unsigned address);
    return address & ~longint'(15);
  endfunction

  function automatic void poke(longint unsigned address, logic [127:0] data);
    lines[line_of(address)] = data;
  endfunction

  function automatic logic [127:0] peek(longint unsigned address);
    longint unsigned line = line_of(address);
    return lines.exists(line) ? lines[line] : '0;
  endfunction

  function automatic void set_read_error(longint unsigned address);
    read_error_lines[line_of(address)] = 1'b1;
  endfunction

  function automatic void set_read_delay(longint unsigned address, int unsigned cycles);
    read_delays[line_of(address)] = cycles;
  endfunction

  function automatic void set_write_error(longint unsigned address);
    write_error_lines[line_of(address)] = 1'b1;
  endfunction

  function automatic bit pop_event(output bus_event_t item);
    if (events.size() == 0) return 1'b0;
    item = events.pop_front();
    return 1'b1;
  endfunction

  function automatic int unsigned outstanding();
    return read_queue.size() + write_queue.size() + answer_queue.size();
  endfunction

  // Bursts whose address was taken and whose response was not yet given
  function automatic int unsigned writes_open();
    return write_queue.size() + answer_queue.size();
  endfunction

  // Writes with every data beat in, waiting only for their response
  function automatic int unsigned answers_open();
    return answer_queue.size();
  endfunction

  function automatic int unsigned reads_open();
    return read_queue.size();
  endfunction

  // Address of the write whose response is offered in this cycle
  function automatic bit response_offered(output longint unsigned address);
    address = 0;
    if (!bvalid || answer_queue.size() == 0) return 1'b0;
    address = answer_queue[0].address;
    return 1'b1;
  endfunction

  function automatic void violation(string message);
    violations++;
    if (quiet_violations) $display("[%0d] mem: expected violation: %s", cycle, message);
    else $error("[%0d] mem: %s", cycle, message);
  endfunction

  // HELPERS
  function automatic bit draw(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic longint unsigned latency();
    if (latency_max <= latency_min) return longint'(latency_min);
    return longint'(latency_min) + longint'($urandom_range(latency_max - latency_min));
  endfunction

  function automatic void check_burst(string channel, logic [ID_W-1:0] id,
                                      logic [ADDR_W-1:0] address, logic [7:0] len, logic [2:0] size,
                                      logic [1:0] burst);
    longint unsigned offset = longint'(address) & 64'hFFF;
    if (id != '0) violation($sformatf("%s id %0d, expected 0", channel, id));
    if (size != 3'd4) violation($sformatf("%s size %0d, expected 4", channel, size));
    if (burst != BURST_INCR)
      violation($sformatf("%s burst type %0d, expected INCR", channel, burst));
    if (len > 8'd15) violation($sformatf("%s len %0d over 16 beats", channel, len));
    if (address[3:0] != '0)
      violation($sformatf("%s address %h not 16-byte aligned", channel, address));
    if (offset + 16 * (longint'(len) + 1) > 4096)
      violation($sformatf("%s burst at %h of %0d beats crosses 4 KiB", channel, address, len + 1));
  endfunction

  function automatic void log_event(bus_kind_e kind, burst_t burst);
    bus_event_t item;
    item.kind = kind;
    item.serial = burst.serial;
    item.address = burst.address;
    item.beats = burst.beats[8:0];
    item.issue_cycle = burst.issue_cycle;
    item.cycle = cycle;
    item.response = burst.response;
    events.push_back(item);
  endfunction

  // Pair buffered data beats with the oldest write address and store them.
  function automatic void complete_writes();
    while (write_queue.size() > 0 && write_beats.size() >= write_queue[0].beats) begin
      burst_t burst = write_queue.pop_front();
      burst.response = RESP_OKAY;
      for (int beat = 0; beat < burst.beats; beat++) begin
        beat_t item = write_beats.pop_front();
        longint unsigned line = line_of(burst.address + 16 * beat);
        if (item.strobe != '1)
          violation($sformatf(
                    "write at %h beat %0d strobe %h not full", burst.address, beat, item.strobe));
        if (item.last != (beat == burst.beats - 1))
          violation($sformatf(
                    "write at %h beat %0d of %0d has wlast %0b",
                    burst.address,
                    beat,
                    burst.beats,
                    item.last
                    ));
        if (write_error_lines.exists(line)) begin
          burst.response = RESP_SLVERR;
        end else begin
          lines[line] = item.data;
          stored_cycle[line] = cycle;
        end
      end
      burst.ready_cycle = cycle + latency();
      answer_queue.push_back(burst);
    end
  endfunction

  // PROTOCOL CHECKS
  // Checks sample the values of the cycle that ends at this edge.
  function automatic void check_channels();
    if ($isunknown({arvalid, awvalid, wvalid, bready, rready}))
      violation("unknown value on a valid or ready input");
    if (arvalid && $isunknown({arid, araddr, arlen, arsize, arburst}))
      violation("unknown AR payload");
    if (awvalid && $isunknown({awid, awaddr, awlen, awsize, awburst}))
      violation("unknown AW payload");
    if (wvalid && $isunknown({wdata, wstrb, wlast})) violation("unknown W payload");

    if (ar_waiting && !arvalid) violation("arvalid dropped before arready");
    else if (ar_waiting && ar_held != {arid, araddr, arlen, arsize, arburst})
      violation("AR payload changed while waiting for arready");
    if (aw_waiting && !awvalid) violation("awvalid dropped before awready");
    else if (aw_waiting && aw_held != {awid, awaddr, awlen, awsize, awburst})
      violation("AW payload changed while waiting for awready");
    if (w_waiting && !wvalid) violation("wvalid dropped before wready");
    else if (w_waiting && w_held != {wdata, wstrb, wlast})
      violation("W payload changed while waiting for wready");

    if (arvalid && !ar_waiting) ar_valid_cycle = cycle;
    if (awvalid && !aw_waiting) aw_valid_cycle = cycle;
    if (wvalid && !w_waiting) w_valid_cycle = cycle;
    ar_waiting = arvalid && !arready;
    aw_waiting = awvalid && !awready;
    w_waiting = wvalid && !wready;
    ar_held = {arid, araddr, arlen, arsize, arburst};
    aw_held = {awid, awaddr, awlen, awsize, awburst};
    w_held = {wdata, wstrb, wlast};
  endfunction

  // A W beat belongs to the queued burst that still lacks beats. Bursts and
  // beats are dropped at a reset, so a beat left over from a burst issued
  // before the reset finds no owner.
  function automatic void check_write_owner(beat_t item);
    int unsigned position = write_beats.size();
    foreach (write_queue[i]) begin
      if (position < write_queue[i].beats) begin
        if (item.valid_cycle <= write_queue[i].accept_cycle)
          violation($sformatf(
                    "W beat from cycle %0d before the AW of %h taken in cycle %0d",
                    item.valid_cycle,
                    write_queue[i].address,
                    write_queue[i].accept_cycle
                    ));
        return;
      end
      position -= write_queue[i].beats;
    end
    violation($sformatf("W beat from cycle %0d has no AW taken before it", item.valid_cycle));
  endfunction

  // HANDSHAKES
  function automatic void take_handshakes();
    if (wvalid && wready) begin
      beat_t item;
      item.data = wdata;
      item.strobe = wstrb;
      item.last = wlast;
      item.valid_cycle = w_valid_cycle;
      if (w_after_aw) check_write_owner(item);
      write_beats.push_back(item);
    end

    if (arvalid && arready) begin
      burst_t burst;
      check_burst("AR", arid, araddr, arlen, arsize, arburst);
      burst.address = longint'(araddr);
      burst.beats = int'(arlen) + 1;
      burst.serial = serial_next++;
      burst.issue_cycle = ar_valid_cycle;
      burst.accept_cycle = cycle;
      burst.ready_cycle = cycle + latency();
      if (read_delays.exists(burst.address))
        burst.ready_cycle = cycle + 64'(read_delays[burst.address]);
      burst.response = RESP_OKAY;
      log_event(BUS_READ_ISSUE, burst);
      read_queue.push_back(burst);
    end

    if (awvalid && awready) begin
      burst_t burst;
      int unsigned beats_ahead = 0;
      check_burst("AW", awid, awaddr, awlen, awsize, awburst);
      burst.address = longint'(awaddr);
      burst.beats = int'(awlen) + 1;
      burst.serial = serial_next++;
      burst.issue_cycle = aw_valid_cycle;
      burst.accept_cycle = cycle;
      burst.response = RESP_OKAY;
      foreach (write_queue[i]) beats_ahead += write_queue[i].beats;
      if (write_beats.size() > beats_ahead) begin
        if (write_beats[beats_ahead].valid_cycle < burst.issue_cycle)
          burst.issue_cycle = write_beats[beats_ahead].valid_cycle;
      end else if (wvalid && w_valid_cycle < burst.issue_cycle) begin
        burst.issue_cycle = w_valid_cycle;
      end
      log_event(BUS_WRITE_ISSUE, burst);
      write_queue.push_back(burst);
    end

    // Responses come only from the queues, which a reset empties. These
    // checks keep that true if the answering logic changes.
    if (bvalid && bready) begin
      if (answer_queue.size() == 0) begin
        violation("B taken with no write waiting for its response");
      end else begin
        burst_t burst = answer_queue.pop_front();
        if (burst.serial < reset_serial)
          violation($sformatf("B for the write at %h from before the reset", burst.address));
        log_event(BUS_WRITE_ANSWER, burst);
        writes_done++;
      end
    end

    if (rvalid && rready) begin
      if (read_queue.size() == 0) begin
        violation("R beat taken with no read open");
      end else begin
        if (read_queue[0].serial < reset_serial)
          violation($sformatf("R for the read at %h from before the reset", read_queue[0].address));
        read_beat++;
        if (read_beat == read_queue[0].beats) begin
          void'(read_queue.pop_front());
          read_beat = 0;
          reads_done++;
        end
      end
    end
  endfunction

  // DRIVE
  function automatic void drive_outputs();
    bit read_ready = read_queue.size() < max_outstanding;
    bit write_ready = write_queue.size() + answer_queue.size() < max_outstanding;
    bit beats_ready = write_beats.size() < 16 * max_outstanding;

    arready <= read_ready && (first_cycle || !draw(ar_stall));
    awready <= write_ready && (first_cycle || !draw(aw_stall));
    wready  <= beats_ready && (first_cycle || !draw(w_stall));
    if (first_cycle && read_ready && write_ready && beats_ready) release_ready_cycles++;

    if (!(bvalid && !bready)) begin
      if (answer_queue.size() > 0 && cycle >= answer_queue[0].ready_cycle && !draw(b_stall)) begin
        bvalid <= 1'b1;
        bresp <= answer_queue[0].response;
        bid <= '0;
      end else begin
        bvalid <= 1'b0;
      end
    end

    if (!(rvalid && !rready)) begin
      if (read_queue.size() > 0 && cycle >= read_queue[0].ready_cycle && !draw(r_stall)) begin
        longint unsigned line = line_of(read_queue[0].address + 16 * read_beat);
        rvalid <= 1'b1;
        rid <= '0;
        rlast <= read_beat == read_queue[0].beats - 1;
        if (read_error_lines.exists(line)) begin
          rresp <= RESP_SLVERR;
          rdata <= {$urandom, $urandom, $urandom, $urandom};
        end else begin
          rresp <= RESP_OKAY;
          rdata <= peek(line);
        end
      end else begin
        rvalid <= 1'b0;
      end
    end
  endfunction

  // Requests in flight are lost with the block's state, as on a fabric that
  // is reset together with the block.
  function automatic void drop_all();
    read_queue.delete();
    write_queue.delete();
    answer_queue.delete();
    write_beats.delete();
    read_beat  = 0;
    ar_waiting = 1'b0;
    aw_waiting = 1'b0;
    w_waiting  = 1'b0;
  endfunction

  initial begin
    arready = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bresp = '0;
    bid = '0;
    rvalid = 1'b0;
    rresp = '0;
    rid = '0;
    rdata = '0;
    rlast = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen = 1'b1;
      dropped += longint'(outstanding());
      drop_all();
      reset_serial = serial_next;
      first_cycle  = 1'b1;
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
    end else if (reset_seen) begin
      check_channels();
      take_handshakes();
      complete_writes();
      drive_outputs();
      first_cycle = 1'b0;
    end
  end

endmodule
