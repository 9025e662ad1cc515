// Record count per candidate for the rwb_scheduler proof, with the neighbours' contracts.
module rwb_record_once_props
  import rwb_pkg::*;
#(
    parameter int unsigned CANDS        = MaxCand,  // most candidates in a job
    parameter bit          ADAPTIVE     = 1'b0,     // the job's adaptive bit is free
    parameter bit          STATUS_COVER = 1'b1      // cover a status with escalations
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

    // ADAPTIVE STATE, held idle unless ADAPTIVE is set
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
    input logic [          1:0][2:0] half_pending_q,

    // ESCALATIONS, read only with ADAPTIVE set
    input logic                                             job_abort_q = 1'b0,
    input logic [ListLanes-1:0]                             dec_sched_done_escalate = '0,
    input logic [ListLanes-1:0]                             sched_dec_start_lane_valid = '0,
    input logic [ListLaneW-1:0]                             sched_dec_start_lane = '0,
    input logic                                             sched_dec_start_half = 1'b0,
    input logic [    SlotW-1:0]                             sched_dec_start_slot = '0,
    input logic [ListLaneW-1:0]                             sched_dec_member_lane = '0,
    input logic [  MaxCand-1:0]                             start_members = '0,
    input logic [ListLanes-1:0][  MaxCand-1:0]              start_lane_members = '0,
    input logic [ListLanes-1:0][  MaxCand-1:0]              lane_members_q = '0,
    input logic [          1:0][ListLanes-1:0][MaxCand-1:0] half_lane_members_q = '0,
    input logic [          1:0][ListLanes-1:0]              half_lane_used_q = '0,
    input logic [ListLaneW-1:0]                             group_last_lane = '0,
    input logic [ListLaneW-1:0]                             start_lane_q = '0,
    input logic [          7:0]                             escalation_count_q = '0,
    input logic [          7:0]                             sched_eng_done_escalations = '0,

    // RECORD FLAGS AND EARLY REJECTION
    input logic [      3:0] sched_rbuf_wr_outcome,
    input logic             sched_rbuf_wr_two_path,
    input logic             sched_rbuf_wr_escalated,
    input logic             sched_rbuf_wr_rejected,
    input logic             eng_sched_job_early_reject,
    input logic             dec_sched_result_pass,
    input logic             dec_sched_result_rejected,
    input logic             job_early_reject_q,
    input logic [      7:0] rejection_count_q,
    input logic [      7:0] sched_eng_done_rejections,
    input logic             sched_osdq_member_valid,
    input logic [CandW-1:0] sched_osdq_member_index,
    input logic [      2:0] sched_osdq_member_flags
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
      // Jobs with adaptive escalation have proofs of their own.
      if (!ADAPTIVE) f_job_release : assume (!eng_sched_job_adaptive);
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

  // EARLY REJECTION
  // The job's bit, the kind of the running decode and the verdict of its first member result, as
  // the scheduler checker keeps them. A rejection is counted once per decode, at that result.
  logic       job_early_reject_copy_q;
  logic       result_two_path_q;
  logic       decode_rejected_q;
  logic       decode_results_q;
  logic [7:0] rejections_q;
  logic       result_rejected;
  logic       past_rejected_q;
  logic       rejection_pending;

  assign result_rejected = dec_sched_result_valid && dec_sched_result_rejected;

  always_ff @(posedge clk) past_rejected_q <= rst_n && result_rejected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_early_reject_copy_q <= 1'b0;
      result_two_path_q       <= 1'b0;
      decode_rejected_q       <= 1'b0;
      decode_results_q        <= 1'b0;
      rejections_q            <= '0;
    end else begin
      if (job_accept) job_early_reject_copy_q <= eng_sched_job_early_reject;
      if (start_accept) result_two_path_q <= sched_dec_start_two_path;
      if (job_accept || start_accept) begin
        decode_rejected_q <= 1'b0;
        decode_results_q  <= 1'b0;
      end else if (dec_sched_result_valid) begin
        decode_rejected_q <= dec_sched_result_rejected;
        decode_results_q  <= 1'b1;
      end
      if (job_accept) rejections_q <= '0;
      else if (result_rejected && !decode_rejected_q) rejections_q <= rejections_q + 8'd1;
    end
  end

  // These are the decode path's a_result_rejected and a_result_rejected_all of the scheduler
  // checker. The verdict is otherwise free, for every member of every eight-path decode.
  always_comb begin
    if (rst_n) begin
      if (result_rejected) begin
        a_result_rejected :
        assume (!dec_sched_result_pass && job_early_reject_copy_q && !result_two_path_q);
      end
      if (dec_sched_result_valid && decode_results_q) begin
        a_result_rejected_all : assume (dec_sched_result_rejected == decode_rejected_q);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (sched_rbuf_wr_valid && sched_rbuf_wr_rejected) begin
        a_record_rejected :
        assert (past_valid_q && past_rejected_q && sched_rbuf_wr_outcome == 4'(OUTCOME_FAIL) &&
                !sched_rbuf_wr_two_path);
      end
      if (sched_rbuf_wr_valid && past_valid_q && past_rejected_q) begin
        a_record_rejected_kept : assert (sched_rbuf_wr_rejected);
      end
      if (sched_rbuf_wr_valid && !job_early_reject_copy_q) begin
        a_record_rejected_off : assert (!sched_rbuf_wr_rejected);
      end
      if (sched_osdq_member_valid) begin
        a_osdq_member_flags :
        assert (sched_rbuf_wr_valid && sched_osdq_member_index == sched_rbuf_wr_index &&
                sched_osdq_member_flags ==
                {sched_rbuf_wr_rejected, sched_rbuf_wr_escalated, sched_rbuf_wr_two_path});
      end
      if (sched_eng_done_valid) begin
        a_done_rejections : assert (sched_eng_done_rejections == rejections_q);
        if (!job_early_reject_copy_q)
          a_done_rejections_off : assert (sched_eng_done_rejections == '0);
      end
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
  assign rejection_pending = decode_rejected_q &&
      ((active_members_q != '0) || (member_state_q != MemberIdle));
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

      // Rejection copies and count
      f_query_open : assert (query_open_q == (member_state_q == MemberWait));
      f_early_reject_copy : assert (job_early_reject_copy_q == job_early_reject_q);
      if (!ADAPTIVE) f_result_kind : assert (!result_two_path_q);
      f_rejections_off :
      assert (job_early_reject_copy_q || (rejections_q == '0 && !decode_rejected_q));
      f_rejected_results : assert (!decode_rejected_q || (decode_results_q && !result_two_path_q));
      f_rejection_count : assert (rejections_q == rejection_count_q + 8'(rejection_pending));
      f_done_rejections :
      assert ((sched_state_q != SchedDone) || sched_eng_done_rejections == rejection_count_q);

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
      // Decodes of one lane, with their adaptive forms in g_adaptive
      if (!ADAPTIVE)
        f_start_ready :
        assert (!sched_dec_start_valid || (
              (start_half_q ? half1_state_q : half0_state_q) == HalfReady &&
              member_state_q == MemberIdle && active_members_q == '0 && !decode_busy_q));
      if (!ADAPTIVE)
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
      if (!ADAPTIVE)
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
      if (!ADAPTIVE) begin
        f_adaptive_idle :
        assert (!job_adaptive_q && !active_two_path_q && !active_escalated_q && lane_left_q == '0 &&
              collect_escalate_left_q == '0 && dispatch_lane_q == '0 &&
              escalate_pending_q == '0 && !start_escalation_q && !decode_two_path_q &&
              (!sched_dec_start_valid || !sched_dec_start_two_path));
        f_half_release :
        assert ((half0_state_q == HalfFree || !half_two_path_q[0]) &&
              (half1_state_q == HalfFree || !half_two_path_q[1]));
      end
      f_decode_half :
      assert (!decode_busy_q || (decode_half_q ? half1_state_q : half0_state_q) == HalfDecode);
      if (!ADAPTIVE)
        f_half_pending :
        assert (half_pending_q[0] == 3'(half0_state_q == HalfRecover) &&
              half_pending_q[1] == 3'(half1_state_q == HalfRecover));
      if (!ADAPTIVE)
        f_dispatch_free :
        assert (!(leader_first_valid_q || leader_valid_q) ||
              (dispatch_half_q ? half1_state_q : half0_state_q) == HalfFree);
    end
  end

  if (ADAPTIVE) begin : g_adaptive
    // ESCALATION HISTORY
    // The lane members are taken at every two-path start, so each record can be traced to the decode
    // that made its outcome final.
    logic                              job_adaptive_copy_q;
    logic                              decode_two_path_copy_q;
    logic [ListLanes-1:0]              decode_lanes_q;
    logic                              group_half_q;
    logic [    SlotW-1:0]              group_slot_q;
    logic [ListLanes-1:0][MaxCand-1:0] group_lanes_q;
    logic [  MaxCand-1:0]              decode_members_q;
    logic [ListLanes-1:0]              escalations_left_q;
    logic [ListLanes-1:0]              escalation_first;
    logic [  MaxCand-1:0]              kept_members;
    logic [  MaxCand-1:0]              final_q;  // outcome made final
    logic [  MaxCand-1:0]              final_two_path_q;  // made final by a two-path decode
    logic [          7:0]              escalations_q;
    logic                              record_list;

    assign escalation_first = escalations_left_q & (~escalations_left_q + ListLanes'(1));
    assign record_list = (sched_rbuf_wr_outcome == 4'(OUTCOME_PASS)) ||
      (sched_rbuf_wr_outcome == 4'(OUTCOME_FAIL));

    always_comb begin
      kept_members = '0;
      for (int unsigned g = 0; g < ListLanes; g++) begin
        if (decode_lanes_q[g] && !dec_sched_done_escalate[g]) kept_members |= group_lanes_q[g];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_adaptive_copy_q    <= 1'b0;
        decode_two_path_copy_q <= 1'b0;
        decode_lanes_q         <= '0;
        group_half_q           <= 1'b0;
        group_slot_q           <= '0;
        group_lanes_q          <= '0;
        decode_members_q       <= '0;
        escalations_left_q     <= '0;
        final_q                <= '0;
        final_two_path_q       <= '0;
        escalations_q          <= '0;
      end else if (job_accept) begin
        job_adaptive_copy_q <= eng_sched_job_adaptive;
        escalations_left_q  <= '0;
        final_q             <= '0;
        final_two_path_q    <= '0;
        escalations_q       <= '0;
      end else if (start_accept) begin
        decode_two_path_copy_q <= sched_dec_start_two_path;
        if (sched_dec_start_two_path) begin
          decode_lanes_q <= sched_dec_start_lane_valid;
          group_half_q   <= sched_dec_start_half;
          group_slot_q   <= sched_dec_start_slot;
          for (int unsigned g = 0; g < ListLanes; g++) begin
            group_lanes_q[g] <= sched_dec_start_lane_valid[g] ? start_lane_members[g] : '0;
          end
        end else begin
          decode_members_q   <= start_members;
          escalations_left_q <= escalations_left_q & ~escalation_first;
        end
      end else if (dec_sched_done_valid && decoding_q) begin
        if (decode_two_path_copy_q) begin
          escalations_left_q <= dec_sched_done_escalate & decode_lanes_q;
          final_q            <= final_q | kept_members;
          final_two_path_q   <= final_two_path_q | kept_members;
        end else begin
          final_q          <= final_q | decode_members_q;
          final_two_path_q <= final_two_path_q & ~decode_members_q;
          if (job_adaptive_copy_q) escalations_q <= escalations_q + 8'd1;
        end
      end
    end

    logic [MaxCand-1:0] lane_left_set;
    logic [MaxCand-1:0] escalate_left_set;
    logic [MaxCand-1:0] placed;
    logic [ListLanes-1:0] launching;
    logic [ListLanes-1:0] escalating;
    logic cancelled;
    logic collect_busy;
    logic lanes_apart;
    logic [1:0] half_lanes_ok;
    logic [MaxCand-1:0] lanes_union;
    logic [ListLanes-1:0] first_left;
    logic escalate_token;
    logic active_token_all;
    logic [1:0] half_live_state;
    logic [1:0] half_not_free;
    logic escalated_lanes_ok;
    logic busy_lanes_ok;
    logic lanes_full;

    assign launching = (sched_dec_start_valid && start_escalation_q) ?
        (ListLanes'(1) << start_lane_q) : '0;
    assign escalating = escalate_pending_q | launching;
    assign cancelled = job_abort_q && (escalating == '0) && !decode_busy_q &&
        (collect_escalate_left_q != '0);
    assign collect_busy = (active_members_q != '0) || (member_state_q != MemberIdle) ||
        (lane_left_q != '0) || decode_busy_q;
    assign placed = pair_pending_q | slot_members_q[0] | slot_members_q[1] | half0_live |
        half1_live | active_members_q | member_live;
    assign first_left = collect_escalate_left_q & (~collect_escalate_left_q + ListLanes'(1));
    assign half_not_free = {half1_state_q != HalfFree, half0_state_q != HalfFree};
    assign escalate_token = (escalating != '0) || (collect_escalate_left_q != '0 && !cancelled);
    assign active_token_all = active_last_q && ((active_members_q != '0) ||
        (member_state_q != MemberIdle) || (lane_left_q != '0) || decode_busy_q || escalate_token);

    always_comb begin
      lane_left_set = '0;
      escalate_left_set = '0;
      lanes_apart = ((lane_left_q & collect_escalate_left_q) == '0);
      lanes_full = 1'b1;
      for (int unsigned g = 0; g < ListLanes; g++) begin
        if ((lane_left_q[g] || collect_escalate_left_q[g]) && lane_members_q[g] == '0) begin
          lanes_full = 1'b0;
        end
        if (lane_left_q[g]) lane_left_set |= lane_members_q[g];
        if (collect_escalate_left_q[g]) escalate_left_set |= lane_members_q[g];
        for (int unsigned k = g + 1; k < ListLanes; k++) begin
          if ((lane_left_q[g] || collect_escalate_left_q[g]) &&
              (lane_left_q[k] || collect_escalate_left_q[k]) &&
              ((lane_members_q[g] & lane_members_q[k]) != '0)) begin
            lanes_apart = 1'b0;
          end
        end
      end
    end

    // Each used lane of a half is a part of its members, and the lanes in use are 0 upwards.
    always_comb begin
      for (int unsigned h = 0; h < 2; h++) begin
        lanes_union = '0;
        half_lanes_ok[h] = half_lane_used_q[h][0] &&
            ((half_lane_used_q[h] & (half_lane_used_q[h] + ListLanes'(1))) == '0);
        for (int unsigned g = 0; g < ListLanes; g++) begin
          if (half_lane_used_q[h][g]) begin
            if ((lanes_union & half_lane_members_q[h][g]) != '0) half_lanes_ok[h] = 1'b0;
            if (half_lane_members_q[h][g] == '0) half_lanes_ok[h] = 1'b0;
            lanes_union |= half_lane_members_q[h][g];
          end
        end
        if (lanes_union != half_members_q[h]) half_lanes_ok[h] = 1'b0;
      end
    end

    // Escalated lanes keep the members they had at the two-path start in all three copies.
    always_comb begin
      escalated_lanes_ok = 1'b1;
      busy_lanes_ok = 1'b1;
      for (int unsigned g = 0; g < ListLanes; g++) begin
        if (collect_escalate_left_q[g] && (lane_members_q[g] != group_lanes_q[g])) begin
          escalated_lanes_ok = 1'b0;
        end
        if (escalating[g] && (half_lane_members_q[decode_half_q][g] != lane_members_q[g])) begin
          escalated_lanes_ok = 1'b0;
        end
        if (lane_left_q[g] && (lane_members_q[g] != group_lanes_q[g])) busy_lanes_ok = 1'b0;
        if (decode_busy_q && decode_two_path_q && lane_left_q[g] &&
            (half_lane_members_q[decode_half_q][g] != lane_members_q[g])) begin
          busy_lanes_ok = 1'b0;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        if (dec_sched_done_valid && decoding_q) begin
          a_escalate_used :
          assume ((dec_sched_done_escalate & ~(decode_two_path_copy_q ? decode_lanes_q : '0)) == '0);
        end
      end
    end

    // FINAL DECODE, FLAGS AND COUNT
    always_comb begin
      if (rst_n) begin
        if (sched_rbuf_wr_valid && record_list) begin
          a_record_final :
          assert (final_q[sched_rbuf_wr_index] &&
                  sched_rbuf_wr_two_path == final_two_path_q[sched_rbuf_wr_index] &&
                  sched_rbuf_wr_escalated ==
                  (job_adaptive_copy_q && !final_two_path_q[sched_rbuf_wr_index]));
        end
        if (sched_rbuf_wr_valid && !record_list) begin
          a_flags_list_only :
          assert (!sched_rbuf_wr_two_path && !sched_rbuf_wr_escalated && !sched_rbuf_wr_rejected);
        end
        if (sched_rbuf_wr_valid && sched_rbuf_wr_rejected) begin
          a_record_rejected_final :
          assert (record_list && final_q[sched_rbuf_wr_index] &&
                  !final_two_path_q[sched_rbuf_wr_index]);
        end
        if (sched_dec_start_valid && job_adaptive_copy_q && escalations_left_q != '0) begin
          a_escalation_order :
          assert (!sched_dec_start_two_path &&
                  (ListLanes'(1) << sched_dec_start_lane) == escalation_first &&
                  sched_dec_start_half == group_half_q && sched_dec_start_slot == group_slot_q);
        end
        if (sched_dec_start_valid && job_adaptive_copy_q && escalations_left_q == '0) begin
          a_escalation_only_escalated : assert (sched_dec_start_two_path);
        end
        if (start_accept && !sched_dec_start_two_path && escalations_left_q != '0) begin
          a_escalation_members : assert (start_members == group_lanes_q[sched_dec_start_lane]);
        end
        if (sched_dec_member_valid) begin
          a_member_lane :
          assert (decode_two_path_copy_q ? (decode_lanes_q[sched_dec_member_lane] &&
                  !escalations_left_q[sched_dec_member_lane]) : (sched_dec_member_lane == '0));
        end
        if (sched_eng_done_valid) begin
          a_done_escalations : assert (sched_eng_done_escalations == escalations_q);
        end
      end
    end

    // PROOF AIDS OF ADAPTIVE JOBS
    always_comb begin
      if (rst_n && past_valid_q) begin
        // History copies
        f_adaptive_copy : assert (job_adaptive_copy_q == job_adaptive_q);
        f_decoding : assert (decoding_q == decode_busy_q);
        f_escalations_copy : assert (escalations_left_q == collect_escalate_left_q);
        f_escalation_count : assert (escalations_q == escalation_count_q);
        f_result_kind_copy : assert (result_two_path_q == decode_two_path_copy_q);
        f_start_escalation : assert (sched_dec_start_valid || !start_escalation_q);

        // Decode kinds and flags
        f_release_idle :
        assert (job_adaptive_q || (lane_left_q == '0 && collect_escalate_left_q == '0 &&
                dispatch_lane_q == '0 && escalate_pending_q == '0 && !start_escalation_q &&
                !(decode_busy_q && decode_two_path_q) &&
                !(sched_dec_start_valid && sched_dec_start_two_path)));
        f_flags_source :
        assert (!collect_busy || (active_escalated_q == (job_adaptive_q && !active_two_path_q) &&
                active_two_path_q == decode_two_path_copy_q));
        f_half_two_path :
        assert ((!half_not_free[0] || half_two_path_q[0] == job_adaptive_q) &&
                (!half_not_free[1] || half_two_path_q[1] == job_adaptive_q));
        f_start_kind :
        assert (!sched_dec_start_valid ||
                sched_dec_start_two_path == (job_adaptive_q && !start_escalation_q));
        f_decode_kind :
        assert (decode_busy_q ? (decode_two_path_q == decode_two_path_copy_q &&
                active_two_path_q == decode_two_path_q) : !decode_two_path_q);
        f_start_fields :
        assert (!sched_dec_start_valid || (start_escalation_q ?
                (sched_dec_start_lane == start_lane_q && sched_dec_start_half == decode_half_q &&
                 sched_dec_start_slot == half_slot_q[decode_half_q]) :
                (sched_dec_start_half == start_half_q &&
                 sched_dec_start_slot == half_slot_q[start_half_q] &&
                 (!sched_dec_start_two_path ||
                  sched_dec_start_lane_valid == half_lane_used_q[start_half_q]))));

        // Starts and running decodes
        f_start_ready_lanes :
        assert (!sched_dec_start_valid || (member_state_q == MemberIdle &&
                active_members_q == '0 && lane_left_q == '0 && !decode_busy_q &&
                (start_escalation_q ?
                 ((decode_half_q ? half1_state_q : half0_state_q) == HalfDecode &&
                  launching == first_left && escalating == collect_escalate_left_q) :
                 ((start_half_q ? half1_state_q : half0_state_q) == HalfReady &&
                  escalate_pending_q == '0 && collect_escalate_left_q == '0))));
        f_decode_busy_lanes :
        assert (!decode_busy_q || (decode_half_q != start_half_q && member_state_q == MemberIdle &&
                active_slot_q == half_slot_q[decode_half_q] &&
                active_last_q == half_last_q[decode_half_q] && (decode_two_path_q ?
                 (active_members_q == '0 && lane_left_q == half_lane_used_q[decode_half_q] &&
                  lane_left_q == decode_lanes_q && collect_escalate_left_q == '0 &&
                  escalate_pending_q == '0 && group_half_q == decode_half_q &&
                  group_slot_q == half_slot_q[decode_half_q] &&
                  (lane_left_set & final_q) == '0) :
                 (active_members_q != '0 && lane_left_q == '0 && sched_dec_member_lane == '0 &&
                  active_members_q == decode_members_q && (active_members_q & final_q) == '0))));
        f_busy_lanes : assert (busy_lanes_ok);
        f_escalate_sync :
        assert ((escalate_pending_q & launching) == '0 &&
                ((escalating == collect_escalate_left_q) || cancelled));
        f_escalate_half :
        assert ((escalating == '0) || ((decode_half_q ? half1_state_q : half0_state_q) ==
                HalfDecode && (escalating & ~half_lane_used_q[decode_half_q]) == '0 &&
                decode_half_q != start_half_q &&
                group_half_q == decode_half_q && group_slot_q == half_slot_q[decode_half_q] &&
                active_slot_q == half_slot_q[decode_half_q] &&
                active_last_q == half_last_q[decode_half_q] &&
                !(decode_busy_q && decode_two_path_q)));
        f_escalated_lanes : assert (escalated_lanes_ok);
        f_escalate_final : assert ((escalate_left_set & final_q) == '0);
        f_escalate_group :
        assert ((collect_escalate_left_q == '0) || (active_two_path_q == decode_two_path_copy_q &&
                (collect_escalate_left_q & ~decode_lanes_q) == '0));

        // Outcomes made final
        f_final_active :
        assert (decode_busy_q || (((active_members_q | member_live) & ~final_q) == '0 &&
                ((active_members_q | member_live) & final_two_path_q) ==
                (active_two_path_q ? (active_members_q | member_live) : '0)));
        f_final_lanes :
        assert (decode_busy_q || ((lane_left_set & ~(final_q & final_two_path_q)) == '0 &&
                (lane_left_q & ~(decode_lanes_q & ~escalations_left_q)) == '0));
        f_lane_left_kind : assert ((lane_left_q == '0) || active_two_path_q);
        f_final_loaded : assert ((final_q & ~loaded) == '0);
        f_final_placed :
        assert (((pair_pending_q | slot_members_q[0] | slot_members_q[1] | half0_live |
                half1_live) & final_q) == '0);
        f_member_lane :
        assert (!((active_members_q != '0 || member_state_q != MemberIdle) && !decode_busy_q) ||
                (active_two_path_q ? (decode_lanes_q[sched_dec_member_lane] &&
                 !escalations_left_q[sched_dec_member_lane] &&
                 (lane_left_q & ((ListLanes'(2) << sched_dec_member_lane) - ListLanes'(1))) == '0) :
                 sched_dec_member_lane == '0));

        // Lanes among the other places
        if (sched_state_q inside {SchedLoad, SchedRun}) begin
          f_lanes_apart : assert (lanes_apart);
          f_lanes_placed : assert (((lane_left_set | escalate_left_set) & placed) == '0);
          f_lanes_open : assert (((lane_left_set | escalate_left_set) & record_done_q) == '0);
          f_lanes_loaded : assert (((lane_left_set | escalate_left_set) & ~loaded) == '0);
        end

        // Halves and groups
        f_lanes_full : assert (lanes_full);
        f_half_decode :
        assert ((half0_state_q != HalfDecode || (!decode_half_q &&
                 (decode_busy_q || escalating != '0))) &&
                (half1_state_q != HalfDecode || (decode_half_q &&
                 (decode_busy_q || escalating != '0))));
        f_half_lanes :
        assert ((!half_not_free[0] || half_lanes_ok[0]) && (!half_not_free[1] || half_lanes_ok[1]));
        f_group_fill :
        assert ((dispatch_lane_q == '0) || (job_adaptive_q &&
                ((dispatch_half_q ? half1_state_q : half0_state_q) == HalfRecover ||
                 (job_abort_q && (dispatch_half_q ? half1_state_q : half0_state_q) == HalfReady &&
                  !leader_first_valid_q && !leader_valid_q)) &&
                !(sched_dec_start_valid && !start_escalation_q && start_half_q == dispatch_half_q) &&
                half_lane_used_q[dispatch_half_q] ==
                (ListLanes'(1) << dispatch_lane_q) - ListLanes'(1) &&
                half_slot_q[dispatch_half_q] == dispatch_slot_q && !half_last_q[dispatch_half_q] &&
                slot_built_q[dispatch_slot_q] && slot_members_q[dispatch_slot_q] != '0 &&
                dispatch_lane_q <= group_last_lane));
        f_dispatch_half :
        assert (!(leader_first_valid_q || leader_valid_q) || ((dispatch_lane_q == '0) ?
                (dispatch_half_q ? half1_state_q : half0_state_q) == HalfFree :
                (dispatch_half_q ? half1_state_q : half0_state_q) == HalfRecover));
        f_half_pending_lanes :
        assert ((half0_state_q == HalfRecover || half_pending_q[0] == '0) &&
                (half1_state_q == HalfRecover || half_pending_q[1] == '0));
        f_quiet_lanes :
        assert (!quiet_state || (lane_left_q == '0 && !decode_busy_q && escalate_pending_q == '0));

        // Slot of the pair's last decode
        f_active_last_lanes :
        assert (!active_token_all || (slot_members_q[active_slot_q] == '0 && (cancelled ?
                !((pair_first_valid_q || pair_key_valid_q) && pair_slot_q == active_slot_q) :
                (slot_built_q[active_slot_q] && !cc_slot_open_q[active_slot_q]))));
        f_last_once_lanes :
        assert (!(active_token_all && half0_token && active_slot_q == half_slot_q[0]) &&
                !(active_token_all && half1_token && active_slot_q == half_slot_q[1]));
      end
    end

    // REACHABILITY OF ADAPTIVE JOBS
    always_comb begin
      if (rst_n) begin
        c_escalated_record : cover (sched_rbuf_wr_valid && record_list && sched_rbuf_wr_escalated);
        c_two_path_record : cover (sched_rbuf_wr_valid && record_list && sched_rbuf_wr_two_path);
        c_rejected_escalation :
        cover (sched_rbuf_wr_valid && sched_rbuf_wr_rejected && sched_rbuf_wr_escalated);
        if (STATUS_COVER) begin
          c_status_escalations : cover (sched_eng_done_valid && sched_eng_done_escalations != '0);
        end
      end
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
      c_rejected_record : cover (sched_rbuf_wr_valid && sched_rbuf_wr_rejected);
      c_rejected_merged : cover (result_rejected && decode_rejected_q);
    end
  end

endmodule
