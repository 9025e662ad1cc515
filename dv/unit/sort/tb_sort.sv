// Unit bench for the reliability sorter against a stable sort in sort_vectors.py.
module tb_sort;
  import rwb_pkg::*;

  localparam int unsigned STALL_PERCENT = 30;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned DONE_LIMIT = 1000;
  localparam int unsigned SortLanes = 4;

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
    $fatal(1, "tb_sort: watchdog expired");
  end

  // DEVICE
  logic                        osd_sort_start_valid;
  logic [NLog2W-1:0]           osd_sort_start_n_log2;
  logic                        osd_sort_mag_valid;
  logic                        osd_sort_mag_ready;
  logic [       3:0][MagW-1:0] osd_sort_mag;
  logic                        sort_osd_done_valid;
  logic                        osd_sort_rank_req_valid;
  logic [  PosW-1:0]           osd_sort_rank_req_index;
  logic                        sort_osd_rank_valid;
  logic [  PosW-1:0]           sort_osd_rank_pos;

  rwb_reliability_sort u_sort (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .osd_sort_start_valid   (osd_sort_start_valid),
      .osd_sort_start_n_log2  (osd_sort_start_n_log2),
      .osd_sort_mag_valid     (osd_sort_mag_valid),
      .osd_sort_mag_ready     (osd_sort_mag_ready),
      .osd_sort_mag           (osd_sort_mag),
      .sort_osd_done_valid    (sort_osd_done_valid),
      .osd_sort_rank_req_valid(osd_sort_rank_req_valid),
      .osd_sort_rank_req_index(osd_sort_rank_req_index),
      .sort_osd_rank_valid    (sort_osd_rank_valid),
      .sort_osd_rank_pos      (sort_osd_rank_pos)
  );

  // VECTORS
  class sort_case;
    string name;
    int n_log2;
    int magnitude[$];
    int order[$];
  endclass

  sort_case cases[$];

  task automatic load_vectors();
    string folder;
    string unit_dir;
    string python;
    int seed;
    int fd;
    int count;
    int status;
    int value;

    if (!$value$plusargs("vectors=%s", folder)) begin
      if (!$value$plusargs("unit_dir=%s", unit_dir)) $fatal(1, "tb_sort: no +unit_dir or +vectors");
      folder = {unit_dir, "/vectors"};
    end
    if (!$value$plusargs("python=%s", python)) python = "python3";
    if (!$value$plusargs("vector_seed=%d", seed)) seed = 1;
    status =
        $system($sformatf("%s dv/unit/sort/sort_vectors.py %s --seed %0d", python, folder, seed));
    if (status != 0) $fatal(1, "tb_sort: vector script failed with %0d", status);

    fd = $fopen({folder, "/sort.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_sort: no sort.txt in %s", folder);
    status = $fscanf(fd, "%d", count);
    if (status != 1 || count < 1) $fatal(1, "tb_sort: bad case count");
    repeat (count) begin
      sort_case vector = new();
      status = $fscanf(fd, "%d %s", vector.n_log2, vector.name);
      if (status != 2) $fatal(1, "tb_sort: bad case header");
      repeat (1 << vector.n_log2) begin
        status = $fscanf(fd, "%d", value);
        if (status != 1) $fatal(1, "tb_sort: short magnitude line in %s", vector.name);
        vector.magnitude.push_back(value);
      end
      repeat (1 << vector.n_log2) begin
        status = $fscanf(fd, "%d", value);
        if (status != 1) $fatal(1, "tb_sort: short order line in %s", vector.name);
        vector.order.push_back(value);
      end
      cases.push_back(vector);
    end
    $fclose(fd);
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

  // MONITORS
  // The rank answer must come exactly one cycle after its request, in request order.
  logic [PosW-1:0] rank_expected[$];
  logic rank_req_d1;
  int unsigned rank_errors;
  int unsigned done_count;
  longint unsigned done_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      rank_req_d1 <= 1'b0;
    end else begin
      rank_req_d1 <= osd_sort_rank_req_valid;
      if (sort_osd_rank_valid !== rank_req_d1) rank_errors++;
      if (sort_osd_rank_valid) begin
        if (rank_expected.size() == 0) begin
          rank_errors++;
        end else if (sort_osd_rank_pos !== rank_expected.pop_front()) begin
          rank_errors++;
        end
      end
      if (sort_osd_done_valid) begin
        done_count++;
        done_cycle = cycle;
      end
    end
  end

  // DRIVERS
  task automatic start(input sort_case vector);
    osd_sort_start_valid  <= 1'b1;
    osd_sort_start_n_log2 <= NLog2W'(vector.n_log2);
    @(posedge clk);
    osd_sort_start_valid <= 1'b0;
  endtask

  // Offers the first beats of the case and returns the cycles from the first to the last beat taken.
  task automatic feed(input sort_case vector, input int beats, input bit stalls,
                      output int unsigned span);
    longint unsigned first;
    for (int beat = 0; beat < beats; beat++) begin
      while (stalls && ($urandom_range(
          99
      ) < STALL_PERCENT)) begin
        osd_sort_mag_valid <= 1'b0;
        @(posedge clk);
      end
      osd_sort_mag_valid <= 1'b1;
      for (int lane = 0; lane < SortLanes; lane++) begin
        osd_sort_mag[lane] <= MagW'(vector.magnitude[SortLanes*beat+lane]);
      end
      do @(posedge clk); while (!osd_sort_mag_ready);
      if (beat == 0) first = cycle;
    end
    osd_sort_mag_valid <= 1'b0;
    span = int'(cycle - first) + 1;
  endtask

  task automatic wait_done(output bit ok);
    int unsigned waited;
    waited = 0;
    while (!sort_osd_done_valid && waited < DONE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    ok = sort_osd_done_valid;
    @(posedge clk);
  endtask

  task automatic read_table(input sort_case vector, input bit stalls, output bit ok);
    int unsigned errors_before;
    errors_before = rank_errors;
    for (int rank = 0; rank < vector.order.size(); rank++) begin
      while (stalls && ($urandom_range(
          99
      ) < STALL_PERCENT)) begin
        osd_sort_rank_req_valid <= 1'b0;
        @(posedge clk);
      end
      osd_sort_rank_req_valid <= 1'b1;
      osd_sort_rank_req_index <= PosW'(rank);
      rank_expected.push_back(PosW'(vector.order[rank]));
      @(posedge clk);
    end
    osd_sort_rank_req_valid <= 1'b0;
    repeat (2) @(posedge clk);
    ok = (rank_errors == errors_before) && (rank_expected.size() == 0);
  endtask

  // One whole sort with the done pulse counted once.
  task automatic sort_and_check(input sort_case vector, input bit stalls, input string label);
    int unsigned span;
    int unsigned dones_before;
    longint unsigned started;
    bit done_ok;
    bit read_ok;
    int beats;

    beats = (1 << vector.n_log2) / SortLanes;
    dones_before = done_count;
    started = cycle;
    start(vector);
    feed(vector, beats, stalls, span);
    wait_done(done_ok);
    if (!stalls) begin
      $display("%s %s: %0d beats in %0d cycles, done %0d cycles after the start", label,
               vector.name, beats, span, done_cycle - started);
      done_ok = done_ok && (span == beats);
    end
    done_ok = done_ok && (done_count == dones_before + 1);
    read_table(vector, stalls, read_ok);
    judge($sformatf("%s %s", label, vector.name), done_ok && read_ok);
  endtask

  // ABANDON
  // A start in mid-input and a start in mid-placement both leave only the new sort.
  task automatic check_abandon(input sort_case first, input sort_case second, input int wait_cycles,
                               input int beats_first, input string label);
    int unsigned span;
    int unsigned dones_before;
    bit done_ok;
    bit read_ok;

    start(first);
    feed(first, beats_first, 1'b0, span);
    repeat (wait_cycles) @(posedge clk);
    dones_before = done_count;
    start(second);
    feed(second, (1 << second.n_log2) / SortLanes, 1'b0, span);
    wait_done(done_ok);
    repeat (20) @(posedge clk);
    done_ok = done_ok && (done_count == dones_before + 1);
    read_table(second, 1'b0, read_ok);
    judge(label, done_ok && read_ok);
  endtask

  // RESET IN MID-SORT
  // The outputs must be low through reset, and a start in the first cycle after it must sort.
  task automatic check_reset(input sort_case cut, input sort_case after);
    int unsigned span;
    bit quiet;
    bit done_ok;
    bit read_ok;

    start(cut);
    feed(cut, (1 << cut.n_log2) / SortLanes / 2, 1'b0, span);
    #0.4 rst_n = 1'b0;
    osd_sort_mag_valid <= 1'b0;
    quiet = 1'b1;
    repeat (3) begin
      @(posedge clk);
      quiet = quiet && !osd_sort_mag_ready && !sort_osd_done_valid && !sort_osd_rank_valid;
    end
    judge("outputs low in reset", quiet);
    #0.6 rst_n = 1'b1;
    sort_and_check(after, 1'b0, "after reset");
  endtask

  // SEQUENCE
  initial begin
    sort_case longest;
    sort_case shortest;

    rst_n = 1'b1;
    #0.1 rst_n = 1'b0;
    osd_sort_start_valid = 1'b0;
    osd_sort_start_n_log2 = '0;
    osd_sort_mag_valid = 1'b0;
    osd_sort_mag = '0;
    osd_sort_rank_req_valid = 1'b0;
    osd_sort_rank_req_index = '0;
    passed = 0;
    failed = 0;
    rank_errors = 0;
    done_count = 0;

    load_vectors();
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;

    longest  = cases[0];
    shortest = cases[0];
    foreach (cases[number]) begin
      if (cases[number].n_log2 > longest.n_log2) longest = cases[number];
      if (cases[number].n_log2 < shortest.n_log2) shortest = cases[number];
    end

    foreach (cases[number]) sort_and_check(cases[number], 1'b0, "sort");
    foreach (cases[number]) sort_and_check(cases[number], 1'b1, "sort with stalls");

    check_abandon(longest, shortest, 0, 5, "start in mid-input");
    check_abandon(longest, cases[1], 30, (1 << longest.n_log2) / SortLanes,
                  "start in mid-placement");
    check_reset(longest, cases[2]);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "tb_sort: %0d checks failed", failed);
    $finish;
  end

endmodule
