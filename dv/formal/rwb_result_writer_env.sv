// Job engine and memory side of the result writer proof, with the burst tracking in bounded form.
module rwb_result_writer_env
  import rwb_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             eng_wr_job_valid,
    input writeback_t       eng_wr_job,
    input logic             wr_eng_done_valid,
    input logic       [7:0] m_axi_awlen,
    input logic             m_axi_awvalid,
    input logic             m_axi_awready,
    input logic             m_axi_wlast,
    input logic             m_axi_wvalid,
    input logic             m_axi_wready,
    input logic             m_axi_bvalid,
    input logic             m_axi_bready,

    // WRITER STATE
    input logic [ 1:0] state_q,
    input logic        job_accept,
    input logic        aw_status_q,
    input logic        aw_load_record,
    input logic [ 7:0] aw_length,
    input logic [ 7:0] aw_limit,
    input logic [ 7:0] aw_beats_left_q,
    input logic [11:0] aw_offset_q,
    input logic [ 4:0] status_addr_low_q,
    input logic [ 2:0] pending_bursts_q,
    input logic [ 3:0] open_bursts_q,
    input logic [ 2:0] burst_count,
    input logic        burst_valid,
    input logic [ 4:0] burst_head,
    input logic [ 3:0] w_beat_q,
    input logic [ 2:0] record_credit_q,
    input logic [ 2:0] record_count,
    input logic        wr_rbuf_rd_valid,
    input logic        read_data_valid_q
);

  localparam int unsigned CountW = 5;
  localparam int unsigned BurstDepth = 4;
  localparam int unsigned BurstBody = BurstDepth - 1;
  localparam logic [1:0] WrIdle = 2'd0;
  localparam logic [1:0] WrRecords = 2'd1;
  localparam logic [1:0] WrStatusAw = 2'd2;
  localparam logic [1:0] WrStatusResp = 2'd3;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic w_last_fire;

  assign aw_fire     = m_axi_awvalid && m_axi_awready;
  assign w_fire      = m_axi_wvalid && m_axi_wready;
  assign b_fire      = m_axi_bvalid && m_axi_bready;
  assign w_last_fire = w_fire && m_axi_wlast;

  // JOB ENGINE
  // The descriptor check rejects both addresses unless they are 32-byte aligned.
  always_comb begin
    if (rst_n && eng_wr_job_valid) begin
      f_result_aligned : assume (eng_wr_job.result_addr[4:0] == '0);
      f_status_aligned : assume (eng_wr_job.status_addr[4:0] == '0);
    end
  end

  // BURST TRACKING
  // One freely chosen AW is followed to its last W beat, so the length check covers every burst
  // without a queue. An AW counts from its own cycle on.
  // The solver drives pick freely and so chooses which burst to follow.
  (* anyseq *)
  logic              pick;

  logic [CountW-1:0] pending_q;
  logic [CountW-1:0] pending_now;
  logic [       4:0] beats_seen_q;
  logic [CountW-1:0] written_q;
  logic              tracked_q;
  logic [       4:0] tracked_length_q;
  logic [CountW-1:0] ahead_q;
  logic              take;
  logic              tracked_now;
  logic [       4:0] tracked_length_now;
  logic [CountW-1:0] ahead_now;
  logic              tracked_done;

  assign pending_now        = pending_q + CountW'(aw_fire);
  assign take               = pick && aw_fire && !tracked_q;
  assign tracked_now        = tracked_q || take;
  assign tracked_length_now = take ? 5'(m_axi_awlen) + 5'd1 : tracked_length_q;
  assign ahead_now          = take ? pending_q : ahead_q;
  assign tracked_done       = tracked_now && w_last_fire && (ahead_now == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q    <= '0;
      beats_seen_q <= '0;
      written_q    <= '0;
      tracked_q    <= 1'b0;
    end else begin
      pending_q <= pending_now - CountW'(w_last_fire && pending_now != '0);
      if (w_fire) beats_seen_q <= m_axi_wlast ? '0 : beats_seen_q + 1'b1;
      written_q <= written_q + CountW'(w_last_fire) - CountW'(b_fire);
      tracked_q <= tracked_now && !tracked_done;
    end
  end

  always_ff @(posedge clk) begin
    if (take) tracked_length_q <= tracked_length_now;
    if (tracked_now) ahead_q <= ahead_now - CountW'(w_last_fire && ahead_now != '0);
  end

  always_comb begin
    if (rst_n) begin
      if (w_fire) begin
        a_w_after_aw : assert (pending_now != '0);
      end
      if (w_last_fire) begin
        a_w_length :
        assert (pending_now != '0 && (!tracked_done || tracked_length_now == beats_seen_q + 5'd1));
      end
      if (b_fire) begin
        a_b_expected : assume (written_q + CountW'(w_last_fire) != '0);
      end
    end
  end

  // STATUS ORDER
  // Counted at the ports, apart from the writer's own count of open record bursts.
  logic [CountW-1:0] unanswered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unanswered_q <= '0;
    end else begin
      unanswered_q <= unanswered_q + CountW'(aw_fire) - CountW'(b_fire);
    end
  end

  always_comb begin
    if (rst_n && aw_fire && aw_status_q) begin
      f_status_after_responses : assert (unanswered_q == '0);
    end
  end

  // JOB SHAPE
  // Every record burst carries 16 beats except the last one and at most one cut at a 4 KiB
  // boundary, which bounds the open bursts well below the counter widths.
  logic [6:0] job_beats_q;
  logic [3:0] issued_q;
  logic       crossed_q;

  always_ff @(posedge clk) begin
    if (job_accept) begin
      job_beats_q <= 7'(eng_wr_job.num_records) << 1;
      issued_q    <= '0;
      crossed_q   <= 1'b0;
    end else if (aw_load_record) begin
      issued_q <= issued_q + 1'b1;
      if (aw_length < aw_limit) crossed_q <= 1'b1;
    end
  end

  // INDUCTION INVARIANTS
  // These tie the tracking above to the writer's own state, so that induction starts only from
  // states that a reset can reach.
  logic              last_in_w;
  logic [       4:0] fifo_length      [BurstDepth];
  logic [       2:0] body_index       [ BurstBody];
  logic [CountW-1:0] tracked_position;
  logic [      10:0] beats_done;

  assign last_in_w = m_axi_wvalid && m_axi_wlast;
  assign tracked_position = ahead_q - CountW'(last_in_w);
  assign beats_done = 11'(job_beats_q) - 11'(aw_beats_left_q);

  // Burst lengths in queue order, read inside u_burst_fifo by hierarchical name
  always_comb begin
    for (int unsigned entry = 0; entry < BurstBody; entry++) begin
      body_index[entry] = 3'(u_burst_fifo.read_pointer_q) + 3'(entry);
      if (body_index[entry] >= 3'(BurstBody)) body_index[entry] -= 3'(BurstBody);
    end
    fifo_length[0] = 5'(burst_head[3:0]) + 5'd1;
    for (int unsigned entry = 1; entry < BurstDepth; entry++) begin
      fifo_length[entry] = 5'(u_burst_fifo.body_mem[body_index[entry-1][1:0]][3:0]) + 5'd1;
    end
  end

  always_comb begin
    if (rst_n) begin
      f_pending_split : assert (pending_bursts_q == burst_count + 3'(m_axi_awvalid));
      f_pending_bound : assert (pending_bursts_q <= 3'(BurstDepth));
      f_queued_split : assert (pending_q == CountW'(burst_count) + CountW'(last_in_w));
      f_unanswered_split : assert (6'(unanswered_q) == 6'(pending_q) + 6'(written_q));
      f_record_credit :
      assert (record_credit_q == record_count + 3'(wr_rbuf_rd_valid) +
          3'(read_data_valid_q) && record_credit_q <= 3'd4);

      // W beats
      if (last_in_w) begin
        f_w_after_last : assert (w_beat_q == '0);
      end else begin
        f_w_beats : assert (5'(w_beat_q) == beats_seen_q + 5'(m_axi_wvalid));
      end
      if (m_axi_wvalid && !m_axi_wlast) begin
        f_w_in_head : assert (burst_valid);
      end
      if (burst_valid) begin
        f_w_beat_bound : assert (w_beat_q <= burst_head[3:0]);
      end else begin
        f_w_beat_idle : assert (w_beat_q == '0);
      end

      // Followed burst
      if (tracked_q) begin
        f_tracked_queued : assert (ahead_q < pending_q);
        if (last_in_w && ahead_q == '0) begin
          f_tracked_in_w : assert (tracked_length_q == beats_seen_q + 5'd1);
        end else begin
          f_tracked_in_fifo : assert (fifo_length[tracked_position[1:0]] == tracked_length_q);
        end
      end

      // Job states
      if (state_q != WrIdle) begin
        f_address_aligned : assert (aw_offset_q[3:0] == '0 && status_addr_low_q == '0);
      end
      if (state_q != WrStatusResp) begin
        f_open_matches : assert (unanswered_q == CountW'(open_bursts_q));
      end
      case (state_q)
        WrIdle: begin
          f_idle :
          assert (!m_axi_awvalid && burst_count == '0 && !m_axi_wvalid &&
              unanswered_q == '0 && aw_beats_left_q == '0);
        end
        WrRecords: begin
          f_records_aw : assert (!m_axi_awvalid || !aw_status_q);
          f_records_beats : assert (aw_beats_left_q <= 8'(job_beats_q));
          f_records_full :
          assert (11'(issued_q) * 16 <= beats_done + 11'(crossed_q) * 16 +
              ((aw_beats_left_q == '0) ? 11'd16 : 11'd0));
          f_records_open : assert (5'(open_bursts_q) + 5'(m_axi_awvalid) <= 5'(issued_q));
          if (crossed_q) begin
            f_records_page : assert (9'(aw_offset_q[11:4]) + 9'(aw_beats_left_q) <= 9'd256);
          end
        end
        WrStatusAw: begin
          f_status_aw :
          assert (m_axi_awvalid && aw_status_q && unanswered_q == '0 &&
              burst_count == '0 && !m_axi_wvalid && aw_beats_left_q == '0);
        end
        default: begin
          f_status_resp :
          assert (!m_axi_awvalid && open_bursts_q == '0 &&
              unanswered_q == CountW'(1) && aw_beats_left_q == '0);
        end
      endcase
    end
  end

  // REACHABILITY
  logic [3:0] record_bursts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_bursts_q <= '0;
    end else if (wr_eng_done_valid) begin
      record_bursts_q <= '0;
    end else if (aw_fire && !aw_status_q && record_bursts_q != '1) begin
      record_bursts_q <= record_bursts_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_job_done : cover (wr_eng_done_valid);
      c_split_job_done : cover (wr_eng_done_valid && record_bursts_q >= 4'd2);
    end
  end

endmodule

bind rwb_result_writer rwb_formal_start u_formal_start (
    .clk  (clk),
    .rst_n(rst_n)
);

bind rwb_result_writer rwb_result_writer_env u_result_writer_env (
    .clk              (clk),
    .rst_n            (rst_n),
    .eng_wr_job_valid (eng_wr_job_valid),
    .eng_wr_job       (eng_wr_job),
    .wr_eng_done_valid(wr_eng_done_valid),
    .m_axi_awlen      (m_axi_awlen),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_wlast      (m_axi_wlast),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bready     (m_axi_bready),
    .state_q          (state_q),
    .job_accept       (job_accept),
    .aw_status_q      (aw_status_q),
    .aw_load_record   (aw_load_record),
    .aw_length        (aw_length),
    .aw_limit         (aw_limit),
    .aw_beats_left_q  (aw_beats_left_q),
    .aw_offset_q      (aw_addr_q[11:0]),
    .status_addr_low_q(status_addr_q[4:0]),
    .pending_bursts_q (pending_bursts_q),
    .open_bursts_q    (open_bursts_q),
    .burst_count      (burst_count),
    .burst_valid      (burst_valid),
    .burst_head       (burst_head),
    .w_beat_q         (w_beat_q),
    .record_credit_q  (record_credit_q),
    .record_count     (record_count),
    .wr_rbuf_rd_valid (wr_rbuf_rd_valid),
    .read_data_valid_q(read_data_valid_q)
);
