// Blind-search scheduler: candidate table, merging, work order and record writes for one job.
module rwb_scheduler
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

    // CANDIDATE TABLE
    output logic                    sched_eng_cand_req_valid,
    output logic                    sched_eng_cand_req_parity,
    output logic        [CandW-1:0] sched_eng_cand_req_index,
    input  logic                    eng_sched_cand_valid,
    input  cand_entry_t             eng_sched_cand,
    output logic                    sched_eng_done_valid,
    output job_result_t             sched_eng_done,

    // GATHER, CONSTRUCTION AND RATE RECOVERY
    output logic            sched_sbuf_gather_valid,
    input  logic            sched_sbuf_gather_ready,
    output gather_req_t     sched_sbuf_gather,
    output logic            sched_cc_req_valid,
    input  logic            sched_cc_req_ready,
    output construct_req_t  sched_cc_req,
    input  logic            cc_sched_done_valid,
    input  construct_done_t cc_sched_done,
    output logic            sched_rr_req_valid,
    input  logic            sched_rr_req_ready,
    output recover_req_t    sched_rr_req,
    input  logic            rr_sched_done_valid,
    input  logic            rr_sched_done_half,

    // DECODE PATH
    output logic                         sched_dec_start_valid,
    input  logic                         sched_dec_start_ready,
    output decode_req_t                  sched_dec_start,
    input  logic                         dec_sched_done_valid,
    output logic                         sched_dec_member_valid,
    input  logic                         sched_dec_member_ready,
    output logic           [MaxRnti-1:0] sched_dec_member_mask,
    input  logic                         dec_sched_result_valid,
    input  member_result_t               dec_sched_result,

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
    output logic              sched_osdq_job_valid,
    output osd_job_t          sched_osdq_job,
    output logic              sched_osdq_abort,
    output logic              sched_osdq_member_valid,
    output osd_member_t       sched_osdq_member,
    input  logic              osdq_sched_idle,
    input  logic        [7:0] osdq_sched_attempts,
    input  logic        [7:0] osdq_sched_passes,
    input  logic              osdq_sched_recover_valid,
    output logic              osdq_sched_recover_ready,
    // Only the place and code fields form the requests.
    /* verilator lint_off UNUSEDSIGNAL */
    input  osd_decode_t       osdq_sched_recover,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              sched_osdq_recover_done
);

  localparam int unsigned Slots = 2 ** SlotW;
  localparam int unsigned Halves = 2;
  localparam int unsigned CceIndexW = $clog2(MaxCce);

  typedef enum logic [2:0] {
    SCHED_IDLE,
    SCHED_LOAD,
    SCHED_RUN,
    SCHED_SWEEP,
    SCHED_FILTER,
    SCHED_DONE
  } sched_state_e;

  typedef enum logic [1:0] {
    HALF_FREE,
    HALF_RECOVER,
    HALF_READY,
    HALF_DECODE
  } half_state_e;

  typedef enum logic [1:0] {
    MEMBER_IDLE,
    MEMBER_PICK,
    MEMBER_QUERY,
    MEMBER_WAIT
  } member_state_e;

  typedef struct packed {
    logic [SizeW-1:0] dci_size;
    logic [AlW-1:0]   al_log2;
  } pair_key_t;

  function automatic pair_key_t pick_pair(input logic [MaxCand-1:0] one_hot,
                                          input pair_key_t [MaxCand-1:0] pairs);
    pair_key_t pair;
    pair = '0;
    for (int unsigned i = 0; i < MaxCand; i++) begin
      pair |= pairs[i] & {$bits(pair_key_t) {one_hot[i]}};
    end
    return pair;
  endfunction

  function automatic logic [MaxRnti-1:0] pick_mask(input logic [MaxCand-1:0] one_hot,
                                                   input logic [MaxCand-1:0][MaxRnti-1:0] masks);
    logic [MaxRnti-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < MaxCand; i++) begin
      mask |= masks[i] & {MaxRnti{one_hot[i]}};
    end
    return mask;
  endfunction

  function automatic logic [CceIndexW-1:0] pick_cce(input logic [MaxCand-1:0] one_hot,
                                                    input logic [MaxCand-1:0][CceIndexW-1:0] cces);
    logic [CceIndexW-1:0] cce;
    cce = '0;
    for (int unsigned i = 0; i < MaxCand; i++) begin
      cce |= cces[i] & {CceIndexW{one_hot[i]}};
    end
    return cce;
  endfunction

  // JOB
  sched_state_e sched_state_q;
  sched_state_e sched_state_d;
  logic job_accept;
  logic [MaxRnti-1:0][RntiW-1:0] job_rnti_q;
  logic job_parity_q;
  logic job_dup_enable_q;
  logic job_osd_enable_q;
  logic [7:0] job_osd_rnti_mask_q;
  logic [OsdEntryW-1:0] pair_count_q;  // OSD table entry of the next pair
  logic [CycleW-1:0] exit_cycle_q;  // cycle the previous job left
  logic [CycleW-1:0] job_origin;
  logic [CandW-1:0] job_num_cand_q;
  logic [CceW-1:0] job_cce_arrived_q;
  logic [MaxCand-1:0] job_cands_q;  // indices below num_cand
  logic job_abort_q;
  logic job_all_written;
  logic work_quiet;

  // LOAD
  logic load_valid_q;
  cand_entry_t load_cand_q;
  logic [CandW-1:0] load_count_q;
  logic load_take;
  logic [CceW:0] load_cce_end;
  logic load_invalid;
  logic load_underrun;

  // CANDIDATE TABLE
  // Only decodable candidates reach the gather, so their first CCE fits in CceIndexW bits.
  logic [MaxCand-1:0][MaxRnti-1:0] cand_mask_q;
  pair_key_t [MaxCand-1:0] cand_pair_q;
  logic [MaxCand-1:0][CceIndexW-1:0] cand_cce_q;
  logic [MaxCand-1:0] record_done_q;
  logic [MaxCand-1:0] pair_pending_q;  // decodable, pair not yet built
  logic [MaxCand-1:0] pair_pending_d;

  // PAIR PICK
  logic pair_pick;
  logic pair_first_valid_q;
  logic [MaxCand-1:0] pair_first_q;
  logic pair_key_valid_q;
  pair_key_t pair_key_q;
  logic [MaxCand-1:0] pair_match;
  logic [SlotW-1:0] pair_slot_q;

  // CONSTRUCTION SLOTS
  logic [Slots-1:0] slot_busy_q;
  logic [Slots-1:0] slot_built_q;
  code_params_t slot_params_q[Slots];
  logic [Slots-1:0][OsdEntryW-1:0] slot_entry_q;
  logic [Slots-1:0][MaxCand-1:0] slot_members_q;  // not yet dispatched
  logic slot_release;

  // DISPATCH
  logic [SlotW-1:0] dispatch_slot_q;
  logic dispatch_half_q;
  logic [MaxCand-1:0] dispatch_pool;
  logic dispatch_pick;
  logic leader_first_valid_q;
  logic [MaxCand-1:0] leader_first_q;
  logic leader_valid_q;
  logic [CceIndexW-1:0] leader_cce_q;
  logic [MaxCand-1:0] decode_members;
  logic [MaxCand-1:0] decode_rest;
  logic [MaxRnti-1:0] decode_union;

  // CHANNEL HALVES
  half_state_e half_state_q[Halves];
  logic [Halves-1:0][MaxCand-1:0] half_members_q;
  logic [Halves-1:0][MaxRnti-1:0] half_union_q;
  logic [Halves-1:0][SlotW-1:0] half_slot_q;
  logic [Halves-1:0] half_last_q;  // last decode of its pair
  logic [Halves-1:0][CandW-1:0] half_leader_q;

  // DECODE
  logic start_half_q;
  logic start_launch;
  logic start_accept;
  logic decode_busy_q;
  logic decode_half_q;
  logic decode_done;
  logic [MaxCand-1:0] active_members_q;
  logic [SlotW-1:0] active_slot_q;
  logic active_last_q;
  logic [CandW-1:0] active_leader_q;

  // OSD RECOVERY
  logic osd_recover_offer;
  logic osd_recover_ready_q;
  logic osd_recover_take;
  logic osd_recover_busy_q;
  logic member_osd_size;

  // MEMBER RESULTS
  member_state_e member_state_q;
  logic member_select;
  logic [MaxCand-1:0] member_first;
  logic [MaxCand-1:0] member_first_q;
  logic member_accept;
  logic member_take;
  logic [CandW-1:0] member_index_q;
  pair_key_t member_pair_q;
  logic [CceIndexW-1:0] member_cce_q;
  logic collect_idle;
  logic collect_last;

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
  logic write_pass;
  logic [7:0] pass_count_q;

  // JOB STATE
  assign job_accept = eng_sched_job_valid && eng_sched_job_ready;
  assign job_all_written = &(record_done_q | ~job_cands_q);

  // A job finishes only with no request or done outstanding in any unit. A started decode keeps
  // collect_idle low until its last member result, so it needs no term of its own.
  assign work_quiet = !pair_first_valid_q && !pair_key_valid_q && !sched_cc_req_valid &&
      ((slot_busy_q & ~slot_built_q) == '0) && !leader_first_valid_q && !leader_valid_q &&
      !sched_sbuf_gather_valid && !sched_rr_req_valid && (half_state_q[0] != HALF_RECOVER) &&
      (half_state_q[1] != HALF_RECOVER) && !sched_dec_start_valid && collect_idle;

  always_comb begin
    sched_state_d = sched_state_q;
    unique case (sched_state_q)
      SCHED_IDLE: if (job_accept) sched_state_d = SCHED_LOAD;
      SCHED_LOAD: if (load_count_q == job_num_cand_q) sched_state_d = SCHED_RUN;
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
      job_osd_rnti_mask_q <= '0;
      job_num_cand_q      <= '0;
      job_cce_arrived_q   <= '0;
      job_cands_q         <= '0;
    end else if (job_accept) begin
      job_parity_q        <= eng_sched_job.parity;
      job_dup_enable_q    <= eng_sched_job.dup_enable;
      job_osd_enable_q    <= eng_sched_job.osd_enable;
      job_osd_rnti_mask_q <= eng_sched_job.osd_rnti_mask;
      job_num_cand_q      <= eng_sched_job.num_cand;
      job_cce_arrived_q   <= eng_sched_job.cce_arrived;
      for (int unsigned i = 0; i < MaxCand; i++) begin
        job_cands_q[i] <= (CandW'(i) < eng_sched_job.num_cand);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) job_rnti_q <= eng_sched_job.rnti;
  end

  // An abort in the accept cycle counts for the job being accepted, and so does one that came
  // before the hand-off.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_abort_q <= 1'b0;
    end else if (job_accept) begin
      job_abort_q <= eng_sched_abort || eng_sched_job.aborted;
    end else if (eng_sched_abort && (sched_state_q != SCHED_IDLE)) begin
      job_abort_q <= 1'b1;
    end
  end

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

  // CANDIDATE LOAD
  // The engine drives the entry from its table RAM through a lane mux, so it is registered here
  // before the range check.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= eng_sched_cand_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (eng_sched_cand_valid) load_cand_q <= eng_sched_cand;
  end

  assign load_take = load_valid_q && (sched_state_q == SCHED_LOAD);
  assign load_cce_end = {1'b0, load_cand_q.first_cce} + ((CceW + 1)'(1) << load_cand_q.al_log2);
  assign load_invalid = (load_cand_q.check_code != CheckNone);
  assign load_underrun = !load_invalid && (load_cce_end > {1'b0, job_cce_arrived_q});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_count_q <= '0;
    end else if (job_accept || load_take) begin
      load_count_q <= job_accept ? '0 : load_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load_take) begin
      cand_mask_q[load_count_q] <= load_cand_q.rnti_mask;
      cand_pair_q[load_count_q] <= '{dci_size: load_cand_q.dci_size, al_log2: load_cand_q.al_log2};
      cand_cce_q[load_count_q]  <= load_cand_q.first_cce[CceIndexW-1:0];
    end
  end

  // CANDIDATE STATUS
  always_comb begin
    pair_pending_d = pair_pending_q;
    if (job_accept) pair_pending_d = '0;
    if (load_take && !load_invalid && !load_underrun) pair_pending_d[load_count_q] = 1'b1;
    if (pair_key_valid_q) pair_pending_d &= ~pair_match;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_pending_q <= '0;
    end else if (job_accept || load_take || pair_key_valid_q) begin
      pair_pending_q <= pair_pending_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_done_q <= '0;
    end else if (job_accept || write_valid_d) begin
      record_done_q <= job_accept ? '0 : record_done_q | write_one_hot_d;
    end
  end

  // PAIR PICK
  // The lowest pending candidate always belongs to the earliest pair not yet built, so pairs go
  // out in order of first appearance. A pick takes three cycles (lowest candidate, its key, the
  // compares) to keep the priority chain and the wide muxes in separate cycles.
  assign pair_pick = (sched_state_q == SCHED_RUN) && !job_abort_q && !pair_first_valid_q &&
      !pair_key_valid_q && !sched_cc_req_valid && !slot_busy_q[pair_slot_q] &&
      (pair_pending_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_first_valid_q <= 1'b0;
      pair_first_q       <= '0;
      pair_key_valid_q   <= 1'b0;
      pair_key_q         <= '0;
    end else if (pair_pick || pair_first_valid_q || pair_key_valid_q) begin
      pair_first_valid_q <= pair_pick;
      pair_first_q       <= lowest_one(pair_pending_q);
      pair_key_valid_q   <= pair_first_valid_q;
      pair_key_q         <= pick_pair(pair_first_q, cand_pair_q);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < MaxCand; i++) begin
      pair_match[i] = pair_pending_q[i] && (cand_pair_q[i] == pair_key_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_slot_q  <= '0;
      pair_count_q <= '0;
    end else if (job_accept || pair_key_valid_q) begin
      pair_slot_q  <= job_accept ? '0 : pair_slot_q + 1'b1;
      pair_count_q <= job_accept ? '0 : pair_count_q + 1'b1;
    end
  end

  // CONSTRUCTION REQUEST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_cc_req_valid <= 1'b0;
    end else if (pair_key_valid_q || sched_cc_req_ready) begin
      sched_cc_req_valid <= pair_key_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_key_valid_q) begin
      sched_cc_req <= '{
          osd_parity: job_parity_q,
          osd_entry: pair_count_q,
          osd_write:
          job_osd_enable_q
          && (
          pair_key_q.dci_size <= SizeW'(OsdMaxA)
          ) && (
          job_osd_rnti_mask_q != '0
          ),
          al_log2: pair_key_q.al_log2,
          dci_size: pair_key_q.dci_size,
          slot: pair_slot_q
      };
    end
  end

  // CONSTRUCTION SLOTS
  // A slot is taken when its pair is picked and released after the member results of the pair's
  // last decode, because those results may still read the slot in the decode path.
  assign slot_release = member_take && (active_members_q == '0) && active_last_q;

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    logic slot_alloc;
    logic slot_build_done;
    logic slot_dispatch;
    logic slot_free;

    assign slot_alloc = pair_key_valid_q && (pair_slot_q == SlotW'(s));
    assign slot_build_done = cc_sched_done_valid && (cc_sched_done.slot == SlotW'(s));
    assign slot_dispatch = leader_valid_q && (dispatch_slot_q == SlotW'(s));
    assign slot_free = slot_release && (active_slot_q == SlotW'(s));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_busy_q[s]  <= 1'b0;
        slot_built_q[s] <= 1'b0;
      end else if (job_accept || slot_alloc || slot_build_done || slot_free) begin
        slot_busy_q[s]  <= slot_alloc || (slot_busy_q[s] && !job_accept && !slot_free);
        slot_built_q[s] <= slot_build_done;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_members_q[s] <= '0;
      end else if (job_accept || slot_alloc || slot_dispatch) begin
        slot_members_q[s] <= job_accept ? '0 : slot_alloc ? pair_match : decode_rest;
      end
    end

    always_ff @(posedge clk) begin
      if (slot_build_done) slot_params_q[s] <= cc_sched_done.params;
      if (slot_alloc) slot_entry_q[s] <= pair_count_q;
    end
  end

  // DISPATCH
  // The leader is the lowest candidate of the pair not yet dispatched. Every candidate of the pair
  // with the leader's first CCE joins its decode in the next cycle.
  assign dispatch_pool = slot_members_q[dispatch_slot_q];
  assign dispatch_pick = (sched_state_q == SCHED_RUN) && !job_abort_q && !leader_first_valid_q &&
      !leader_valid_q && !sched_sbuf_gather_valid && !sched_rr_req_valid && !osd_recover_busy_q &&
      !osd_recover_ready_q && (half_state_q[dispatch_half_q] == HALF_FREE) &&
      slot_built_q[dispatch_slot_q] &&
      (dispatch_pool != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leader_first_valid_q <= 1'b0;
      leader_first_q       <= '0;
      leader_valid_q       <= 1'b0;
      leader_cce_q         <= '0;
    end else if (dispatch_pick || leader_first_valid_q || leader_valid_q) begin
      leader_first_valid_q <= dispatch_pick;
      leader_first_q       <= lowest_one(dispatch_pool);
      leader_valid_q       <= leader_first_valid_q;
      leader_cce_q         <= pick_cce(leader_first_q, cand_cce_q);
    end
  end

  always_comb begin
    decode_union = '0;
    for (int unsigned i = 0; i < MaxCand; i++) begin
      decode_members[i] = dispatch_pool[i] && (cand_cce_q[i] == leader_cce_q);
      decode_union |= cand_mask_q[i] & {MaxRnti{decode_members[i]}};
    end
  end

  assign decode_rest = dispatch_pool & ~decode_members;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_slot_q <= '0;
      dispatch_half_q <= 1'b0;
    end else if (job_accept || leader_valid_q) begin
      dispatch_slot_q <= job_accept ? '0 : dispatch_slot_q + SlotW'(decode_rest == '0);
      dispatch_half_q <= !job_accept && !dispatch_half_q;
    end
  end

  // OSD RECOVERY
  // An OSD attempt's values go through gather and rate recovery again, only while no list
  // recovery is outstanding and none is about to start. Its done is then the only one in flight,
  // and no list dispatch starts until it arrives. The ready is offered a cycle ahead from
  // registers, and list dispatch waits in the take cycle, so nothing can start in between.
  assign osd_recover_offer = osdq_sched_recover_valid && !osd_recover_busy_q &&
      !osd_recover_ready_q && !dispatch_pick && !leader_first_valid_q && !leader_valid_q &&
      !sched_sbuf_gather_valid && !sched_rr_req_valid && (half_state_q[0] != HALF_RECOVER) &&
      (half_state_q[1] != HALF_RECOVER);
  assign osd_recover_take = osdq_sched_recover_valid && osd_recover_ready_q;
  assign osdq_sched_recover_ready = osd_recover_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      osd_recover_ready_q <= 1'b0;
    end else begin
      osd_recover_ready_q <= osd_recover_offer;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      osd_recover_busy_q      <= 1'b0;
      sched_osdq_recover_done <= 1'b0;
    end else begin
      if (osd_recover_take || rr_sched_done_valid) osd_recover_busy_q <= osd_recover_take;
      sched_osdq_recover_done <= rr_sched_done_valid && osd_recover_busy_q;
    end
  end

  // GATHER AND RECOVERY REQUESTS
  // Both go out together and each is held until its own handshake.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_sbuf_gather_valid <= 1'b0;
    end else if (leader_valid_q || osd_recover_take || sched_sbuf_gather_ready) begin
      sched_sbuf_gather_valid <= leader_valid_q || osd_recover_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_rr_req_valid <= 1'b0;
    end else if (leader_valid_q || osd_recover_take || sched_rr_req_ready) begin
      sched_rr_req_valid <= leader_valid_q || osd_recover_take;
    end
  end

  always_ff @(posedge clk) begin
    if (osd_recover_take) begin
      sched_sbuf_gather <= '{
          al_log2: osdq_sched_recover.al_log2,
          first_cce: osdq_sched_recover.first_cce,
          bank: job_parity_q
      };
      sched_rr_req <= '{
          osd: 1'b1,
          rm_mode: osdq_sched_recover.rm_mode,
          n_log2: osdq_sched_recover.n_log2,
          e: osdq_sched_recover.e,
          half: 1'b0
      };
    end else if (leader_valid_q) begin
      sched_sbuf_gather <= '{
          al_log2: slot_params_q[dispatch_slot_q].al_log2,
          first_cce: leader_cce_q,
          bank: job_parity_q
      };
      sched_rr_req <= '{
          osd: 1'b0,
          rm_mode: slot_params_q[dispatch_slot_q].rm_mode,
          n_log2: slot_params_q[dispatch_slot_q].n_log2,
          e: slot_params_q[dispatch_slot_q].e,
          half: dispatch_half_q
      };
    end
  end

  // CHANNEL HALVES
  for (genvar h = 0; h < Halves; h++) begin : g_half
    logic half_dispatch;
    logic half_recovered;
    logic half_started;
    logic half_decoded;

    assign half_dispatch = leader_valid_q && (dispatch_half_q == 1'(h));
    assign half_recovered = rr_sched_done_valid && (rr_sched_done_half == 1'(h)) &&
        (half_state_q[h] == HALF_RECOVER);
    assign half_started = start_accept && (start_half_q == 1'(h));
    assign half_decoded = decode_done && (decode_half_q == 1'(h));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        half_state_q[h] <= HALF_FREE;
      end else if (job_accept) begin
        half_state_q[h] <= HALF_FREE;
      end else if (half_dispatch) begin
        half_state_q[h] <= HALF_RECOVER;
      end else if (half_recovered) begin
        half_state_q[h] <= HALF_READY;
      end else if (half_started) begin
        half_state_q[h] <= HALF_DECODE;
      end else if (half_decoded) begin
        half_state_q[h] <= HALF_FREE;
      end
    end

    always_ff @(posedge clk) begin
      if (half_dispatch) begin
        half_members_q[h] <= decode_members;
        half_union_q[h]   <= decode_union;
        half_slot_q[h]    <= dispatch_slot_q;
        half_last_q[h]    <= (decode_rest == '0);
        half_leader_q[h]  <= one_hot_index(leader_first_q);
      end
    end
  end

  // DECODE START
  // A start ends the decode path's previous results, so it waits until every member of the
  // previous decode has been queried. collect_idle is also low while a decode runs, and the
  // member queries begin in the decode's done cycle.
  assign start_launch = (sched_state_q == SCHED_RUN) && !job_abort_q && !sched_dec_start_valid &&
      (collect_idle || collect_last) && (half_state_q[start_half_q] == HALF_READY);
  assign start_accept = sched_dec_start_valid && sched_dec_start_ready;
  assign decode_done = dec_sched_done_valid && decode_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_dec_start_valid <= 1'b0;
    end else if (start_launch || start_accept) begin
      sched_dec_start_valid <= start_launch;
    end
  end

  always_ff @(posedge clk) begin
    if (start_launch) begin
      sched_dec_start <= '{
          rnti: job_rnti_q,
          union_mask: half_union_q[start_half_q],
          params: slot_params_q[half_slot_q[start_half_q]],
          slot: half_slot_q[start_half_q],
          half: start_half_q
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_half_q  <= 1'b0;
      decode_busy_q <= 1'b0;
      decode_half_q <= 1'b0;
    end else if (job_accept || start_accept || decode_done) begin
      start_half_q  <= !job_accept && (start_half_q ^ start_accept);
      decode_busy_q <= start_accept;
      decode_half_q <= start_accept ? start_half_q : decode_half_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_members_q <= '0;
      active_slot_q    <= '0;
      active_last_q    <= 1'b0;
      active_leader_q  <= '0;
    end else if (start_accept) begin
      active_members_q <= half_members_q[start_half_q];
      active_slot_q    <= half_slot_q[start_half_q];
      active_last_q    <= half_last_q[start_half_q];
      active_leader_q  <= half_leader_q[start_half_q];
    end else if (member_select) begin
      active_members_q <= active_members_q & ~member_first;
    end
  end

  // MEMBER RESULTS
  // One query is outstanding at a time, lowest member first.
  assign collect_idle = (member_state_q == MEMBER_IDLE) && (active_members_q == '0);
  assign member_select = (member_state_q == MEMBER_IDLE) && (!decode_busy_q || decode_done) &&
      (active_members_q != '0);

  // The next start goes out in the cycle the last result is taken, because the start only has to
  // follow the last query.
  assign collect_last = member_take && (active_members_q == '0);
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
      sched_dec_member_mask <= pick_mask(member_first_q, cand_mask_q);
      member_index_q        <= one_hot_index(member_first_q);
      member_pair_q         <= pick_pair(member_first_q, cand_pair_q);
      member_cce_q          <= pick_cce(member_first_q, cand_cce_q);
    end
  end

  // ABORT SWEEP
  // A candidate is picked in one cycle and written in the next, so the sweep takes two cycles a
  // record.
  assign sweep_left  = job_cands_q & ~record_done_q;
  assign sweep_pair  = pick_pair(sweep_first_q, cand_pair_q);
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
    if (load_take && (load_invalid || load_underrun)) begin
      write_valid_d   = 1'b1;
      write_one_hot_d = MaxCand'(1) << load_count_q;
      write_index_d   = load_count_q;
      // Missing CCEs of an aborted job are the abort's doing, not the stream's.
      if (load_invalid) write_record_d.outcome = OUTCOME_INVALID;
      else if (job_abort_q) write_record_d.outcome = OUTCOME_ABORTED;
      else write_record_d.outcome = OUTCOME_UNDERRUN;
      write_record_d.check_code = load_cand_q.check_code;
      write_record_d.dci_size   = load_cand_q.dci_size;
      write_record_d.al_log2    = load_cand_q.al_log2;
    end else if (member_take) begin
      write_valid_d           = 1'b1;
      write_one_hot_d         = member_first_q;
      write_index_d           = member_index_q;
      write_cce_d             = member_cce_q;
      write_record_d.dci_size = member_pair_q.dci_size;
      write_record_d.al_log2  = member_pair_q.al_log2;
      write_record_d.metric   = dec_sched_result.metric;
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
      sched_rbuf_wr_half   <= job_parity_q;
      sched_rbuf_wr_index  <= write_index_d;
      sched_rbuf_wr_record <= write_record_d;
      sched_dup_wr_cce     <= CceW'(write_cce_d);
    end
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_osdq_job_valid    <= 1'b0;
      sched_osdq_member_valid <= 1'b0;
    end else begin
      sched_osdq_job_valid    <= job_accept;
      sched_osdq_member_valid <= member_take;
    end
  end

  // The budget counts from the later of the first stream beat and the previous job's exit. The
  // compare is on the difference, because the counter wraps.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_cycle_q <= '0;
    end else if (sched_state_d == SCHED_DONE) begin
      exit_cycle_q <= eng_sched_cycle;
    end
  end

  assign job_origin =
      (eng_sched_job.first_beat_cycle - exit_cycle_q) < (CycleW'(1) << (CycleW - 1)) ?
      eng_sched_job.first_beat_cycle : exit_cycle_q;

  always_ff @(posedge clk) begin
    if (job_accept) begin
      sched_osdq_job <= '{
          rnti: eng_sched_job.rnti,
          cycle_budget: eng_sched_job.cycle_budget,
          origin: job_origin,
          parity: eng_sched_job.parity
      };
    end
  end

  always_ff @(posedge clk) begin
    if (member_take) begin
      sched_osdq_member <= '{
          decode: '{
              entry: slot_entry_q[active_slot_q],
              rm_mode: slot_params_q[active_slot_q].rm_mode,
              n_log2: slot_params_q[active_slot_q].n_log2,
              e: slot_params_q[active_slot_q].e,
              dci_size: member_pair_q.dci_size,
              al_log2: member_pair_q.al_log2,
              first_cce: member_cce_q,
              leader: active_leader_q
          },
          osd_mask:
          (
          member_osd_size && !dec_sched_result.pass
          ) ?
          (sched_dec_member_mask & job_osd_rnti_mask_q)
          : '0,
          index: member_index_q,
          last: (active_members_q == '0)
      };
    end
  end

  assign sched_osdq_abort = job_abort_q;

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
          duplicates: dup_sched_done_count,
          osd_passes: osdq_sched_passes,
          osd_attempts: osdq_sched_attempts,
          passes: pass_count_q + osdq_sched_passes,
          parity: job_parity_q
      };
    end
  end

endmodule
