// Unit bench for the shared library: FIFO, skid buffer, reset synchronizer and RAM wrappers.
module tb_lib;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned RESET_AT = 7000;
  localparam int unsigned MIN_TRANSFERS = 2000;
  localparam int unsigned MIN_READS = 2000;
  localparam int unsigned TESTS = 10;

  logic clk;
  logic rst_n;
  logic rst_sync_n;

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #1.1765 clk = !clk;
  end

  rwb_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // STREAM UNITS
  int unsigned transfers[4];
  int unsigned stream_errors[4];

  lib_stream_test #(
      .SALT(1),
      .WIDTH(16),
      .DEPTH(5),
      .USE_FIFO(1'b1)
  ) u_fifo_5 (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .transfers(transfers[0]),
      .errors   (stream_errors[0])
  );

  lib_stream_test #(
      .SALT(2),
      .WIDTH(8),
      .DEPTH(2),
      .USE_FIFO(1'b1)
  ) u_fifo_2 (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .transfers(transfers[1]),
      .errors   (stream_errors[1])
  );

  lib_stream_test #(
      .SALT(3),
      .WIDTH(33),
      .DEPTH(8),
      .USE_FIFO(1'b1)
  ) u_fifo_8 (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .transfers(transfers[2]),
      .errors   (stream_errors[2])
  );

  lib_stream_test #(
      .SALT(4),
      .WIDTH(16),
      .USE_FIFO(1'b0)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .transfers(transfers[3]),
      .errors   (stream_errors[3])
  );

  // RAMS
  // Sizes cover flops, the soft buffer and result buffer shapes, and a row count that is not a
  // power of two.
  int unsigned reads[6];
  int unsigned collisions[3];
  int unsigned ram_errors[6];

  lib_ram_1p_test #(
      .SALT (5),
      .DEPTH(40),
      .WIDTH(12)
  ) u_ram_1p_flops (
      .clk   (clk),
      .reads (reads[0]),
      .errors(ram_errors[0])
  );

  lib_ram_1p_test #(
      .SALT (6),
      .DEPTH(864),
      .WIDTH(96)
  ) u_ram_1p_soft (
      .clk   (clk),
      .reads (reads[1]),
      .errors(ram_errors[1])
  );

  lib_ram_1p_test #(
      .SALT (7),
      .DEPTH(48),
      .WIDTH(256)
  ) u_ram_1p_result (
      .clk   (clk),
      .reads (reads[2]),
      .errors(ram_errors[2])
  );

  lib_ram_1r1w_test #(
      .SALT (8),
      .DEPTH(24),
      .WIDTH(9)
  ) u_ram_1r1w_flops (
      .clk       (clk),
      .reads     (reads[3]),
      .collisions(collisions[0]),
      .errors    (ram_errors[3])
  );

  lib_ram_1r1w_test #(
      .SALT (9),
      .DEPTH(1024),
      .WIDTH(10)
  ) u_ram_1r1w_deep (
      .clk       (clk),
      .reads     (reads[4]),
      .collisions(collisions[1]),
      .errors    (ram_errors[4])
  );

  lib_ram_1r1w_test #(
      .SALT (10),
      .DEPTH(300),
      .WIDTH(70)
  ) u_ram_1r1w_wide (
      .clk       (clk),
      .reads     (reads[5]),
      .collisions(collisions[2]),
      .errors    (ram_errors[5])
  );

  // SEQUENCE
  // The reset in mid-run lands between clock edges to exercise the asynchronous assertion.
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

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;

    repeat (RESET_AT) @(posedge clk);
    #0.5 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.7 rst_n = 1'b1;

    repeat (CYCLES - RESET_AT) @(posedge clk);

    passed = 0;
    failed = 0;
    judge("fifo depth 5", stream_errors[0] == 0 && transfers[0] >= MIN_TRANSFERS);
    judge("fifo depth 2", stream_errors[1] == 0 && transfers[1] >= MIN_TRANSFERS);
    judge("fifo depth 8", stream_errors[2] == 0 && transfers[2] >= MIN_TRANSFERS);
    judge("skid buffer", stream_errors[3] == 0 && transfers[3] >= MIN_TRANSFERS);
    judge("ram_1p flops", ram_errors[0] == 0 && reads[0] >= MIN_READS);
    judge("ram_1p 864x96", ram_errors[1] == 0 && reads[1] >= MIN_READS);
    judge("ram_1p 48x256", ram_errors[2] == 0 && reads[2] >= MIN_READS);
    judge("ram_1r1w flops", ram_errors[3] == 0 && reads[3] >= MIN_READS && collisions[0] > 0);
    judge("ram_1r1w 1024x10", ram_errors[4] == 0 && reads[4] >= MIN_READS && collisions[1] > 0);
    judge("ram_1r1w 300x70", ram_errors[5] == 0 && reads[5] >= MIN_READS && collisions[2] > 0);

    foreach (transfers[index]) $display("stream %0d: %0d transfers", index, transfers[index]);
    foreach (reads[index]) $display("ram %0d: %0d reads", index, reads[index]);
    $display("%0d passed, %0d failed", passed, failed);
    if (passed != TESTS) $fatal(1, "tb_lib: %0d of %0d checks failed", TESTS - passed, TESTS);
    $finish;
  end

endmodule
