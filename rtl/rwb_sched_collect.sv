// Scheduler collect side: job state, member results, abort sweep and record writes.
module rwb_sched_collect
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JOB
    input  logic                  eng_sched_job_valid,
    output logic                  eng_sched_job_ready,
    // The start cycle of the job context is checked against the first beat in the engine's
    // checker and has no reader here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_ctx_t              eng_sched_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  eng_sched_abort,
    input  logic     [CycleW-1:0] eng_sched_cycle,

    // DISPATCH SIDE
    output sched_job_t     collect_dispatch_job,
    output logic           collect_dispatch_adaptive,
    output logic           collect_dispatch_early_reject,
    output logic           collect_dispatch_pbch,
    output sched_collect_t collect_dispatch_state,
    input  sched_load_t    dispatch_collect_load,
    input  sched_table_t   dispatch_collect_table,
    input  sched_decode_t  dispatch_collect_decode,
    input  sched_slots_t   dispatch_collect_slots,

    // GROUP OF THE STARTED DECODE
    input logic                              dispatch_collect_two_path,
    input logic                              dispatch_collect_escalation,
    input logic [ListLanes-1:0]              dispatch_collect_lane_used,
    input logic [ListLanes-1:0][MaxCand-1:0] dispatch_collect_lane_members,
    input logic [ListLanes-1:0][  CandW-1:0] dispatch_collect_lane_leaders,
    input logic [ListLaneW-1:0]              dispatch_collect_lane,
    input logic [ListLanes-1:0]              dec_sched_done_escalate,

    // CANDIDATE TABLE
    output logic                    sched_eng_cand_req_valid,
    output logic                    sched_eng_cand_req_parity,
    output logic        [CandW-1:0] sched_eng_cand_req_index,
    output logic                    sched_eng_done_valid,
    output job_result_t             sched_eng_done,

    // MEMBER RESULTS
    output logic                           sched_dec_member_valid,
    input  logic                           sched_dec_member_ready,
    output logic           [  MaxRnti-1:0] sched_dec_member_mask,
    output logic           [ListLaneW-1:0] sched_dec_member_lane,
    input  logic                           dec_sched_result_valid,
    input  member_result_t                 dec_sched_result,

    // RESULT BUFFER
    output logic                       sched_rbuf_wr_valid,
    output logic                       sched_rbuf_wr_half,
    output logic           [CandW-1:0] sched_rbuf_wr_index,
    output result_record_t             sched_rbuf_wr_record,

    // DUPLICATE FILTER
    output logic       [CceW-1:0] sched_dup_wr_cce,
    output logic                  sched_dup_start_valid,
    output dup_start_t            sched_dup_start,
    input  logic                  dup_sched_done_valid,
    input  logic       [     7:0] dup_sched_done_count,

    // OSD QUEUE
    output logic                      sched_osdq_job_valid,
    output osd_job_t                  sched_osdq_job,
    output logic                      sched_osdq_abort,
    output logic                      sched_osdq_member_valid,
    output osd_member_t               sched_osdq_member,
    output logic        [CellIdW-1:0] sched_osdq_member_cell_id,
    output logic                      sched_osdq_member_lmax64,
    input  logic                      osdq_sched_idle,
    input  logic        [        7:0] osdq_sched_attempts,
    input  logic        [        7:0] osdq_sched_passes
);

  typedef enum logic [2:0] {
    SCHED_IDLE,
    SCHED_LOAD,
    SCHED_RUN,
    SCHED_SWEEP,
    SCHED_FILTER,
    SCHED_DONE
  } sched_state_e;

  typedef enum logic [1:0] {
    MEMBER_IDLE,
    MEMBER_PICK,
    MEMBER_QUERY,
    MEMBER_WAIT
  } member_state_e;

  function automatic logic [CellIdW-1:0] pick_cell_id(
      input logic [MaxCand-1:0] one_hot, input logic [MaxCand-1:0][CellIdW-1:0] cell_ids);
    logic [CellIdW-1:0] cell_id;
    cell_id = '0;
    for (int unsigned i = 0; i < MaxCand; i++) cell_id |= cell_ids[i] & {CellIdW{one_hot[i]}};
    return cell_id;
  endfunction

  // JOB
  sched_state_e sched_state_q;
  sched_state_e sched_state_d;
  logic job_accept;
  logic [MaxRnti-1:0][RntiW-1:0] job_rnti_q;
  logic job_parity_q;
  logic job_dup_enable_q;
  logic job_osd_enable_q;
  logic job_adaptive_q;
  logic job_early_reject_q;
  logic job_pbch_q;
  logic [7:0] job_osd_rnti_mask_q;
  logic [CycleW-1:0] job_origin_q;
  logic [31:0] job_budget_q;
  logic [CandW-1:0] job_num_cand_q;
  logic [CceW-1:0] job_cce_arrived_q;
  logic [MaxCand-1:0] job_cands_q;  // indices below num_cand
  logic job_abort_q;
  logic job_aborted;  // the abort pulse included
  logic job_all_written;
  logic work_quiet;
  logic [MaxCand-1:0] record_done_q;

  // MEMBER RESULTS
  logic [MaxCand-1:0] active_members_q;
  logic [SlotW-1:0] active_slot_q;
  logic active_last_q;
  logic [CandW-1:0] active_leader_q;
  logic active_two_path_q;
  logic active_escalated_q;
  logic [ListLaneW-1:0] active_lane_q;
  logic [ListLanes-1:0][SoftSumW-1:0] active_soft_sum_q;
  member_state_e member_state_q;
  logic member_select;
  logic [MaxCand-1:0] member_first;
  logic [MaxCand-1:0] member_first_q;
  logic member_accept;
  logic member_take;
  logic [CandW-1:0] member_index_q;
  pair_key_t member_pair_q;
  logic [CceIndexW-1:0] member_cce_q;
  logic [CellIdW-1:0] member_cell_id_q;
  logic member_lmax64_q;
  logic [SoftSumW-1:0] member_soft_sum;
  logic member_osd_size;
  logic [MaxRnti-1:0] member_osd_mask;
  logic member_last;
  logic [7:0] rejection_count_q;
  logic collect_idle;
  logic collect_last;

  // LANES OF A TWO-PATH DECODE
  logic [ListLanes-1:0][MaxCand-1:0] lane_members_q;
  logic [ListLanes-1:0][CandW-1:0] lane_leaders_q;
  logic [ListLanes-1:0] lane_left_q;  // lanes still to query
  logic [ListLanes-1:0] escalate_left_q;  // escalated lanes whose decode has not started
  logic [ListLanes-1:0] lane_first;
  logic [ListLaneW-1:0] lane_first_index;
  logic lane_advance;
  logic [7:0] escalation_count_q;

  // ABORT SWEEP
  logic [MaxCand-1:0] sweep_left;
  logic sweep_first_valid_q;
  logic [MaxCand-1:0] sweep_first_q;
  pair_key_t sweep_pair;
  logic sweep_write;

  // RECORD WRITE
  logic write_valid_d;
  logic [MaxCand-1:0] write_one_hot_d;
  logic [CandW-1:0] write_index_d;
  logic [CceIndexW-1:0] write_cce_d;
  result_record_t write_record_d;
  result_record_t write_record_q;
  logic write_pass;
  logic [7:0] pass_count_q;

  // PBCH PAYLOAD
  logic payload_in_valid;
  logic payload_out_valid;
  logic [PbchA-1:0] payload_out;

  // JOB STATE
  assign job_accept = eng_sched_job_valid && eng_sched_job_ready;
  assign job_all_written = &(record_done_q | ~job_cands_q);
  assign work_quiet = dispatch_collect_decode.quiet && collect_idle;

  always_comb begin
    sched_state_d = sched_state_q;
    unique case (sched_state_q)
      SCHED_IDLE: if (job_accept) sched_state_d = SCHED_LOAD;
      SCHED_LOAD: if (dispatch_collect_load.done) sched_state_d = SCHED_RUN;
      SCHED_RUN: begin
        if (work_quiet && job_all_written && osdq_sched_idle) sched_state_d = SCHED_FILTER;
        else if (work_quiet && job_abort_q) sched_state_d = SCHED_SWEEP;
      end
      SCHED_SWEEP: begin
        if ((sweep_left == '0) && !sweep_first_valid_q && osdq_sched_idle) begin
          sched_state_d = SCHED_FILTER;
        end
      end
      SCHED_FILTER: if (dup_sched_done_valid) sched_state_d = SCHED_DONE;
      SCHED_DONE: sched_state_d = SCHED_IDLE;
      default: sched_state_d = SCHED_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_state_q       <= SCHED_IDLE;
      eng_sched_job_ready <= 1'b0;
    end else begin
      sched_state_q       <= sched_state_d;
      eng_sched_job_ready <= (sched_state_d == SCHED_IDLE);
    end
  end

  // JOB CONTEXT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_parity_q        <= 1'b0;
      job_dup_enable_q    <= 1'b0;
      job_osd_enable_q    <= 1'b0;
      job_adaptive_q      <= 1'b0;
      job_early_reject_q  <= 1'b0;
      job_pbch_q          <= 1'b0;
      job_osd_rnti_mask_q <= '0;
      job_num_cand_q      <= '0;
      job_cce_arrived_q   <= '0;
      job_cands_q         <= '0;
    end else if (job_accept) begin
      job_parity_q        <= eng_sched_job.parity;
      job_dup_enable_q    <= eng_sched_job.dup_enable;
      job_osd_enable_q    <= eng_sched_job.osd_enable;
      job_adaptive_q      <= eng_sched_job.adaptive;
      job_early_reject_q  <= eng_sched_job.early_reject;
      job_pbch_q          <= eng_sched_job.pbch;
      job_osd_rnti_mask_q <= eng_sched_job.osd_rnti_mask;
      job_num_cand_q      <= eng_sched_job.num_cand;
      job_cce_arrived_q   <= eng_sched_job.cce_arrived;
      for (int unsigned i = 0; i < MaxCand; i++) begin
        job_cands_q[i] <= (CandW'(i) < eng_sched_job.num_cand);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      job_rnti_q   <= eng_sched_job.rnti;
      job_budget_q <= eng_sched_job.cycle_budget;
    end
  end

  // An abort in the accept cycle counts for the job being accepted, and so does one that came
  // before the hand-off. Dispatch and the OSD queue take the pulse itself as well, so that
  // nothing starts in its cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_abort_q <= 1'b0;
    end else if (job_accept) begin
      job_abort_q <= eng_sched_abort || eng_sched_job.aborted;
    end else if (eng_sched_abort && (sched_state_q != SCHED_IDLE)) begin
      job_abort_q <= 1'b1;
    end
  end

  assign job_aborted = job_abort_q || (eng_sched_abort && (sched_state_q != SCHED_IDLE));

  assign collect_dispatch_job = '{
          accept: job_accept,
          load: (sched_state_q == SCHED_LOAD),
          run: (sched_state_q == SCHED_RUN),
          aborted: job_aborted,
          parity: job_parity_q,
          osd_enable: job_osd_enable_q,
          osd_rnti_mask: job_osd_rnti_mask_q,
          num_cand: job_num_cand_q,
          cce_arrived: job_cce_arrived_q,
          rnti: job_rnti_q
      };

  assign collect_dispatch_adaptive = job_adaptive_q;
  assign collect_dispatch_early_reject = job_early_reject_q;
  assign collect_dispatch_pbch = job_pbch_q;

  // CANDIDATE REQUESTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_eng_cand_req_valid <= 1'b0;
      sched_eng_cand_req_index <= '0;
    end else if (job_accept) begin
      sched_eng_cand_req_valid <= (eng_sched_job.num_cand != '0);
      sched_eng_cand_req_index <= '0;
    end else if (sched_eng_cand_req_valid) begin
      sched_eng_cand_req_valid <= (sched_eng_cand_req_index + 1'b1 < job_num_cand_q);
      sched_eng_cand_req_index <= sched_eng_cand_req_index + 1'b1;
    end
  end

  assign sched_eng_cand_req_parity = job_parity_q;

  // CANDIDATE STATUS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_done_q <= '0;
    end else if (job_accept || write_valid_d) begin
      record_done_q <= job_accept ? '0 : record_done_q | write_one_hot_d;
    end
  end

  // ACTIVE DECODE
  // A two-path decode's lanes are queried after its done, one lane at a time in lane order, and
  // its escalated lanes are left to their own eight-path decodes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_members_q      <= '0;
      active_slot_q         <= '0;
      active_last_q         <= 1'b0;
      active_leader_q       <= '0;
      active_two_path_q     <= 1'b0;
      active_escalated_q    <= 1'b0;
      active_lane_q         <= '0;
      sched_dec_member_lane <= '0;
    end else if (dispatch_collect_decode.start) begin
      active_members_q      <= dispatch_collect_two_path ? '0 : dispatch_collect_decode.members;
      active_slot_q         <= dispatch_collect_decode.slot;
      active_last_q         <= dispatch_collect_decode.last;
      active_leader_q       <= dispatch_collect_decode.leader;
      active_two_path_q     <= dispatch_collect_two_path;
      active_escalated_q    <= dispatch_collect_escalation;
      active_lane_q         <= dispatch_collect_lane;
      sched_dec_member_lane <= '0;
    end else if (lane_advance) begin
      active_members_q      <= lane_members_q[lane_first_index];
      active_leader_q       <= lane_leaders_q[lane_first_index];
      sched_dec_member_lane <= lane_first_index;
    end else if (member_select) begin
      active_members_q <= active_members_q & ~member_first;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_collect_decode.start && dispatch_collect_two_path) begin
      lane_members_q <= dispatch_collect_lane_members;
      lane_leaders_q <= dispatch_collect_lane_leaders;
    end
    if (dispatch_collect_decode.start) active_soft_sum_q <= dispatch_collect_decode.soft_sum;
  end

  // An eight-path decode reads the S of the lane it decodes, which is the escalated lane for an
  // escalation and lane 0 otherwise.
  assign member_soft_sum = active_two_path_q ? active_soft_sum_q[sched_dec_member_lane] :
      active_soft_sum_q[active_lane_q];

  assign lane_first = lane_left_q & (~lane_left_q + ListLanes'(1));
  assign lane_advance = (member_state_q == MEMBER_IDLE) && (active_members_q == '0) &&
      (lane_left_q != '0) && !dispatch_collect_decode.busy;

  always_comb begin
    lane_first_index = '0;
    for (int unsigned g = 0; g < ListLanes; g++) begin
      if (lane_first[g]) lane_first_index |= ListLaneW'(g);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_left_q     <= '0;
      escalate_left_q <= '0;
    end else if (job_accept || dispatch_collect_decode.start || lane_advance ||
                 (dispatch_collect_decode.done && active_two_path_q)) begin
      if (job_accept) begin
        lane_left_q     <= '0;
        escalate_left_q <= '0;
      end else if (dispatch_collect_decode.start) begin
        lane_left_q <= dispatch_collect_two_path ? dispatch_collect_lane_used : '0;
        if (dispatch_collect_escalation) escalate_left_q[dispatch_collect_lane] <= 1'b0;
        else escalate_left_q <= '0;
      end else if (lane_advance) begin
        lane_left_q <= lane_left_q & ~lane_first;
      end else begin
        lane_left_q     <= lane_left_q & ~dec_sched_done_escalate;
        escalate_left_q <= lane_left_q & dec_sched_done_escalate;
      end
    end
  end

  // Only escalations whose eight-path decode ended are counted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      escalation_count_q <= '0;
    end else if (job_accept || (dispatch_collect_decode.done && active_escalated_q)) begin
      escalation_count_q <= job_accept ? '0 : escalation_count_q + 1'b1;
    end
  end

  // A slot is released after the member results of its pair's last decode, escalations included.
  assign collect_dispatch_state = '{
          idle: collect_idle,
          last: collect_last,
          free: collect_last && (escalate_left_q == '0) && active_last_q,
          slot: active_slot_q
      };

  // EARLY REJECTION
  // The flag is taken from the decode path as it comes, so that a rejection where none may happen
  // shows in the records. Every member of a rejected decode carries it, and the decode is counted
  // at its last member.
  assign member_last = (active_members_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rejection_count_q <= '0;
    end else if (job_accept || (member_take && member_last && dec_sched_result.rejected)) begin
      rejection_count_q <= job_accept ? '0 : rejection_count_q + 1'b1;
    end
  end

  // MEMBER RESULTS
  // One query is outstanding at a time, lowest member first.
  assign collect_idle = (member_state_q == MEMBER_IDLE) && (active_members_q == '0) &&
      (lane_left_q == '0);
  assign member_select = (member_state_q == MEMBER_IDLE) &&
      (!dispatch_collect_decode.busy || dispatch_collect_decode.done) && (active_members_q != '0);

  // The next start goes out in the cycle the last result is taken, because the start only has to
  // follow the last query.
  assign collect_last = member_take && (active_members_q == '0) && (lane_left_q == '0);
  assign member_first = lowest_one(active_members_q);
  assign member_accept = sched_dec_member_valid && sched_dec_member_ready;
  assign member_take = (member_state_q == MEMBER_WAIT) && dec_sched_result_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_state_q <= MEMBER_IDLE;
    end else if (member_select || (member_state_q == MEMBER_PICK) || member_accept ||
                 member_take) begin
      unique case (member_state_q)
        MEMBER_IDLE:  member_state_q <= MEMBER_PICK;
        MEMBER_PICK:  member_state_q <= MEMBER_QUERY;
        MEMBER_QUERY: member_state_q <= MEMBER_WAIT;
        default:      member_state_q <= MEMBER_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_dec_member_valid <= 1'b0;
    end else if ((member_state_q == MEMBER_PICK) || member_accept) begin
      sched_dec_member_valid <= (member_state_q == MEMBER_PICK);
    end
  end

  always_ff @(posedge clk) begin
    if (member_select) member_first_q <= member_first;
  end

  always_ff @(posedge clk) begin
    if (member_state_q == MEMBER_PICK) begin
      sched_dec_member_mask <= pick_mask(member_first_q, dispatch_collect_table.mask);
      member_index_q        <= one_hot_index(member_first_q);
      member_pair_q         <= pick_pair(member_first_q, dispatch_collect_table.pair);
      member_cce_q          <= pick_cce(member_first_q, dispatch_collect_table.cce);
      member_cell_id_q      <= pick_cell_id(member_first_q, dispatch_collect_table.cell_id);
      member_lmax64_q       <= |(member_first_q & dispatch_collect_table.lmax64);
    end
  end

  // ABORT SWEEP
  // A candidate is picked in one cycle and written in the next, so the sweep takes two cycles a
  // record.
  assign sweep_left  = job_cands_q & ~record_done_q;
  assign sweep_pair  = pick_pair(sweep_first_q, dispatch_collect_table.pair);
  assign sweep_write = sweep_first_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_first_valid_q <= 1'b0;
      sweep_first_q       <= '0;
    end else if ((sched_state_q == SCHED_SWEEP) || sweep_first_valid_q) begin
      sweep_first_valid_q <= (sched_state_q == SCHED_SWEEP) && !sweep_first_valid_q &&
          (sweep_left != '0);
      sweep_first_q <= lowest_one(sweep_left);
    end
  end

  // RECORD WRITE
  // The load, member and sweep sources are active in different job states and never collide.
  always_comb begin
    write_valid_d   = 1'b0;
    write_one_hot_d = '0;
    write_index_d   = '0;
    write_cce_d     = '0;
    write_record_d  = '0;
    write_pass      = 1'b0;
    if (dispatch_collect_load.write) begin
      write_valid_d   = 1'b1;
      write_one_hot_d = MaxCand'(1) << dispatch_collect_load.index;
      write_index_d   = dispatch_collect_load.index;
      // The engine reports every CCE for an occasion that the abort ended, so an UNDERRUN here
      // was final before the abort.
      if (dispatch_collect_load.invalid) write_record_d.outcome = OUTCOME_INVALID;
      else write_record_d.outcome = OUTCOME_UNDERRUN;
      write_record_d.check_code = dispatch_collect_load.check_code;
      write_record_d.dci_size   = dispatch_collect_load.pair.dci_size;
      write_record_d.al_log2    = dispatch_collect_load.pair.al_log2;
    end else if (member_take) begin
      write_valid_d            = 1'b1;
      write_one_hot_d          = member_first_q;
      write_index_d            = member_index_q;
      write_cce_d              = member_cce_q;
      write_record_d.dci_size  = member_pair_q.dci_size;
      write_record_d.al_log2   = member_pair_q.al_log2;
      write_record_d.metric    = dec_sched_result.metric;
      write_record_d.two_path  = active_two_path_q;
      write_record_d.escalated = active_escalated_q;
      write_record_d.rejected  = dec_sched_result.rejected;
      if (dec_sched_result.pass) begin
        write_pass                    = 1'b1;
        write_record_d.outcome        = OUTCOME_PASS;
        write_record_d.payload        = dec_sched_result.payload;
        write_record_d.rnti_index     = dec_sched_result.rnti_index;
        write_record_d.rnti_value     = dec_sched_result.rnti_value;
        write_record_d.confidence     = dec_sched_result.confidence;
        write_record_d.multiple_match = dec_sched_result.multiple_match;
      end else begin
        write_record_d.outcome = OUTCOME_FAIL;
      end
    end else if (sweep_write) begin
      write_valid_d           = 1'b1;
      write_one_hot_d         = sweep_first_q;
      write_index_d           = one_hot_index(sweep_first_q);
      write_record_d.outcome  = OUTCOME_ABORTED;
      write_record_d.dci_size = sweep_pair.dci_size;
      write_record_d.al_log2  = sweep_pair.al_log2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_rbuf_wr_valid <= 1'b0;
    end else begin
      sched_rbuf_wr_valid <= write_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid_d) begin
      sched_rbuf_wr_half  <= job_parity_q;
      sched_rbuf_wr_index <= write_index_d;
      write_record_q      <= write_record_d;
      sched_dup_wr_cce    <= CceW'(write_cce_d);
    end
  end

  // PBCH PAYLOAD
  // The stage takes a PBCH pass in its take cycle and gives the payload with the record write a
  // cycle later, so no record waits for it.
  assign payload_in_valid = member_take && job_pbch_q && dec_sched_result.pass;

  rwb_pbch_payload u_payload (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (payload_in_valid),
      .in_payload (dec_sched_result.payload[PbchA-1:0]),
      .in_cell_id (member_cell_id_q),
      .in_lmax64  (member_lmax64_q),
      .out_valid  (payload_out_valid),
      .out_payload(payload_out)
  );

  always_comb begin
    sched_rbuf_wr_record = write_record_q;
    if (payload_out_valid) sched_rbuf_wr_record.payload = PayloadW'(payload_out);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_count_q <= '0;
    end else if (job_accept || write_pass) begin
      pass_count_q <= job_accept ? '0 : pass_count_q + 1'b1;
    end
  end

  // DUPLICATE FILTER
  // Every job passes through the filter, which also clears its key table for the next job.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_dup_start_valid <= 1'b0;
    end else begin
      sched_dup_start_valid <= (sched_state_d == SCHED_FILTER) && (sched_state_q != SCHED_FILTER);
    end
  end

  assign sched_dup_start = '{enable: job_dup_enable_q, parity: job_parity_q};

  // OSD QUEUE
  // Every member result goes to the queue, which queues a decode after its last member. A PASS
  // member and any member outside the OSD's reach carry an empty mask.
  assign member_osd_size = job_osd_enable_q && (member_pair_q.dci_size <= SizeW'(OsdMaxA));
  assign member_osd_mask = (member_osd_size && !dec_sched_result.pass) ?
      (sched_dec_member_mask & job_osd_rnti_mask_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_osdq_job_valid    <= 1'b0;
      sched_osdq_member_valid <= 1'b0;
    end else begin
      sched_osdq_job_valid    <= job_accept;
      sched_osdq_member_valid <= member_take;
    end
  end

  // The budget counts from the later of the first stream beat and the previous job's exit.
  rwb_budget_origin u_budget_origin (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .eng_origin_cycle           (eng_sched_cycle),
      .collect_origin_exit        (sched_state_d == SCHED_DONE),
      .collect_origin_take        (job_accept),
      .eng_origin_first_beat_cycle(eng_sched_job.first_beat_cycle),
      .origin_collect_cycle       (job_origin_q)
  );

  // The OSD queue reads the job's RNTIs, budget and parity from these registers.
  assign sched_osdq_job = '{
          pbch: job_pbch_q,
          rnti: job_rnti_q,
          cycle_budget: job_budget_q,
          origin: job_origin_q,
          parity: job_parity_q
      };

  always_ff @(posedge clk) begin
    if (member_take) begin
      sched_osdq_member <= '{
          decode: '{
              soft_sum: member_soft_sum,
              entry: dispatch_collect_slots.entry[active_slot_q],
              rm_mode: dispatch_collect_slots.params[active_slot_q].rm_mode,
              n_log2: dispatch_collect_slots.params[active_slot_q].n_log2,
              e: dispatch_collect_slots.params[active_slot_q].e,
              dci_size: member_pair_q.dci_size,
              al_log2: member_pair_q.al_log2,
              first_cce: member_cce_q,
              leader: active_leader_q,
              rejected: dec_sched_result.rejected,
              two_path: active_two_path_q,
              escalated: active_escalated_q
          },
          osd_mask: member_osd_mask,
          index: member_index_q,
          last: member_last
      };
      sched_osdq_member_cell_id <= member_cell_id_q;
      sched_osdq_member_lmax64 <= member_lmax64_q;
    end
  end

  assign sched_osdq_abort = job_aborted;

  // JOB DONE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_eng_done_valid <= 1'b0;
    end else begin
      sched_eng_done_valid <= (sched_state_d == SCHED_DONE);
    end
  end

  always_ff @(posedge clk) begin
    if (sched_state_d == SCHED_DONE) begin
      sched_eng_done <= '{
          aborted: job_abort_q || eng_sched_abort,
          rejections: rejection_count_q,
          escalations: escalation_count_q,
          duplicates: dup_sched_done_count,
          osd_passes: osdq_sched_passes,
          osd_attempts: osdq_sched_attempts,
          passes: pass_count_q + osdq_sched_passes,
          parity: job_parity_q
      };
    end
  end

endmodule
