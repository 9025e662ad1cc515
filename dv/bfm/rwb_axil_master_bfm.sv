// AXI4-Lite master driven by blocking read and write tasks, one access at a time.
module rwb_axil_master_bfm
  import rwb_bfm_pkg::*;
#(
    parameter int ADDR_W = 12
) (
    input logic            clk,
    input logic            rst_n,
    input longint unsigned cycle,

    output logic [ADDR_W-1:0] awaddr,
    output logic              awvalid,
    input  logic              awready,
    output logic [      31:0] wdata,
    output logic [       3:0] wstrb,
    output logic              wvalid,
    input  logic              wready,
    input  logic [       1:0] bresp,
    input  logic              bvalid,
    output logic              bready,
    output logic [ADDR_W-1:0] araddr,
    output logic              arvalid,
    input  logic              arready,
    input  logic [      31:0] rdata,
    input  logic [       1:0] rresp,
    input  logic              rvalid,
    output logic              rready
);

  int unsigned stall = 0;  // percent of cycles a valid is delayed or a ready held low
  bit quiet_violations = 0;

  bit busy;
  bit write_open;
  bit read_open;
  int unsigned violations;
  longint unsigned writes_done;
  longint unsigned reads_done;
  longint unsigned aborted;  // accesses cut short by a reset

  function automatic void violation(string message);
    violations++;
    if (quiet_violations) $display("[%0d] axil: expected violation: %s", cycle, message);
    else $error("[%0d] axil: %s", cycle, message);
  endfunction

  function automatic bit draw(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic void clear_outputs();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    arvalid <= 1'b0;
    rready  <= 1'b0;
  endfunction

  initial begin
    awaddr  = '0;
    awvalid = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    araddr  = '0;
    arvalid = 1'b0;
    rready  = 1'b0;
  end

  task automatic acquire();
    while (busy) @(posedge clk);
    busy = 1'b1;
  endtask

  // Each access starts at a clock edge. With immediate set, its valid is
  // driven at the first edge, so an access can meet the first cycle after a
  // reset release.
  task automatic start_access(input bit immediate);
    if (!rst_n) @(posedge rst_n);
    @(posedge clk);
    if (!immediate) while (draw(stall)) @(posedge clk);
  endtask

  task automatic abort_access();
    clear_outputs();
    write_open = 1'b0;
    read_open  = 1'b0;
    aborted++;
    busy = 1'b0;
  endtask

  task automatic write(input logic [ADDR_W-1:0] address, input logic [31:0] data,
                       input logic [3:0] strobe, output bit done, output longint unsigned b_cycle,
                       input bit immediate = 1'b0);
    bit address_taken = 1'b0;
    bit data_taken = 1'b0;
    int unsigned address_wait = 0;
    int unsigned data_wait = 0;

    acquire();
    done = 1'b0;
    b_cycle = 0;
    start_access(immediate);
    if (!rst_n) begin
      abort_access();
      return;
    end

    // Address and data may be offered a few cycles apart, in either order.
    write_open = 1'b1;
    awaddr <= address;
    wdata  <= data;
    wstrb  <= strobe;
    if (!immediate && draw(stall)) begin
      if (draw(50)) address_wait = $urandom_range(1, 3);
      else data_wait = $urandom_range(1, 3);
    end
    while (!(address_taken && data_taken)) begin
      if (!address_taken) awvalid <= address_wait == 0;
      if (!data_taken) wvalid <= data_wait == 0;
      if (address_wait > 0) address_wait--;
      if (data_wait > 0) data_wait--;
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        abort_access();
        return;
      end
      if (awvalid && awready) begin
        address_taken = 1'b1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        data_taken = 1'b1;
        wvalid <= 1'b0;
      end
    end

    bready <= !draw(stall);
    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        abort_access();
        return;
      end
      if (bvalid && bready) break;
      bready <= !draw(stall);
    end
    bready <= 1'b0;
    if (bresp != RESP_OKAY) violation($sformatf("write to %h answered %0d", address, bresp));
    b_cycle = cycle;
    write_open = 1'b0;
    writes_done++;
    done = 1'b1;
    busy = 1'b0;
  endtask

  task automatic read(input logic [ADDR_W-1:0] address, output logic [31:0] data, output bit done,
                      output longint unsigned ar_cycle, output longint unsigned r_cycle,
                      input bit immediate = 1'b0);
    acquire();
    data = '0;
    done = 1'b0;
    ar_cycle = 0;
    r_cycle = 0;
    start_access(immediate);
    if (!rst_n) begin
      abort_access();
      return;
    end

    read_open = 1'b1;
    araddr  <= address;
    arvalid <= 1'b1;
    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        abort_access();
        return;
      end
      if (arready) break;
    end
    ar_cycle = cycle;
    arvalid <= 1'b0;

    rready  <= !draw(stall);
    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        abort_access();
        return;
      end
      if (rvalid && rready) break;
      rready <= !draw(stall);
    end
    rready <= 1'b0;
    if (rresp != RESP_OKAY) violation($sformatf("read of %h answered %0d", address, rresp));
    data = rdata;
    r_cycle = cycle;
    read_open = 1'b0;
    reads_done++;
    done = 1'b1;
    busy = 1'b0;
  endtask

  // RESPONSE CHECKS
  // Sampled mid-cycle, when every output of this cycle has settled.
  bit reset_seen;
  bit b_waiting;
  bit r_waiting;
  logic [1:0] b_held;
  logic [33:0] r_held;

  always @(negedge rst_n) reset_seen = 1'b1;

  always @(negedge clk) begin
    if (!rst_n || !reset_seen) begin
      b_waiting = 1'b0;
      r_waiting = 1'b0;
    end else begin
      if ($isunknown({awready, wready, bvalid, arready, rvalid}))
        violation("unknown value on a ready or valid input");
      if (bvalid && !write_open) violation("bvalid without a write in progress");
      if (rvalid && !read_open) violation("rvalid without a read in progress");
      if (b_waiting && !bvalid) violation("bvalid dropped before bready");
      else if (b_waiting && b_held != bresp) violation("bresp changed while waiting for bready");
      if (r_waiting && !rvalid) violation("rvalid dropped before rready");
      else if (r_waiting && r_held != {rdata, rresp})
        violation("R payload changed while waiting for rready");
      b_waiting = bvalid && !bready;
      r_waiting = rvalid && !rready;
      b_held = bresp;
      r_held = {rdata, rresp};
    end
  end

endmodule
