// OSD queue: admission by the cycle budget, one attempt at a time, and the members' record updates.
module rwb_osd_queue
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CYCLE COUNT AND SETTINGS
    input logic [  CycleW-1:0] eng_osdq_cycle,
    input logic [SoftSumW-1:0] regs_osdq_pbch_floor,

    // SCHEDULER
    input  logic                      sched_osdq_job_valid,
    input  osd_job_t                  sched_osdq_job,
    input  logic                      sched_osdq_abort,
    input  logic                      sched_osdq_member_valid,
    input  osd_member_t               sched_osdq_member,
    input  logic        [CellIdW-1:0] sched_osdq_member_cell_id,
    input  logic                      sched_osdq_member_lmax64,
    output logic                      osdq_sched_idle,
    output logic        [        7:0] osdq_sched_attempts,
    output logic        [        7:0] osdq_sched_passes,
    output logic                      osdq_sched_recover_valid,
    input  logic                      osdq_sched_recover_ready,
    output osd_decode_t               osdq_sched_recover,
    input  logic                      sched_osdq_recover_done,

    // OSD
    output logic             sched_osd_start_valid,
    input  logic             sched_osd_start_ready,
    output osd_start_t       sched_osd_start,
    output logic             sched_osd_start_parity,
    output logic             sched_osd_flush_valid,
    input  logic             osd_sched_rnti_valid,
    input  osd_rnti_result_t osd_sched_rnti,
    input  logic             osd_sched_done_valid,

    // RESULT BUFFER
    output logic                         osdq_rbuf_req_valid,
    input  logic                         osdq_rbuf_req_ready,
    output logic                         osdq_rbuf_req_write,
    output logic                         osdq_rbuf_req_half,
    output logic           [  CandW-1:0] osdq_rbuf_req_index,
    output result_record_t               osdq_rbuf_req_record,
    input  logic           [RecordW-1:0] rbuf_osdq_rd_data,
    output logic                         osdq_dup_wr_valid,
    output logic           [  CandW-1:0] osdq_dup_wr_index,
    output result_record_t               osdq_dup_wr_record
);

  // A decode's members share the cell ID and L_max flag of a PBCH block, so they are queued with
  // the decode.
  typedef struct packed {
    logic [CellIdW-1:0] cell_id;
    logic               lmax64;
    osd_queue_entry_t   entry;
  } queue_item_t;

  localparam int unsigned EntryW = $bits(queue_item_t);
  localparam int unsigned QueueCountW = $clog2(MaxCand + 1);

  typedef enum logic [3:0] {
    QUEUE_IDLE,
    QUEUE_COST,
    QUEUE_CHECK,
    QUEUE_ADMIT,
    QUEUE_RECOVER,
    QUEUE_RECOVER_WAIT,
    QUEUE_START,
    QUEUE_RUN,
    QUEUE_PICK,
    QUEUE_SELECT,
    QUEUE_RANK,
    QUEUE_BEST,
    QUEUE_DECIDE,
    QUEUE_READ,
    QUEUE_READ_DATA,
    QUEUE_WRITE
  } queue_state_e;

  // What the members of the head decode get
  typedef enum logic [1:0] {
    ACTION_RESULT,
    ACTION_SKIP,
    ACTION_ABORT
  } member_action_e;

  typedef struct packed {
    logic [RntiIndexW-1:0] index;
    logic [ScoreW-1:0]     score;
    logic                  pass;
  } rnti_pick_t;

  function automatic logic [3:0] count_ones(input logic [MaxRnti-1:0] mask);
    logic [3:0] count;
    count = '0;
    for (int unsigned r = 0; r < MaxRnti; r++) count += 4'(mask[r]);
    return count;
  endfunction

  // Lower score wins, a tie goes to the lower index, and a non-passing side never wins.
  function automatic rnti_pick_t better(input rnti_pick_t low, input rnti_pick_t high);
    if (!high.pass) return low;
    if (!low.pass) return high;
    return (high.score < low.score) ? high : low;
  endfunction

  queue_state_e                                    state_q;
  member_action_e                                  action_q;

  // JOB
  logic             [     CycleW-1:0]              elapsed_q;
  logic                                            origin_valid_q;
  logic             [     CycleW-1:0]              lag_q;
  logic             [       CycleW:0]              charge_q;  // cost plus lag
  logic             [     CycleW-1:0]              origin_q;
  logic             [     CycleW-1:0]              handoff_cycle_q;
  logic             [            7:0]              attempts_q;
  logic             [            7:0]              passes_q;

  // MEMBERS
  logic             [    MaxCand-1:0]              member_wait_q;
  logic             [    MaxCand-1:0][MaxRnti-1:0] member_mask_q;
  logic             [    MaxCand-1:0][  CandW-1:0] member_leader_q;
  logic             [    MaxRnti-1:0]              open_mask_q;
  logic             [    MaxRnti-1:0]              open_mask_d;
  logic                                            push_valid;
  queue_item_t                                     push_item;

  // QUEUE
  // The queue holds one entry per decode, so it never fills and its levels go unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                            queue_in_ready;
  logic             [QueueCountW-1:0]              queue_count;
  logic                                            queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                            queue_out_valid;
  logic                                            queue_pop;
  logic             [     EntryW-1:0]              queue_out_data;
  queue_item_t                                     queue_out_item;
  logic                                            queue_empty;
  osd_queue_entry_t                                head_q;
  logic             [    CellIdW-1:0]              head_cell_id_q;
  logic                                            head_lmax64_q;
  logic                                            floor_met_q;
  logic             [   OsdCostW-1:0]              cost_d;
  logic             [   OsdCostW-1:0]              cost_q;
  logic                                            fits_q;

  // RESULTS
  rnti_pick_t       [    MaxRnti-1:0]              result_q;
  logic             [    MaxRnti-1:0][OsdMaxA-1:0] result_payload_q;
  logic             [    MaxCand-1:0]              pending_q;
  logic             [    MaxCand-1:0]              pending_d;
  logic             [    MaxCand-1:0]              member_one_hot_q;
  logic             [      CandW-1:0]              member_index_q;
  logic             [    MaxRnti-1:0]              member_mask_sel_q;
  rnti_pick_t       [    MaxRnti-1:0]              candidates;
  rnti_pick_t       [            3:0]              level_one;
  rnti_pick_t       [            1:0]              level_two;
  logic             [    MaxRnti-1:0]              passed;
  rnti_pick_t                                      best_q;
  rnti_pick_t       [            1:0]              level_two_q;
  logic                                            multiple_q;
  logic                                            decide_write;
  logic                                            decide_read;
  result_record_t                                  decide_record;
  result_record_t                                  read_record;
  logic                                            request_accept;
  result_record_t                                  request_record_q;

  // PBCH PAYLOAD
  logic                                            payload_in_valid;
  // The payload waits in the stage's output register while the request waits for the buffer.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                            payload_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [      PbchA-1:0]              payload_out;
  logic                                            request_pbch_q;

  // JOB STATE
  // The job's RNTIs, budget and parity are read from the scheduler's registers, which hold from
  // the hand-off until the next job, after this one has gone idle.

  // The count runs from the hand-off and saturates, so that a long job skips every later attempt.
  // The lag from the budget's origin to the cycle after the hand-off is added to each attempt's
  // cost, so the compare stays a single add.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_q <= '0;
    end else if (sched_osdq_job_valid || (elapsed_q != '1)) begin
      elapsed_q <= sched_osdq_job_valid ? '0 : elapsed_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      origin_valid_q  <= 1'b0;
      origin_q        <= '0;
      handoff_cycle_q <= '0;
      lag_q           <= '0;
    end else begin
      origin_valid_q <= sched_osdq_job_valid;
      // The origin and the counter are registered at the hand-off, so that no subtract starts at a
      // port. The counter advances every cycle, so the lag to the next cycle is one more.
      if (sched_osdq_job_valid) begin
        origin_q        <= sched_osdq_job.origin;
        handoff_cycle_q <= eng_osdq_cycle;
      end
      if (origin_valid_q) lag_q <= handoff_cycle_q - origin_q + 1'b1;
    end
  end

  // MEMBER TABLE
  // A decode is queued after its last member, with the union of its members' OSD masks.
  assign open_mask_d = open_mask_q | sched_osdq_member.osd_mask;
  assign push_valid = sched_osdq_member_valid && sched_osdq_member.last && (open_mask_d != '0);
  assign push_item = '{
          cell_id: sched_osdq_member_cell_id,
          lmax64: sched_osdq_member_lmax64,
          entry: '{decode: sched_osdq_member.decode, rnti_mask: open_mask_d}
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_mask_q <= '0;
    end else if (sched_osdq_job_valid || sched_osdq_member_valid) begin
      open_mask_q <= (sched_osdq_job_valid || sched_osdq_member.last) ? '0 : open_mask_d;
    end
  end

  for (genvar c = 0; c < MaxCand; c++) begin : g_member
    logic member_hit;
    logic member_done;

    assign member_hit = sched_osdq_member_valid && (sched_osdq_member.index == CandW'(c)) &&
        (sched_osdq_member.osd_mask != '0);
    assign member_done = (state_q == QUEUE_DECIDE) && member_one_hot_q[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        member_wait_q[c] <= 1'b0;
      end else if (sched_osdq_job_valid || member_hit || member_done) begin
        member_wait_q[c] <= member_hit;
      end
    end

    always_ff @(posedge clk) begin
      if (member_hit) begin
        member_mask_q[c]   <= sched_osdq_member.osd_mask;
        member_leader_q[c] <= sched_osdq_member.decode.leader;
      end
    end
  end

  // QUEUE
  // Every eligible decode of a job fits, because a decode has at least one member.
  rwb_fifo #(
      .WIDTH(EntryW),
      .DEPTH(MaxCand)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (queue_in_ready),
      .in_data  (push_item),
      .out_valid(queue_out_valid),
      .out_ready(queue_pop),
      .out_data (queue_out_data),
      .count    (queue_count),
      .full     (queue_full),
      .empty    (queue_empty)
  );

  assign queue_pop = (state_q == QUEUE_IDLE) && queue_out_valid;
  assign queue_out_item = queue_item_t'(queue_out_data);

  // ADMISSION
  // The cost is 256 + 2N + R * (N + 64) + 512, with N a power of two and R at most 8, so it
  // needs only shifts. It is formed from the FIFO's output register and loaded with the head, so
  // that the charge a cycle later is a single add.
  always_comb begin
    osd_queue_entry_t next_entry;
    logic [3:0] rnti_count;
    next_entry = queue_out_item.entry;
    rnti_count = count_ones(next_entry.rnti_mask);
    cost_d = (OsdCostW'(rnti_count + 4'd2) << next_entry.decode.n_log2) +
        (OsdCostW'(rnti_count) << 6) + OsdCostW'(OsdFixedCost);
  end

  // The compare is registered a cycle ahead, so the charge carries that cycle. It is made again
  // every cycle from the admission until the re-fetch is granted, because the grant can wait for
  // every later list recovery of the job. The count only grows, so the fit is lost for good.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fits_q <= 1'b0;
    end else if ((state_q == QUEUE_CHECK) || (state_q == QUEUE_ADMIT) ||
                 (state_q == QUEUE_RECOVER)) begin
      fits_q <= ({1'b0, elapsed_q} + charge_q) <= {1'b0, sched_osdq_job.cycle_budget};
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      head_q         <= queue_out_item.entry;
      head_cell_id_q <= queue_out_item.cell_id;
      head_lmax64_q  <= queue_out_item.lmax64;
      cost_q         <= cost_d;
    end
    if (state_q == QUEUE_COST) charge_q <= (CycleW + 1)'(cost_q) + (CycleW + 1)'(lag_q) + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      action_q <= ACTION_RESULT;
    end else if (state_q == QUEUE_ADMIT) begin
      if (sched_osdq_abort) action_q <= ACTION_ABORT;
      else if (!fits_q) action_q <= ACTION_SKIP;
      else action_q <= ACTION_RESULT;
    end else if ((state_q == QUEUE_RECOVER) && !fits_q) begin
      action_q <= sched_osdq_abort ? ACTION_ABORT : ACTION_SKIP;
    end else if ((state_q == QUEUE_RUN) && sched_osdq_abort && !osd_sched_done_valid) begin
      action_q <= ACTION_ABORT;
    end
  end

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= QUEUE_IDLE;
    end else begin
      unique case (state_q)
        QUEUE_IDLE: if (queue_out_valid) state_q <= QUEUE_COST;
        QUEUE_COST: state_q <= QUEUE_CHECK;
        QUEUE_CHECK: state_q <= QUEUE_ADMIT;
        QUEUE_ADMIT: state_q <= (!sched_osdq_abort && fits_q) ? QUEUE_RECOVER : QUEUE_PICK;
        QUEUE_RECOVER: begin
          if (!fits_q) state_q <= QUEUE_PICK;
          else if (osdq_sched_recover_ready) state_q <= QUEUE_RECOVER_WAIT;
        end
        QUEUE_RECOVER_WAIT: if (sched_osdq_recover_done) state_q <= QUEUE_START;
        QUEUE_START: if (sched_osd_start_ready) state_q <= QUEUE_RUN;
        QUEUE_RUN: if (osd_sched_done_valid || sched_osdq_abort) state_q <= QUEUE_PICK;
        QUEUE_PICK: state_q <= (pending_q == '0) ? QUEUE_IDLE : QUEUE_SELECT;
        QUEUE_SELECT: state_q <= QUEUE_RANK;
        QUEUE_RANK: state_q <= QUEUE_BEST;
        QUEUE_BEST: state_q <= QUEUE_DECIDE;
        QUEUE_DECIDE: begin
          if (decide_read) state_q <= QUEUE_READ;
          else if (decide_write) state_q <= QUEUE_WRITE;
          else state_q <= QUEUE_PICK;
        end
        QUEUE_READ: if (request_accept) state_q <= QUEUE_READ_DATA;
        QUEUE_READ_DATA: state_q <= QUEUE_WRITE;
        QUEUE_WRITE: if (request_accept) state_q <= QUEUE_PICK;
        default: state_q <= QUEUE_IDLE;
      endcase
    end
  end

  // A member result in flight reaches the queue a cycle later, so it keeps the queue busy.
  assign osdq_sched_idle = (state_q == QUEUE_IDLE) && queue_empty && (open_mask_q == '0) &&
      !sched_osdq_member_valid;

  // RECOVERY AND START
  // A request that stops fitting is withdrawn without a grant and its members are skipped.
  assign osdq_sched_recover_valid = (state_q == QUEUE_RECOVER) && fits_q;
  assign osdq_sched_recover = head_q.decode;

  assign sched_osd_start_valid = (state_q == QUEUE_START);
  assign sched_osd_start = '{
          rnti: sched_osdq_job.rnti,
          rnti_mask: head_q.rnti_mask,
          entry: head_q.decode.entry
      };
  assign sched_osd_start_parity = sched_osdq_job.parity;

  // PBCH FLOOR
  // The floor is read with the attempt's start, where the OSD takes its acceptance settings.
  always_ff @(posedge clk) begin
    if (state_q == QUEUE_START) begin
      floor_met_q <= !sched_osdq_job.pbch || (head_q.decode.soft_sum >= regs_osdq_pbch_floor);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_osd_flush_valid <= 1'b0;
    end else begin
      sched_osd_flush_valid <= (state_q == QUEUE_RUN) && sched_osdq_abort && !osd_sched_done_valid;
    end
  end

  // RNTI RESULTS
  for (genvar r = 0; r < MaxRnti; r++) begin : g_result
    logic result_hit;

    assign result_hit = osd_sched_rnti_valid && (osd_sched_rnti.rnti_index == RntiIndexW'(r));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        result_q[r] <= '0;
      end else if ((state_q == QUEUE_START) || result_hit) begin
        result_q[r] <= '{
            index: RntiIndexW'(r),
            score: osd_sched_rnti.score,
            pass: result_hit && osd_sched_rnti.pass
        };
      end
    end

    always_ff @(posedge clk) begin
      if (result_hit) result_payload_q[r] <= osd_sched_rnti.payload;
    end
  end

  // MEMBER WALK
  // The members of the head decode are taken lowest index first, one record each. The pick, the
  // member's mask and the two halves of the RNTI choice take a cycle each.
  always_comb begin
    pending_d = pending_q;
    if (state_q == QUEUE_COST) begin
      for (int unsigned c = 0; c < MaxCand; c++) begin
        pending_d[c] = member_wait_q[c] && (member_leader_q[c] == head_q.decode.leader);
      end
    end else if (state_q == QUEUE_PICK) begin
      pending_d = pending_q & ~lowest_one(pending_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q        <= '0;
      member_one_hot_q <= '0;
    end else if ((state_q == QUEUE_COST) || (state_q == QUEUE_PICK)) begin
      pending_q        <= pending_d;
      member_one_hot_q <= (state_q == QUEUE_PICK) ? lowest_one(pending_q) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == QUEUE_SELECT) begin
      member_index_q    <= one_hot_index(member_one_hot_q);
      member_mask_sel_q <= pick_mask(member_one_hot_q, member_mask_q);
    end
  end

  // Best passing RNTI of the member's mask
  always_comb begin
    for (int unsigned r = 0; r < MaxRnti; r++) begin
      candidates[r]      = result_q[r];
      candidates[r].pass = result_q[r].pass && member_mask_sel_q[r] && floor_met_q;
    end
    for (int unsigned i = 0; i < 4; i++) level_one[i] = better(candidates[2*i], candidates[2*i+1]);
    for (int unsigned i = 0; i < 2; i++) level_two[i] = better(level_one[2*i], level_one[2*i+1]);
    for (int unsigned r = 0; r < MaxRnti; r++) passed[r] = candidates[r].pass;
  end

  always_ff @(posedge clk) begin
    if (state_q == QUEUE_RANK) begin
      level_two_q <= level_two;
      multiple_q  <= (count_ones(passed) > 4'd1);
    end
    if (state_q == QUEUE_BEST) best_q <= better(level_two_q[0], level_two_q[1]);
  end

  always_comb begin
    decide_record          = '0;
    decide_record.dci_size = head_q.decode.dci_size;
    decide_record.al_log2  = head_q.decode.al_log2;
    decide_read            = 1'b0;
    decide_write           = 1'b0;
    unique case (action_q)
      ACTION_RESULT: begin
        decide_write = best_q.pass;
        decide_record.outcome = OUTCOME_PASS;
        decide_record.osd = 1'b1;
        decide_record.payload = PayloadW'(result_payload_q[best_q.index]);
        decide_record.rnti_index = best_q.index;
        decide_record.rnti_value = sched_osdq_job.rnti[best_q.index];
        decide_record.metric         = (best_q.score > ScoreW'(16'hFFFF)) ? 16'hFFFF :
            best_q.score[RecordMetricW-1:0];
        decide_record.multiple_match = multiple_q;
        decide_record.two_path = head_q.decode.two_path;
        decide_record.escalated = head_q.decode.escalated;
        decide_record.rejected = head_q.decode.rejected;
      end
      ACTION_SKIP: decide_read = 1'b1;
      default: begin
        decide_write          = 1'b1;
        decide_record.outcome = OUTCOME_ABORTED;
      end
    endcase
  end

  // RESULT BUFFER
  // A skipped member keeps its FAIL record and metric, so it is read and written back with the
  // flag. The other two cases write a whole record.
  assign request_accept = osdq_rbuf_req_valid && osdq_rbuf_req_ready;
  assign read_record = result_record_t'(rbuf_osdq_rd_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      osdq_rbuf_req_valid <= 1'b0;
    end else if ((state_q == QUEUE_DECIDE) || (state_q == QUEUE_READ_DATA) || request_accept) begin
      osdq_rbuf_req_valid <= (state_q == QUEUE_READ_DATA) ||
          ((state_q == QUEUE_DECIDE) && (decide_read || decide_write));
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == QUEUE_DECIDE) begin
      osdq_rbuf_req_write <= !decide_read;
      osdq_rbuf_req_half  <= sched_osdq_job.parity;
      osdq_rbuf_req_index <= member_index_q;
      request_record_q    <= decide_record;
      request_pbch_q      <= payload_in_valid;
    end else if (state_q == QUEUE_READ_DATA) begin
      osdq_rbuf_req_write          <= 1'b1;
      request_record_q             <= read_record;
      request_record_q.osd_skipped <= 1'b1;
      request_pbch_q               <= 1'b0;
    end
  end

  // PBCH PAYLOAD
  // A PBCH pass goes into the stage as it is decided, and its payload is ready with the request.
  assign payload_in_valid = (state_q == QUEUE_DECIDE) && (action_q == ACTION_RESULT) &&
      best_q.pass && sched_osdq_job.pbch;

  rwb_pbch_payload u_payload (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (payload_in_valid),
      .in_payload (result_payload_q[best_q.index][PbchA-1:0]),
      .in_cell_id (head_cell_id_q),
      .in_lmax64  (head_lmax64_q),
      .out_valid  (payload_out_valid),
      .out_payload(payload_out)
  );

  always_comb begin
    osdq_rbuf_req_record = request_record_q;
    if (request_pbch_q) osdq_rbuf_req_record.payload = PayloadW'(payload_out);
  end

  assign osdq_dup_wr_valid  = request_accept && osdq_rbuf_req_write;
  assign osdq_dup_wr_index  = osdq_rbuf_req_index;
  assign osdq_dup_wr_record = osdq_rbuf_req_record;

  // COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempts_q <= '0;
      passes_q   <= '0;
    end else if (sched_osdq_job_valid) begin
      attempts_q <= '0;
      passes_q   <= '0;
    end else begin
      if ((state_q == QUEUE_START) && sched_osd_start_ready) attempts_q <= attempts_q + 1'b1;
      if ((state_q == QUEUE_DECIDE) && (action_q == ACTION_RESULT) && best_q.pass) begin
        passes_q <= passes_q + 1'b1;
      end
    end
  end

  assign osdq_sched_attempts = attempts_q;
  assign osdq_sched_passes   = passes_q;

endmodule
