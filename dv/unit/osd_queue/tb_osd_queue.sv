// Unit bench for the OSD queue against a behavioural OSD engine and the budget and record rules.
module tb_osd_queue;
  import rwb_pkg::*;

  localparam int unsigned Jobs = 160;
  localparam int unsigned StallCycles = 600;  // re-fetch wait of the directed jobs
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned Slack = 2;  // cycles of latency allowed around an admission

  logic                                      clk;
  logic                                      rst_n;
  logic             [ CycleW-1:0]            eng_osdq_cycle;
  logic                                      sched_osdq_job_valid;
  osd_job_t                                  sched_osdq_job;
  logic                                      sched_osdq_abort;
  logic                                      sched_osdq_member_valid;
  osd_member_t                               sched_osdq_member;
  logic                                      osdq_sched_idle;
  logic             [        7:0]            osdq_sched_attempts;
  logic             [        7:0]            osdq_sched_passes;
  logic                                      osdq_sched_recover_valid;
  logic                                      osdq_sched_recover_ready;
  osd_decode_t                               osdq_sched_recover;
  logic                                      sched_osdq_recover_done;
  logic                                      sched_osd_start_valid;
  logic                                      sched_osd_start_ready;
  osd_start_t                                sched_osd_start;
  logic                                      sched_osd_start_parity;
  logic                                      sched_osd_flush_valid;
  logic                                      osd_sched_rnti_valid;
  osd_rnti_result_t                          osd_sched_rnti;
  logic                                      osd_sched_done_valid;
  logic                                      osdq_rbuf_req_valid;
  logic                                      osdq_rbuf_req_ready;
  logic                                      osdq_rbuf_req_write;
  logic                                      osdq_rbuf_req_half;
  logic             [  CandW-1:0]            osdq_rbuf_req_index;
  result_record_t                            osdq_rbuf_req_record;
  logic             [RecordW-1:0]            rbuf_osdq_rd_data;
  logic                                      osdq_dup_wr_valid;
  logic             [  CandW-1:0]            osdq_dup_wr_index;
  result_record_t                            osdq_dup_wr_record;
  logic                                      sched_rbuf_wr_valid;
  logic                                      sched_rbuf_wr_half;
  logic             [  CandW-1:0]            sched_rbuf_wr_index;
  result_record_t                            sched_rbuf_wr_record;
  logic                                      wr_rbuf_rd_valid;
  logic                                      wr_rbuf_rd_half;
  logic             [  CandW-1:0]            wr_rbuf_rd_index;
  logic             [RecordW-1:0]            rbuf_wr_rd_data;
  logic                                      dup_rbuf_req_ready;
  logic             [RecordW-1:0]            rbuf_dup_rd_data;

  // JOB PLAN
  int unsigned                               num_cand;
  int unsigned                               num_decodes;
  int unsigned                               job_cycle;
  int unsigned                               origin;
  logic             [       31:0]            budget;
  bit                                        abort_job;
  bit                                        stall_job;
  bit                                        directed;
  logic             [MaxRnti-1:0][RntiW-1:0] rnti;
  result_record_t                            start_record             [MaxCand];
  logic             [MaxRnti-1:0]            cand_osd_mask            [MaxCand];
  int unsigned                               cand_decode              [MaxCand];
  osd_decode_t                               decode                   [MaxCand];
  int unsigned                               decode_first             [MaxCand];
  int unsigned                               decode_size              [MaxCand];
  logic             [MaxRnti-1:0]            decode_mask              [MaxCand];

  // OBSERVED
  int unsigned                               cycle;
  int unsigned                               push_cycle               [MaxCand];
  bit                                        decided                  [MaxCand];
  int unsigned                               decide_cycle             [MaxCand];
  bit                                        admitted                 [MaxCand];
  bit                                        granted                  [MaxCand];
  int unsigned                               grant_cycle              [MaxCand];
  bit                                        withdrawn                [MaxCand];
  int unsigned                               withdraw_cycle           [MaxCand];
  bit                                        finished                 [MaxCand];
  bit                                        flushed                  [MaxCand];
  logic             [MaxRnti-1:0]            passed                   [MaxCand];
  logic             [ ScoreW-1:0]            score                    [MaxCand] [MaxRnti];
  logic             [OsdMaxA-1:0]            payload                  [MaxCand] [MaxRnti];
  int                                        current;
  int unsigned                               starts;
  int unsigned                               errors;
  int unsigned                               total_attempts;
  int unsigned                               total_skips;
  int unsigned                               total_passes;
  int unsigned                               total_aborted;
  int unsigned                               total_resets;
  int unsigned                               total_withdrawn;

  // OSD MODEL STATE
  bit                                        osd_busy;
  logic             [MaxRnti-1:0]            osd_left;
  int unsigned                               osd_wait;
  int unsigned                               recover_wait;
  int unsigned                               stall_left;
  int unsigned                               stall_until;
  bit                                        stall_open;
  bit                                        recover_pending_q;

  // DESIGN
  rwb_osd_queue u_osd_queue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .eng_osdq_cycle          (eng_osdq_cycle),
      .sched_osdq_job_valid    (sched_osdq_job_valid),
      .sched_osdq_job          (sched_osdq_job),
      .sched_osdq_abort        (sched_osdq_abort),
      .sched_osdq_member_valid (sched_osdq_member_valid),
      .sched_osdq_member       (sched_osdq_member),
      .sched_osdq_member_cell_id('0),
      .sched_osdq_member_lmax64('0),
      .regs_osdq_pbch_floor    ('0),
      .osdq_sched_idle         (osdq_sched_idle),
      .osdq_sched_attempts     (osdq_sched_attempts),
      .osdq_sched_passes       (osdq_sched_passes),
      .osdq_sched_recover_valid(osdq_sched_recover_valid),
      .osdq_sched_recover_ready(osdq_sched_recover_ready),
      .osdq_sched_recover      (osdq_sched_recover),
      .sched_osdq_recover_done (sched_osdq_recover_done),
      .sched_osd_start_valid   (sched_osd_start_valid),
      .sched_osd_start_ready   (sched_osd_start_ready),
      .sched_osd_start         (sched_osd_start),
      .sched_osd_start_parity  (sched_osd_start_parity),
      .sched_osd_flush_valid   (sched_osd_flush_valid),
      .osd_sched_rnti_valid    (osd_sched_rnti_valid),
      .osd_sched_rnti          (osd_sched_rnti),
      .osd_sched_done_valid    (osd_sched_done_valid),
      .osdq_rbuf_req_valid     (osdq_rbuf_req_valid),
      .osdq_rbuf_req_ready     (osdq_rbuf_req_ready),
      .osdq_rbuf_req_write     (osdq_rbuf_req_write),
      .osdq_rbuf_req_half      (osdq_rbuf_req_half),
      .osdq_rbuf_req_index     (osdq_rbuf_req_index),
      .osdq_rbuf_req_record    (osdq_rbuf_req_record),
      .rbuf_osdq_rd_data       (rbuf_osdq_rd_data),
      .osdq_dup_wr_valid       (osdq_dup_wr_valid),
      .osdq_dup_wr_index       (osdq_dup_wr_index),
      .osdq_dup_wr_record      (osdq_dup_wr_record)
  );

  rwb_result_buffer u_result_buffer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sched_rbuf_wr_valid (sched_rbuf_wr_valid),
      .sched_rbuf_wr_half  (sched_rbuf_wr_half),
      .sched_rbuf_wr_index (sched_rbuf_wr_index),
      .sched_rbuf_wr_record(sched_rbuf_wr_record),
      .osdq_rbuf_req_valid (osdq_rbuf_req_valid),
      .osdq_rbuf_req_ready (osdq_rbuf_req_ready),
      .osdq_rbuf_req_write (osdq_rbuf_req_write),
      .osdq_rbuf_req_half  (osdq_rbuf_req_half),
      .osdq_rbuf_req_index (osdq_rbuf_req_index),
      .osdq_rbuf_req_record(osdq_rbuf_req_record),
      .rbuf_osdq_rd_data   (rbuf_osdq_rd_data),
      .dup_rbuf_req_valid  (1'b0),
      .dup_rbuf_req_ready  (dup_rbuf_req_ready),
      .dup_rbuf_req_write  (1'b0),
      .dup_rbuf_req_half   (1'b0),
      .dup_rbuf_req_index  ('0),
      .dup_rbuf_req_record ('0),
      .rbuf_dup_rd_data    (rbuf_dup_rd_data),
      .wr_rbuf_rd_valid    (wr_rbuf_rd_valid),
      .wr_rbuf_rd_half     (wr_rbuf_rd_half),
      .wr_rbuf_rd_index    (wr_rbuf_rd_index),
      .rbuf_wr_rd_data     (rbuf_wr_rd_data)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic int unsigned count_ones(input logic [MaxRnti-1:0] mask);
    int unsigned count = 0;
    for (int unsigned r = 0; r < MaxRnti; r++) count += mask[r];
    return count;
  endfunction

  // Decoder algorithm, section OSD, budget
  function automatic longint unsigned attempt_cost(input int unsigned d);
    longint unsigned n = 1 << decode[d].n_log2;
    return 256 + 2 * n + count_ones(decode_mask[d]) * (n + 64) + 512;
  endfunction

  // Cycles counted from the budget's origin, which can lie before cycle 0 and wrap as the
  // block's cycle counter does
  function automatic longint signed elapsed(input int unsigned at);
    return longint'(int'(at - origin));
  endfunction

  // The count steps on the clock edge as the engine's counter does, so the queue and its checker
  // read the same value in every cycle.
  initial eng_osdq_cycle = '0;
  always @(posedge clk) eng_osdq_cycle <= eng_osdq_cycle + 1'b1;

  // SCHEDULER SIDE: RATE RECOVERY
  // In a stall job a request may wait long for its grant, as it does behind the list recoveries
  // of a busy job.
  always @(posedge clk) begin
    sched_osdq_recover_done <= 1'b0;
    if (!rst_n) begin
      osdq_sched_recover_ready <= 1'b0;
      recover_wait = 0;
      stall_left   = 0;
      stall_open   = 1'b0;
    end else begin
      if (recover_wait > 0) begin
        recover_wait--;
        if (recover_wait == 0) sched_osdq_recover_done <= 1'b1;
      end
      if (osdq_sched_recover_valid && osdq_sched_recover_ready)
        recover_wait = 4 + $urandom_range(40);
      if (osdq_sched_recover_valid && !stall_open) begin
        stall_open = 1'b1;
        stall_left = 0;
        if (stall_job && !directed && $urandom_range(1) == 0) stall_left = $urandom_range(3000);
      end
      if (!osdq_sched_recover_valid) stall_open = 1'b0;
      if (stall_left > 0) stall_left--;
      if (stall_left > 0 || cycle < stall_until) osdq_sched_recover_ready <= 1'b0;
      else osdq_sched_recover_ready <= ($urandom_range(2) != 0);
    end
  end

  // OSD ENGINE
  // Each attempt RNTI reports after a random delay, lowest index first, then done. A flush stops
  // the attempt at once.
  always @(posedge clk) begin
    osd_sched_rnti_valid <= 1'b0;
    osd_sched_done_valid <= 1'b0;
    if (!rst_n) begin
      sched_osd_start_ready <= 1'b0;
      osd_busy = 1'b0;
    end else begin
      if (osd_busy && sched_osd_flush_valid) begin
        osd_busy = 1'b0;
      end else if (osd_busy && osd_wait > 0) begin
        osd_wait--;
      end else if (osd_busy && osd_left != '0) begin
        for (int unsigned r = 0; r < MaxRnti; r++) begin
          if (osd_left[r]) begin
            osd_sched_rnti_valid <= 1'b1;
            osd_sched_rnti <= '{
                payload: OsdMaxA'({$urandom, $urandom}),
                score: ScoreW'($urandom_range(70000)),
                rnti_index: RntiIndexW'(r),
                pass: ($urandom_range(1) == 0)
            };
            osd_left[r] = 1'b0;
            break;
          end
        end
        osd_wait = $urandom_range(12);
      end else if (osd_busy) begin
        osd_sched_done_valid <= 1'b1;
        osd_busy = 1'b0;
      end
      if (sched_osd_start_valid && sched_osd_start_ready) begin
        osd_busy = 1'b1;
        osd_left = sched_osd_start.rnti_mask;
        osd_wait = 20 + $urandom_range(100);
      end
      sched_osd_start_ready <= !osd_busy && ($urandom_range(3) != 0);
    end
  end

  // MONITOR
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) recover_pending_q = 1'b0;
    if (rst_n) begin
      if (osdq_sched_recover_valid && current < 0) begin
        for (int unsigned d = 0; d < num_decodes; d++) begin
          if (decode[d].leader == osdq_sched_recover.leader) begin
            current         = d;
            admitted[d]     = 1'b1;
            decided[d]      = 1'b1;
            decide_cycle[d] = cycle;
          end
        end
        if (current < 0) fail("recovery request names no queued decode");
      end
      if (osdq_sched_recover_valid && osdq_sched_recover_ready && current >= 0) begin
        granted[current]     = 1'b1;
        grant_cycle[current] = cycle;
      end
      if (recover_pending_q && !osdq_sched_recover_valid && current >= 0) begin
        withdrawn[current]      = 1'b1;
        withdraw_cycle[current] = cycle;
        current                 = -1;
      end
      recover_pending_q = osdq_sched_recover_valid && !osdq_sched_recover_ready;
      if (sched_osd_start_valid && sched_osd_start_ready) begin
        starts++;
        if (current < 0 || sched_osd_start.rnti_mask != decode_mask[current] ||
            sched_osd_start.entry != decode[current].entry)
          fail("start does not match the admitted decode");
        if (sched_osd_start.rnti != rnti) fail("start carries the wrong RNTI table");
      end
      if (osd_sched_rnti_valid && current >= 0) begin
        passed[current][osd_sched_rnti.rnti_index]  = osd_sched_rnti.pass;
        score[current][osd_sched_rnti.rnti_index]   = osd_sched_rnti.score;
        payload[current][osd_sched_rnti.rnti_index] = osd_sched_rnti.payload;
      end
      if (sched_osd_flush_valid && current >= 0) begin
        flushed[current] = 1'b1;
        current = -1;
      end
      if (osd_sched_done_valid && current >= 0) begin
        finished[current] = 1'b1;
        current = -1;
      end
      if (osdq_rbuf_req_valid) begin
        int unsigned d;
        d = cand_decode[osdq_rbuf_req_index];
        if (!decided[d]) begin
          decided[d]      = 1'b1;
          decide_cycle[d] = cycle;
        end
      end
    end
  end

  // STIMULUS
  task automatic plan_job(input int unsigned job);
    int unsigned c;
    logic [1:0] flags;
    logic rejected;
    num_cand = 1 + $urandom_range(MaxCand - 1);
    unique case (job % 4)
      0: budget = '0;
      1: budget = '1;
      default: budget = 32'(1500 + $urandom_range(9000));
    endcase
    abort_job = (job % 5 == 4);
    stall_job = (job % 3 == 1);
    directed  = 1'b0;
    for (int unsigned r = 0; r < MaxRnti; r++) rnti[r] = 16'(job * 8 + r + 1);
    for (int unsigned i = 0; i < num_cand; i++) begin
      start_record[i]          = '0;
      start_record[i].dci_size = SizeW'(1 + $urandom_range(OsdMaxA - 1));
      start_record[i].al_log2  = AlW'($urandom_range(MaxAlLog2));
      if ($urandom_range(3) == 0) begin
        start_record[i].outcome    = OUTCOME_PASS;
        start_record[i].payload    = PayloadW'({$urandom, $urandom});
        start_record[i].confidence = ConfidenceW'($urandom_range(4095));
        cand_osd_mask[i]           = '0;
      end else begin
        start_record[i].outcome = OUTCOME_FAIL;
        start_record[i].metric  = RecordMetricW'($urandom_range(3000));
        cand_osd_mask[i]        = ($urandom_range(4) == 0) ? '0 : MaxRnti'($urandom);
      end
    end

    // Members of a decode are consecutive here, which the queue does not rely on.
    c = 0;
    num_decodes = 0;
    while (c < num_cand) begin
      int unsigned size;
      size = 1 + $urandom_range(2);
      if (c + size > num_cand) size = num_cand - c;
      decode_first[num_decodes] = c;
      decode_size[num_decodes] = size;
      decode_mask[num_decodes] = '0;
      flags = 2'($urandom_range(2));
      rejected = !flags[0] && ($urandom_range(2) == 0);
      decode[num_decodes] = '{
          soft_sum: '0,
          rejected: rejected,
          escalated: flags[1],
          two_path: flags[0],
          entry: OsdEntryW'(num_decodes % 20),
          rm_mode: rm_mode_e'($urandom_range(2)),
          n_log2: NLog2W'(5 + $urandom_range(4)),
          e: EW'(108 << $urandom_range(4)),
          dci_size: start_record[c].dci_size,
          al_log2: start_record[c].al_log2,
          first_cce: 7'($urandom_range(127)),
          leader: CandW'(c)
      };
      for (int unsigned i = c; i < c + size; i++) begin
        cand_decode[i]            = num_decodes;
        start_record[i].dci_size  = start_record[c].dci_size;
        start_record[i].al_log2   = start_record[c].al_log2;
        start_record[i].two_path  = flags[0];
        start_record[i].escalated = flags[1];
        start_record[i].rejected  = rejected;
        decode_mask[num_decodes] |= cand_osd_mask[i];
      end
      decided[num_decodes] = 1'b0;
      admitted[num_decodes] = 1'b0;
      granted[num_decodes] = 1'b0;
      withdrawn[num_decodes] = 1'b0;
      finished[num_decodes] = 1'b0;
      flushed[num_decodes] = 1'b0;
      passed[num_decodes] = '0;
      num_decodes++;
      c += size;
    end
  endtask

  // One decode of two eligible members at N = 512, with a budget that fits its attempt at the
  // admission. With stall set, the grant of its re-fetch comes too late for the budget.
  task automatic plan_refetch_job(input bit stall);
    num_cand    = 2;
    num_decodes = 1;
    abort_job   = 1'b0;
    stall_job   = stall;
    directed    = 1'b1;
    for (int unsigned r = 0; r < MaxRnti; r++) rnti[r] = 16'(16'hA000 + r);
    for (int unsigned i = 0; i < num_cand; i++) begin
      start_record[i]          = '0;
      start_record[i].outcome  = OUTCOME_FAIL;
      start_record[i].dci_size = SizeW'(40);
      start_record[i].al_log2  = AlW'(2);
      start_record[i].metric   = RecordMetricW'(900 + i);
      start_record[i].rejected = 1'b1;
      cand_osd_mask[i]         = MaxRnti'(i + 1);
      cand_decode[i]           = 0;
    end
    decode[0] = '{
        soft_sum: '0,
        rejected: 1'b1,
        escalated: 1'b0,
        two_path: 1'b0,
        entry: OsdEntryW'(3),
        rm_mode: RM_PUNCTURE,
        n_log2: NLog2W'(9),
        e: EW'(432),
        dci_size: start_record[0].dci_size,
        al_log2: start_record[0].al_log2,
        first_cce: 7'd8,
        leader: CandW'(0)
    };
    decode_first[0] = 0;
    decode_size[0] = num_cand;
    decode_mask[0] = cand_osd_mask[0] | cand_osd_mask[1];
    decided[0] = 1'b0;
    admitted[0] = 1'b0;
    granted[0] = 1'b0;
    withdrawn[0] = 1'b0;
    finished[0] = 1'b0;
    flushed[0] = 1'b0;
    passed[0] = '0;
    budget = 32'(attempt_cost(0) + 150);
  endtask

  task automatic load_records(input bit half);
    for (int unsigned i = 0; i < num_cand; i++) begin
      sched_rbuf_wr_valid  <= 1'b1;
      sched_rbuf_wr_half   <= half;
      sched_rbuf_wr_index  <= CandW'(i);
      sched_rbuf_wr_record <= start_record[i];
      @(posedge clk);
    end
    sched_rbuf_wr_valid <= 1'b0;
  endtask

  // Valid drops only ahead of an idle cycle. Two non-blocking writes of one signal in one time
  // step land in source order in Verilator, so a drop after every member would cancel the next.
  task automatic idle(input int unsigned cycles);
    if (cycles != 0) begin
      sched_osdq_member_valid <= 1'b0;
      repeat (cycles) @(posedge clk);
    end
  endtask

  task automatic send_members();
    for (int unsigned d = 0; d < num_decodes; d++) begin
      if (!directed) idle($urandom_range(9) == 0 ? 400 : $urandom_range(60));
      for (int unsigned i = 0; i < decode_size[d]; i++) begin
        int unsigned index;
        index = decode_first[d] + i;
        sched_osdq_member_valid <= 1'b1;
        sched_osdq_member <= '{
            decode: decode[d],
            osd_mask: cand_osd_mask[index],
            index: CandW'(index),
            last: (i + 1 == decode_size[d])
        };
        @(posedge clk);
        if (i + 1 == decode_size[d]) push_cycle[d] = cycle;
        idle($urandom_range(2));
      end
    end
    sched_osdq_member_valid <= 1'b0;
  endtask

  // CHECKS
  function automatic result_record_t expected_result(input int unsigned index);
    result_record_t record;
    int unsigned d;
    int best;
    logic [MaxRnti-1:0] hits;
    d = cand_decode[index];
    hits = passed[d] & cand_osd_mask[index];
    best = -1;
    for (int unsigned r = 0; r < MaxRnti; r++) begin
      if (hits[r] && (best < 0 || score[d][r] < score[d][best])) best = r;
    end
    if (best < 0) return start_record[index];
    record                = '0;
    record.outcome        = OUTCOME_PASS;
    record.osd            = 1'b1;
    record.payload        = PayloadW'(payload[d][best]);
    record.rnti_index     = RntiIndexW'(best);
    record.rnti_value     = rnti[best];
    record.metric         = (score[d][best] > 65535) ? 16'hFFFF : 16'(score[d][best]);
    record.multiple_match = (count_ones(hits) > 1);
    record.dci_size       = start_record[index].dci_size;
    record.al_log2        = start_record[index].al_log2;
    record.two_path       = start_record[index].two_path;
    record.escalated      = start_record[index].escalated;
    record.rejected       = start_record[index].rejected;
    return record;
  endfunction

  function automatic int unsigned first_eligible(input int unsigned d);
    for (int unsigned i = decode_first[d]; i < decode_first[d] + decode_size[d]; i++) begin
      if (cand_osd_mask[i] != '0) return i;
    end
    return decode_first[d];
  endfunction

  function automatic result_record_t expected_skip(input int unsigned index);
    result_record_t record;
    record             = start_record[index];
    record.osd_skipped = 1'b1;
    return record;
  endfunction

  function automatic result_record_t expected_abort(input int unsigned index);
    result_record_t record;
    record          = '0;
    record.outcome  = OUTCOME_ABORTED;
    record.dci_size = start_record[index].dci_size;
    record.al_log2  = start_record[index].al_log2;
    return record;
  endfunction

  task automatic check_job(input int unsigned job, input bit half);
    result_record_t seen[MaxCand];
    int unsigned expected_passes;
    int unsigned previous;

    for (int unsigned i = 0; i < num_cand; i++) begin
      wr_rbuf_rd_valid <= 1'b1;
      wr_rbuf_rd_half  <= half;
      wr_rbuf_rd_index <= CandW'(i);
      @(posedge clk);
      wr_rbuf_rd_valid <= 1'b0;
      @(posedge clk);
      seen[i] = result_record_t'(rbuf_wr_rd_data);
    end

    expected_passes = 0;
    previous = job_cycle;
    for (int unsigned d = 0; d < num_decodes; d++) begin
      string action;
      if (decode_mask[d] == '0) begin
        if (decided[d]) fail($sformatf("job %0d decode %0d is not eligible but was taken", job, d));
        action = "none";
      end else if (!decided[d]) begin
        fail($sformatf("job %0d decode %0d was never decided", job, d));
        action = "none";
      end else if (admitted[d]) begin
        longint signed window;
        window = elapsed(push_cycle[d] > previous ? push_cycle[d] : previous);
        if (!abort_job && window - longint'(Slack) + longint'(attempt_cost(d)) > longint'(budget))
          fail($sformatf(
               "job %0d decode %0d admitted with cost %0d after %0d of %0d",
               job,
               d,
               attempt_cost(
                   d
               ),
               window,
               budget
               ));
        if (granted[d] && elapsed(
                grant_cycle[d]
            ) - longint'(Slack) + longint'(attempt_cost(
                d
            )) > longint'(budget))
          fail($sformatf(
               "job %0d decode %0d re-fetched with cost %0d after %0d of %0d",
               job,
               d,
               attempt_cost(
                   d
               ),
               elapsed(
                   grant_cycle[d]
               ),
               budget
               ));
        if (withdrawn[d] && elapsed(
                withdraw_cycle[d]
            ) + longint'(Slack) + longint'(attempt_cost(
                d
            )) <= longint'(budget))
          fail($sformatf(
               "job %0d decode %0d withdrawn with cost %0d after %0d of %0d",
               job,
               d,
               attempt_cost(
                   d
               ),
               elapsed(
                   withdraw_cycle[d]
               ),
               budget
               ));
        if (flushed[d]) action = "abort";
        else if (finished[d]) action = "result";
        else if (withdrawn[d] && !granted[d]) begin
          total_withdrawn++;
          if (abort_job && seen[first_eligible(d)].outcome == OUTCOME_ABORTED) action = "abort";
          else action = "skip";
        end else begin
          fail($sformatf("job %0d decode %0d started and never ended", job, d));
          action = "none";
        end
      end else if (abort_job && seen[first_eligible(d)].outcome == OUTCOME_ABORTED) begin
        action = "abort";
      end else begin
        if (!abort_job && elapsed(
                decide_cycle[d]
            ) + longint'(Slack) + longint'(attempt_cost(
                d
            )) <= longint'(budget))
          fail($sformatf(
               "job %0d decode %0d skipped with cost %0d after %0d of %0d",
               job,
               d,
               attempt_cost(
                   d
               ),
               elapsed(
                   decide_cycle[d]
               ),
               budget
               ));
        action = "skip";
      end
      if (decided[d]) previous = decide_cycle[d];
      if (action == "result") total_attempts++;
      if (action == "skip") total_skips++;
      if (action == "abort") total_aborted++;

      for (int unsigned i = decode_first[d]; i < decode_first[d] + decode_size[d]; i++) begin
        result_record_t expected;
        expected = start_record[i];
        if (cand_osd_mask[i] != '0) begin
          if (action == "result") expected = expected_result(i);
          else if (action == "skip") expected = expected_skip(i);
          else if (action == "abort") expected = expected_abort(i);
        end
        if (expected.osd) expected_passes++;
        if (seen[i] !== expected)
          fail($sformatf(
               "job %0d record %0d (%s): got outcome %0d osd %0b skipped %0b rnti %0d \
metric %0d, expected outcome %0d osd %0b skipped %0b rnti %0d metric %0d",
               job,
               i,
               action,
               seen[i].outcome,
               seen[i].osd,
               seen[i].osd_skipped,
               seen[i].rnti_index,
               seen[i].metric,
               expected.outcome,
               expected.osd,
               expected.osd_skipped,
               expected.rnti_index,
               expected.metric
               ));
      end
    end
    total_passes += expected_passes;
    if (osdq_sched_attempts != 8'(starts))
      fail($sformatf("job %0d: %0d attempts counted, %0d started", job, osdq_sched_attempts, starts
           ));
    if (osdq_sched_passes != 8'(expected_passes))
      fail($sformatf(
           "job %0d: %0d passes counted, expected %0d", job, osdq_sched_passes, expected_passes));
  endtask

  task automatic run_job(input int unsigned job);
    bit half;
    int unsigned quiet;
    int unsigned waited;
    half = job[0];
    if (!directed) plan_job(job);
    load_records(half);
    starts  = 0;
    current = -1;
    sched_osdq_job_valid <= 1'b1;
    // The origin lies up to a stream's length before the hand-off.
    origin = directed ? cycle : cycle - $urandom_range(1000);
    stall_until = (directed && stall_job) ? cycle + StallCycles : 0;
    sched_osdq_job <= '{
        pbch: 1'b0,
        rnti: rnti,
        cycle_budget: budget,
        origin: CycleW'(origin),
        parity: half
    };
    @(posedge clk);
    sched_osdq_job_valid <= 1'b0;
    job_cycle = cycle;
    fork
      begin
        if (abort_job) begin
          repeat (50 + $urandom_range(3000)) @(posedge clk);
          sched_osdq_abort <= 1'b1;
        end
      end
    join_none
    // A reset in mid-job loses the job. The queue must come out of it idle and serve the next
    // job's hand-off in the first cycle after the release.
    if (!directed && job % 7 == 6) begin
      fork
        send_members();
        repeat (100 + $urandom_range(4000)) @(posedge clk);
      join_any
      disable fork;
      sched_osdq_member_valid <= 1'b0;
      sched_osdq_abort        <= 1'b0;
      rst_n                   <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      if (!osdq_sched_idle || osdq_sched_attempts != '0 || osdq_sched_passes != '0)
        fail($sformatf("job %0d: the queue is not idle and clear after the reset", job));
      total_resets++;
      return;
    end
    send_members();
    // The first idle cycle after the last member must be final, because the scheduler leaves
    // the job on it.
    waited = 0;
    while (!osdq_sched_idle) begin
      @(posedge clk);
      waited++;
      if (waited > Watchdog) $fatal(1, "tb_osd_queue: job %0d never went idle", job);
    end
    for (quiet = 0; quiet < 40; quiet++) begin
      @(posedge clk);
      if (!osdq_sched_idle || osdq_rbuf_req_valid || osdq_sched_recover_valid)
        fail($sformatf("job %0d: the queue worked after it reported idle", job));
    end
    disable fork;
    check_job(job, half);
    if (directed && stall_job && !(withdrawn[0] && !granted[0] && starts == 0))
      fail($sformatf("job %0d: the re-fetch waited past the budget but was not withdrawn", job));
    if (directed && !stall_job && !(granted[0] && finished[0]))
      fail($sformatf("job %0d: the attempt fits at its grant but did not run", job));
    sched_osdq_abort <= 1'b0;
    @(posedge clk);
  endtask

  initial begin
    errors                  = 0;
    cycle                   = 0;
    total_attempts          = 0;
    total_skips             = 0;
    total_passes            = 0;
    total_aborted           = 0;
    total_resets            = 0;
    total_withdrawn         = 0;
    stall_until             = 0;
    current                 = -1;
    rst_n                   = 1'b0;
    sched_osdq_job_valid    = 1'b0;
    sched_osdq_abort        = 1'b0;
    sched_osdq_member_valid = 1'b0;
    sched_rbuf_wr_valid     = 1'b0;
    wr_rbuf_rd_valid        = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    directed = 1'b0;
    for (int unsigned job = 0; job < Jobs; job++) run_job(job);

    // Directed pair, the re-fetch granted at once and after a long wait
    plan_refetch_job(1'b0);
    run_job(Jobs);
    plan_refetch_job(1'b1);
    run_job(Jobs + 1);
    directed = 1'b0;
    $display("tb_osd_queue: %0d jobs, %0d attempts, %0d skipped (%0d withdrawn), %0d aborted, %s",
             Jobs + 2, total_attempts, total_skips, total_withdrawn, total_aborted,
             $sformatf("%0d OSD passes, %0d resets", total_passes, total_resets));
    if (total_attempts == 0 || total_skips == 0 || total_aborted == 0 || total_passes == 0 ||
        total_resets == 0 || total_withdrawn < 2)
      fail("a kind of decision was never seen");
    if (errors != 0) $fatal(1, "tb_osd_queue: %0d errors", errors);
    $display("1 passed, 0 failed");
    $finish;
  end

endmodule
