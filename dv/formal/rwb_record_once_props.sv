// Record count per candidate for the rwb_scheduler proof, with the neighbours' contracts.
module rwb_record_once_props
  import rwb_pkg::*;
#(
    parameter int unsigned CANDS = MaxCand  // most candidates in a job
) (
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic             eng_sched_job_valid,
    input logic             eng_sched_job_ready,
    input logic [CandW-1:0] eng_sched_job_num_cand,
    input logic             sched_eng_cand_req_valid,
    input logic [CandW-1:0] sched_eng_cand_req_index,
    input logic             eng_sched_cand_valid,
    input logic             sched_eng_done_valid,
    input logic             sched_cc_req_valid,
    input logic             sched_cc_req_ready,
    input logic             cc_sched_done_valid,
    input logic             sched_rr_req_valid,
    input logic             sched_rr_req_ready,
    input logic             rr_sched_done_valid,
    input logic             sched_dec_start_valid,
    input logic             sched_dec_start_ready,
    input logic             dec_sched_done_valid,
    input logic             sched_dec_member_valid,
    input logic             sched_dec_member_ready,
    input logic             dec_sched_result_valid,
    input logic             sched_rbuf_wr_valid,
    input logic [CandW-1:0] sched_rbuf_wr_index,

    // COLLECT STATE
    input logic [        2:0] sched_state_q,
    input logic [  CandW-1:0] job_num_cand_q,
    input logic [MaxCand-1:0] job_cands_q,
    input logic [MaxCand-1:0] record_done_q,
    input logic [        1:0] member_state_q,
    input logic [MaxCand-1:0] member_first_q,
    input logic [  CandW-1:0] member_index_q,
    input logic [MaxCand-1:0] active_members_q,
    input logic               sweep_first_valid_q,
    input logic [MaxCand-1:0] sweep_first_q,

    // DISPATCH STATE
    input logic                            load_valid_q,
    input logic [  CandW-1:0]              load_count_q,
    input logic [MaxCand-1:0]              pair_pending_q,
    input logic                            pair_first_valid_q,
    input logic                            pair_key_valid_q,
    input logic [        1:0][MaxCand-1:0] slot_members_q,
    input logic [        1:0]              half0_state_q,
    input logic [        1:0]              half1_state_q,
    input logic [        1:0][MaxCand-1:0] half_members_q,
    input logic                            dispatch_half_q,
    input logic                            start_half_q,
    input logic                            leader_first_valid_q,
    input logic                            leader_valid_q,
    input logic                            decode_busy_q,
    input logic                            decode_half_q,
    input logic [        1:0]              slot_busy_q,
    input logic [        1:0]              slot_built_q,
    input logic                            pair_slot_q,
    input logic                            dispatch_slot_q,
    input logic [MaxCand-1:0]              leader_first_q,
    input logic [MaxCand-1:0]              decode_members,
    input logic                            cc_request_slot,
    input logic                            cc_done_slot,
    input logic                            active_last_q,
    input logic                            active_slot_q,
    input logic [        1:0]              half_last_q,
    input logic [        1:0]              half_slot_q,

    // ADAPTIVE STATE, held idle in this proof
    input logic                      eng_sched_job_adaptive,
    input logic                      sched_dec_start_two_path,
    input logic                      job_adaptive_q,
    input logic                      active_two_path_q,
    input logic                      active_escalated_q,
    input logic [ListLanes-1:0]      lane_left_q,
    input logic [ListLanes-1:0]      collect_escalate_left_q,
    input logic [ListLaneW-1:0]      dispatch_lane_q,
    input logic [ListLanes-1:0]      escalate_pending_q,
    input logic                      start_escalation_q,
    input logic                      decode_two_path_q,
    input logic [          1:0]      half_two_path_q,
    input logic [          1:0][2:0] half_pending_q
);

  localparam logic [2:0] SchedIdle = 3'd0;
  localparam logic [2:0] SchedLoad = 3'd1;
  localparam logic [2:0] SchedRun = 3'd2;
  localparam logic [2:0] SchedSweep = 3'd3;
  localparam logic [2:0] SchedFilter = 3'd4;
  localparam logic [2:0] SchedDone = 3'd5;
  localparam logic [1:0] MemberIdle = 2'd0;
  localparam logic [1:0] MemberQuery = 2'd2;
  localparam logic [1:0] MemberWait = 2'd3;
  localparam logic [1:0] HalfFree = 2'd0;
  localparam logic [1:0] HalfRecover = 2'd1;
  localparam logic [1:0] HalfReady = 2'd2;
  localparam logic [1:0] HalfDecode = 2'd3;

  function automatic logic one_hot(input logic [MaxCand-1:0] vector);
    return (vector != '0) && ((vector & (vector - MaxCand'(1))) == '0);
  endfunction

  function automatic logic [MaxCand-1:0] below(input logic [CandW-1:0] count);
    logic [MaxCand-1:0] mask;
    for (int unsigned i = 0; i < MaxCand; i++) mask[i] = (CandW'(i) < count);
    return mask;
  endfunction

  logic job_accept;
  logic cc_accept;
  logic rr_accept;
  logic start_accept;
  logic member_accept;
  logic past_valid_q = 1'b0;  // formal start only

  assign job_accept    = eng_sched_job_valid && eng_sched_job_ready;
  assign cc_accept     = sched_cc_req_valid && sched_cc_req_ready;
  assign rr_accept     = sched_rr_req_valid && sched_rr_req_ready;
  assign start_accept  = sched_dec_start_valid && sched_dec_start_ready;
  assign member_accept = sched_dec_member_valid && sched_dec_member_ready;

  always_ff @(posedge clk) past_valid_q <= 1'b1;

  // NEIGHBOUR HISTORY
  logic       cand_req_q;
  logic [1:0] cc_open_q;
  logic [1:0] cc_slot_open_q;
  logic [1:0] rr_open_q;
  logic       decoding_q;
  logic       query_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_req_q   <= 1'b0;
      cc_open_q    <= '0;
      cc_slot_open_q <= '0;
      rr_open_q    <= '0;
      decoding_q   <= 1'b0;
      query_open_q <= 1'b0;
    end else begin
      cand_req_q <= sched_eng_cand_req_valid;
      cc_open_q  <= cc_open_q + 2'(cc_accept) - 2'(cc_sched_done_valid);
      for (int unsigned i = 0; i < 2; i++) begin
        cc_slot_open_q[i] <= (cc_slot_open_q[i] || (cc_accept && cc_request_slot == 1'(i))) &&
            !(cc_sched_done_valid && cc_done_slot == 1'(i));
      end
      rr_open_q <= rr_open_q + 2'(rr_accept) - 2'(rr_sched_done_valid);
      if (start_accept) decoding_q <= 1'b1;
      else if (dec_sched_done_valid) decoding_q <= 1'b0;
      if (member_accept) query_open_q <= 1'b1;
      else if (dec_sched_result_valid) query_open_q <= 1'b0;
    end
  end

  // NEIGHBOUR CONTRACTS
  // These are the checker's a_cand_response_timing, a_cc_open, a_rr_open,
  // a_decode_done_expected and a_result_expected, which constrain the neighbours.
  always_comb begin
    if (rst_n) begin
      if (eng_sched_job_valid) f_job_size : assume (eng_sched_job_num_cand <= CandW'(CANDS));
      // Jobs with adaptive escalation are left to a later proof.
      f_job_release : assume (!eng_sched_job_adaptive);
      if (eng_sched_cand_valid) a_cand_response_timing : assume (cand_req_q);
      if (cc_sched_done_valid) begin
        a_cc_open : assume (cc_open_q != '0 || cc_accept);
        f_cc_slot :
        assume (cc_slot_open_q[cc_done_slot] || (cc_accept && cc_request_slot == cc_done_slot));
      end
      if (rr_sched_done_valid) a_rr_open : assume (rr_open_q != '0 || rr_accept);
      if (dec_sched_done_valid) a_decode_done_expected : assume (decoding_q);
      if (dec_sched_result_valid) a_result_expected : assume (query_open_q);
    end
  end

  // RECORD COUNTS
  logic [MaxCand-1:0][1:0] records_q;
  logic [MaxCand-1:0] written;
  logic counts_small;
  logic [CandW-1:0] job_size_q;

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
    counts_small = 1'b1;
    for (int unsigned i = 0; i < MaxCand; i++) begin
      written[i] = (records_q[i] != '0);
      if (records_q[i] > 2'd1) counts_small = 1'b0;
    end
  end

  // EXACTLY ONE RECORD
  always_comb begin
    if (rst_n) begin
      if (sched_rbuf_wr_valid) begin
        a_record_once : assert (records_q[sched_rbuf_wr_index] == '0);
        a_record_in_job : assert (sched_rbuf_wr_index < job_size_q);
      end
      if (sched_eng_done_valid) begin
        a_record_before_status : assert (!sched_rbuf_wr_valid && written == below(job_size_q));
      end
    end
  end

  // PROOF AIDS
  logic [MaxCand-1:0] write_pending;
  logic [MaxCand-1:0] loaded;
  logic [MaxCand-1:0] half0_live;
  logic [MaxCand-1:0] half1_live;
  logic [MaxCand-1:0] member_live;
  logic [MaxCand-1:0] queued;
  logic quiet_state;
  logic [CandW:0] load_sum;
  logic active_token;
  logic half0_token;
  logic half1_token;

  assign write_pending = sched_rbuf_wr_valid ? (MaxCand'(1) << sched_rbuf_wr_index) : '0;
  assign loaded = below(load_count_q);
  assign half0_live = (half0_state_q inside {HalfRecover, HalfReady}) ? half_members_q[0] : '0;
  assign half1_live = (half1_state_q inside {HalfRecover, HalfReady}) ? half_members_q[1] : '0;
  assign member_live = (member_state_q != MemberIdle) ? member_first_q : '0;
  assign queued = pair_pending_q | slot_members_q[0] | slot_members_q[1] | half0_live |
      half1_live | active_members_q | member_live;
  assign active_token = (active_members_q != '0 || member_state_q != MemberIdle) && active_last_q;
  assign half0_token = (half0_live != '0) && half_last_q[0];
  assign half1_token = (half1_live != '0) && half_last_q[1];
  assign quiet_state = (sched_state_q != SchedRun);
  assign load_sum = (CandW + 1)'(load_count_q) + (CandW + 1)'(load_valid_q) +
      (CandW + 1)'(cand_req_q) +
      (sched_eng_cand_req_valid ? (CandW + 1)'(job_num_cand_q - sched_eng_cand_req_index) : '0);

  always_comb begin
    if (rst_n && past_valid_q) begin
      // Job and load
      f_state_range : assert (sched_state_q <= SchedDone);
      f_job_size_copy : assert (job_size_q == job_num_cand_q && job_num_cand_q <= CandW'(CANDS));
      f_job_cands : assert (job_cands_q == below(job_num_cand_q));
      f_load_count : assert (load_count_q <= job_num_cand_q);
      f_load_done : assert ((sched_state_q == SchedLoad) || (load_count_q == job_num_cand_q));
      f_load_sum : assert (load_sum <= (CandW + 1)'(job_num_cand_q));
      f_load_quiet :
      assert ((sched_state_q == SchedLoad) ||
              (!load_valid_q && !cand_req_q && !sched_eng_cand_req_valid));
      f_request_index :
      assert (!sched_eng_cand_req_valid || (sched_eng_cand_req_index < job_num_cand_q));

      // Counts and done bits
      f_done_bits : assert (record_done_q == (written | write_pending));
      f_written_once : assert ((written & write_pending) == '0);
      f_counts_small : assert (counts_small);
      f_done_loaded : assert ((record_done_q & ~loaded) == '0);
      f_all_done :
      assert (!(sched_state_q inside {SchedFilter, SchedDone}) ||
              ((record_done_q | ~job_cands_q) == '1));
      f_no_write_idle :
      assert (!(sched_state_q inside {SchedIdle, SchedDone}) || !sched_rbuf_wr_valid);
      f_status : assert (sched_eng_done_valid == (sched_state_q == SchedDone));

      // Work outside the run state
      f_quiet_members :
      assert (!quiet_state || (member_state_q == MemberIdle && active_members_q == '0));
      f_quiet_dispatch :
      assert (!quiet_state || (!pair_first_valid_q && !pair_key_valid_q &&
                               !leader_first_valid_q && !leader_valid_q &&
                               !sched_dec_start_valid && !sched_cc_req_valid &&
                               cc_slot_open_q == '0));
      f_load_empty :
      assert ((sched_state_q != SchedLoad) || (half0_state_q == HalfFree &&
              half1_state_q == HalfFree && (slot_members_q[0] | slot_members_q[1]) == '0));
      f_sweep_state : assert (!sweep_first_valid_q || sched_state_q == SchedSweep);
      f_sweep_pick :
      assert (!sweep_first_valid_q || (one_hot(
          sweep_first_q
      ) && (sweep_first_q & (record_done_q | ~job_cands_q)) == '0));

      // Each queued candidate sits in one place and has no record yet
      if (sched_state_q inside {SchedLoad, SchedRun}) begin
        f_queued_loaded : assert ((queued & ~loaded) == '0);
        f_queued_open : assert ((queued & record_done_q) == '0);
        f_pending_apart :
        assert ((pair_pending_q & (slot_members_q[0] | slot_members_q[1] |
            half0_live | half1_live | active_members_q | member_live)) == '0);
        f_slots_apart :
        assert ((slot_members_q[0] & slot_members_q[1]) == '0 &&
            ((slot_members_q[0] | slot_members_q[1]) & (half0_live | half1_live |
            active_members_q | member_live)) == '0);
        f_halves_apart :
        assert ((half0_live & half1_live) == '0 &&
            ((half0_live | half1_live) & (active_members_q | member_live)) == '0);
        f_member_apart : assert ((active_members_q & member_live) == '0);
      end

      // Member queries
      f_member_query : assert (sched_dec_member_valid == (member_state_q == MemberQuery));
      f_member_one : assert ((member_state_q == MemberIdle) || one_hot(member_first_q));
      f_member_index :
      assert (!(member_state_q inside {MemberQuery, MemberWait}) ||
              (MaxCand'(1) << member_index_q) == member_first_q);
      f_start_ready :
      assert (!sched_dec_start_valid || (
              (start_half_q ? half1_state_q : half0_state_q) == HalfReady &&
              member_state_q == MemberIdle && active_members_q == '0 && !decode_busy_q));
      f_decode_busy :
      assert (!decode_busy_q || (decode_half_q != start_half_q && member_state_q == MemberIdle &&
                                 active_members_q != '0));
      f_halves_full :
      assert ((half0_live != '0 || !(half0_state_q inside {HalfRecover, HalfReady})) &&
              (half1_live != '0 || !(half1_state_q inside {HalfRecover, HalfReady})));

      // Slots
      f_slot_built : assert ((slot_built_q & ~slot_busy_q) == '0);
      f_cc_open : assert ((cc_slot_open_q & ~(slot_busy_q & ~slot_built_q)) == '0);
      f_cc_request :
      assert (!sched_cc_req_valid || (slot_busy_q[cc_request_slot] &&
          !slot_built_q[cc_request_slot] && !cc_slot_open_q[cc_request_slot]));
      f_pair_slot :
      assert (!(pair_first_valid_q || pair_key_valid_q) ||
                            (!slot_busy_q[pair_slot_q] && !sched_cc_req_valid));
      f_slot_idle :
      assert ((slot_busy_q[0] || slot_members_q[0] == '0) &&
                            (slot_busy_q[1] || slot_members_q[1] == '0));
      f_leader_pick :
      assert (!leader_first_valid_q || (!cc_slot_open_q[dispatch_slot_q] &&
          slot_built_q[dispatch_slot_q] && one_hot(
          leader_first_q
      ) && (leader_first_q & slot_members_q[dispatch_slot_q]) != '0));
      f_leader_cce :
      assert (!leader_valid_q || (!cc_slot_open_q[dispatch_slot_q] &&
          slot_built_q[dispatch_slot_q] && one_hot(
          leader_first_q
      ) && (leader_first_q & decode_members) != '0));
      f_active_last :
      assert (!((active_members_q != '0 || member_state_q != MemberIdle) &&
          active_last_q) || (slot_members_q[active_slot_q] == '0 && slot_built_q[active_slot_q] &&
           !cc_slot_open_q[active_slot_q]));
      f_last_once :
      assert (!(active_token && half0_token && active_slot_q == half_slot_q[0]) &&
          !(active_token && half1_token && active_slot_q == half_slot_q[1]) &&
          !(half0_token && half1_token && half_slot_q[0] == half_slot_q[1]));
      f_half0_last :
      assert (!(half0_live != '0 && half_last_q[0]) ||
          (slot_members_q[half_slot_q[0]] == '0 && slot_built_q[half_slot_q[0]] &&
           !cc_slot_open_q[half_slot_q[0]]));
      f_half1_last :
      assert (!(half1_live != '0 && half_last_q[1]) ||
          (slot_members_q[half_slot_q[1]] == '0 && slot_built_q[half_slot_q[1]] &&
           !cc_slot_open_q[half_slot_q[1]]));
      // Adaptive state stays idle, and a half waits for one recovery while it recovers
      f_adaptive_idle :
      assert (!job_adaptive_q && !active_two_path_q && !active_escalated_q && lane_left_q == '0 &&
              collect_escalate_left_q == '0 && dispatch_lane_q == '0 &&
              escalate_pending_q == '0 && !start_escalation_q && !decode_two_path_q &&
              (!sched_dec_start_valid || !sched_dec_start_two_path));
      f_half_release :
      assert ((half0_state_q == HalfFree || !half_two_path_q[0]) &&
              (half1_state_q == HalfFree || !half_two_path_q[1]));
      f_decode_half :
      assert (!decode_busy_q || (decode_half_q ? half1_state_q : half0_state_q) == HalfDecode);
      f_half_pending :
      assert (half_pending_q[0] == 3'(half0_state_q == HalfRecover) &&
              half_pending_q[1] == 3'(half1_state_q == HalfRecover));
      f_dispatch_free :
      assert (!(leader_first_valid_q || leader_valid_q) ||
              (dispatch_half_q ? half1_state_q : half0_state_q) == HalfFree);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      c_status_three : cover (sched_eng_done_valid && job_size_q == CandW'(3));
      c_sweep_three : cover (sweep_first_valid_q && job_size_q == CandW'(3));
      c_member_write :
      cover (sched_rbuf_wr_valid && member_state_q == MemberIdle &&
                              job_size_q == CandW'(3) && sched_state_q == SchedRun);
    end
  end

endmodule
