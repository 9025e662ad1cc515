// Formal form of the rwb_result_writer_chk channel and order properties, under the same labels.
module rwb_result_writer_props #(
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
    input logic              m_axi_bready,
    input logic              aw_status_q,
    input logic [       3:0] open_bursts_q,
    input logic              burst_fifo_push,
    input logic              burst_fifo_ready,
    input logic              record_fifo_push,
    input logic              record_fifo_ready
);

  logic aw_fire;

  assign aw_fire = m_axi_awvalid && m_axi_awready;

  // HISTORY
  // A property that spans two cycles is checked only if rst_n was high in both, as disable iff
  // drops the attempt otherwise.
  logic              past_rst_n_q;
  logic              past_aw_stalled_q;
  logic [ADDR_W-1:0] past_awaddr_q;
  logic [       7:0] past_awlen_q;
  logic              past_w_stalled_q;
  logic [     127:0] past_wdata_q;
  logic              past_wlast_q;
  logic              past_job_stalled_q;
  logic              running;

  always_ff @(posedge clk) begin
    past_rst_n_q       <= rst_n;
    past_aw_stalled_q  <= m_axi_awvalid && !m_axi_awready;
    past_awaddr_q      <= m_axi_awaddr;
    past_awlen_q       <= m_axi_awlen;
    past_w_stalled_q   <= m_axi_wvalid && !m_axi_wready;
    past_wdata_q       <= m_axi_wdata;
    past_wlast_q       <= m_axi_wlast;
    past_job_stalled_q <= eng_wr_job_valid && !eng_wr_job_ready;
  end

  assign running = rst_n && past_rst_n_q;

  // RESET
  always_comb begin
    if (!rst_n) begin
      a_quiet_in_reset :
      assert (!m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !wr_eng_done_valid &&
          !eng_wr_job_ready && !wr_rbuf_rd_valid);
    end
  end

  // AW
  // The unknown-value terms of a_aw_fields and a_w_fields are left to simulation.
  always_comb begin
    if (running && past_aw_stalled_q) begin
      a_aw_held :
      assert (m_axi_awvalid && m_axi_awaddr == past_awaddr_q && m_axi_awlen == past_awlen_q);
    end
    if (rst_n && m_axi_awvalid) begin
      a_aw_fields :
      assert (m_axi_awid == '0 && m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01 &&
          m_axi_awlen <= 8'd15 && m_axi_awaddr[3:0] == 4'd0);
      a_aw_in_page : assert (32'(m_axi_awaddr[11:0]) + 32'(m_axi_awlen + 9'd1) * 16 <= 4096);
    end
  end

  // W
  always_comb begin
    if (running && past_w_stalled_q) begin
      a_w_held :
      assert (m_axi_wvalid && m_axi_wdata == past_wdata_q && m_axi_wlast == past_wlast_q);
    end
    if (rst_n && m_axi_wvalid) begin
      a_w_fields : assert (m_axi_wstrb == '1);
    end
  end

  // ORDER
  always_comb begin
    if (rst_n && aw_fire && aw_status_q) begin
      a_status_after_records : assert (open_bursts_q == '0);
    end
    if (rst_n && burst_fifo_push) begin
      a_burst_room : assert (burst_fifo_ready);
    end
    if (rst_n && record_fifo_push) begin
      a_record_room : assert (record_fifo_ready);
    end
  end

  // JOB ENGINE
  // The job engine is outside the proof, so this is assumed.
  always_comb begin
    if (running && past_job_stalled_q) begin
      a_job_held : assume (eng_wr_job_valid);
    end
  end

endmodule

bind rwb_result_writer rwb_result_writer_props #(
    .ADDR_W(ADDR_W),
    .ID_W  (ID_W)
) u_result_writer_props (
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
    .m_axi_bready     (m_axi_bready),
    .aw_status_q      (aw_status_q),
    .open_bursts_q    (open_bursts_q),
    .burst_fifo_push  (aw_fire),
    .burst_fifo_ready (burst_in_ready),
    .record_fifo_push (read_data_valid_q),
    .record_fifo_ready(record_in_ready)
);

// The writer drives both FIFOs, so their input-side properties are proved here, not assumed. The
// data order of a FIFO is left to the FIFO proofs.
bind rwb_fifo rwb_fifo_props #(
    .WIDTH         (WIDTH),
    .DEPTH         (DEPTH),
    .COUNT_WIDTH   (COUNT_WIDTH),
    .INPUTS_ASSUMED(1'b0),
    .ORDER_CHECKED (1'b0)
) u_fifo_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count),
    .full     (full),
    .empty    (empty)
);
