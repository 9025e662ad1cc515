// Formal form of the rwb_reset_sync_chk properties, under the same labels, with reachability.
module rwb_reset_sync_props (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n
);

  // HISTORY
  logic past_rst_n_q;
  logic past_2_rst_n_q;
  logic past_rst_sync_n_q;

  always_ff @(posedge clk) begin
    past_rst_n_q      <= rst_n;
    past_2_rst_n_q    <= past_rst_n_q;
    past_rst_sync_n_q <= rst_sync_n;
  end

  // CHECKS
  // The checker skips the first cycle for the simulator's sake. Here it is checked as well.
  always_comb begin
    if (!rst_n) begin
      a_assert_follows : assert (!rst_sync_n);
    end
    if (rst_sync_n && !past_rst_sync_n_q) begin
      a_release_late : assert (past_rst_n_q && past_2_rst_n_q);
    end
    if (rst_n && past_rst_n_q && past_2_rst_n_q) begin
      a_release_done : assert (rst_sync_n);
    end
  end

  // REACHABILITY
  // The history flops hold no sample in the first cycle, so the covers start one cycle later.
  logic past_valid_q = 1'b0;  // formal start only

  always_ff @(posedge clk) past_valid_q <= 1'b1;

  always_comb begin
    if (past_valid_q) begin
      c_release : cover (rst_sync_n && !past_rst_sync_n_q);
      c_assert_again : cover (past_rst_sync_n_q && !rst_n && !rst_sync_n);
    end
  end

endmodule

bind rwb_reset_sync rwb_formal_start u_formal_start (
    .clk  (clk),
    .rst_n(rst_n)
);

bind rwb_reset_sync rwb_reset_sync_props u_reset_sync_props (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
);
