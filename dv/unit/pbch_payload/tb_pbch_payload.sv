// Unit bench of the PBCH payload stage against the reference model's payload stage.
module tb_pbch_payload;
  import rwb_pkg::*;

  localparam int unsigned GapPercent = 30;
  localparam int unsigned LatencyLimit = 16;
  localparam int unsigned WatchdogCycles = 200000;

  // CLOCK
  logic clk;
  logic rst_n;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_pbch_payload: watchdog expired");
  end

  // DEVICE
  logic               in_valid;
  logic [  PbchA-1:0] in_payload;
  logic [CellIdW-1:0] in_cell_id;
  logic               in_lmax64;
  logic               out_valid;
  logic [  PbchA-1:0] out_payload;

  rwb_pbch_payload u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_payload (in_payload),
      .in_cell_id (in_cell_id),
      .in_lmax64  (in_lmax64),
      .out_valid  (out_valid),
      .out_payload(out_payload)
  );

  // VECTORS
  typedef struct {
    logic [PbchA-1:0]   bits;
    logic [CellIdW-1:0] cell_id;
    logic               lmax64;
    logic [PbchA-1:0]   payload;
  } pbch_vector_t;

  typedef struct {
    int unsigned  sent;
    pbch_vector_t vector;
  } pbch_pending_t;

  pbch_vector_t  vectors [$];
  pbch_pending_t pending [$];
  int unsigned   passed;
  int unsigned   failed;
  int            latency;
  int unsigned   outputs;

  task automatic load_vectors();
    string unit_dir;
    string path;
    string python;
    int seed;
    int fd;
    int count;
    int status;
    if (!$value$plusargs("vectors=%s", path)) begin
      if (!$value$plusargs("unit_dir=%s", unit_dir)) begin
        $fatal(1, "tb_pbch_payload: no +unit_dir or +vectors");
      end
      path = {unit_dir, "/pbch_payload_vectors.txt"};
      if (!$value$plusargs("python=%s", python)) python = "python3";
      if (!$value$plusargs("vector_seed=%d", seed)) seed = 1;
      status = $system(
          $sformatf(
              "%s dv/unit/pbch_payload/pbch_vectors.py --out %s --seed %0d", python, path, seed
          )
      );
      if (status != 0) $fatal(1, "tb_pbch_payload: vector script failed with %0d", status);
    end
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_pbch_payload: cannot open %s", path);
    status = $fscanf(fd, " %d", count);
    if (status != 1 || count < 1) $fatal(1, "tb_pbch_payload: bad vector count");
    repeat (count) begin
      pbch_vector_t vector;
      int cell_id;
      int lmax64;
      status = $fscanf(fd, " %h %d %d %h", vector.bits, cell_id, lmax64, vector.payload);
      if (status != 4) $fatal(1, "tb_pbch_payload: short vector line");
      vector.cell_id = CellIdW'(cell_id);
      vector.lmax64  = lmax64[0];
      vectors.push_back(vector);
    end
    $fclose(fd);
  endtask

  // OUTPUT MONITOR
  // Every output must come a fixed number of cycles after its input. The first output sets
  // the number, and every later one is held to it.
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      pbch_pending_t head;
      outputs++;
      if (pending.size() == 0) begin
        failed++;
        $error("output %h with no input outstanding", out_payload);
      end else begin
        head = pending.pop_front();
        if (latency < 0) latency = int'(cycle - head.sent);
        if (int'(cycle - head.sent) != latency) begin
          failed++;
          $error("bits %h cell %0d lmax64 %0b: latency %0d, earlier outputs %0d", head.vector.bits,
                 head.vector.cell_id, head.vector.lmax64, cycle - head.sent, latency);
        end
        if (out_payload !== head.vector.payload) begin
          failed++;
          $error("bits %h cell %0d lmax64 %0b: payload %h, model %h", head.vector.bits,
                 head.vector.cell_id, head.vector.lmax64, out_payload, head.vector.payload);
        end else begin
          passed++;
        end
      end
    end
  end

  // A pending input that is never answered fails by its age.
  always @(posedge clk) begin
    if (rst_n && pending.size() != 0 && cycle - pending[0].sent > LatencyLimit) begin
      failed++;
      $error("bits %h cell %0d: no output within %0d cycles", pending[0].vector.bits,
             pending[0].vector.cell_id, LatencyLimit);
      void'(pending.pop_front());
    end
  end

  // STIMULUS
  task automatic send(pbch_vector_t vector);
    in_valid   <= 1'b1;
    in_payload <= vector.bits;
    in_cell_id <= vector.cell_id;
    in_lmax64  <= vector.lmax64;
    @(posedge clk);
    pending.push_back('{sent: cycle, vector: vector});
  endtask

  task automatic idle();
    in_valid   <= 1'b0;
    in_payload <= 'x;
    in_cell_id <= 'x;
    in_lmax64  <= 1'bx;
    @(posedge clk);
  endtask

  task automatic drain();
    idle();
    repeat (LatencyLimit + 2) @(posedge clk);
  endtask

  // SEQUENCE
  initial begin
    int unsigned outputs_before;
    rst_n = 1'b1;
    #0.1 rst_n = 1'b0;
    in_valid = 1'b0;
    in_payload = 'x;
    in_cell_id = 'x;
    in_lmax64 = 1'bx;
    passed = 0;
    failed = 0;
    latency = -1;
    outputs = 0;
    load_vectors();
    repeat (4) @(posedge clk);

    // Valid must stay low in reset, with inputs offered.
    foreach (vectors[number]) begin
      if (number >= 8) break;
      in_valid   <= 1'b1;
      in_payload <= vectors[number].bits;
      in_cell_id <= vectors[number].cell_id;
      in_lmax64  <= vectors[number].lmax64;
      @(posedge clk);
      if (out_valid !== 1'b0) begin
        failed++;
        $error("valid %b in reset", out_valid);
      end
    end
    idle();
    #0.3 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // BACK TO BACK
    // Every vector in consecutive cycles, then again with random gaps.
    foreach (vectors[number]) send(vectors[number]);
    drain();
    foreach (vectors[number]) begin
      while ($urandom_range(99) < GapPercent) idle();
      send(vectors[number]);
    end
    drain();

    // RESET WITH INPUTS IN FLIGHT
    // Inputs taken before a reset give no output, and the first input after it is answered.
    for (int number = 0; number < 4; number++) send(vectors[number]);
    in_valid <= 1'b0;
    #0.4 rst_n = 1'b0;
    pending.delete();
    outputs_before = outputs;
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (LatencyLimit) @(posedge clk);
    if (outputs != outputs_before) begin
      failed++;
      $error("%0d outputs after a reset with inputs in flight", outputs - outputs_before);
    end
    send(vectors[vectors.size()-1]);
    drain();

    $display("PERF pbch_payload_latency=%0d", latency);
    if (pending.size() != 0) begin
      failed += pending.size();
      $error("%0d inputs never answered", pending.size());
    end
    if (outputs == 0) $error("tb_pbch_payload: no output at all");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "tb_pbch_payload: %0d checks failed", failed);
    $finish;
  end

endmodule
