// Record count per candidate of the scheduler's current job.
module rwb_record_once_chk
  import rwb_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             eng_sched_job_valid,
    input logic             eng_sched_job_ready,
    input logic [CandW-1:0] eng_sched_job_num_cand,
    input logic             sched_eng_done_valid,
    input logic             sched_rbuf_wr_valid,
    input logic [CandW-1:0] sched_rbuf_wr_index,

    // DECODES OF ADAPTIVE JOBS
    input logic                                  eng_sched_job_adaptive,
    input logic                                  sched_dec_start_valid,
    input logic                                  sched_dec_start_ready,
    input logic                                  sched_dec_start_two_path,
    input logic     [ListLanes-1:0]              sched_dec_start_lane_valid,
    input logic     [ListLaneW-1:0]              sched_dec_start_lane,
    input logic     [  MaxCand-1:0]              start_members,
    input logic     [ListLanes-1:0][MaxCand-1:0] start_lane_members,
    input logic                                  dec_sched_done_valid,
    input logic     [ListLanes-1:0]              dec_sched_done_escalate,
    input logic                                  sched_rbuf_wr_two_path,
    input logic                                  sched_rbuf_wr_escalated,
    input logic                                  sched_rbuf_wr_rejected,
    input outcome_e                              sched_rbuf_wr_outcome
);

  logic job_accept;
  logic [MaxCand-1:0][1:0] records_q;  // saturates at 3
  logic [MaxCand-1:0] written;
  logic [MaxCand-1:0] job_cands;
  logic [CandW-1:0] job_size_q;

  assign job_accept = eng_sched_job_valid && eng_sched_job_ready;

  // RECORD COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_q  <= '0;
      job_size_q <= '0;
    end else if (job_accept) begin
      records_q  <= '0;
      job_size_q <= eng_sched_job_num_cand;
    end else if (sched_rbuf_wr_valid && records_q[sched_rbuf_wr_index] != 2'd3) begin
      records_q[sched_rbuf_wr_index] <= records_q[sched_rbuf_wr_index] + 2'd1;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < MaxCand; i++) begin
      written[i]   = (records_q[i] != '0);
      job_cands[i] = (CandW'(i) < job_size_q);
    end
  end

  // FINAL DECODE OF EACH CANDIDATE
  // The lane members are taken at every two-path start, so each record can be traced to the decode
  // that made its outcome final.
  logic                              start_accept;
  logic                              job_adaptive_q;
  logic                              decoding_q;
  logic                              decode_two_path_q;
  logic [ListLanes-1:0]              decode_lanes_q;
  logic [ListLanes-1:0][MaxCand-1:0] group_lanes_q;
  logic [  MaxCand-1:0]              decode_members_q;
  logic [ListLanes-1:0]              escalations_left_q;
  logic [ListLanes-1:0]              escalation_first;
  logic [  MaxCand-1:0]              kept_members;
  logic [  MaxCand-1:0]              final_q;  // outcome made final
  logic [  MaxCand-1:0]              final_two_path_q;  // made final by a two-path decode
  logic                              record_list;

  assign start_accept = sched_dec_start_valid && sched_dec_start_ready;
  assign escalation_first = escalations_left_q & (~escalations_left_q + ListLanes'(1));
  assign record_list = sched_rbuf_wr_outcome inside {OUTCOME_PASS, OUTCOME_FAIL};

  always_comb begin
    kept_members = '0;
    for (int unsigned g = 0; g < ListLanes; g++) begin
      if (decode_lanes_q[g] && !dec_sched_done_escalate[g]) kept_members |= group_lanes_q[g];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_adaptive_q     <= 1'b0;
      decoding_q         <= 1'b0;
      decode_two_path_q  <= 1'b0;
      decode_lanes_q     <= '0;
      group_lanes_q      <= '0;
      decode_members_q   <= '0;
      escalations_left_q <= '0;
      final_q            <= '0;
      final_two_path_q   <= '0;
    end else if (job_accept) begin
      job_adaptive_q     <= eng_sched_job_adaptive;
      escalations_left_q <= '0;
      final_q            <= '0;
      final_two_path_q   <= '0;
    end else if (start_accept) begin
      decoding_q        <= 1'b1;
      decode_two_path_q <= sched_dec_start_two_path;
      if (sched_dec_start_two_path) begin
        decode_lanes_q <= sched_dec_start_lane_valid;
        for (int unsigned g = 0; g < ListLanes; g++) begin
          group_lanes_q[g] <= sched_dec_start_lane_valid[g] ? start_lane_members[g] : '0;
        end
      end else begin
        decode_members_q   <= start_members;
        escalations_left_q <= escalations_left_q & ~escalation_first;
      end
    end else if (dec_sched_done_valid && decoding_q) begin
      decoding_q <= 1'b0;
      if (decode_two_path_q) begin
        escalations_left_q <= dec_sched_done_escalate & decode_lanes_q;
        final_q            <= final_q | kept_members;
        final_two_path_q   <= final_two_path_q | kept_members;
      end else begin
        final_q          <= final_q | decode_members_q;
        final_two_path_q <= final_two_path_q & ~decode_members_q;
      end
    end
  end

  // A list record carries the outcome of the candidate's last decode, and its flags name that
  // decode's kind.
  a_record_final :
  assert property (@(posedge clk) disable iff (!rst_n) sched_rbuf_wr_valid && record_list |->
      final_q[sched_rbuf_wr_index] &&
      sched_rbuf_wr_two_path == final_two_path_q[sched_rbuf_wr_index] &&
      sched_rbuf_wr_escalated == (job_adaptive_q && !final_two_path_q[sched_rbuf_wr_index]));

  // A rejection ends an eight-path decode only, so a rejected record names one.
  a_record_rejected_final :
  assert property (@(posedge clk) disable iff (!rst_n) sched_rbuf_wr_valid &&
      sched_rbuf_wr_rejected |->
      record_list && final_q[sched_rbuf_wr_index] && !final_two_path_q[sched_rbuf_wr_index]);

  a_escalation_members :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_accept && !sched_dec_start_two_path && escalations_left_q != '0 |->
      start_members == group_lanes_q[sched_dec_start_lane]);

  // EXACTLY ONE RECORD
  a_record_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rbuf_wr_valid |-> records_q[sched_rbuf_wr_index] == '0);

  a_record_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rbuf_wr_valid |-> sched_rbuf_wr_index < job_size_q);

  a_record_before_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_eng_done_valid |-> !sched_rbuf_wr_valid && written == job_cands);

endmodule

bind rwb_scheduler rwb_record_once_chk u_rwb_record_once_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .eng_sched_job_valid       (eng_sched_job_valid),
    .eng_sched_job_ready       (eng_sched_job_ready),
    .eng_sched_job_num_cand    (eng_sched_job.num_cand),
    .sched_eng_done_valid      (sched_eng_done_valid),
    .sched_rbuf_wr_valid       (sched_rbuf_wr_valid),
    .sched_rbuf_wr_index       (sched_rbuf_wr_index),
    .eng_sched_job_adaptive    (eng_sched_job.adaptive),
    .sched_dec_start_valid     (sched_dec_start_valid),
    .sched_dec_start_ready     (sched_dec_start_ready),
    .sched_dec_start_two_path  (sched_dec_start.two_path),
    .sched_dec_start_lane_valid(sched_dec_start.lane_valid),
    .sched_dec_start_lane      (sched_dec_start.lane),
    .start_members             (dispatch_collect_decode.members),
    .start_lane_members        (dispatch_collect_lane_members),
    .dec_sched_done_valid      (dec_sched_done_valid),
    .dec_sched_done_escalate   (dec_sched_done_escalate),
    .sched_rbuf_wr_two_path    (sched_rbuf_wr_record.two_path),
    .sched_rbuf_wr_escalated   (sched_rbuf_wr_record.escalated),
    .sched_rbuf_wr_rejected    (sched_rbuf_wr_record.rejected),
    .sched_rbuf_wr_outcome     (sched_rbuf_wr_record.outcome)
);
