// Record updates and the filter's time to the status in the record path proof, with the OSD
// engine's contract.
module rwb_record_update_props
  import rwb_pkg::*;
#(
    parameter int unsigned RNTIS = 2  // RNTIs in a job
) (
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic                  eng_sched_job_valid,
    input logic                  eng_sched_job_ready,
    input logic [     CandW-1:0] eng_sched_job_num_cand,
    input logic                  eng_sched_job_parity,
    input logic [           7:0] eng_sched_job_osd_rnti_mask,
    input logic                  eng_sched_cand_valid,
    input logic [   MaxRnti-1:0] eng_sched_cand_rnti_mask,
    input logic                  dec_sched_result_valid,
    input logic [RntiIndexW-1:0] dec_sched_result_rnti_index,
    input logic                  sched_eng_done_valid,
    input logic                  sched_rbuf_wr_valid,
    input logic                  sched_rbuf_wr_half,
    input logic [     CandW-1:0] sched_rbuf_wr_index,
    input logic                  osdq_rbuf_req_valid,
    input logic                  osdq_rbuf_req_ready,
    input logic                  osdq_rbuf_req_write,
    input logic                  osdq_rbuf_req_half,
    input logic [     CandW-1:0] osdq_rbuf_req_index,
    input logic                  dup_rbuf_req_valid,
    input logic                  dup_rbuf_req_ready,
    input logic                  dup_rbuf_req_write,
    input logic                  dup_rbuf_req_half,
    input logic [     CandW-1:0] dup_rbuf_req_index,
    input logic                  sched_dup_start_valid,
    input logic                  dup_sched_done_valid,
    input logic                  sched_osdq_job_valid,
    input logic                  sched_osdq_member_valid,
    input logic [     CandW-1:0] sched_osdq_member_index,
    input logic                  sched_osd_start_valid,
    input logic                  sched_osd_start_ready,
    input logic                  sched_osd_flush_valid,
    input logic                  osd_sched_rnti_valid,
    input logic [RntiIndexW-1:0] osd_sched_rnti_index,
    input logic                  osd_sched_done_valid,
    input logic                  sched_sbuf_gather_valid,
    input logic                  sched_sbuf_gather_ready,
    input logic                  sched_rr_req_valid,
    input logic                  sched_rr_req_ready,
    input logic                  rr_sched_done_valid,
    input logic                  osdq_sched_recover_valid,
    input logic                  osdq_sched_recover_ready,
    input logic                  sched_osdq_recover_done,
    input logic                  sched_osdq_abort,

    // SCHEDULER STATE
    input logic [        2:0] sched_state_q,
    input logic               job_parity_q,
    input logic [  CandW-1:0] job_num_cand_q,
    input logic [MaxCand-1:0] record_done_q,
    input logic               job_abort_q,
    input logic [        1:0] collect_member_state_q,
    input logic [MaxCand-1:0] active_members_q,
    input logic               sweep_first_valid_q,

    // DISPATCH STATE
    input logic [MaxCand-1:0]              pair_pending_q,
    input logic                            pair_first_valid_q,
    input logic                            pair_key_valid_q,
    input logic [        1:0][MaxCand-1:0] slot_members_q,
    input logic [        1:0]              slot_busy_q,
    input logic [        1:0]              slot_built_q,
    input logic [        1:0]              half0_state_q,
    input logic [        1:0]              half1_state_q,
    input logic                            osd_recover_busy_q,
    input logic                            osd_recover_ready_q,

    // DUPLICATE FILTER STATE
    input logic     [        3:0] dup_state_q,
    input dup_key_t [MaxCand-1:0] dup_key,
    input logic                   dup_parity_q,
    input logic     [MaxCand-1:0] rows_left_q,
    input logic     [MaxCand-1:0] row_one_hot_q,
    input logic     [  CandW-1:0] row_index_q,
    input logic     [MaxCand-1:0] beaters_q,
    input logic     [MaxCand-1:0] other_one_hot_q,

    // OSD QUEUE STATE
    input logic [        3:0] osdq_state_q,
    input logic               queue_empty,
    input logic [MaxRnti-1:0] open_mask_q,
    input logic [MaxCand-1:0] member_wait_q,
    input logic [MaxCand-1:0] pending_q,
    input logic [MaxCand-1:0] member_one_hot_q,
    input logic [  CandW-1:0] member_index_q,
    input logic               osdq_fits_q,
    input logic [  CandW-1:0] queue_count,
    input logic               osdq_push,
    input logic               osdq_pop
);

  localparam int unsigned BoundW = 16;
  localparam logic [2:0] SchedIdle = 3'd0;
  localparam logic [2:0] SchedLoad = 3'd1;
  localparam logic [2:0] SchedRun = 3'd2;
  localparam logic [2:0] SchedSweep = 3'd3;
  localparam logic [2:0] SchedFilter = 3'd4;
  localparam logic [2:0] SchedDone = 3'd5;
  localparam logic [3:0] DupIdle = 4'd0;
  localparam logic [3:0] DupPick = 4'd1;
  localparam logic [3:0] DupRow = 4'd2;
  localparam logic [3:0] DupCompare = 4'd3;
  localparam logic [3:0] DupCheck = 4'd4;
  localparam logic [3:0] DupReadRow = 4'd5;
  localparam logic [3:0] DupRowData = 4'd6;
  localparam logic [3:0] DupReadOther = 4'd7;
  localparam logic [3:0] DupOtherData = 4'd8;
  localparam logic [3:0] DupWrite = 4'd9;
  localparam logic [3:0] DupFinish = 4'd10;
  localparam logic [3:0] QueueIdle = 4'd0;
  localparam logic [3:0] QueueCost = 4'd1;
  localparam logic [3:0] QueueCheck = 4'd2;
  localparam logic [3:0] QueueAdmit = 4'd3;
  localparam logic [3:0] QueueRecover = 4'd4;
  localparam logic [3:0] QueueRecoverWait = 4'd5;
  localparam logic [3:0] QueueStart = 4'd6;
  localparam logic [3:0] QueueRun = 4'd7;
  localparam logic [3:0] QueuePick = 4'd8;
  localparam logic [3:0] QueueSelect = 4'd9;
  localparam logic [3:0] QueueRank = 4'd10;
  localparam logic [3:0] QueueBest = 4'd11;
  localparam logic [3:0] QueueDecide = 4'd12;
  localparam logic [3:0] QueueRead = 4'd13;
  localparam logic [3:0] QueueReadData = 4'd14;
  localparam logic [3:0] QueueWrite = 4'd15;
  localparam logic [1:0] HalfRecover = 2'd1;

  function automatic logic one_hot(input logic [MaxCand-1:0] vector);
    return (vector != '0) && ((vector & (vector - MaxCand'(1))) == '0);
  endfunction

  function automatic logic [MaxCand-1:0] below(input logic [CandW-1:0] count);
    logic [MaxCand-1:0] mask;
    for (int unsigned i = 0; i < MaxCand; i++) mask[i] = (CandW'(i) < count);
    return mask;
  endfunction

  function automatic logic [BoundW-1:0] ones(input logic [MaxCand-1:0] vector);
    logic [BoundW-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < MaxCand; i++) count += BoundW'(vector[i]);
    return count;
  endfunction

  logic job_accept;
  logic osdq_update;
  logic dup_update;
  logic past_valid_q = 1'b0;  // formal start only
  logic job_busy_q = 1'b0;  // formal start only, not reset

  assign job_accept  = eng_sched_job_valid && eng_sched_job_ready;
  assign osdq_update = osdq_rbuf_req_valid && osdq_rbuf_req_ready && osdq_rbuf_req_write;
  assign dup_update  = dup_rbuf_req_valid && dup_rbuf_req_ready && dup_rbuf_req_write;

  always_ff @(posedge clk) begin
    past_valid_q <= 1'b1;
    job_busy_q   <= rst_n && (sched_state_q != SchedIdle);
  end

  // OSD ENGINE CONTRACT
  // The engine takes a start only when idle, and gives RNTI results and its done only for the
  // attempt it took, until done or a flush.
  logic osd_running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      osd_running_q <= 1'b0;
    end else if (sched_osd_start_valid && sched_osd_start_ready) begin
      osd_running_q <= 1'b1;
    end else if (osd_sched_done_valid || sched_osd_flush_valid) begin
      osd_running_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      f_osd_start_idle : assume (!sched_osd_start_ready || !osd_running_q);
      if (osd_sched_done_valid) f_osd_done_expected : assume (osd_running_q);
      if (osd_sched_rnti_valid) begin
        f_osd_rnti_expected : assume (osd_running_q);
        f_osd_rnti_index : assume (osd_sched_rnti_index < RntiIndexW'(RNTIS));
      end

      // Two RNTIs
      if (eng_sched_job_valid) f_job_rntis : assume ((eng_sched_job_osd_rnti_mask >> RNTIS) == '0);
      if (eng_sched_cand_valid) f_cand_rntis : assume ((eng_sched_cand_rnti_mask >> RNTIS) == '0);
      if (dec_sched_result_valid) begin
        f_result_rnti : assume (dec_sched_result_rnti_index < RntiIndexW'(RNTIS));
      end
    end
  end

  // JOB AND RECORDS
  logic job_open_q;
  logic job_parity_copy_q;
  logic [CandW-1:0] job_size_q;
  logic [MaxCand-1:0] recorded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q        <= 1'b0;
      job_parity_copy_q <= 1'b0;
      job_size_q        <= '0;
      recorded_q        <= '0;
    end else if (job_accept) begin
      job_open_q        <= 1'b1;
      job_parity_copy_q <= eng_sched_job_parity;
      job_size_q        <= eng_sched_job_num_cand;
      recorded_q        <= '0;
    end else begin
      if (sched_eng_done_valid) job_open_q <= 1'b0;
      if (sched_rbuf_wr_valid) recorded_q[sched_rbuf_wr_index] <= 1'b1;
    end
  end

  // FILTER TIME
  logic filter_wait_q;
  logic [BoundW-1:0] filter_cycles_q;
  logic [BoundW-1:0] status_bound;
  logic [BoundW-1:0] row_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_wait_q   <= 1'b0;
      filter_cycles_q <= '0;
    end else if (sched_dup_start_valid || filter_wait_q) begin
      filter_wait_q   <= !sched_eng_done_valid;
      filter_cycles_q <= sched_dup_start_valid ? BoundW'(1) : filter_cycles_q + BoundW'(1);
    end
  end

  assign row_cycles   = BoundW'(5) * BoundW'(job_size_q) - BoundW'(1);
  assign status_bound = BoundW'(4) + BoundW'(job_size_q) * row_cycles;

  // TIME AFTER THE LAST RECORD
  // A cycle counts unless the path waits on a neighbour: a gather, recovery or OSD start not
  // taken, an OSD recovery whose done has not come, or an attempt that runs without an abort.
  logic all_recorded;
  logic neighbour_wait;
  logic recover_open_q;
  logic tail_q;
  logic [BoundW-1:0] tail_cycles_q;
  logic [BoundW-1:0] tail_bound;

  assign all_recorded = ((below(job_size_q) & ~recorded_q) == '0);
  assign neighbour_wait = (sched_sbuf_gather_valid && !sched_sbuf_gather_ready) ||
      (sched_rr_req_valid && !sched_rr_req_ready) || recover_open_q ||
      (sched_osd_start_valid && !sched_osd_start_ready) ||
      (osd_running_q && !osd_sched_done_valid && !sched_osdq_abort);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recover_open_q <= 1'b0;
    end else if ((osdq_sched_recover_valid && osdq_sched_recover_ready) || rr_sched_done_valid) begin
      recover_open_q <= osdq_sched_recover_valid && osdq_sched_recover_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q        <= 1'b0;
      tail_cycles_q <= '0;
    end else if (job_accept || sched_eng_done_valid) begin
      tail_q        <= 1'b0;
      tail_cycles_q <= '0;
    end else if (tail_q) begin
      if (!neighbour_wait) tail_cycles_q <= tail_cycles_q + BoundW'(1);
    end else begin
      tail_q <= job_open_q && all_recorded && !sched_rbuf_wr_valid;
    end
  end

  assign tail_bound = BoundW'(22) * BoundW'(job_size_q) + BoundW'(4) + status_bound;

  // RECORD WRITES AND STATUS
  always_comb begin
    if (rst_n) begin
      if (sched_rbuf_wr_valid) begin
        a_record_half : assert (job_open_q && sched_rbuf_wr_half == job_parity_copy_q);
      end
      if (osdq_update) begin
        a_update_in_job :
        assert (job_open_q && !sched_eng_done_valid && osdq_rbuf_req_half == job_parity_copy_q &&
                osdq_rbuf_req_index < job_size_q && recorded_q[osdq_rbuf_req_index]);
      end
      if (dup_update) begin
        a_dup_update_in_job :
        assert (job_open_q && !sched_eng_done_valid && dup_rbuf_req_half == job_parity_copy_q &&
                dup_rbuf_req_index < job_size_q && recorded_q[dup_rbuf_req_index]);
      end
      a_status_bound : assert (!filter_wait_q || filter_cycles_q <= status_bound);
      a_tail_bound : assert (!tail_q || tail_cycles_q <= tail_bound);
    end
  end

  // PROOF AIDS
  logic [MaxCand-1:0] write_pending;
  logic [MaxCand-1:0] pass_rows;
  logic osdq_quiet;
  logic [BoundW-1:0] rows_after;
  logic [BoundW-1:0] beater_cycles;
  logic [BoundW-1:0] cycles_left;

  assign write_pending = sched_rbuf_wr_valid ? (MaxCand'(1) << sched_rbuf_wr_index) : '0;
  assign osdq_quiet = (osdq_state_q == QueueIdle) && queue_empty && (open_mask_q == '0) &&
      !sched_osdq_member_valid && (pending_q == '0) && !osdq_rbuf_req_valid;
  assign rows_after = BoundW'(3) + ones(rows_left_q) * row_cycles;
  assign beater_cycles = BoundW'(5) * ones(beaters_q);

  always_comb begin
    for (int unsigned i = 0; i < MaxCand; i++) pass_rows[i] = dup_key[i].pass;
  end

  // Most cycles to the status from each filter state
  always_comb begin
    unique case (dup_state_q)
      DupPick: cycles_left = rows_after;
      DupRow: cycles_left = rows_after + row_cycles - BoundW'(1);
      DupCompare: cycles_left = rows_after + row_cycles - BoundW'(2);
      DupCheck: cycles_left = rows_after + BoundW'(1) + beater_cycles;
      DupReadRow: cycles_left = rows_after + beater_cycles;
      DupRowData: cycles_left = rows_after + beater_cycles - BoundW'(1);
      DupReadOther: cycles_left = rows_after + beater_cycles - BoundW'(2);
      DupOtherData: cycles_left = rows_after + beater_cycles - BoundW'(3);
      DupWrite: cycles_left = rows_after + BoundW'(1);
      DupFinish: cycles_left = BoundW'(2);
      default: cycles_left = (sched_state_q == SchedDone) ? BoundW'(0) : BoundW'(1);
    endcase
  end

  // Most counted cycles to the status, from the scheduler, the OSD queue and open requests
  logic [BoundW-1:0] queue_left;
  logic [BoundW-1:0] head_left;
  logic [BoundW-1:0] sched_left;
  logic [BoundW-1:0] request_left;
  logic [BoundW-1:0] members_waiting;
  logic [BoundW-1:0] push_count_q;
  logic [BoundW-1:0] pop_count_q;

  assign members_waiting = BoundW'(8) * ones(member_wait_q);
  assign request_left = BoundW'(sched_sbuf_gather_valid) + BoundW'(sched_rr_req_valid);

  always_comb begin
    unique case (osdq_state_q)
      QueueCost: head_left = members_waiting + BoundW'(13);
      QueueCheck: head_left = members_waiting + BoundW'(12);
      QueueAdmit: head_left = members_waiting + BoundW'(11);
      QueueRecover: head_left = members_waiting + BoundW'(10) - BoundW'(osd_recover_ready_q);
      QueueRecoverWait: head_left = members_waiting + BoundW'(6);
      QueueStart: head_left = members_waiting + BoundW'(5);
      QueueRun: head_left = members_waiting + BoundW'(4);
      QueuePick: head_left = members_waiting + BoundW'(1);
      QueueSelect: head_left = members_waiting;
      QueueRank: head_left = members_waiting - BoundW'(1);
      QueueBest: head_left = members_waiting - BoundW'(2);
      QueueDecide: head_left = members_waiting - BoundW'(3);
      QueueRead: head_left = members_waiting + BoundW'(4);
      QueueReadData: head_left = members_waiting + BoundW'(3);
      QueueWrite: head_left = members_waiting + BoundW'(2);
      default: head_left = members_waiting;
    endcase
    queue_left = (sched_state_q inside {SchedRun, SchedSweep}) ?
        BoundW'(14) * BoundW'(queue_count) + head_left : '0;
    unique case (sched_state_q)
      SchedLoad: sched_left = status_bound + BoundW'(3);
      SchedRun: sched_left = status_bound + BoundW'(2);
      SchedSweep: sched_left = status_bound + BoundW'(1);
      SchedFilter: sched_left = sched_dup_start_valid ? status_bound : cycles_left;
      default: sched_left = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_count_q <= '0;
      pop_count_q  <= '0;
    end else if (job_accept) begin
      push_count_q <= '0;
      pop_count_q  <= '0;
    end else begin
      if (osdq_push) push_count_q <= push_count_q + BoundW'(1);
      if (osdq_pop) pop_count_q <= pop_count_q + BoundW'(1);
    end
  end

  always_comb begin
    if (rst_n && past_valid_q) begin
      // Job copy
      f_job_open : assert (job_open_q == (sched_state_q != SchedIdle));
      f_job_parity : assert (job_parity_copy_q == job_parity_q);
      f_job_size : assert (job_size_q == job_num_cand_q);
      f_recorded :
      assert (((recorded_q | write_pending) == record_done_q) &&
              ((recorded_q & write_pending) == '0));
      f_recorded_in_job : assert ((recorded_q & ~below(job_size_q)) == '0);

      // Duplicate filter
      f_dup_filter_state : assert ((dup_state_q == DupIdle) || (sched_state_q == SchedFilter));
      f_dup_state_range : assert (dup_state_q <= DupFinish);
      f_dup_start :
      assert (!sched_dup_start_valid || (sched_state_q == SchedFilter && dup_state_q == DupIdle));
      f_dup_done :
      assert (!dup_sched_done_valid || (sched_state_q == SchedFilter && dup_state_q == DupIdle));
      f_filter_busy :
      assert ((sched_state_q != SchedFilter) || sched_dup_start_valid ||
              (dup_state_q != DupIdle) || dup_sched_done_valid);
      f_filter_wait :
      assert (filter_wait_q == (((sched_state_q == SchedFilter) && !sched_dup_start_valid) ||
                                (sched_state_q == SchedDone)));
      f_filter_no_write :
      assert ((dup_state_q == DupIdle) || (!sched_rbuf_wr_valid && !osdq_rbuf_req_valid));
      f_pass_recorded : assert ((pass_rows & ~recorded_q) == '0);
      f_pass_clear : assert (!(sched_state_q inside {SchedIdle, SchedDone}) || pass_rows == '0);
      f_dup_parity : assert ((dup_state_q == DupIdle) || dup_parity_q == job_parity_q);
      if (dup_state_q inside {[DupPick : DupWrite]}) begin
        f_rows_pass : assert ((rows_left_q & ~pass_rows) == '0);
      end
      if (dup_state_q inside {[DupRow : DupWrite]}) begin
        f_row_one : assert (one_hot(row_one_hot_q) && (row_one_hot_q & ~pass_rows) == '0);
        f_row_apart : assert ((row_one_hot_q & rows_left_q) == '0);
      end
      if (dup_state_q inside {[DupCompare : DupWrite]}) begin
        f_row_index : assert ((MaxCand'(1) << row_index_q) == row_one_hot_q);
      end
      if (dup_state_q inside {[DupCheck : DupOtherData]}) begin
        f_beaters : assert ((beaters_q & ~(pass_rows & ~row_one_hot_q)) == '0);
      end
      if (dup_state_q inside {[DupReadRow : DupOtherData]}) begin
        f_beater_read : assert (beaters_q != '0 && other_one_hot_q == lowest_one(beaters_q));
      end
      f_dup_request :
      assert (dup_rbuf_req_valid == (dup_state_q inside {DupReadRow, DupReadOther, DupWrite}));
      if (dup_rbuf_req_valid) begin
        f_dup_request_write : assert (dup_rbuf_req_write == (dup_state_q == DupWrite));
        f_dup_request_half : assert (dup_rbuf_req_half == dup_parity_q);
      end
      if (dup_state_q == DupWrite) f_dup_request_row : assert (dup_rbuf_req_index == row_index_q);
      if (filter_wait_q) begin
        f_filter_left : assert ((filter_cycles_q + cycles_left) <= status_bound);
      end

      // Time after the last record
      f_recover_open : assert (recover_open_q == osd_recover_busy_q);
      f_recover_busy : assert (!osd_recover_busy_q || osdq_state_q == QueueRecoverWait);
      f_recover_wait :
      assert ((osdq_state_q != QueueRecoverWait) || osd_recover_busy_q || sched_osdq_recover_done);
      f_recover_done : assert (!sched_osdq_recover_done || osdq_state_q == QueueRecoverWait);
      f_recover_ready : assert (!osd_recover_ready_q || osdq_state_q == QueueRecover);
      f_osd_run : assert ((osdq_state_q != QueueRun) || osd_running_q);
      f_osd_running : assert (!osd_running_q || osdq_state_q == QueueRun || sched_osd_flush_valid);
      f_flush : assert (!sched_osd_flush_valid || osdq_state_q == QueuePick);
      f_pair_pick : assert (!(pair_first_valid_q || pair_key_valid_q) || pair_pending_q != '0);
      f_unbuilt_members :
      assert ((!slot_busy_q[0] || slot_built_q[0] || slot_members_q[0] != '0) &&
              (!slot_busy_q[1] || slot_built_q[1] || slot_members_q[1] != '0));
      f_sweep_halves :
      assert ((sched_state_q != SchedSweep) ||
              (half0_state_q != HalfRecover && half1_state_q != HalfRecover));
      f_wait_load :
      assert ((sched_state_q != SchedLoad) || sched_osdq_job_valid || member_wait_q == '0);
      f_push_count : assert (push_count_q <= ones(recorded_q));
      f_queue_count :
      assert (((BoundW + 1)'(queue_count) + (BoundW + 1)'(pop_count_q)) ==
              (BoundW + 1)'(push_count_q));
      f_pop_head :
      assert ((osdq_state_q == QueueIdle) || !(sched_state_q inside {SchedRun, SchedSweep}) ||
              pop_count_q != '0);
      f_open_mask :
      assert ((open_mask_q == '0) || sched_osdq_member_valid || active_members_q != '0 ||
              collect_member_state_q != 2'd0);
      f_tail_idle : assert (tail_q || tail_cycles_q == '0);
      if (tail_q) begin
        f_tail_state : assert (sched_state_q != SchedIdle && all_recorded);
        f_tail_quiet :
        assert (!sched_rbuf_wr_valid && !sched_osdq_member_valid && open_mask_q == '0 &&
                active_members_q == '0 && collect_member_state_q == 2'd0 &&
                !sweep_first_valid_q);
        f_tail_left :
        assert ((tail_cycles_q + queue_left + request_left + sched_left) <= tail_bound);
      end

      // OSD queue
      f_osdq_quiet : assert ((sched_state_q inside {SchedRun, SchedSweep}) || osdq_quiet);
      f_osdq_pending : assert ((osdq_state_q != QueueIdle) || pending_q == '0);
      f_pending_wait : assert ((pending_q & ~member_wait_q) == '0);
      f_wait_recorded : assert (sched_osdq_job_valid || ((member_wait_q & ~recorded_q) == '0));
      f_osdq_job : assert (!sched_osdq_job_valid || sched_state_q == SchedLoad);
      if (sched_osdq_member_valid) begin
        f_member_write :
        assert (sched_rbuf_wr_valid && sched_rbuf_wr_index == sched_osdq_member_index);
      end
      if (osdq_state_q inside {[QueueSelect : QueueDecide]}) begin
        f_member_pick :
        assert (one_hot(
            member_one_hot_q
        ) && (member_one_hot_q & ~member_wait_q) == '0 && (member_one_hot_q & pending_q) == '0);
      end
      if (osdq_state_q inside {[QueueRank : QueueDecide]}) begin
        f_member_index : assert ((MaxCand'(1) << member_index_q) == member_one_hot_q);
      end
      if (osdq_state_q inside {[QueueRank : QueueWrite]}) begin
        f_member_recorded : assert (recorded_q[member_index_q] && member_index_q < job_size_q);
      end
      f_osdq_request :
      assert (osdq_rbuf_req_valid == (osdq_state_q inside {QueueRead, QueueWrite}));
      if (osdq_rbuf_req_valid) begin
        f_osdq_request_write : assert (osdq_rbuf_req_write == (osdq_state_q == QueueWrite));
        f_osdq_request_row :
        assert (osdq_rbuf_req_index == member_index_q && osdq_rbuf_req_half == job_parity_q);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      c_osd_admitted : cover (osdq_state_q == QueueRecover);
      c_tail_osd : cover (tail_q && osdq_state_q == QueueRecover);
      c_osd_refused : cover (osdq_state_q == QueueAdmit && !sched_osdq_abort && !osdq_fits_q);
      c_duplicate_removed : cover (dup_update);
      c_abort : cover (sched_eng_done_valid && job_abort_q);
      c_status_four : cover (sched_eng_done_valid && job_size_q == CandW'(4));
    end
    c_reset_in_job : cover (!rst_n && job_busy_q);
  end

endmodule
