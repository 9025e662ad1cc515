// Unit bench for the CORESET soft buffer against a behavioural model of the stream binding rules.
module tb_soft_buffer;
  import rwb_pkg::*;

  localparam int unsigned MaxValues = MaxCce * ValuesPerCce;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned CycleLimit = 2000000;
  localparam int unsigned ErrorLimit = 50;

  typedef struct {
    bit                   tuser;
    bit                   tlast;
    logic [OccasionW-1:0] number;  // occasion number on a first beat, noise on the others
    logic [127:0]         data;
    int unsigned          gap;
    bit                   abort;   // abort in the cycle this beat is first offered
  } beat_t;

  typedef struct {
    int unsigned num_cce;
    bit          malformed;
    int unsigned occasion;
    bit          aborted;    // bound as an aborted job, as after a read in flight at an abort
  } job_t;

  typedef struct {
    int unsigned num_cce;
    bit          malformed;
    bit          bank;
    int unsigned occasion;
    bit          aborted;
  } held_t;

  typedef struct {
    bit            bank;
    stream_flags_t flags;
    int unsigned   cce;
  } done_t;

  typedef struct {
    bit          bank;
    bit          timed;  // start from a port beat, so the report cycle is known
    int unsigned cycle;
  } first_t;

  typedef struct {
    logic [SoftWordW-1:0] data;
    bit                   last;
  } rr_beat_t;

  typedef struct {
    int unsigned first_cce;
    int unsigned al_log2;
  } candidate_t;

  typedef enum int {
    DROP_NONE,
    DROP_TO_TUSER,
    DROP_TO_TLAST
  } drop_e;

  logic                         clk;
  logic                         rst_n;
  cfg_t                         regs_cfg;
  logic         [        127:0] s_axis_tdata;
  logic                         s_axis_tvalid;
  logic                         s_axis_tready;
  logic                         s_axis_tlast;
  logic         [  OccasionW:0] s_axis_tuser;
  logic                         eng_sbuf_bind_valid;
  logic                         eng_sbuf_bind_ready;
  bind_t                        eng_sbuf_bind;
  logic                         eng_sbuf_bind_aborted;
  logic                         eng_sbuf_abort;
  logic                         sbuf_eng_done_valid;
  stream_done_t                 sbuf_eng_done;
  logic                         sbuf_eng_first_valid;
  logic                         sbuf_eng_first_bank;
  logic                         sched_sbuf_gather_valid;
  logic                         sched_sbuf_gather_ready;
  gather_req_t                  sched_sbuf_gather;
  logic                         sbuf_rr_valid;
  logic                         sbuf_rr_ready;
  logic         [SoftWordW-1:0] sbuf_rr_data;
  logic                         sbuf_rr_last;

  // DUT
  rwb_soft_buffer u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_cfg               (regs_cfg),
      .s_axis_tdata           (s_axis_tdata),
      .s_axis_tvalid          (s_axis_tvalid),
      .s_axis_tready          (s_axis_tready),
      .s_axis_tlast           (s_axis_tlast),
      .s_axis_tuser           (s_axis_tuser),
      .eng_sbuf_bind_valid    (eng_sbuf_bind_valid),
      .eng_sbuf_bind_ready    (eng_sbuf_bind_ready),
      .eng_sbuf_bind          (eng_sbuf_bind),
      .eng_sbuf_bind_aborted  (eng_sbuf_bind_aborted),
      .eng_sbuf_abort         (eng_sbuf_abort),
      .sbuf_eng_done_valid    (sbuf_eng_done_valid),
      .sbuf_eng_done          (sbuf_eng_done),
      .sbuf_eng_first_valid   (sbuf_eng_first_valid),
      .sbuf_eng_first_bank    (sbuf_eng_first_bank),
      .sched_sbuf_gather_valid(sched_sbuf_gather_valid),
      .sched_sbuf_gather_ready(sched_sbuf_gather_ready),
      .sched_sbuf_gather      (sched_sbuf_gather),
      .sbuf_rr_valid          (sbuf_rr_valid),
      .sbuf_rr_ready          (sbuf_rr_ready),
      .sbuf_rr_data           (sbuf_rr_data),
      .sbuf_rr_last           (sbuf_rr_last)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1.1765 clk = !clk;
  end

  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= ErrorLimit) $fatal(1, "tb_soft_buffer: stopped after %0d errors", errors);
  endfunction

  always @(posedge clk) begin
    if (cycle >= CycleLimit) $fatal(1, "tb_soft_buffer: no end after %0d cycles", cycle);
  end

  function automatic stream_flags_t make_flags(input bit underrun, input bit timeout,
                                               input bit overrun, input bit sync);
    stream_flags_t flags;
    flags.underrun = underrun;
    flags.timeout = timeout;
    flags.overrun = overrun;
    flags.sync = sync;
    return flags;
  endfunction

  function automatic int unsigned occasion_beats(input int unsigned num_cce);
    return (ValuesPerCce * num_cce + Lanes - 1) / Lanes;
  endfunction

  function automatic int unsigned cces_in(input int unsigned beats);
    return (Lanes * beats) / ValuesPerCce;
  endfunction

  // SETTINGS
  int unsigned stream_stall;  // percent of cycles the source holds a beat back
  int unsigned bind_stall;
  int unsigned gather_stall;
  int unsigned rr_stall;
  int unsigned timeout_cycles;

  always_comb begin
    regs_cfg = '0;
    regs_cfg.stream_timeout = TimeoutW'(timeout_cycles);
  end

  // STREAM SOURCE
  // The source stands for the demapper and is not reset with the block.
  beat_t       plan         [$];
  int unsigned gap_left;
  bit          gap_loaded;
  int unsigned source_beats;

  function automatic logic [127:0] random_data();
    logic [127:0] data;
    for (int word = 0; word < 4; word++) data[32*word+:32] = $urandom();
    return data;
  endfunction

  function automatic void add_beats(input int unsigned count, input bit first_user,
                                    input bit last_at_end, input int unsigned gap_index = '1,
                                    input int unsigned gap = 0, input int unsigned number = 0);
    beat_t beat;
    for (int unsigned index = 0; index < count; index++) begin
      beat.tuser = first_user && (index == 0);
      beat.tlast = last_at_end && (index == count - 1);
      beat.number = beat.tuser ? OccasionW'(number) : OccasionW'($urandom());
      beat.data = random_data();
      beat.gap = (index == gap_index) ? gap : 0;
      beat.abort = 1'b0;
      plan.push_back(beat);
    end
  endfunction

  function automatic void add_occasion(input int unsigned num_cce, input int unsigned number = 0);
    add_beats(occasion_beats(num_cce), 1'b1, 1'b1, '1, 0, number);
  endfunction

  logic engine_abort;
  logic source_abort;

  assign eng_sbuf_abort = engine_abort || source_abort;

  initial begin
    source_abort  = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tuser  = '0;
    s_axis_tlast  = 1'b0;
    gap_loaded    = 1'b0;
    source_beats  = 0;
  end

  always @(posedge clk) begin
    if (s_axis_tvalid && s_axis_tready) begin
      void'(plan.pop_front());
      source_beats++;
      gap_loaded = 1'b0;
    end
    source_abort <= 1'b0;
    if (!s_axis_tvalid || s_axis_tready) begin
      s_axis_tvalid <= 1'b0;
      if (plan.size() > 0 && !gap_loaded) begin
        gap_left   = plan[0].gap;
        gap_loaded = 1'b1;
      end
      if (plan.size() > 0 && gap_left > 0) begin
        gap_left--;
      end else if (plan.size() > 0 && $urandom_range(99) >= stream_stall) begin
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= plan[0].data;
        s_axis_tuser  <= {plan[0].number, plan[0].tuser};
        s_axis_tlast  <= plan[0].tlast;
        source_abort  <= plan[0].abort && rst_n;
      end
    end
  end

  // ENGINE
  // Jobs are bound in order with alternating banks, and a bank is bound again only after its
  // gathers are finished. As in the job engine, a bind still offered after an abort is marked.
  job_t        jobs            [$];
  bit          bank_busy       [2];
  bit          parity;
  int unsigned binds_made;
  bit          abort_request;
  bit          abort_with_bind;

  initial begin
    eng_sbuf_bind_valid   = 1'b0;
    eng_sbuf_bind         = '0;
    eng_sbuf_bind_aborted = 1'b0;
    engine_abort          = 1'b0;
    abort_request         = 1'b0;
    abort_with_bind       = 1'b0;
    binds_made            = 0;
  end

  always @(posedge clk) begin
    bit free;
    if (!rst_n) begin
      eng_sbuf_bind_valid <= 1'b0;
      engine_abort        <= 1'b0;
      parity = 1'b0;
      bank_busy = '{1'b0, 1'b0};
      jobs.delete();
      abort_request = 1'b0;
    end else begin
      free = !eng_sbuf_bind_valid;
      if (eng_sbuf_bind_valid && eng_sbuf_bind_ready) begin
        binds_made++;
        bank_busy[parity] = 1'b1;
        parity = !parity;
        free = 1'b1;
      end else if (eng_sbuf_bind_valid && eng_sbuf_abort) begin
        eng_sbuf_bind_aborted <= 1'b1;
      end
      engine_abort <= 1'b0;
      if (abort_with_bind) begin
        // Present a bind and an abort together while ready is already high.
        if (free && eng_sbuf_bind_ready && jobs.size() > 0 && !bank_busy[parity]) begin
          eng_sbuf_bind_valid <= 1'b1;
          eng_sbuf_bind.malformed <= jobs[0].malformed;
          eng_sbuf_bind.num_cce <= CceW'(jobs[0].num_cce);
          eng_sbuf_bind.bank <= parity;
          eng_sbuf_bind.occasion <= OccasionW'(jobs[0].occasion);
          eng_sbuf_bind_aborted <= jobs[0].aborted;
          void'(jobs.pop_front());
          engine_abort <= 1'b1;
          abort_with_bind = 1'b0;
        end else if (free) begin
          eng_sbuf_bind_valid <= 1'b0;
        end
      end else if (free) begin
        eng_sbuf_bind_valid <= 1'b0;
        if (jobs.size() > 0 && !bank_busy[parity] && $urandom_range(99) >= bind_stall) begin
          eng_sbuf_bind_valid <= 1'b1;
          eng_sbuf_bind.malformed <= jobs[0].malformed;
          eng_sbuf_bind.num_cce <= CceW'(jobs[0].num_cce);
          eng_sbuf_bind.bank <= parity;
          eng_sbuf_bind.occasion <= OccasionW'(jobs[0].occasion);
          eng_sbuf_bind_aborted <= jobs[0].aborted;
          void'(jobs.pop_front());
        end
      end
      if (abort_request) begin
        engine_abort <= 1'b1;
        abort_request = 1'b0;
      end
    end
  end

  // MODEL
  // Applies the stream binding table to the handshakes seen at the ports, one cycle at a time.
  held_t                   model_binds          [$];
  bit                      model_started;
  int unsigned             model_beats;
  bit                      model_sync;
  drop_e                   model_drop;
  bit                      model_kept;
  bit                      model_kept_last;
  int unsigned             model_kept_number;
  logic        [    127:0] model_kept_data;
  int unsigned             model_idle;
  bit                      model_avail;
  bit                      model_avail_previous;
  done_t                   model_expected       [$];
  first_t                  first_expected       [$];
  logic        [SoftW-1:0] model_bank           [2] [MaxValues];

  function automatic void model_reset();
    model_binds.delete();
    model_expected.delete();
    first_expected.delete();
    model_started = 1'b0;
    model_beats = 0;
    model_sync = 1'b0;
    model_drop = DROP_TO_TUSER;
    model_kept = 1'b0;
    model_idle = 0;
    model_avail = 1'b0;
    model_avail_previous = 1'b0;
  endfunction

  function automatic void expect_first(input bit bank, input bit timed);
    first_t first;
    first.bank  = bank;
    first.timed = timed;
    first.cycle = cycle + 1;
    first_expected.push_back(first);
  endfunction

  function automatic void model_end(input stream_flags_t flags, input int unsigned cce);
    done_t done;
    if (!model_started) expect_first(model_binds[0].bank, 1'b0);
    done.bank  = model_binds[0].bank;
    done.flags = flags;
    done.cce   = cce;
    if (model_binds[0].malformed) begin
      done.flags = '0;
      done.cce   = 0;
    end else begin
      done.flags.sync = flags.sync || model_sync;
    end
    model_expected.push_back(done);
    void'(model_binds.pop_front());
    model_started = 1'b0;
    model_beats = 0;
    model_sync = 1'b0;
    model_idle = 0;
  endfunction

  // A marked bind takes no beat and reports done as soon as it is at the head.
  function automatic void model_drain_marked();
    done_t done;
    while (model_binds.size() > 0 && model_binds[0].aborted) begin
      expect_first(model_binds[0].bank, 1'b0);
      done.bank  = model_binds[0].bank;
      done.flags = '0;
      done.cce   = 0;
      model_expected.push_back(done);
      void'(model_binds.pop_front());
    end
  endfunction

  function automatic void model_keep(input bit tlast, input logic [127:0] data,
                                     input int unsigned number);
    model_kept = 1'b1;
    model_kept_last = tlast;
    model_kept_data = data;
    model_kept_number = number;
  endfunction

  function automatic void model_beat(input bit tuser, input bit tlast, input logic [127:0] data,
                                     input int unsigned number, input bit kept = 1'b0);
    held_t       head;
    int unsigned expected;
    int unsigned distance;
    head = model_binds[0];
    if (!model_started) begin
      if (!tuser) begin
        if (model_drop == DROP_NONE && !head.malformed) model_sync = 1'b1;
        if (model_drop == DROP_TO_TLAST && tlast) model_drop = DROP_NONE;
        return;
      end
      distance = (number - head.occasion) % 256;
      if (distance >= 128) begin
        model_drop = tlast ? DROP_NONE : DROP_TO_TLAST;
        return;
      end
      if (distance != 0) begin
        model_end(make_flags(1'b1, 1'b0, 1'b0, 1'b0), 0);
        model_keep(tlast, data, number);
        return;
      end
      expect_first(head.bank, !kept);
      model_started = 1'b1;
      model_drop = DROP_NONE;
    end else if (tuser) begin
      model_end(make_flags(1'b1, 1'b0, 1'b0, 1'b1), cces_in(model_beats));
      model_keep(tlast, data, number);
      return;
    end

    if (!head.malformed) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (Lanes * model_beats + lane < ValuesPerCce * head.num_cce) begin
          model_bank[head.bank][Lanes*model_beats+lane] = data[8*lane+:SoftW];
        end
      end
    end
    model_beats++;
    model_idle = 0;

    if (head.malformed) begin
      if (tlast) model_end('0, 0);
    end else begin
      expected = occasion_beats(head.num_cce);
      if (model_beats == expected) begin
        model_end(make_flags(1'b0, 1'b0, !tlast, 1'b0), head.num_cce);
        if (!tlast) model_drop = DROP_TO_TLAST;
      end else if (tlast) begin
        model_end(make_flags(1'b1, 1'b0, 1'b0, 1'b0), cces_in(model_beats));
      end
    end
  endfunction

  always @(posedge clk) begin
    bit    port_beat;
    bit    bind_push;
    held_t pushed;
    done_t done;
    if (!rst_n) begin
      model_reset();
    end else begin
      port_beat = s_axis_tvalid && s_axis_tready;
      bind_push = eng_sbuf_bind_valid && eng_sbuf_bind_ready;
      pushed.num_cce = int'(eng_sbuf_bind.num_cce);
      pushed.malformed = eng_sbuf_bind.malformed;
      pushed.bank = eng_sbuf_bind.bank;
      pushed.occasion = int'(eng_sbuf_bind.occasion);
      pushed.aborted = eng_sbuf_bind_aborted;

      if (s_axis_tready && !model_avail) fail("tready high with no bind waiting");
      if (s_axis_tready && eng_sbuf_abort) fail("tready high in the abort cycle");
      if (!s_axis_tready && model_avail && model_avail_previous && !eng_sbuf_abort) begin
        fail("tready low with a bind waiting");
      end

      if (eng_sbuf_abort) begin
        for (int index = 0; index < model_binds.size(); index++) begin
          if (index != 0 || !model_started) expect_first(model_binds[index].bank, 1'b0);
          done.bank = model_binds[index].bank;
          done.flags = '0;
          done.cce = (index == 0 && model_started && !model_binds[0].malformed) ?
              cces_in(model_beats) : 0;
          model_expected.push_back(done);
        end
        if (bind_push) begin
          expect_first(pushed.bank, 1'b0);
          done.bank  = pushed.bank;
          done.flags = '0;
          done.cce   = 0;
          model_expected.push_back(done);
        end
        model_binds.delete();
        model_started = 1'b0;
        model_beats = 0;
        model_sync = 1'b0;
        model_idle = 0;
        model_drop = DROP_TO_TUSER;
      end else begin
        if (model_kept && model_binds.size() > 0) begin
          model_kept = 1'b0;
          model_beat(1'b1, model_kept_last, model_kept_data, model_kept_number, 1'b1);
        end else if (port_beat) begin
          if (model_binds.size() == 0) fail("beat taken with no bind");
          else
            model_beat(s_axis_tuser[0], s_axis_tlast, s_axis_tdata,
                       int'(s_axis_tuser[OccasionW:1]));
        end else if (model_started && timeout_cycles != 0) begin
          model_idle++;
          if (model_idle >= timeout_cycles) begin
            model_end(make_flags(1'b1, 1'b1, 1'b0, 1'b0), cces_in(model_beats));
            model_drop = DROP_TO_TUSER;
          end
        end
        if (bind_push) model_binds.push_back(pushed);
        model_drain_marked();
      end

      model_avail_previous = model_avail;
      model_avail = (model_binds.size() > 0) && !model_kept;
    end
  end

  // DONE CHECK
  typedef struct {
    bit          bank;
    int unsigned cce;
  } gather_job_t;

  done_t       done_log   [$];
  gather_job_t gather_jobs[$];
  int unsigned dones_seen;

  initial dones_seen = 0;

  always @(posedge clk) begin
    done_t       expected;
    gather_job_t gather_job;
    if (!rst_n) begin
      gather_jobs.delete();
    end else if (sbuf_eng_done_valid) begin
      dones_seen++;
      done_log.push_back('{sbuf_eng_done.bank, sbuf_eng_done.flags, int'(sbuf_eng_done.cce_arrived)
                         });
      if (model_expected.size() == 0) begin
        fail("done with none expected");
      end else begin
        expected = model_expected.pop_front();
        if (sbuf_eng_done.bank != expected.bank || sbuf_eng_done.flags != expected.flags ||
            sbuf_eng_done.cce_arrived != CceW'(expected.cce)) begin
          fail($sformatf(
               "done bank %0d flags %b cce %0d, model bank %0d flags %b cce %0d",
               sbuf_eng_done.bank,
               sbuf_eng_done.flags,
               sbuf_eng_done.cce_arrived,
               expected.bank,
               expected.flags,
               expected.cce
               ));
        end
        gather_job.bank = expected.bank;
        gather_job.cce  = expected.cce;
        gather_jobs.push_back(gather_job);
      end
    end
  end

  // FIRST BEAT CHECK
  int unsigned firsts_seen;

  initial firsts_seen = 0;

  always @(posedge clk) begin
    first_t expected;
    if (rst_n && sbuf_eng_first_valid) begin
      firsts_seen++;
      if (first_expected.size() == 0) begin
        fail("first-beat report with none expected");
      end else begin
        expected = first_expected.pop_front();
        if (sbuf_eng_first_bank != expected.bank || (expected.timed && cycle != expected.cycle)) begin
          fail($sformatf(
               "first-beat report bank %0d, model bank %0d at cycle %0d",
               sbuf_eng_first_bank,
               expected.bank,
               expected.timed ? expected.cycle : cycle
               ));
        end
      end
    end
  end

  // SCHEDULER
  // Gathers candidates from each finished bank and frees the bank once every beat is back.
  candidate_t  gather_list    [$];
  candidate_t  requests       [$];
  rr_beat_t    rr_expected    [$];
  bit          gather_active;
  bit          gather_bank;
  int unsigned gathers_done;
  int unsigned random_gathers;

  initial begin
    sched_sbuf_gather_valid = 1'b0;
    sched_sbuf_gather       = '0;
    gather_active           = 1'b0;
    gathers_done            = 0;
    random_gathers          = 3;
  end

  function automatic void expect_gather(input bit bank, input candidate_t candidate);
    int unsigned values;
    int unsigned beats;
    rr_beat_t    beat;
    values = ValuesPerCce << candidate.al_log2;
    beats  = (values + Lanes - 1) / Lanes;
    for (int unsigned index = 0; index < beats; index++) begin
      beat.data = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (Lanes * index + lane < values) begin
          beat.data[SoftW*lane+:SoftW] =
              model_bank[bank][ValuesPerCce*candidate.first_cce+Lanes*index+lane];
        end
      end
      beat.last = (index == beats - 1);
      rr_expected.push_back(beat);
    end
  endfunction

  always @(posedge clk) begin
    gather_job_t job;
    candidate_t  candidate;
    int unsigned level_max;
    bit          free;
    if (!rst_n) begin
      sched_sbuf_gather_valid <= 1'b0;
      gather_active = 1'b0;
      requests.delete();
    end else begin
      free = !sched_sbuf_gather_valid;
      if (sched_sbuf_gather_valid && sched_sbuf_gather_ready) begin
        candidate.first_cce = int'(sched_sbuf_gather.first_cce);
        candidate.al_log2   = int'(sched_sbuf_gather.al_log2);
        expect_gather(sched_sbuf_gather.bank, candidate);
        gathers_done++;
        free = 1'b1;
      end
      if (free) sched_sbuf_gather_valid <= 1'b0;

      if (!gather_active && gather_jobs.size() > 0) begin
        job = gather_jobs.pop_front();
        gather_active = 1'b1;
        gather_bank = job.bank;
        if (gather_list.size() > 0) begin
          while (gather_list.size() > 0) requests.push_back(gather_list.pop_front());
        end else if (job.cce > 0) begin
          for (int unsigned index = 0; index < random_gathers; index++) begin
            level_max = 0;
            while (level_max < MaxAlLog2 && (2 << level_max) <= job.cce) level_max++;
            candidate.al_log2   = $urandom_range(level_max);
            candidate.first_cce = $urandom_range(job.cce - (1 << candidate.al_log2));
            requests.push_back(candidate);
          end
        end
      end

      if (gather_active && free && requests.size() > 0 && $urandom_range(99) >= gather_stall) begin
        candidate = requests.pop_front();
        sched_sbuf_gather_valid <= 1'b1;
        sched_sbuf_gather.bank <= gather_bank;
        sched_sbuf_gather.first_cce <= 7'(candidate.first_cce);
        sched_sbuf_gather.al_log2 <= AlW'(candidate.al_log2);
      end else if (gather_active && free && requests.size() == 0 && rr_expected.size() == 0) begin
        bank_busy[gather_bank] = 1'b0;
        gather_active = 1'b0;
      end
    end
  end

  // GATHER OUTPUT CHECK
  // With no backpressure the beats of one candidate must come on consecutive cycles.
  int unsigned rr_beats;
  int unsigned rr_gaps;
  bit          rr_inside;
  int unsigned rr_last_cycle;
  bit          rr_all_ready;

  initial begin
    sbuf_rr_ready = 1'b0;
    rr_beats      = 0;
    rr_gaps       = 0;
    rr_inside     = 1'b0;
  end

  always @(posedge clk) begin
    rr_beat_t expected;
    if (!rst_n) begin
      sbuf_rr_ready <= 1'b0;
      rr_expected.delete();
      rr_inside = 1'b0;
    end else begin
      if (sbuf_rr_valid && sbuf_rr_ready) begin
        rr_beats++;
        if (rr_expected.size() == 0) begin
          fail("gather beat with none expected");
        end else begin
          expected = rr_expected.pop_front();
          if (sbuf_rr_data !== expected.data || sbuf_rr_last !== expected.last) begin
            fail($sformatf(
                 "gather beat %h last %0d, expected %h last %0d",
                 sbuf_rr_data,
                 sbuf_rr_last,
                 expected.data,
                 expected.last
                 ));
          end
        end
        if (rr_inside && rr_all_ready && cycle != rr_last_cycle + 1) rr_gaps++;
        rr_inside = !sbuf_rr_last;
        rr_last_cycle = cycle;
      end
      rr_all_ready = (rr_stall == 0);
      sbuf_rr_ready <= (rr_stall == 0) || ($urandom_range(99) >= rr_stall);
    end
  end

  // SCENARIO HELPERS
  int unsigned passed;
  int unsigned failed;

  task automatic judge(input string name, input bit ok);
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $error("FAIL %s", name);
    end
  endtask

  task automatic add_job(input int unsigned num_cce, input bit malformed = 1'b0,
                         input int unsigned occasion = 0, input bit aborted = 1'b0);
    job_t job;
    job.num_cce   = num_cce;
    job.malformed = malformed;
    job.occasion  = occasion;
    job.aborted   = aborted;
    jobs.push_back(job);
  endtask

  task automatic abort();
    abort_request = 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  task automatic wait_stream_idle();
    int unsigned waited;
    waited = 0;
    while (plan.size() > 0 && waited < Watchdog) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= Watchdog) fail("stream plan not consumed");
  endtask

  task automatic wait_dones(input int unsigned count);
    int unsigned waited;
    waited = 0;
    while (dones_seen < count && waited < Watchdog) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= Watchdog) fail($sformatf("only %0d of %0d dones", dones_seen, count));
  endtask

  // Waits until the stream is consumed, every bind has reported done and every gather is back.
  task automatic wait_settled();
    int unsigned waited;
    waited = 0;
    while ((plan.size() > 0 || jobs.size() > 0 || binds_made != dones_seen ||
            eng_sbuf_bind_valid || gather_jobs.size() > 0 || gather_active ||
            rr_expected.size() > 0) && waited < Watchdog) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    if (waited >= Watchdog) fail("scenario did not settle");
  endtask

  task automatic clear_log();
    done_log.delete();
  endtask

  function automatic bit log_matches(input done_t expected[$]);
    if (done_log.size() != expected.size()) begin
      $display("done log has %0d entries, expected %0d", done_log.size(), expected.size());
      return 1'b0;
    end
    foreach (expected[index]) begin
      if (done_log[index].flags != expected[index].flags ||
          done_log[index].cce != expected[index].cce) begin
        $display("done %0d: flags %b cce %0d, expected flags %b cce %0d", index,
                 done_log[index].flags, done_log[index].cce, expected[index].flags,
                 expected[index].cce);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic done_t done_of(input stream_flags_t flags, input int unsigned cce);
    done_t done;
    done.bank  = 1'b0;
    done.flags = flags;
    done.cce   = cce;
    return done;
  endfunction

  task automatic reset_block(input int unsigned cycles);
    #0.5 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.3 rst_n = 1'b1;
  endtask

  // Clean drop state: one good occasion ends any drop mode left by the previous scenario.
  task automatic resync();
    add_job(1);
    add_occasion(1);
    wait_settled();
    clear_log();
  endtask

  localparam stream_flags_t FlagsNone = '0;

  // SCENARIOS
  task automatic run_clean();
    int unsigned start_errors;
    done_t       expected     [$];
    int unsigned sizes        [6] = '{1, 2, 3, 5, 128, 64};
    start_errors = errors;
    clear_log();
    foreach (sizes[index]) begin
      add_job(sizes[index]);
      add_occasion(sizes[index]);
      expected.push_back(done_of(FlagsNone, sizes[index]));
    end
    wait_settled();
    judge("complete occasions", errors == start_errors && log_matches(expected));
  endtask

  task automatic run_early_tlast();
    int unsigned start_errors;
    done_t       expected     [$];
    start_errors = errors;
    clear_log();
    add_job(10);
    add_beats(20, 1'b1, 1'b1);
    add_job(4);
    add_occasion(4);
    expected.push_back(done_of(make_flags(1'b1, 1'b0, 1'b0, 1'b0), cces_in(20)));
    expected.push_back(done_of(FlagsNone, 4));
    wait_settled();
    judge("early tlast gives UNDERRUN", errors == start_errors && log_matches(expected));
  endtask

  task automatic run_tuser_inside();
    int unsigned start_errors;
    done_t       expected     [$];
    start_errors = errors;
    clear_log();
    add_job(8);
    add_job(2);
    add_beats(30, 1'b1, 1'b0);
    add_occasion(2);
    expected.push_back(done_of(make_flags(1'b1, 1'b0, 1'b0, 1'b1), cces_in(30)));
    expected.push_back(done_of(FlagsNone, 2));
    wait_settled();
    judge("tuser inside an occasion, next bind held", errors == start_errors && log_matches(expected
          ));

    // The kept beat waits for a bind that comes later.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(8);
    add_beats(30, 1'b1, 1'b0);
    add_occasion(3);
    wait_dones(dones_seen + 1);
    repeat (40) @(posedge clk);
    if (s_axis_tready) fail("tready high while the kept beat waits");
    add_job(3);
    expected.push_back(done_of(make_flags(1'b1, 1'b0, 1'b0, 1'b1), cces_in(30)));
    expected.push_back(done_of(FlagsNone, 3));
    wait_settled();
    judge("tuser inside an occasion, next bind late", errors == start_errors && log_matches(expected
          ));
  endtask

  task automatic run_overrun();
    int unsigned start_errors;
    done_t       expected     [$];
    start_errors = errors;
    clear_log();
    add_job(4);
    add_beats(occasion_beats(4), 1'b1, 1'b0);
    add_beats(5, 1'b0, 1'b1);
    add_job(3);
    add_occasion(3);
    expected.push_back(done_of(make_flags(1'b0, 1'b0, 1'b1, 1'b0), 4));
    expected.push_back(done_of(FlagsNone, 3));
    wait_settled();
    judge("missing tlast gives OVERRUN, dropped to tlast", errors == start_errors && log_matches(
          expected));

    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(4);
    add_beats(occasion_beats(4), 1'b1, 1'b0);
    add_beats(3, 1'b0, 1'b0);
    add_job(3);
    add_occasion(3);
    expected.push_back(done_of(make_flags(1'b0, 1'b0, 1'b1, 1'b0), 4));
    expected.push_back(done_of(FlagsNone, 3));
    wait_settled();
    judge("missing tlast gives OVERRUN, dropped to tuser", errors == start_errors && log_matches(
          expected));

    // The next occasion's first beat follows the missing tlast directly.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(4, 1'b0, 20);
    add_job(3, 1'b0, 21);
    add_beats(occasion_beats(4), 1'b1, 1'b0, '1, 0, 20);
    add_occasion(3, 21);
    add_job(2, 1'b0, 22);
    add_occasion(2, 22);
    expected.push_back(done_of(make_flags(1'b0, 1'b0, 1'b1, 1'b0), 4));
    expected.push_back(done_of(FlagsNone, 3));
    expected.push_back(done_of(FlagsNone, 2));
    wait_settled();
    judge("missing tlast followed by the next first beat", errors == start_errors && log_matches(
          expected));
  endtask

  // OCCASION NUMBERS
  task automatic run_numbers();
    int unsigned start_errors;
    int unsigned taken;
    done_t       expected     [$];
    localparam stream_flags_t Underrun = 4'b0001;

    // Equal numbers away from zero.
    resync();
    start_errors = errors;
    add_job(3, 1'b0, 77);
    add_occasion(3, 77);
    add_job(5, 1'b0, 78);
    add_occasion(5, 78);
    expected.push_back(done_of(FlagsNone, 3));
    expected.push_back(done_of(FlagsNone, 5));
    wait_settled();
    judge("equal numbers bind", errors == start_errors && log_matches(expected));

    // Ahead: the waiting job's occasion was skipped.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(4, 1'b0, 10);
    add_job(2, 1'b0, 11);
    add_occasion(2, 11);
    expected.push_back(done_of(make_flags(1'b1, 1'b0, 1'b0, 1'b0), 0));
    expected.push_back(done_of(FlagsNone, 2));
    wait_settled();
    judge("ahead ends the waiting job as UNDERRUN", errors == start_errors && log_matches(expected
          ));

    // Behind: a stale occasion with its tlast, then the expected one.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(3, 1'b0, 40);
    add_occasion(6, 39);
    add_occasion(3, 40);
    expected.push_back(done_of(FlagsNone, 3));
    wait_settled();
    judge("behind is dropped to its tlast", errors == start_errors && log_matches(expected));

    // Behind with no tlast, cut by the expected first beat.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(2, 1'b0, 41);
    add_beats(9, 1'b1, 1'b0, '1, 0, 1);
    add_occasion(2, 41);
    expected.push_back(done_of(FlagsNone, 2));
    wait_settled();
    judge("behind followed by equal", errors == start_errors && log_matches(expected));

    // Junk after a dropped behind occasion sets SYNC again.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(2, 1'b0, 42);
    add_beats(4, 1'b1, 1'b1, '1, 0, 41);
    add_beats(2, 1'b0, 1'b0);
    add_occasion(2, 42);
    expected.push_back(done_of(make_flags(1'b0, 1'b0, 1'b0, 1'b1), 2));
    wait_settled();
    judge("beats after a behind tlast set SYNC", errors == start_errors && log_matches(expected));

    // Wrap at 255 and 0, and both ends of the window.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(2, 1'b0, 255);
    add_job(1, 1'b0, 0);
    add_occasion(1, 0);
    add_job(2, 1'b0, 1);
    add_occasion(3, 0);
    add_occasion(3, 129);
    add_occasion(2, 1);
    add_job(1, 1'b0, 127);
    add_job(3, 1'b0, 254);
    add_occasion(3, 254);
    expected.push_back(done_of(make_flags(1'b1, 1'b0, 1'b0, 1'b0), 0));
    expected.push_back(done_of(FlagsNone, 1));
    expected.push_back(done_of(FlagsNone, 2));
    expected.push_back(done_of(make_flags(1'b1, 1'b0, 1'b0, 1'b0), 0));
    expected.push_back(done_of(FlagsNone, 3));
    wait_settled();
    judge("numbers wrap at 255 and the window is 128", errors == start_errors && log_matches(
          expected));

    // Ahead with no second job bound: the beat waits with tready low until one is.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(4, 1'b0, 60);
    add_occasion(2, 62);
    wait_dones(dones_seen + 1);
    taken = source_beats;
    repeat (40) @(posedge clk);
    if (s_axis_tready) fail("tready high while an ahead beat waits");
    if (source_beats != taken) fail("beats taken while an ahead beat waits");
    add_job(2, 1'b0, 61);
    add_job(2, 1'b0, 62);
    expected.push_back(done_of(make_flags(1'b1, 1'b0, 1'b0, 1'b0), 0));
    expected.push_back(done_of(make_flags(1'b1, 1'b0, 1'b0, 1'b0), 0));
    expected.push_back(done_of(FlagsNone, 2));
    wait_settled();
    judge("ahead with no job bound, bound later", errors == start_errors && log_matches(expected));

    // A first beat inside an occasion ends it, and is then compared with the next job.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(8, 1'b0, 90);
    add_job(3, 1'b0, 91);
    add_beats(20, 1'b1, 1'b0, '1, 0, 90);
    add_occasion(3, 92);
    add_job(3, 1'b0, 92);
    expected.push_back(done_of(make_flags(1'b1, 1'b0, 1'b0, 1'b1), cces_in(20)));
    expected.push_back(done_of(make_flags(1'b1, 1'b0, 1'b0, 1'b0), 0));
    expected.push_back(done_of(FlagsNone, 3));
    wait_settled();
    judge("split beat compared with the next job", errors == start_errors && log_matches(expected));

    // SYNC from junk before an ahead beat stays with the ended job.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(2, 1'b0, 100);
    add_beats(3, 1'b0, 1'b0);
    add_occasion(1, 101);
    add_job(1, 1'b0, 101);
    expected.push_back(done_of(make_flags(1'b1, 1'b0, 1'b0, 1'b1), 0));
    expected.push_back(done_of(FlagsNone, 1));
    wait_settled();
    judge("SYNC kept on a job ended by an ahead beat", errors == start_errors && log_matches(
          expected));

    // MALFORMED jobs are compared the same way and report no flags.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(5, 1'b1, 120);
    add_job(5, 1'b1, 121);
    add_beats(4, 1'b1, 1'b1, '1, 0, 119);
    add_beats(4, 1'b1, 1'b1, '1, 0, 121);
    add_job(2, 1'b0, 122);
    add_occasion(2, 122);
    expected.push_back(done_of(FlagsNone, 0));
    expected.push_back(done_of(FlagsNone, 0));
    expected.push_back(done_of(FlagsNone, 2));
    wait_settled();
    judge("MALFORMED jobs bind by number", errors == start_errors && log_matches(expected));

    // An abort keeps an ahead beat that waits for a job.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(3, 1'b0, 130);
    add_occasion(2, 131);
    wait_dones(dones_seen + 1);
    repeat (5) @(posedge clk);
    abort();
    add_job(2, 1'b0, 131);
    expected.push_back(done_of(make_flags(1'b1, 1'b0, 1'b0, 1'b0), 0));
    expected.push_back(done_of(FlagsNone, 2));
    wait_settled();
    judge("abort keeps an ahead beat", errors == start_errors && log_matches(expected));
  endtask

  task automatic run_timeout();
    int unsigned start_errors;
    int unsigned stall;
    done_t       expected     [$];
    stall = stream_stall;
    stream_stall = 0;
    timeout_cycles = 16;
    start_errors = errors;
    clear_log();

    // A gap of one cycle under the limit passes, a gap at the limit ends the occasion.
    add_job(6);
    add_beats(10, 1'b1, 1'b0);
    add_beats(10, 1'b0, 1'b0, 0, 15);
    add_beats(occasion_beats(6) - 20, 1'b0, 1'b1, 0, 16);
    add_job(2);
    add_occasion(2);
    expected.push_back(done_of(make_flags(1'b1, 1'b1, 1'b0, 1'b0), cces_in(20)));
    expected.push_back(done_of(FlagsNone, 2));
    wait_settled();
    judge("timeout after the first beat", errors == start_errors && log_matches(expected));

    // The count starts only at the first beat.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(2);
    repeat (100) @(posedge clk);
    add_beats(occasion_beats(2), 1'b1, 1'b1, 0, 60);
    expected.push_back(done_of(FlagsNone, 2));
    wait_settled();
    judge("no timeout before the first beat", errors == start_errors && log_matches(expected));

    start_errors = errors;
    clear_log();
    expected.delete();
    timeout_cycles = 0;
    add_job(3);
    add_beats(occasion_beats(3), 1'b1, 1'b1, 9, 300);
    expected.push_back(done_of(FlagsNone, 3));
    wait_settled();
    judge("timeout off", errors == start_errors && log_matches(expected));
    stream_stall = stall;
  endtask

  task automatic run_sync();
    int unsigned start_errors;
    done_t       expected     [$];
    resync();
    start_errors = errors;
    add_job(2);
    add_beats(2, 1'b0, 1'b0);
    add_beats(2, 1'b0, 1'b1);
    add_occasion(2);
    expected.push_back(done_of(make_flags(1'b0, 1'b0, 1'b0, 1'b1), 2));
    wait_settled();
    judge("beats before the first tuser set SYNC", errors == start_errors && log_matches(expected));
  endtask

  task automatic run_no_bind();
    int unsigned start_errors;
    int unsigned taken;
    done_t       expected     [$];
    start_errors = errors;
    clear_log();
    taken = source_beats;
    add_occasion(1);
    repeat (60) @(posedge clk);
    if (source_beats != taken) fail("beats taken with no bind");
    add_job(1);
    expected.push_back(done_of(FlagsNone, 1));
    wait_settled();
    judge("tready low with no bind", errors == start_errors && log_matches(expected));
  endtask

  task automatic run_malformed();
    int unsigned start_errors;
    done_t       expected     [$];
    timeout_cycles = 16;
    resync();
    start_errors = errors;
    add_job(0, 1'b1);
    add_beats(2, 1'b0, 1'b0);
    add_beats(5, 1'b1, 1'b1);
    add_job(200, 1'b1);
    add_beats(100, 1'b1, 1'b1);
    add_job(7, 1'b1);
    add_beats(10, 1'b1, 1'b0);
    add_job(1);
    add_occasion(1);
    add_job(9, 1'b1);
    add_beats(5, 1'b1, 1'b0);
    add_beats(5, 1'b0, 1'b1, 0, 20);
    add_job(2);
    add_occasion(2);
    expected.push_back(done_of(FlagsNone, 0));
    expected.push_back(done_of(FlagsNone, 0));
    expected.push_back(done_of(FlagsNone, 0));
    expected.push_back(done_of(FlagsNone, 1));
    expected.push_back(done_of(FlagsNone, 0));
    expected.push_back(done_of(FlagsNone, 2));
    wait_settled();
    timeout_cycles = 0;
    judge("MALFORMED binds drain with no flags", errors == start_errors && log_matches(expected));
  endtask

  task automatic run_abort();
    int unsigned start_errors;
    done_t       expected     [$];

    // Waiting bind, then junk that the drop mode discards without SYNC.
    resync();
    start_errors = errors;
    add_job(5);
    repeat (20) @(posedge clk);
    abort();
    add_beats(3, 1'b0, 1'b0);
    add_job(2);
    add_occasion(2);
    expected.push_back(done_of(FlagsNone, 0));
    expected.push_back(done_of(FlagsNone, 2));
    wait_settled();
    judge("abort of a waiting bind", errors == start_errors && log_matches(expected));

    // Running bind and a waiting one behind it.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(10);
    add_job(6);
    add_beats(20, 1'b1, 1'b0);
    wait_stream_idle();
    repeat (10) @(posedge clk);
    abort();
    add_beats(occasion_beats(10) - 20, 1'b0, 1'b1);
    add_job(3);
    add_occasion(3);
    expected.push_back(done_of(FlagsNone, cces_in(20)));
    expected.push_back(done_of(FlagsNone, 0));
    expected.push_back(done_of(FlagsNone, 3));
    wait_settled();
    judge("abort of a running and a waiting bind", errors == start_errors && log_matches(expected));

    // A kept beat survives an abort that finds no bind.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(8);
    add_beats(12, 1'b1, 1'b0);
    add_occasion(2);
    wait_dones(dones_seen + 1);
    repeat (5) @(posedge clk);
    abort();
    add_job(2);
    expected.push_back(done_of(make_flags(1'b1, 1'b0, 1'b0, 1'b1), cces_in(12)));
    expected.push_back(done_of(FlagsNone, 2));
    wait_settled();
    judge("abort keeps the next occasion's first beat", errors == start_errors && log_matches(
          expected));

    // A first beat offered in the abort cycle is not taken there. It belongs to no held bind,
    // even one waiting behind the running one, and goes to the next bind.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(8);
    add_job(5);
    add_beats(20, 1'b1, 1'b0);
    add_occasion(5);
    plan[20].abort = 1'b1;
    add_job(5);
    expected.push_back(done_of(FlagsNone, cces_in(20)));
    expected.push_back(done_of(FlagsNone, 0));
    expected.push_back(done_of(FlagsNone, 5));
    wait_settled();
    judge("abort meets a tuser beat of a held bind", errors == start_errors && log_matches(expected
          ));

    // A waiting bind takes no beat in the abort cycle, and the first beat it would have taken
    // goes to the next bind.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(4);
    repeat (20) @(posedge clk);
    add_occasion(4);
    plan[0].abort = 1'b1;
    wait_dones(dones_seen + 1);
    repeat (5) @(posedge clk);
    add_job(4);
    expected.push_back(done_of(FlagsNone, 0));
    expected.push_back(done_of(FlagsNone, 4));
    wait_settled();
    judge("abort meets the first beat of a waiting bind", errors == start_errors && log_matches(
          expected));

    // A bind marked as aborted takes no beat, and the occasion goes to the bind behind it.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(3, 1'b0, 0, 1'b1);
    add_job(3);
    add_occasion(3);
    expected.push_back(done_of(FlagsNone, 0));
    expected.push_back(done_of(FlagsNone, 3));
    wait_settled();
    judge("marked bind takes no beat", errors == start_errors && log_matches(expected));

    // A marked bind alone leaves a kept first beat for the bind after it.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(8);
    add_beats(12, 1'b1, 1'b0);
    add_occasion(2);
    wait_dones(dones_seen + 1);
    repeat (5) @(posedge clk);
    add_job(2, 1'b0, 0, 1'b1);
    wait_dones(dones_seen + 1);
    repeat (5) @(posedge clk);
    add_job(2);
    expected.push_back(done_of(make_flags(1'b1, 1'b0, 1'b0, 1'b1), cces_in(12)));
    expected.push_back(done_of(FlagsNone, 0));
    expected.push_back(done_of(FlagsNone, 2));
    wait_settled();
    judge("marked bind leaves a kept beat", errors == start_errors && log_matches(expected));

    // With no other bind held, that first beat is kept for the next one.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(8);
    add_beats(20, 1'b1, 1'b0);
    add_occasion(2);
    plan[20].abort = 1'b1;
    wait_dones(dones_seen + 1);
    repeat (10) @(posedge clk);
    add_job(2);
    expected.push_back(done_of(FlagsNone, cces_in(20)));
    expected.push_back(done_of(FlagsNone, 2));
    wait_settled();
    judge("abort meets a tuser beat with no other bind", errors == start_errors && log_matches(
          expected));

    // A bind taken in the abort cycle is aborted too.
    start_errors = errors;
    clear_log();
    expected.delete();
    add_job(4);
    abort_with_bind = 1'b1;
    wait_dones(dones_seen + 1);
    add_job(1);
    add_occasion(1);
    expected.push_back(done_of(FlagsNone, 0));
    expected.push_back(done_of(FlagsNone, 1));
    wait_settled();
    judge("bind in the abort cycle", errors == start_errors && log_matches(expected));
  endtask

  task automatic run_reset();
    int unsigned start_errors;
    int unsigned taken;
    done_t       expected     [$];
    start_errors = errors;
    clear_log();
    add_job(20);
    add_occasion(20);
    taken = source_beats;
    while (source_beats < taken + 40) @(posedge clk);
    reset_block(4);
    binds_made = dones_seen;
    add_job(3);
    add_occasion(3);
    expected.push_back(done_of(FlagsNone, 3));
    wait_settled();
    judge("reset in mid-stream drops to the next tuser", errors == start_errors && log_matches(
          expected));
  endtask

  task automatic run_sweep(input int unsigned stall, input string name);
    int unsigned start_errors;
    int unsigned start_gaps;
    int unsigned start_gathers;
    int unsigned count;
    candidate_t  candidate;
    start_errors = errors;
    start_gaps = rr_gaps;
    start_gathers = gathers_done;
    rr_stall = stall;
    count = 0;
    clear_log();
    for (int unsigned level = 0; level <= MaxAlLog2; level++) begin
      for (int unsigned first = 0; first + (1 << level) <= MaxCce; first++) begin
        candidate.first_cce = first;
        candidate.al_log2   = level;
        gather_list.push_back(candidate);
        count++;
      end
    end
    add_job(128);
    add_occasion(128);
    wait_settled();
    judge(name,
          errors == start_errors && gathers_done - start_gathers == count &&
          (stall != 0 || rr_gaps == start_gaps));
  endtask

  // With numbered set, jobs expect consecutive occasion numbers through the wrap at 255, some
  // occasions are skipped and stale ones are sent in between.
  task automatic run_random(input int unsigned count, input int unsigned resets, input string name,
                            input bit numbered = 1'b0);
    int unsigned start_errors;
    int unsigned start_dones;
    int unsigned kind;
    int unsigned num_cce;
    int unsigned beats;
    int unsigned cut;
    int unsigned number;
    int unsigned filler;
    bit          malformed;
    number = numbered ? 200 : 0;
    start_errors = errors;
    start_dones = dones_seen;
    timeout_cycles = 40;
    stream_stall = 25;
    bind_stall = 30;
    gather_stall = 20;
    rr_stall = 30;
    for (int unsigned job = 0; job < count; job++) begin
      num_cce   = ($urandom_range(3) == 0) ? 128 : $urandom_range(1, 24);
      malformed = ($urandom_range(9) == 0);
      add_job(malformed ? $urandom_range(255) : num_cce, malformed, number % 256);
      beats = occasion_beats(num_cce);
      cut   = $urandom_range(1, beats - 1);
      kind  = $urandom_range(numbered ? 13 : 11);
      case (kind)
        0: add_beats(cut, 1'b1, 1'b1, '1, 0, number);
        1: add_beats(cut, 1'b1, 1'b0, '1, 0, number);
        2: begin
          add_beats(beats, 1'b1, 1'b0, '1, 0, number);
          add_beats($urandom_range(1, 6), 1'b0, 1'b1);
        end
        3: begin
          add_beats(beats, 1'b1, 1'b0, '1, 0, number);
          add_beats($urandom_range(0, 4), 1'b0, 1'b0);
        end
        4: begin
          add_beats($urandom_range(1, 3), 1'b0, 1'($urandom_range(1)));
          add_beats(beats, 1'b1, 1'b1, '1, 0, number);
        end
        5: add_beats(beats, 1'b1, 1'b1, cut, 45, number);
        12: ;
        13: begin
          add_beats($urandom_range(1, 12), 1'b1, 1'($urandom_range(1)), '1, 0,
                    number - $urandom_range(1, 128));
          add_beats(beats, 1'b1, 1'b1, '1, 0, number);
        end
        default: add_beats(beats, 1'b1, 1'b1, '1, 0, number);
      endcase
      if (numbered) number++;
      if ($urandom_range(19) == 0) begin
        while (jobs.size() > 1) @(posedge clk);
        repeat ($urandom_range(1, 200)) @(posedge clk);
        abort();
      end
      if (resets > 0 && $urandom_range(count / resets) == 0) begin
        while (jobs.size() > 1) @(posedge clk);
        repeat ($urandom_range(1, 100)) @(posedge clk);
        reset_block($urandom_range(1, 5));
        binds_made = dones_seen;
      end
    end

    // Occasions left without a job get one of their own, and binds left without an occasion
    // are aborted.
    while (plan.size() > 0 || model_kept) begin
      if (jobs.size() == 0 && binds_made == dones_seen && !eng_sbuf_bind_valid) begin
        filler = number % 256;
        if (model_kept) filler = model_kept_number;
        else if (plan.size() > 0 && plan[0].tuser) filler = int'(plan[0].number);
        add_job(128, 1'b0, filler);
      end
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    while (jobs.size() > 0 || binds_made != dones_seen) begin
      abort();
      repeat (100) @(posedge clk);
    end
    wait_settled();
    if (model_expected.size() != 0) fail("model expects more dones");
    if (first_expected.size() != 0) fail("model expects more first-beat reports");
    timeout_cycles = 0;
    judge(name, errors == start_errors && dones_seen - start_dones >= count / 2);
  endtask

  // SEQUENCE
  // Reset falls before the first clock edge, so the random start state is cleared by an edge
  // of rst_n as in the chip and not by the first clock.
  initial begin
    rst_n          = 1'b1;
    cycle          = 0;
    errors         = 0;
    passed         = 0;
    failed         = 0;
    stream_stall   = 20;
    bind_stall     = 20;
    gather_stall   = 20;
    rr_stall       = 20;
    timeout_cycles = 0;
    #0.2 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;

    run_clean();
    run_early_tlast();
    run_tuser_inside();
    run_overrun();
    run_numbers();
    run_timeout();
    run_sync();
    run_no_bind();
    run_malformed();
    run_abort();
    run_reset();
    run_sweep(30, "gather sweep of every CCE and level, backpressure");
    run_sweep(0, "gather sweep at one beat per cycle");
    rr_stall = 20;
    run_random(150, 0, "random occasions, stalls and aborts");
    run_random(150, 4, "random occasions with resets");
    run_random(200, 2, "random numbered occasions, skips and stale ones", 1'b1);

    $display("cycles %0d, gather beats %0d, dones %0d, first-beat reports %0d, errors %0d", cycle,
             rr_beats, dones_seen, firsts_seen, errors);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || errors != 0) $fatal(1, "tb_soft_buffer: %0d checks failed", failed);
    $finish;
  end

endmodule
