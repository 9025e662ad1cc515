// AXI4 write-channel and ordering checks for rwb_result_writer.
module rwb_result_writer_chk #(
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned ID_W   = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              eng_wr_job_valid,
    input logic              eng_wr_job_ready,
    input logic              wr_eng_done_valid,
    input logic              wr_rbuf_rd_valid,
    input logic [  ID_W-1:0] m_axi_awid,
    input logic [ADDR_W-1:0] m_axi_awaddr,
    input logic [       7:0] m_axi_awlen,
    input logic [       2:0] m_axi_awsize,
    input logic [       1:0] m_axi_awburst,
    input logic              m_axi_awvalid,
    input logic              m_axi_awready,
    input logic [     127:0] m_axi_wdata,
    input logic [      15:0] m_axi_wstrb,
    input logic              m_axi_wlast,
    input logic              m_axi_wvalid,
    input logic              m_axi_wready,
    input logic              m_axi_bvalid,
    input logic              m_axi_bready,
    input logic              aw_status_q,
    input logic [       3:0] open_bursts_q,
    input logic              burst_fifo_push,
    input logic              burst_fifo_ready,
    input logic              record_fifo_push,
    input logic              record_fifo_ready
);

  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready &&
      !wr_eng_done_valid && !eng_wr_job_ready && !wr_rbuf_rd_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_bready, wr_eng_done_valid, eng_wr_job_ready}
  ));

  // AW
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen}
  ));

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awid == '0 && m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01 &&
      m_axi_awlen <= 8'd15 && m_axi_awaddr[3:0] == 4'd0 && !$isunknown(
      {m_axi_awaddr, m_axi_awlen}
  ));

  a_aw_in_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      32'(m_axi_awaddr[11:0]) + 32'(m_axi_awlen + 9'd1) * 16 <= 4096);

  // W
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wlast}
  ));

  a_w_fields :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |->
      m_axi_wstrb == '1 && !$isunknown(
      {m_axi_wdata, m_axi_wlast}
  ));

  // ORDER
  a_status_after_records :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire && aw_status_q |->
      open_bursts_q == '0);

  a_burst_room :
  assert property (@(posedge clk) disable iff (!rst_n) burst_fifo_push |-> burst_fifo_ready);

  a_record_room :
  assert property (@(posedge clk) disable iff (!rst_n) record_fifo_push |-> record_fifo_ready);

  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n) eng_wr_job_valid && !eng_wr_job_ready |=>
      eng_wr_job_valid);

  // BURST TRACKING
  // Each W burst must follow its own AW and carry exactly awlen+1 beats, and no B may come
  // without a burst whose data is complete.
  int unsigned burst_beats[$];
  int unsigned beats_seen;
  int unsigned bursts_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_beats.delete();
      beats_seen     <= 0;
      bursts_written <= 0;
    end else begin
      if (aw_fire) burst_beats.push_back(int'(m_axi_awlen) + 1);
      if (w_fire) begin
        a_w_after_aw :
        assert (burst_beats.size() > 0)
        else $error("W beat without an AW");
        if (m_axi_wlast) begin
          a_w_length :
          assert (burst_beats.size() > 0 && burst_beats[0] == beats_seen + 1)
          else $error("W burst of %0d beats", beats_seen + 1);
          if (burst_beats.size() > 0) void'(burst_beats.pop_front());
          beats_seen <= 0;
        end else begin
          beats_seen <= beats_seen + 1;
        end
      end
      if (b_fire) begin
        a_b_expected :
        assert (bursts_written + ((w_fire && m_axi_wlast) ? 1 : 0) > 0)
        else $error("B response with no written burst");
      end
      bursts_written <= bursts_written + ((w_fire && m_axi_wlast) ? 1 : 0) - (b_fire ? 1 : 0);
    end
  end

endmodule

bind rwb_result_writer rwb_result_writer_chk #(
    .ADDR_W(ADDR_W),
    .ID_W  (ID_W)
) u_rwb_result_writer_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .eng_wr_job_valid (eng_wr_job_valid),
    .eng_wr_job_ready (eng_wr_job_ready),
    .wr_eng_done_valid(wr_eng_done_valid),
    .wr_rbuf_rd_valid (wr_rbuf_rd_valid),
    .m_axi_awid       (m_axi_awid),
    .m_axi_awaddr     (m_axi_awaddr),
    .m_axi_awlen      (m_axi_awlen),
    .m_axi_awsize     (m_axi_awsize),
    .m_axi_awburst    (m_axi_awburst),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_wdata      (m_axi_wdata),
    .m_axi_wstrb      (m_axi_wstrb),
    .m_axi_wlast      (m_axi_wlast),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bready     (m_axi_bready),
    .aw_status_q      (aw_status_q),
    .open_bursts_q    (open_bursts_q),
    .burst_fifo_push  (aw_fire),
    .burst_fifo_ready (burst_in_ready),
    .record_fifo_push (read_data_valid_q),
    .record_fifo_ready(record_in_ready)
);
