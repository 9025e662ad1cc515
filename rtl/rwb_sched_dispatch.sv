// Scheduler dispatch: candidate load, pair builds, channel halves and decode starts.
module rwb_sched_dispatch
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // COLLECT SIDE
    input  sched_job_t     collect_dispatch_job,
    input  logic           collect_dispatch_adaptive,
    input  logic           collect_dispatch_early_reject,
    input  logic           collect_dispatch_pbch,
    input  sched_collect_t collect_dispatch_state,
    output sched_load_t    dispatch_collect_load,
    output sched_table_t   dispatch_collect_table,
    output sched_decode_t  dispatch_collect_decode,
    output sched_slots_t   dispatch_collect_slots,

    // GROUP OF THE STARTED DECODE
    output logic                              dispatch_collect_two_path,
    output logic                              dispatch_collect_escalation,
    output logic [ListLaneW-1:0]              dispatch_collect_lane,
    output logic [ListLanes-1:0]              dispatch_collect_lane_used,
    output logic [ListLanes-1:0][MaxCand-1:0] dispatch_collect_lane_members,
    output logic [ListLanes-1:0][  CandW-1:0] dispatch_collect_lane_leaders,

    // CANDIDATE TABLE
    input logic        eng_sched_cand_valid,
    input cand_entry_t eng_sched_cand,

    // GATHER, CONSTRUCTION AND RATE RECOVERY
    output logic                           sched_sbuf_gather_valid,
    input  logic                           sched_sbuf_gather_ready,
    output gather_req_t                    sched_sbuf_gather,
    output logic                           sched_cc_req_valid,
    input  logic                           sched_cc_req_ready,
    output construct_req_t                 sched_cc_req,
    input  logic                           cc_sched_done_valid,
    input  construct_done_t                cc_sched_done,
    output logic                           sched_rr_req_valid,
    input  logic                           sched_rr_req_ready,
    output recover_req_t                   sched_rr_req,
    input  logic                           rr_sched_done_valid,
    input  logic                           rr_sched_done_half,
    input  logic            [SoftSumW-1:0] rr_sched_done_sum,

    // DECODE START
    output logic                                                     sched_dec_start_valid,
    input  logic                                                     sched_dec_start_ready,
    output decode_req_t                                              sched_dec_start,
    input  logic                                                     dec_sched_done_valid,
    input  logic              [    ListLanes-1:0]                    dec_sched_done_escalate,
    input  logic              [   OsdClasses-1:0][EscThresholdW-1:0] regs_sched_esc_threshold,
    input  reject_threshold_t [RejectClasses-1:0]                    regs_sched_reject_threshold,
    input  logic              [     SoftSumW-1:0]                    regs_sched_pbch_floor,

    // OSD RECOVERY
    input  logic        osdq_sched_recover_valid,
    output logic        osdq_sched_recover_ready,
    // Only the place and code fields form the requests.
    /* verilator lint_off UNUSEDSIGNAL */
    input  osd_decode_t osdq_sched_recover,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        sched_osdq_recover_done
);

  localparam int unsigned Slots = 2 ** SlotW;
  localparam int unsigned Halves = 2;

  function automatic logic [CellIdW-1:0] pick_cell_id(
      input logic [MaxCand-1:0] one_hot, input logic [MaxCand-1:0][CellIdW-1:0] cell_ids);
    logic [CellIdW-1:0] cell_id;
    cell_id = '0;
    for (int unsigned i = 0; i < MaxCand; i++) begin
      cell_id |= cell_ids[i] & {CellIdW{one_hot[i]}};
    end
    return cell_id;
  endfunction

  typedef enum logic [1:0] {
    HALF_FREE,
    HALF_RECOVER,
    HALF_READY,
    HALF_DECODE
  } half_state_e;

  // JOB
  logic job_accept;
  logic job_run;
  logic job_parity;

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
  logic [MaxCand-1:0][CellIdW-1:0] cand_cell_id_q;  // PBCH blocks only
  logic [MaxCand-1:0] cand_lmax64_q;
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
  logic [OsdEntryW-1:0] pair_count_q;  // OSD table entry of the next pair
  logic pair_osd_write;

  // CONSTRUCTION SLOTS
  logic [Slots-1:0] slot_busy_q;
  logic [Slots-1:0] slot_built_q;
  code_params_t [Slots-1:0] slot_params_q;
  logic [Slots-1:0][OsdEntryW-1:0] slot_entry_q;
  logic [Slots-1:0][MaxCand-1:0] slot_members_q;  // not yet dispatched

  // DISPATCH
  logic [SlotW-1:0] dispatch_slot_q;
  logic dispatch_half_q;
  logic [MaxCand-1:0] dispatch_pool;
  logic dispatch_pick;
  logic leader_first_valid_q;
  logic [MaxCand-1:0] leader_first_q;
  logic leader_valid_q;
  logic [CceIndexW-1:0] leader_cce_q;
  logic [CellIdW-1:0] leader_cell_id_q;
  logic leader_lmax64_q;
  logic [MaxCand-1:0] decode_members;
  logic [MaxCand-1:0] decode_rest;
  logic [MaxRnti-1:0] decode_union;

  // GROUPS
  logic [ListLaneW-1:0] dispatch_lane_q;  // lane of the next decode in the filling half
  logic [ListLaneW-1:0] group_last_lane;
  logic group_close;

  // CHANNEL HALVES
  half_state_e half_state_q[Halves];
  logic [Halves-1:0][MaxCand-1:0] half_members_q;
  logic [Halves-1:0][MaxRnti-1:0] half_union_q;
  logic [Halves-1:0][SlotW-1:0] half_slot_q;
  logic [Halves-1:0] half_last_q;  // holds the last decode of its pair
  logic [Halves-1:0][2:0] half_pending_q;  // recoveries not yet done
  logic [Halves-1:0] half_two_path_q;
  logic [Halves-1:0][ListLanes-1:0] half_lane_used_q;
  logic [Halves-1:0][ListLanes-1:0][MaxCand-1:0] half_lane_members_q;
  logic [Halves-1:0][ListLanes-1:0][MaxRnti-1:0] half_lane_union_q;
  logic [Halves-1:0][ListLanes-1:0][CandW-1:0] half_lane_leader_q;
  logic [Halves-1:0][ListLanes-1:0][SoftSumW-1:0] half_lane_soft_sum_q;
  logic [ListLaneW-1:0] recover_lane_q;  // lane of the list recovery in flight

  // DECODE
  logic start_half_q;
  logic start_launch;
  logic start_accept;
  logic decode_busy_q;
  logic decode_half_q;
  logic decode_two_path_q;
  logic decode_done;
  logic [ListLanes-1:0] decode_escalate;

  // ESCALATIONS
  logic [ListLanes-1:0] escalate_pending_q;  // lanes of the decoding half still to escalate
  logic [ListLanes-1:0] escalate_first;
  logic [ListLaneW-1:0] escalate_lane;
  logic escalate_launch;
  logic escalate_cancel;
  logic escalate_withdraw;
  logic start_valid_q;  // start offered, before the abort gate
  logic start_withdraw;
  logic start_escalation_q;
  logic [ListLaneW-1:0] start_lane_q;
  logic start_half_accept;
  logic [OsdClassW-1:0] start_class;
  logic start_two_path;
  logic [ListLanes-1:0] start_lane_valid;
  logic [ListLanes-1:0][MaxRnti-1:0] start_lane_mask;
  logic [EscThresholdW-1:0] start_threshold;
  logic start_reject;
  reject_threshold_t start_reject_threshold;
  logic [SoftSumW-1:0] start_soft_sum;
  logic [ListLanes-1:0][SoftSumW-1:0] start_lane_soft_sum;
  code_params_t escalate_params;
  reject_threshold_t escalate_reject_threshold;
  logic [SoftSumW-1:0] escalate_soft_sum;
  logic [AlW-1:0] launch_al_log2;
  logic [SizeW-1:0] launch_dci_size;
  logic [RejectClassW-1:0] launch_reject_class;
  reject_threshold_t launch_reject_threshold;
  logic [SoftSumW-1:0] launch_pbch_floor;

  // STARTED DECODE
  logic started_half;
  logic [MaxCand-1:0] started_members;
  logic [CandW-1:0] started_leader;
  logic dispatch_quiet;

  // OSD RECOVERY
  logic osd_recover_offer;
  logic osd_recover_ready_q;
  logic osd_recover_take;
  logic osd_recover_busy_q;

  assign job_accept = collect_dispatch_job.accept;
  assign job_run    = collect_dispatch_job.run && !collect_dispatch_job.aborted;
  assign job_parity = collect_dispatch_job.parity;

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

  assign load_take = load_valid_q && collect_dispatch_job.load;
  assign load_cce_end = {1'b0, load_cand_q.first_cce} + ((CceW + 1)'(1) << load_cand_q.al_log2);
  assign load_invalid = (load_cand_q.check_code != CheckNone);
  assign load_underrun = !load_invalid && (load_cce_end > {1'b0, collect_dispatch_job.cce_arrived});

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
      cand_pair_q[load_count_q] <= '{
          dci_size: load_cand_q.dci_size,
          al_log2: load_cand_q.al_log2
      };
      cand_cce_q[load_count_q] <= load_cand_q.first_cce[CceIndexW-1:0];
      cand_cell_id_q[load_count_q] <= load_cand_q.cell_id;
      cand_lmax64_q[load_count_q] <= load_cand_q.lmax64;
    end
  end

  assign dispatch_collect_load = '{
          done: (load_count_q == collect_dispatch_job.num_cand),
          write: load_take && (load_invalid || load_underrun),
          invalid: load_invalid,
          index: load_count_q,
          check_code: load_cand_q.check_code,
          pair: '{dci_size: load_cand_q.dci_size, al_log2: load_cand_q.al_log2}
      };

  assign dispatch_collect_table = '{
          lmax64: cand_lmax64_q,
          cell_id: cand_cell_id_q,
          mask: cand_mask_q,
          pair: cand_pair_q,
          cce: cand_cce_q
      };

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

  // PAIR PICK
  // The lowest pending candidate always belongs to the earliest pair not yet built, so pairs go
  // out in order of first appearance. A pick takes three cycles (lowest candidate, its key, the
  // compares) to keep the priority chain and the wide muxes in separate cycles.
  assign pair_pick = job_run && !pair_first_valid_q && !pair_key_valid_q && !sched_cc_req_valid &&
      !slot_busy_q[pair_slot_q] && (pair_pending_q != '0);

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

  assign pair_osd_write = collect_dispatch_job.osd_enable &&
      (pair_key_q.dci_size <= SizeW'(OsdMaxA)) && (collect_dispatch_job.osd_rnti_mask != '0);

  always_ff @(posedge clk) begin
    if (pair_key_valid_q) begin
      sched_cc_req <= '{
          osd_parity: job_parity,
          osd_entry: pair_count_q,
          osd_write: pair_osd_write,
          zero_preset: collect_dispatch_pbch,
          al_log2: pair_key_q.al_log2,
          dci_size: pair_key_q.dci_size,
          slot: pair_slot_q
      };
    end
  end

  // CONSTRUCTION SLOTS
  // A slot is taken when its pair is picked and released after the member results of the pair's
  // last decode, because those results may still read the slot in the decode path.
  for (genvar s = 0; s < Slots; s++) begin : g_slot
    logic slot_alloc;
    logic slot_build_done;
    logic slot_dispatch;
    logic slot_free;

    assign slot_alloc = pair_key_valid_q && (pair_slot_q == SlotW'(s));
    assign slot_build_done = cc_sched_done_valid && (cc_sched_done.slot == SlotW'(s));
    assign slot_dispatch = leader_valid_q && (dispatch_slot_q == SlotW'(s));
    assign slot_free = (collect_dispatch_state.free && (collect_dispatch_state.slot == SlotW'(s))) ||
        (escalate_cancel && half_last_q[decode_half_q] && (half_slot_q[decode_half_q] == SlotW'(s)));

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

  assign dispatch_collect_slots = '{entry: slot_entry_q, params: slot_params_q};

  // DISPATCH
  // The leader is the lowest candidate of the pair not yet dispatched. Every candidate of the pair
  // with the leader's first CCE joins its decode in the next cycle, and in a PBCH job only those
  // with the leader's cell ID and L_max flag as well.
  assign dispatch_pool = slot_members_q[dispatch_slot_q];
  assign dispatch_pick = job_run && !leader_first_valid_q && !leader_valid_q &&
      !sched_sbuf_gather_valid && !sched_rr_req_valid && !osd_recover_busy_q &&
      !osd_recover_ready_q &&
      ((dispatch_lane_q != '0) || (half_state_q[dispatch_half_q] == HALF_FREE)) &&
      slot_built_q[dispatch_slot_q] && (dispatch_pool != '0);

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

  always_ff @(posedge clk) begin
    if (leader_first_valid_q) begin
      leader_cell_id_q <= pick_cell_id(leader_first_q, cand_cell_id_q);
      leader_lmax64_q  <= |(leader_first_q & cand_lmax64_q);
    end
  end

  always_comb begin
    decode_union = '0;
    for (int unsigned i = 0; i < MaxCand; i++) begin
      decode_members[i] = dispatch_pool[i] && (cand_cce_q[i] == leader_cce_q) &&
          (!collect_dispatch_pbch ||
           ((cand_cell_id_q[i] == leader_cell_id_q) && (cand_lmax64_q[i] == leader_lmax64_q)));
      decode_union |= cand_mask_q[i] & {MaxRnti{decode_members[i]}};
    end
  end

  assign decode_rest = dispatch_pool & ~decode_members;

  // GROUPS
  // An adaptive job fills a half with up to min(4, 512/N) decodes of one pair, one per lane, and
  // a job without it closes the group at every decode.
  always_comb begin
    unique case (slot_params_q[dispatch_slot_q].n_log2)
      NLog2W'(9): group_last_lane = ListLaneW'(0);
      NLog2W'(8): group_last_lane = ListLaneW'(1);
      default:    group_last_lane = ListLaneW'(ListLanes - 1);
    endcase
  end

  assign group_close = !collect_dispatch_adaptive || (decode_rest == '0) ||
      (dispatch_lane_q == group_last_lane);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_slot_q <= '0;
      dispatch_half_q <= 1'b0;
      dispatch_lane_q <= '0;
    end else if (job_accept || leader_valid_q) begin
      dispatch_slot_q <= job_accept ? '0 : dispatch_slot_q + SlotW'(decode_rest == '0);
      dispatch_half_q <= !job_accept && (dispatch_half_q ^ group_close);
      dispatch_lane_q <= (job_accept || group_close) ? '0 : dispatch_lane_q + 1'b1;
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
          bank: job_parity
      };
      sched_rr_req <= '{
          lane: '0,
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
          bank: job_parity
      };
      sched_rr_req <= '{
          lane: dispatch_lane_q,
          osd: 1'b0,
          rm_mode: slot_params_q[dispatch_slot_q].rm_mode,
          n_log2: slot_params_q[dispatch_slot_q].n_log2,
          e: slot_params_q[dispatch_slot_q].e,
          half: dispatch_half_q
      };
    end
  end

  // Rate recovery takes one request at a time, so a done belongs to the last request taken.
  always_ff @(posedge clk) begin
    if (sched_rr_req_valid && sched_rr_req_ready) recover_lane_q <= sched_rr_req.lane;
  end

  // CHANNEL HALVES
  // A half holds one group. It is ready once the group is closed and every recovery into it is
  // done, and it is freed when its last decode ends, escalations included. An abort closes an
  // open group once no decode is on its way into it.
  for (genvar h = 0; h < Halves; h++) begin : g_half
    logic half_dispatch;
    logic half_first;
    logic half_filling;
    logic half_done;
    logic [2:0] half_pending_next;
    logic half_recovered;
    logic half_started;
    logic half_decoded;
    logic half_cancelled;

    assign half_dispatch = leader_valid_q && (dispatch_half_q == 1'(h));
    assign half_first = half_dispatch && (dispatch_lane_q == '0);
    assign half_filling = (dispatch_half_q == 1'(h)) && (dispatch_lane_q != '0) &&
        (!collect_dispatch_job.aborted || leader_first_valid_q || leader_valid_q);
    assign half_done = rr_sched_done_valid && !osd_recover_busy_q &&
        (rr_sched_done_half == 1'(h)) && (half_state_q[h] == HALF_RECOVER) &&
        (half_pending_q[h] != '0);
    assign half_pending_next = half_pending_q[h] - 3'(half_done);
    assign half_recovered = (half_state_q[h] == HALF_RECOVER) && !half_filling &&
        (half_pending_next == '0);
    assign half_started = start_half_accept && (start_half_q == 1'(h));
    assign half_decoded = decode_done && (decode_half_q == 1'(h)) &&
        (decode_two_path_q ? (decode_escalate == '0) : (escalate_pending_q == '0));
    assign half_cancelled = escalate_cancel && (decode_half_q == 1'(h));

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
      end else if (half_decoded || half_cancelled) begin
        half_state_q[h] <= HALF_FREE;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        half_pending_q[h] <= '0;
      end else if (job_accept || half_dispatch || half_done) begin
        half_pending_q[h] <= job_accept ? '0 : half_pending_next + 3'(half_dispatch);
      end
    end

    // The S of each lane is kept until the half is refilled, because an escalation reads it.
    always_ff @(posedge clk) begin
      if (half_done) half_lane_soft_sum_q[h][recover_lane_q] <= rr_sched_done_sum;
    end

    always_ff @(posedge clk) begin
      if (half_dispatch) begin
        half_slot_q[h] <= dispatch_slot_q;
        half_last_q[h] <= (decode_rest == '0);
        half_lane_members_q[h][dispatch_lane_q] <= decode_members;
        half_lane_union_q[h][dispatch_lane_q] <= decode_union;
        half_lane_leader_q[h][dispatch_lane_q] <= one_hot_index(leader_first_q);
      end
      if (half_first) begin
        half_members_q[h]   <= decode_members;
        half_union_q[h]     <= decode_union;
        half_two_path_q[h]  <= collect_dispatch_adaptive;
        half_lane_used_q[h] <= ListLanes'(1);
      end else if (half_dispatch) begin
        half_members_q[h] <= half_members_q[h] | decode_members;
        half_union_q[h] <= half_union_q[h] | decode_union;
        half_lane_used_q[h][dispatch_lane_q] <= 1'b1;
      end
    end
  end

  // DECODE START
  // A start ends the decode path's previous results, so it waits until every member of the
  // previous decode has been queried. The collect side's idle is also low while a decode runs,
  // and the member queries begin in the decode's done cycle.
  assign start_launch = job_run && !start_valid_q && !decode_busy_q &&
      (escalate_pending_q == '0) && (collect_dispatch_state.idle || collect_dispatch_state.last) &&
      (half_state_q[start_half_q] == HALF_READY);
  assign start_accept = sched_dec_start_valid && sched_dec_start_ready;

  // A start offered in the cycle of the abort pulse is withdrawn before the decode path takes it.
  // The decode path is idle whenever a start is offered, so it never sees a start fall unaccepted.
  assign start_withdraw = start_valid_q && collect_dispatch_job.aborted;
  assign sched_dec_start_valid = start_valid_q && !collect_dispatch_job.aborted;

  assign start_half_accept = start_accept && !start_escalation_q;
  assign decode_done = dec_sched_done_valid && decode_busy_q;
  assign decode_escalate = dec_sched_done_escalate & half_lane_used_q[decode_half_q];
  assign start_two_path = half_two_path_q[start_half_q];
  assign start_lane_valid = start_two_path ? half_lane_used_q[start_half_q] : ListLanes'(1);

  // Unused lanes of a short group still hold an earlier group's masks, so they are cleared.
  always_comb begin
    for (int unsigned g = 0; g < ListLanes; g++) begin
      start_lane_mask[g] = (start_two_path && half_lane_used_q[start_half_q][g]) ?
          half_lane_union_q[start_half_q][g] : '0;
    end
  end

  // A valid level is at most 4, so the class is at most 9. A larger index reads class 9 rather
  // than past the table.
  assign start_threshold = !start_two_path ? '0 :
      (start_class >= OsdClassW'(OsdClasses)) ? regs_sched_esc_threshold[OsdClasses-1] :
      regs_sched_esc_threshold[start_class];
  assign start_class = osd_class(
      slot_params_q[half_slot_q[start_half_q]].al_log2,
      slot_params_q[half_slot_q[start_half_q]].dci_size
  );

  // EARLY REJECTION AND PBCH FLOOR
  // A start and an escalation never launch in the same cycle, so one class and one select serve
  // both. A valid level is at most 4 and its class at most 19, and a larger index reads class 19.
  // An eight-path decode of a job with early_reject takes the thresholds of its class, and every
  // decode of a PBCH job the floor. Both take the S of the lane they read. The fields are 0
  // otherwise.
  assign escalate_params = slot_params_q[half_slot_q[decode_half_q]];
  assign launch_al_log2 = (escalate_pending_q != '0) ? escalate_params.al_log2 :
      slot_params_q[half_slot_q[start_half_q]].al_log2;
  assign launch_dci_size = (escalate_pending_q != '0) ? escalate_params.dci_size :
      slot_params_q[half_slot_q[start_half_q]].dci_size;
  assign launch_reject_class = reject_class(launch_al_log2, launch_dci_size);
  assign launch_reject_threshold = (launch_reject_class >= RejectClassW'(RejectClasses)) ?
      regs_sched_reject_threshold[RejectClasses-1] :
      regs_sched_reject_threshold[launch_reject_class];
  assign launch_pbch_floor = collect_dispatch_pbch ? regs_sched_pbch_floor : '0;

  assign start_reject = collect_dispatch_early_reject && !start_two_path;
  assign start_reject_threshold = start_reject ? launch_reject_threshold : '0;
  // Lanes that the group does not use hold no sum, so they read 0.
  always_comb begin
    for (int unsigned g = 0; g < ListLanes; g++) begin
      start_lane_soft_sum[g] = (collect_dispatch_pbch && start_lane_valid[g]) ?
          half_lane_soft_sum_q[start_half_q][g] : '0;
    end
  end

  assign start_soft_sum = (start_reject || collect_dispatch_pbch) ?
      half_lane_soft_sum_q[start_half_q][0] : '0;

  assign escalate_reject_threshold = collect_dispatch_early_reject ? launch_reject_threshold : '0;
  assign escalate_soft_sum = (collect_dispatch_early_reject || collect_dispatch_pbch) ?
      half_lane_soft_sum_q[decode_half_q][escalate_lane] : '0;

  // ESCALATIONS
  // The escalated lanes of a two-path decode run one by one from the same half, lowest lane
  // first, before the half is released and before any other start. An abort cancels the ones
  // not yet started and frees the half and, for the pair's last group, its slot. A withdrawn
  // escalation returns to the pending lanes and is cancelled with them in the next cycle.
  assign escalate_first = escalate_pending_q & (~escalate_pending_q + ListLanes'(1));
  assign escalate_launch = job_run && !start_valid_q && !decode_busy_q &&
      (escalate_pending_q != '0) && (collect_dispatch_state.idle || collect_dispatch_state.last);
  assign escalate_cancel = collect_dispatch_job.aborted && !start_valid_q && !decode_busy_q &&
      (escalate_pending_q != '0);
  assign escalate_withdraw = start_withdraw && start_escalation_q;

  always_comb begin
    escalate_lane = '0;
    for (int unsigned g = 0; g < ListLanes; g++) begin
      if (escalate_first[g]) escalate_lane |= ListLaneW'(g);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      escalate_pending_q <= '0;
    end else if (job_accept || (decode_done && decode_two_path_q) || escalate_launch ||
                 escalate_cancel || escalate_withdraw) begin
      if (job_accept || escalate_cancel) escalate_pending_q <= '0;
      else if (escalate_launch) escalate_pending_q <= escalate_pending_q & ~escalate_first;
      else if (escalate_withdraw)
        escalate_pending_q <= escalate_pending_q | (ListLanes'(1) << start_lane_q);
      else escalate_pending_q <= decode_escalate;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid_q      <= 1'b0;
      start_escalation_q <= 1'b0;
      start_lane_q       <= '0;
    end else if (start_launch || escalate_launch || start_accept || start_withdraw) begin
      start_valid_q      <= start_launch || escalate_launch;
      start_escalation_q <= escalate_launch;
      start_lane_q       <= escalate_launch ? escalate_lane : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (start_launch) begin
      sched_dec_start <= '{
          pbch: collect_dispatch_pbch,
          pbch_floor: launch_pbch_floor,
          early_reject: start_reject,
          reject_threshold: start_reject_threshold,
          soft_sum: start_soft_sum,
          lane_soft_sum: start_lane_soft_sum,
          esc_threshold: start_threshold,
          two_path: start_two_path,
          lane_valid: start_lane_valid,
          lane_mask: start_lane_mask,
          lane: '0,
          rnti: collect_dispatch_job.rnti,
          union_mask: half_union_q[start_half_q],
          params: slot_params_q[half_slot_q[start_half_q]],
          slot: half_slot_q[start_half_q],
          half: start_half_q
      };
    end else if (escalate_launch) begin
      sched_dec_start <= '{
          pbch: collect_dispatch_pbch,
          pbch_floor: launch_pbch_floor,
          early_reject: collect_dispatch_early_reject,
          reject_threshold: escalate_reject_threshold,
          soft_sum: escalate_soft_sum,
          lane_soft_sum: '0,
          esc_threshold: '0,
          two_path: 1'b0,
          lane_valid: ListLanes'(1),
          lane_mask: '0,
          lane: escalate_lane,
          rnti: collect_dispatch_job.rnti,
          union_mask: half_lane_union_q[decode_half_q][escalate_lane],
          params: escalate_params,
          slot: half_slot_q[decode_half_q],
          half: decode_half_q
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_half_q  <= 1'b0;
      decode_busy_q <= 1'b0;
      decode_half_q <= 1'b0;
    end else if (job_accept || start_accept || decode_done) begin
      start_half_q  <= !job_accept && (start_half_q ^ start_half_accept);
      decode_busy_q <= start_accept;
      decode_half_q <= start_half_accept ? start_half_q : decode_half_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_two_path_q <= 1'b0;
    end else if (job_accept || start_accept || decode_done) begin
      decode_two_path_q <= start_accept && sched_dec_start.two_path;
    end
  end

  // A job finishes only with no request or done outstanding in any unit. A started decode keeps
  // the collect side busy until its last member result, so it needs no term here.
  assign dispatch_quiet = !pair_first_valid_q && !pair_key_valid_q && !sched_cc_req_valid &&
      ((slot_busy_q & ~slot_built_q) == '0) && !leader_first_valid_q && !leader_valid_q &&
      !sched_sbuf_gather_valid && !sched_rr_req_valid && (half_state_q[0] != HALF_RECOVER) &&
      (half_state_q[1] != HALF_RECOVER) && !start_valid_q;

  assign started_half = start_escalation_q ? decode_half_q : start_half_q;
  assign started_members = start_escalation_q ? half_lane_members_q[decode_half_q][start_lane_q] :
      half_members_q[start_half_q];
  assign started_leader = start_escalation_q ? half_lane_leader_q[decode_half_q][start_lane_q] :
      half_lane_leader_q[start_half_q][0];

  assign dispatch_collect_decode = '{
          quiet: dispatch_quiet,
          start: start_accept,
          busy: decode_busy_q,
          done: decode_done,
          members: started_members,
          slot: half_slot_q[started_half],
          last: half_last_q[started_half],
          leader: started_leader,
          soft_sum: half_lane_soft_sum_q[started_half]
      };

  assign dispatch_collect_two_path = sched_dec_start.two_path;
  assign dispatch_collect_escalation = start_escalation_q;
  assign dispatch_collect_lane = start_lane_q;
  assign dispatch_collect_lane_used = half_lane_used_q[start_half_q];
  assign dispatch_collect_lane_members = half_lane_members_q[start_half_q];
  assign dispatch_collect_lane_leaders = half_lane_leader_q[start_half_q];

endmodule
