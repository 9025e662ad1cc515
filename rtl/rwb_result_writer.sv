// Result writer: writes a job's records and then its status record over AXI4 AW, W and B.
module rwb_result_writer
  import rwb_pkg::*;
#(
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned ID_W   = 4
) (
    input logic clk,
    input logic rst_n,

    // JOB ENGINE
    input  logic                         eng_wr_job_valid,
    output logic                         eng_wr_job_ready,
    // Address bits at and above ADDR_W are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  writeback_t                   eng_wr_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [CycleW-1:0] eng_wr_cycle,
    output logic                         wr_eng_done_valid,
    output writeback_done_t              wr_eng_done,

    // RESULT BUFFER
    output logic               wr_rbuf_rd_valid,
    output logic               wr_rbuf_rd_half,
    output logic [  CandW-1:0] wr_rbuf_rd_index,
    input  logic [RecordW-1:0] rbuf_wr_rd_data,

    // MEMORY
    output logic [  ID_W-1:0] m_axi_awid,
    output logic [ADDR_W-1:0] m_axi_awaddr,
    output logic [       7:0] m_axi_awlen,
    output logic [       2:0] m_axi_awsize,
    output logic [       1:0] m_axi_awburst,
    output logic              m_axi_awvalid,
    input  logic              m_axi_awready,
    output logic [ BeatW-1:0] m_axi_wdata,
    output logic [      15:0] m_axi_wstrb,
    output logic              m_axi_wlast,
    output logic              m_axi_wvalid,
    input  logic              m_axi_wready,
    // Every request uses ID 0, so the response ID carries nothing.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  ID_W-1:0] m_axi_bid,
    input  logic [       1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              m_axi_bvalid,
    output logic              m_axi_bready
);

  localparam int unsigned BurstDepth = 4;
  localparam int unsigned RecordDepth = 4;
  localparam int unsigned BurstCountW = $clog2(BurstDepth + 1);
  localparam int unsigned RecordCountW = $clog2(RecordDepth + 1);
  localparam int unsigned BeatCountW = CandW + 2;  // up to 96 record beats
  localparam int unsigned OpenW = 4;  // record bursts awaiting B, at most 7
  localparam int unsigned BoundaryW = 9;
  localparam int unsigned PageW = ADDR_W - 12;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_RECORDS,
    WR_STATUS_AW,
    WR_STATUS_RESP
  } state_e;

  typedef struct packed {
    logic       status;
    logic [3:0] last_beat;
  } burst_t;

  // JOB
  state_e                            state_q;
  state_e                            state_d;
  logic                              job_accept;
  logic                              parity_q;
  logic           [      ADDR_W-1:0] status_addr_q;
  logic           [      CycleW-1:0] start_cycle_q;
  status_record_t                    status_q;
  status_record_t                    status_out;
  logic           [      CycleW-1:0] status_cycles_q;
  logic                              status_first_q;
  logic                              record_error_q;
  logic                              records_done;

  // AW
  logic           [      ADDR_W-1:0] aw_addr_q;
  logic           [  BeatCountW-1:0] aw_beats_left_q;
  logic                              aw_status_q;
  logic                              aw_free;
  logic                              aw_fire;
  logic                              aw_load_record;
  logic                              aw_load_status;
  logic           [   BoundaryW-1:0] aw_to_boundary;
  logic           [  BeatCountW-1:0] aw_limit;
  logic           [  BeatCountW-1:0] aw_length;
  logic           [   BoundaryW-1:0] aw_offset_next;
  logic           [       PageW-1:0] aw_page_step;
  logic           [       PageW-1:0] aw_page_next;
  logic           [ BurstCountW-1:0] pending_bursts_q;

  // BURST QUEUE
  burst_t                            burst_head;
  logic                              burst_valid;
  logic                              burst_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              burst_in_ready;
  logic           [ BurstCountW-1:0] burst_count;
  logic                              burst_full;
  logic                              burst_empty;
  logic                              record_in_ready;
  logic           [RecordCountW-1:0] record_count;
  logic                              record_full;
  logic                              record_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  // RECORD PREFETCH
  logic           [       CandW-1:0] read_left_q;
  logic                              read_issue;
  logic                              read_data_valid_q;
  logic           [RecordCountW-1:0] record_credit_q;
  logic                              record_valid;
  logic           [     RecordW-1:0] record_head;
  logic                              record_pop;

  // W
  logic                              w_free;
  logic                              w_load;
  logic                              w_half_q;
  logic           [             3:0] w_beat_q;
  logic                              w_beat_last;
  logic           [       BeatW-1:0] w_data;

  // B
  logic                              b_fire;
  logic                              b_error;
  logic           [       OpenW-1:0] open_bursts_q;
  logic                              open_step_up;
  logic                              open_step_down;

  // FIXED FIELDS
  assign m_axi_awid    = '0;
  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_wstrb   = '1;

  // JOB STATE
  assign job_accept = eng_wr_job_valid && eng_wr_job_ready;
  assign records_done = (aw_beats_left_q == '0) && !m_axi_awvalid && (open_bursts_q == '0);
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign b_error = m_axi_bresp[1];

  always_comb begin
    state_d = state_q;
    case (state_q)
      WR_IDLE:        if (job_accept) state_d = WR_RECORDS;
      WR_RECORDS:     if (records_done) state_d = WR_STATUS_AW;
      WR_STATUS_AW:   if (aw_fire) state_d = WR_STATUS_RESP;
      WR_STATUS_RESP: if (b_fire) state_d = WR_IDLE;
      default:        state_d = WR_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= WR_IDLE;
      eng_wr_job_ready <= 1'b0;
    end else begin
      state_q          <= state_d;
      eng_wr_job_ready <= (state_d == WR_IDLE);
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      parity_q      <= eng_wr_job.parity;
      status_addr_q <= eng_wr_job.status_addr[ADDR_W-1:0];
      start_cycle_q <= eng_wr_job.start_cycle;
      status_q      <= eng_wr_job.status;
    end
  end

  // STATUS CONTENT
  // The cycle count is taken in the first cycle that the status AW is valid.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_first_q <= 1'b0;
    end else begin
      status_first_q <= aw_load_status;
    end
  end

  always_ff @(posedge clk) begin
    if (status_first_q) status_cycles_q <= eng_wr_cycle - start_cycle_q;
  end

  always_comb begin
    status_out             = status_q;
    status_out.cycles      = status_cycles_q;
    status_out.write_error = record_error_q;
  end

  // AW
  // A burst stops at 16 beats, at the last record and at the next 4 KiB boundary.
  assign aw_free = !m_axi_awvalid || m_axi_awready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign aw_to_boundary = BoundaryW'(256) - BoundaryW'(aw_addr_q[11:4]);
  assign aw_limit = (aw_beats_left_q < BeatCountW'(16)) ? aw_beats_left_q : BeatCountW'(16);
  assign aw_length = (BoundaryW'(aw_limit) < aw_to_boundary) ? aw_limit :
      BeatCountW'(aw_to_boundary);

  assign aw_load_record = (state_q == WR_RECORDS) && (aw_beats_left_q != '0) && aw_free &&
      (pending_bursts_q < BurstCountW'(BurstDepth));
  assign aw_load_status = (state_q == WR_RECORDS) && records_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
    end else if (aw_load_record || aw_load_status) begin
      m_axi_awvalid <= 1'b1;
    end else if (aw_fire) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load_record) begin
      m_axi_awaddr <= aw_addr_q;
      m_axi_awlen  <= 8'(aw_length - 1'b1);
      aw_status_q  <= 1'b0;
    end else if (aw_load_status) begin
      m_axi_awaddr <= status_addr_q;
      m_axi_awlen  <= 8'd1;
      aw_status_q  <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_beats_left_q <= '0;
    end else if (job_accept) begin
      aw_beats_left_q <= BeatCountW'(eng_wr_job.num_records) << 1;
    end else if (aw_load_record) begin
      aw_beats_left_q <= aw_beats_left_q - aw_length;
    end
  end

  // The page number is incremented beside the length logic and picked by the carry out of the
  // beat offset, to keep the burst length out of a carry chain as wide as the address.
  assign aw_offset_next = BoundaryW'(aw_addr_q[11:4]) + BoundaryW'(aw_length);
  assign aw_page_step   = aw_addr_q[ADDR_W-1:12] + 1'b1;
  assign aw_page_next   = aw_offset_next[8] ? aw_page_step : aw_addr_q[ADDR_W-1:12];

  always_ff @(posedge clk) begin
    if (job_accept) begin
      aw_addr_q <= eng_wr_job.result_addr[ADDR_W-1:0];
    end else if (aw_load_record) begin
      aw_addr_q[ADDR_W-1:4] <= {aw_page_next, aw_offset_next[7:0]};
    end
  end

  // Pending bursts are loaded into AW and not yet fully handed to W, which bounds the queue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_bursts_q <= '0;
    end else if ((aw_load_record || aw_load_status) != burst_pop) begin
      pending_bursts_q <= burst_pop ? pending_bursts_q - 1'b1 : pending_bursts_q + 1'b1;
    end
  end

  // BURST QUEUE
  // W follows AW, so a burst enters the queue only when its address has been taken.
  rwb_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BurstDepth)
  ) u_burst_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire),
      .in_ready (burst_in_ready),
      .in_data  ({aw_status_q, m_axi_awlen[3:0]}),
      .out_valid(burst_valid),
      .out_ready(burst_pop),
      .out_data (burst_head),
      .count    (burst_count),
      .full     (burst_full),
      .empty    (burst_empty)
  );

  // RECORD PREFETCH
  assign read_issue = (state_q == WR_RECORDS) && (read_left_q != '0) &&
      (record_credit_q < RecordCountW'(RecordDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_left_q       <= '0;
      wr_rbuf_rd_valid  <= 1'b0;
      read_data_valid_q <= 1'b0;
    end else begin
      wr_rbuf_rd_valid  <= read_issue;
      read_data_valid_q <= wr_rbuf_rd_valid;
      if (job_accept) begin
        read_left_q <= eng_wr_job.num_records;
      end else if (read_issue) begin
        read_left_q <= read_left_q - 1'b1;
      end
    end
  end

  // The index starts one below zero, so the first read presents record 0.
  always_ff @(posedge clk) begin
    if (job_accept) begin
      wr_rbuf_rd_half  <= eng_wr_job.parity;
      wr_rbuf_rd_index <= '1;
    end else if (read_issue) begin
      wr_rbuf_rd_index <= wr_rbuf_rd_index + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_credit_q <= '0;
    end else if (read_issue != record_pop) begin
      record_credit_q <= read_issue ? record_credit_q + 1'b1 : record_credit_q - 1'b1;
    end
  end

  rwb_fifo #(
      .WIDTH(RecordW),
      .DEPTH(RecordDepth)
  ) u_record_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_data_valid_q),
      .in_ready (record_in_ready),
      .in_data  (rbuf_wr_rd_data),
      .out_valid(record_valid),
      .out_ready(record_pop),
      .out_data (record_head),
      .count    (record_count),
      .full     (record_full),
      .empty    (record_empty)
  );

  // W
  // Each record is two beats, low half first, and the status record follows the same order.
  assign w_free = !m_axi_wvalid || m_axi_wready;
  assign w_load = w_free && burst_valid && (burst_head.status || record_valid);
  assign w_beat_last = (w_beat_q == burst_head.last_beat);
  assign burst_pop = w_load && w_beat_last;
  assign record_pop = w_load && !burst_head.status && w_half_q;

  always_comb begin
    if (burst_head.status) begin
      w_data = w_half_q ? status_out[RecordW-1:BeatW] : status_out[BeatW-1:0];
    end else begin
      w_data = w_half_q ? record_head[RecordW-1:BeatW] : record_head[BeatW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_wvalid <= 1'b0;
      w_half_q     <= 1'b0;
      w_beat_q     <= '0;
    end else if (w_load) begin
      m_axi_wvalid <= 1'b1;
      w_half_q     <= !w_half_q;
      w_beat_q     <= w_beat_last ? '0 : w_beat_q + 1'b1;
    end else if (w_free) begin
      m_axi_wvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      m_axi_wdata <= w_data;
      m_axi_wlast <= w_beat_last;
    end
  end

  // B
  // Responses are always taken. Those before the status AW belong to record bursts.
  assign open_step_up   = aw_fire && !aw_status_q;
  assign open_step_down = b_fire && (state_q != WR_STATUS_RESP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_bready <= 1'b0;
    end else begin
      m_axi_bready <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_bursts_q <= '0;
    end else if (open_step_up != open_step_down) begin
      open_bursts_q <= open_step_up ? open_bursts_q + 1'b1 : open_bursts_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_error_q <= 1'b0;
    end else if (job_accept) begin
      record_error_q <= 1'b0;
    end else if (open_step_down && b_error) begin
      record_error_q <= 1'b1;
    end
  end

  // DONE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_eng_done_valid <= 1'b0;
    end else begin
      wr_eng_done_valid <= b_fire && (state_q == WR_STATUS_RESP);
    end
  end

  always_ff @(posedge clk) begin
    if (b_fire && (state_q == WR_STATUS_RESP)) begin
      wr_eng_done.status_error <= b_error;
      wr_eng_done.record_error <= record_error_q;
      wr_eng_done.parity       <= parity_q;
    end
  end

endmodule
