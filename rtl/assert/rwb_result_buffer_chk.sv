// Ownership check for rwb_result_buffer.
module rwb_result_buffer_chk
  import rwb_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             sched_rbuf_wr_valid,
    input logic             sched_rbuf_wr_half,
    input logic [CandW-1:0] sched_rbuf_wr_index,
    input logic             update_valid,
    input logic             update_half,
    input logic [CandW-1:0] update_index,
    input logic             wr_rbuf_rd_valid,
    input logic             wr_rbuf_rd_half,
    input logic [CandW-1:0] wr_rbuf_rd_index
);

  a_halves_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(sched_rbuf_wr_valid && wr_rbuf_rd_valid && sched_rbuf_wr_half == wr_rbuf_rd_half));

  a_update_halves_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(update_valid && wr_rbuf_rd_valid && update_half == wr_rbuf_rd_half));

  a_update_index :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid |-> !$isunknown(
      {update_half, update_index}
  ) && 32'(update_index) < MaxCand);

  a_write_index :
  assert property (@(posedge clk) disable iff (!rst_n) sched_rbuf_wr_valid |-> !$isunknown(
      {sched_rbuf_wr_half, sched_rbuf_wr_index}
  ) && 32'(sched_rbuf_wr_index) < MaxCand);

  a_read_index :
  assert property (@(posedge clk) disable iff (!rst_n) wr_rbuf_rd_valid |-> !$isunknown(
      {wr_rbuf_rd_half, wr_rbuf_rd_index}
  ) && 32'(wr_rbuf_rd_index) < MaxCand);

endmodule

bind rwb_result_buffer rwb_result_buffer_chk u_rwb_result_buffer_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .sched_rbuf_wr_valid(sched_rbuf_wr_valid),
    .sched_rbuf_wr_half (sched_rbuf_wr_half),
    .sched_rbuf_wr_index(sched_rbuf_wr_index),
    .update_valid       (update_valid),
    .update_half        (update_half),
    .update_index       (update_index),
    .wr_rbuf_rd_valid   (wr_rbuf_rd_valid),
    .wr_rbuf_rd_half    (wr_rbuf_rd_half),
    .wr_rbuf_rd_index   (wr_rbuf_rd_index)
);
