// OSD recovery and channel half checks for rwb_sched_dispatch.
module rwb_sched_dispatch_chk
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sched_rr_req_valid,
    input logic sched_rr_req_ready,
    input logic sched_rr_req_half,
    input logic rr_sched_done_valid,
    input logic sched_dec_start_valid,
    input logic sched_dec_start_ready,
    input logic sched_dec_start_half,
    input logic dec_sched_done_valid,
    input logic osd_recover_busy,
    input logic osd_recover_take
);

  logic [1:0] rr_open_q;
  logic       decoding_q;
  logic       decode_half_q;

  // WORK IN FLIGHT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_open_q     <= '0;
      decoding_q    <= 1'b0;
      decode_half_q <= 1'b0;
    end else begin
      rr_open_q <= rr_open_q + 2'(sched_rr_req_valid && sched_rr_req_ready) -
          2'(rr_sched_done_valid);
      if (sched_dec_start_valid && sched_dec_start_ready) begin
        decoding_q    <= 1'b1;
        decode_half_q <= sched_dec_start_half;
      end else if (dec_sched_done_valid) begin
        decoding_q <= 1'b0;
      end
    end
  end

  // An OSD recovery names no channel half.
  a_rr_half_free :
  assert property (@(posedge clk) disable iff (!rst_n) sched_rr_req_valid && !osd_recover_busy |->
      !(decoding_q && sched_rr_req_half == decode_half_q));

  a_osd_recover_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      osd_recover_take |-> rr_open_q == '0 && !sched_rr_req_valid && !osd_recover_busy);

endmodule

bind rwb_sched_dispatch rwb_sched_dispatch_chk u_rwb_sched_dispatch_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sched_rr_req_valid   (sched_rr_req_valid),
    .sched_rr_req_ready   (sched_rr_req_ready),
    .sched_rr_req_half    (sched_rr_req.half),
    .rr_sched_done_valid  (rr_sched_done_valid),
    .sched_dec_start_valid(sched_dec_start_valid),
    .sched_dec_start_ready(sched_dec_start_ready),
    .sched_dec_start_half (sched_dec_start.half),
    .dec_sched_done_valid (dec_sched_done_valid),
    .osd_recover_busy     (osd_recover_busy_q),
    .osd_recover_take     (osd_recover_take)
);
