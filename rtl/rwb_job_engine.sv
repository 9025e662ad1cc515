// Descriptor ring fetch, the two job contexts and the hand-off of jobs in ring order.
module rwb_job_engine
  import rwb_pkg::*;
#(
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned ID_W   = 4
) (
    input logic clk,
    input logic rst_n,

    // REGISTERS
    // Only the ring fields of the configuration are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                           regs_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           regs_eng_abort,
    input  logic                           regs_eng_enable_set,
    output logic          [RingIndexW-1:0] eng_regs_head,
    output logic                           eng_regs_idle,
    output logic          [           1:0] eng_regs_jobs_held,
    output logic                           eng_regs_job_valid,
    output job_event_t                     eng_regs_job,
    output logic                           eng_regs_error_valid,
    output engine_error_e                  eng_regs_error_code,
    output logic          [RingIndexW-1:0] eng_regs_error_index,

    // DESCRIPTOR READS
    output logic [  ID_W-1:0] m_axi_arid,
    output logic [ADDR_W-1:0] m_axi_araddr,
    output logic [       7:0] m_axi_arlen,
    output logic [       2:0] m_axi_arsize,
    output logic [       1:0] m_axi_arburst,
    output logic              m_axi_arvalid,
    input  logic              m_axi_arready,
    // Every read uses ID 0 and is one burst of known length, so RID and RLAST carry nothing new.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  ID_W-1:0] m_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [     127:0] m_axi_rdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [       1:0] m_axi_rresp,
    input  logic              m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              m_axi_rvalid,
    output logic              m_axi_rready,

    // SOFT BUFFER
    output logic         eng_sbuf_bind_valid,
    input  logic         eng_sbuf_bind_ready,
    output bind_t        eng_sbuf_bind,
    output logic         eng_sbuf_bind_aborted,
    output logic         eng_sbuf_abort,
    input  logic         sbuf_eng_done_valid,
    input  stream_done_t sbuf_eng_done,
    input  logic         sbuf_eng_first_valid,
    input  logic         sbuf_eng_first_bank,

    // SCHEDULER
    output logic                    eng_sched_job_valid,
    input  logic                    eng_sched_job_ready,
    output job_ctx_t                eng_sched_job,
    output logic                    eng_sched_abort,
    input  logic                    sched_eng_cand_req_valid,
    input  logic                    sched_eng_cand_req_parity,
    input  logic        [CandW-1:0] sched_eng_cand_req_index,
    output logic                    eng_sched_cand_valid,
    output cand_entry_t             eng_sched_cand,
    input  logic                    sched_eng_done_valid,
    input  job_result_t             sched_eng_done,

    // RESULT WRITER
    output logic                         eng_wr_job_valid,
    input  logic                         eng_wr_job_ready,
    output writeback_t                   eng_wr_job,
    output logic            [CycleW-1:0] eng_wr_cycle,
    input  logic                         wr_eng_done_valid,
    input  writeback_done_t              wr_eng_done
);

  localparam int unsigned CandRows = MaxCand / CandPerBeat;
  localparam int unsigned TableDepth = 2 * CandRows;
  localparam int unsigned TableAddrW = $clog2(TableDepth);
  localparam int unsigned KindFieldsW = MaxRnti + SizeW + AlW;
  localparam int unsigned DescBytesLog2 = 8;

  if (ADDR_W <= 32 || ADDR_W > HostAddrW) begin : g_bad_addr_w
    $error("rwb_job_engine: ADDR_W %0d must be 33 to %0d", ADDR_W, HostAddrW);
  end

  typedef enum logic [2:0] {
    FETCH_IDLE = 3'd0,
    FETCH_ADDR = 3'd1,
    FETCH_DATA = 3'd2,
    FETCH_END  = 3'd3,
    FETCH_BIND = 3'd4
  } fetch_state_e;

  // CYCLE COUNTER
  logic [CycleW-1:0] cycle_d;

  assign cycle_d = eng_wr_cycle + CycleW'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_wr_cycle <= '0;
    end else begin
      eng_wr_cycle <= cycle_d;
    end
  end

  // JOB CONTEXTS
  job_state_e                     job_state_q      [2];
  job_state_e                     job_state_d      [2];
  logic          [           1:0] job_aborted_q;
  logic          [           1:0] job_aborted_d;
  logic          [           1:0] job_stream_cut_q;
  logic          [           1:0] job_stream_cut_d;
  desc_header_t                   job_header_q     [2];
  logic          [           1:0] job_malformed_q;
  logic          [           7:0] job_check_code_q [2];
  logic          [           7:0] job_check_index_q[2];
  logic          [RingIndexW-1:0] job_ring_index_q [2];
  logic          [    CycleW-1:0] job_start_cycle_q[2];
  logic          [    CycleW-1:0] job_first_cycle_q[2];
  logic          [      CceW-1:0] job_cce_arrived_q[2];
  stream_flags_t                  job_flags_q      [2];
  job_result_t                    job_result_q     [2];

  // RING STATE
  fetch_state_e                   fetch_state_q;
  fetch_state_e                   fetch_state_d;
  logic          [RingIndexW-1:0] fetch_index_q;
  logic                           fetch_parity_q;
  logic                           sched_parity_q;
  logic                           write_parity_q;
  logic                           halted_q;
  logic          [RingIndexW-1:0] ring_mask;
  logic                           ring_pending;
  logic                           fetch_start;

  assign ring_mask = ~({RingIndexW{1'b1}} << regs_cfg.ring_size_log2);
  assign ring_pending = |((fetch_index_q ^ regs_cfg.ring_tail) & ring_mask);

  assign fetch_start = (fetch_state_q == FETCH_IDLE) && regs_cfg.enable && !halted_q &&
      ring_pending && (job_state_q[fetch_parity_q] == JOB_FREE);

  // DESCRIPTOR READ
  logic       ar_take;
  logic       r_take;
  logic [3:0] r_count_q;
  logic       r_last_take;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign r_last_take = r_take && (r_count_q == 4'(DescBeats - 1));

  assign m_axi_arid = '0;
  assign m_axi_arlen = 8'(DescBeats - 1);
  assign m_axi_arsize = 3'd4;
  assign m_axi_arburst = 2'b01;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
    end else if (fetch_start || ar_take) begin
      m_axi_arvalid <= fetch_start;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_start) begin
      m_axi_araddr <= {
        regs_cfg.ring_base[ADDR_W-1:DescBytesLog2] + (ADDR_W - DescBytesLog2)'(fetch_index_q),
        {DescBytesLog2{1'b0}}
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_rready <= 1'b0;
    end else if (ar_take || r_last_take) begin
      m_axi_rready <= ar_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_count_q <= '0;
    end else if (ar_take || r_take) begin
      r_count_q <= ar_take ? '0 : r_count_q + 4'd1;
    end
  end

  // DESCRIPTOR CHECKS
  logic                          check_beat_valid;
  logic        [            3:0] check_beat_index;
  logic        [      BeatW-1:0] check_beat_data;
  logic                          check_row_valid;
  logic        [            3:0] check_row_index;
  cand_entry_t [CandPerBeat-1:0] check_row;
  logic                          check_done_valid;
  desc_check_t                   check_done;

  rwb_desc_check u_desc_check (
      .clk                 (clk),
      .rst_n               (rst_n),
      .eng_check_start     (fetch_start),
      .eng_check_beat_valid(r_take),
      .eng_check_beat_data (m_axi_rdata),
      .eng_check_beat_error(m_axi_rresp[1]),
      .check_eng_beat_valid(check_beat_valid),
      .check_eng_beat_index(check_beat_index),
      .check_eng_beat_data (check_beat_data),
      .check_eng_row_valid (check_row_valid),
      .check_eng_row_index (check_row_index),
      .check_eng_row       (check_row),
      .check_eng_done_valid(check_done_valid),
      .check_eng_done      (check_done)
  );

  // CANDIDATE TABLE
  // Rows of four entries, with the parity in the low address bit so that no adder sits on the
  // scheduler's read address. A PBCH block keeps its cell ID and L_max flag in the place of the
  // level, size and RNTI mask, which are constant for it, so the table keeps its width.
  typedef struct packed {
    logic [7:0]             check_code;
    logic [KindFieldsW-1:0] kind_fields;  // rnti_mask, dci_size, al_log2, or the block's fields
    logic [7:0]             first_cce;
  } table_entry_t;

  localparam int unsigned TableW = CandPerBeat * $bits(table_entry_t);

  table_entry_t [CandPerBeat-1:0] table_wdata;
  logic         [     TableW-1:0] table_rdata;
  table_entry_t [CandPerBeat-1:0] table_row;
  table_entry_t                   table_entry;
  logic         [            1:0] cand_lane_q;
  logic                           cand_pbch_q;

  always_comb begin
    for (int lane = 0; lane < CandPerBeat; lane++) begin
      table_wdata[lane].check_code = check_row[lane].check_code;
      table_wdata[lane].first_cce  = check_row[lane].first_cce;
      if (job_header_q[fetch_parity_q].pbch) begin
        table_wdata[lane].kind_fields = KindFieldsW'({
          check_row[lane].lmax64, check_row[lane].cell_id
        });
      end else begin
        table_wdata[lane].kind_fields = {
          check_row[lane].rnti_mask, check_row[lane].dci_size, check_row[lane].al_log2
        };
      end
    end
  end

  rwb_ram_1r1w #(
      .DEPTH(TableDepth),
      .WIDTH(TableW)
  ) u_cand_table (
      .clk  (clk),
      .we   (check_row_valid),
      .waddr(TableAddrW'({check_row_index, fetch_parity_q})),
      .wdata(table_wdata),
      .re   (sched_eng_cand_req_valid),
      .raddr(TableAddrW'({sched_eng_cand_req_index[CandW-1:2], sched_eng_cand_req_parity})),
      .rdata(table_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_sched_cand_valid <= 1'b0;
    end else begin
      eng_sched_cand_valid <= sched_eng_cand_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_eng_cand_req_valid) begin
      cand_lane_q <= sched_eng_cand_req_index[1:0];
      cand_pbch_q <= job_header_q[sched_eng_cand_req_parity].pbch;
    end
  end

  assign table_row   = table_rdata;
  assign table_entry = table_row[cand_lane_q];

  always_comb begin
    eng_sched_cand            = '0;
    eng_sched_cand.check_code = table_entry.check_code;
    eng_sched_cand.first_cce  = table_entry.first_cce;
    if (cand_pbch_q) begin
      eng_sched_cand.al_log2 = PbchAlLog2;
      eng_sched_cand.dci_size = SizeW'(PbchA);
      eng_sched_cand.rnti_mask = MaxRnti'(1);
      {eng_sched_cand.lmax64, eng_sched_cand.cell_id} = table_entry.kind_fields[CellIdW:0];
    end else begin
      {eng_sched_cand.rnti_mask, eng_sched_cand.dci_size, eng_sched_cand.al_log2} =
          table_entry.kind_fields;
    end
  end

  // FETCH SEQUENCE
  logic fetch_error_wait;
  logic fetch_failed;
  logic fetch_accept;
  logic fetch_error_now;
  logic bind_take;
  logic write_error_now;

  assign write_error_now = wr_eng_done_valid &&
      (wr_eng_done.record_error || wr_eng_done.status_error);

  // A write error reported in the same cycle keeps the fetch result back for one cycle, because
  // the error port carries one report at a time.
  assign fetch_error_wait = (fetch_state_q == FETCH_END) && write_error_now;
  assign fetch_failed = check_done.read_error || check_done.status_misaligned;
  assign fetch_error_now = (fetch_state_q == FETCH_END) && !fetch_error_wait && fetch_failed;
  assign fetch_accept = (fetch_state_q == FETCH_END) && !fetch_error_wait && !fetch_failed;
  assign bind_take = eng_sbuf_bind_valid && eng_sbuf_bind_ready;

  always_comb begin
    fetch_state_d = fetch_state_q;
    case (fetch_state_q)
      FETCH_IDLE: if (fetch_start) fetch_state_d = FETCH_ADDR;
      FETCH_ADDR: if (ar_take) fetch_state_d = FETCH_DATA;
      FETCH_DATA: if (check_done_valid) fetch_state_d = FETCH_END;
      FETCH_END: begin
        if (fetch_error_now) fetch_state_d = FETCH_IDLE;
        else if (fetch_accept) fetch_state_d = FETCH_BIND;
      end
      FETCH_BIND: if (bind_take) fetch_state_d = FETCH_IDLE;
      default: fetch_state_d = FETCH_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_state_q <= FETCH_IDLE;
    end else begin
      fetch_state_q <= fetch_state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_index_q  <= '0;
      fetch_parity_q <= 1'b0;
    end else if (fetch_accept) begin
      fetch_index_q  <= (fetch_index_q + RingIndexW'(1)) & ring_mask;
      fetch_parity_q <= !fetch_parity_q;
    end
  end

  // SOFT BUFFER BIND
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_sbuf_bind_valid <= 1'b0;
    end else if (fetch_accept || bind_take) begin
      eng_sbuf_bind_valid <= fetch_accept;
    end
  end

  // A bind offered before the abort and taken after it is marked here from the cycle after the
  // pulse. The soft buffer marks one taken in the pulse cycle itself.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_sbuf_bind_aborted <= 1'b0;
    end else if (fetch_accept || regs_eng_abort) begin
      eng_sbuf_bind_aborted <= fetch_accept ? job_aborted_d[fetch_parity_q] : 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_accept) begin
      eng_sbuf_bind.occasion  <= job_header_q[fetch_parity_q].occasion;
      eng_sbuf_bind.malformed <= check_done.header_code != CheckNone;
      eng_sbuf_bind.num_cce   <= job_header_q[fetch_parity_q].num_cce;
      eng_sbuf_bind.bank      <= fetch_parity_q;
    end
  end

  // SCHEDULER HAND-OFF
  logic            sched_job_ready;
  logic            sched_load;
  logic            sched_skip;
  logic            sched_take;
  logic [CceW-1:0] sched_cce_arrived;

  assign sched_job_ready = job_state_q[sched_parity_q] == JOB_READY;
  assign sched_skip = sched_job_ready && job_malformed_q[sched_parity_q];
  assign sched_load = sched_job_ready && !job_malformed_q[sched_parity_q] && !eng_sched_job_valid;
  assign sched_take = eng_sched_job_valid && eng_sched_job_ready;

  // An occasion ended by the abort makes no UNDERRUN final, so the scheduler is given every CCE
  // and its sweep writes those candidates ABORTED.
  assign sched_cce_arrived = job_stream_cut_q[sched_parity_q] ? '1 :
      job_cce_arrived_q[sched_parity_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_sched_job_valid <= 1'b0;
    end else if (sched_load || sched_take) begin
      eng_sched_job_valid <= sched_load;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_load) begin
      eng_sched_job.aborted          <= job_aborted_q[sched_parity_q];
      eng_sched_job.rnti             <= job_header_q[sched_parity_q].rnti;
      eng_sched_job.cycle_budget     <= job_header_q[sched_parity_q].cycle_budget;
      eng_sched_job.start_cycle      <= job_start_cycle_q[sched_parity_q];
      eng_sched_job.first_beat_cycle <= job_first_cycle_q[sched_parity_q];
      eng_sched_job.osd_rnti_mask    <= job_header_q[sched_parity_q].osd_rnti_mask;
      eng_sched_job.pbch             <= job_header_q[sched_parity_q].pbch;
      eng_sched_job.early_reject     <= job_header_q[sched_parity_q].early_reject;
      eng_sched_job.adaptive         <= job_header_q[sched_parity_q].adaptive;
      eng_sched_job.dup_enable       <= job_header_q[sched_parity_q].dup_enable;
      eng_sched_job.osd_enable       <= job_header_q[sched_parity_q].osd_enable;
      eng_sched_job.cce_arrived      <= sched_cce_arrived;
      eng_sched_job.num_cand         <= CandW'(job_header_q[sched_parity_q].num_cand);
      eng_sched_job.parity           <= sched_parity_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_parity_q <= 1'b0;
    end else if (sched_load || sched_skip) begin
      sched_parity_q <= !sched_parity_q;
    end
  end

  // WRITER HAND-OFF
  logic           write_load;
  logic           write_take;
  logic           write_parity_malformed;
  logic           write_parity_aborted;
  status_record_t write_status;

  assign write_load = (job_state_q[write_parity_q] == JOB_DONE) && !eng_wr_job_valid;
  assign write_take = eng_wr_job_valid && eng_wr_job_ready;

  // A MALFORMED job never reaches the scheduler, so its result fields are stale and are masked.
  assign write_parity_malformed = job_malformed_q[write_parity_q];
  assign write_parity_aborted = job_aborted_q[write_parity_q] ||
      (!write_parity_malformed && job_result_q[write_parity_q].aborted);

  always_comb begin
    write_status = '0;
    write_status.job_tag = job_header_q[write_parity_q].job_tag;
    write_status.check_code = job_check_code_q[write_parity_q];
    write_status.check_index = job_check_index_q[write_parity_q];
    write_status.ring_index = job_ring_index_q[write_parity_q];
    if (write_parity_aborted) write_status.completion = COMPLETION_ABORTED;
    else if (write_parity_malformed) write_status.completion = COMPLETION_MALFORMED;
    else write_status.completion = COMPLETION_OK;
    if (!write_parity_malformed) begin
      write_status.flags        = job_flags_q[write_parity_q];
      write_status.num_cand     = job_header_q[write_parity_q].num_cand;
      write_status.cce_arrived  = job_cce_arrived_q[write_parity_q];
      write_status.passes       = job_result_q[write_parity_q].passes;
      write_status.osd_attempts = job_result_q[write_parity_q].osd_attempts;
      write_status.osd_passes   = job_result_q[write_parity_q].osd_passes;
      write_status.duplicates   = job_result_q[write_parity_q].duplicates;
      write_status.escalations  = job_result_q[write_parity_q].escalations;
      write_status.rejections   = job_result_q[write_parity_q].rejections;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_wr_job_valid <= 1'b0;
    end else if (write_load || write_take) begin
      eng_wr_job_valid <= write_load;
    end
  end

  always_ff @(posedge clk) begin
    if (write_load) begin
      eng_wr_job.status <= write_status;
      eng_wr_job.start_cycle <= job_start_cycle_q[write_parity_q];
      eng_wr_job.status_addr <= job_header_q[write_parity_q].status_addr;
      eng_wr_job.result_addr <= job_header_q[write_parity_q].result_addr;
      eng_wr_job.num_records <= write_parity_malformed ? '0 :
          CandW'(job_header_q[write_parity_q].num_cand);
      eng_wr_job.parity <= write_parity_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_parity_q <= 1'b0;
    end else if (write_load) begin
      write_parity_q <= !write_parity_q;
    end
  end

  // CONTEXT STATE
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      job_state_d[p]      = job_state_q[p];
      job_aborted_d[p]    = job_aborted_q[p];
      job_stream_cut_d[p] = job_stream_cut_q[p];

      case (job_state_q[p])
        JOB_FREE: if (fetch_start && (fetch_parity_q == 1'(p))) job_state_d[p] = JOB_FETCH;
        JOB_FETCH: begin
          if (fetch_parity_q == 1'(p)) begin
            if (fetch_error_now) job_state_d[p] = JOB_FREE;
            else if (fetch_accept) job_state_d[p] = JOB_BIND;
          end
        end
        JOB_BIND: if (bind_take) job_state_d[p] = JOB_STREAM;
        JOB_STREAM: begin
          if (sbuf_eng_done_valid && (sbuf_eng_done.bank == 1'(p))) job_state_d[p] = JOB_READY;
        end
        JOB_READY: begin
          if (sched_parity_q == 1'(p)) begin
            if (sched_skip) job_state_d[p] = JOB_DONE;
            else if (sched_load) job_state_d[p] = JOB_SCHED;
          end
        end
        JOB_SCHED: begin
          if (sched_eng_done_valid && (sched_eng_done.parity == 1'(p))) job_state_d[p] = JOB_DONE;
        end
        JOB_DONE: if (write_load && (write_parity_q == 1'(p))) job_state_d[p] = JOB_WRITE;
        JOB_WRITE: begin
          if (wr_eng_done_valid && (wr_eng_done.parity == 1'(p))) job_state_d[p] = JOB_FREE;
        end
        default:  job_state_d[p] = JOB_FREE;
      endcase

      // Jobs handed to the writer, in this cycle included, keep their status, and every other
      // held job ends as ABORTED. A fetch that starts in the pulse cycle is held by then. The
      // occasion of a job not yet past its stream ends with the pulse.
      if (fetch_start && (fetch_parity_q == 1'(p))) begin
        job_aborted_d[p]    = regs_eng_abort;
        job_stream_cut_d[p] = regs_eng_abort;
      end else if (regs_eng_abort && (job_state_q[p] != JOB_FREE) &&
                   (job_state_q[p] != JOB_WRITE) && (job_state_d[p] != JOB_WRITE)) begin
        job_aborted_d[p] = 1'b1;
        if (job_state_d[p] inside {JOB_FETCH, JOB_BIND, JOB_STREAM}) job_stream_cut_d[p] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state_q[0]   <= JOB_FREE;
      job_state_q[1]   <= JOB_FREE;
      job_aborted_q    <= '0;
      job_stream_cut_q <= '0;
    end else begin
      job_state_q[0]   <= job_state_d[0];
      job_state_q[1]   <= job_state_d[1];
      job_aborted_q    <= job_aborted_d;
      job_stream_cut_q <= job_stream_cut_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_malformed_q <= '0;
    end else if (fetch_accept) begin
      job_malformed_q[fetch_parity_q] <= check_done.header_code != CheckNone;
    end
  end

  // CONTEXT FIELDS
  for (genvar p = 0; p < 2; p++) begin : g_context
    logic fetching;
    logic header_beat;
    logic address_beat;
    logic rnti_beat;

    assign fetching = (job_state_q[p] == JOB_FETCH) && (fetch_parity_q == 1'(p));
    assign header_beat = fetching && check_beat_valid && (check_beat_index == 4'd0);
    assign address_beat = fetching && check_beat_valid && (check_beat_index == 4'd1);
    assign rnti_beat = fetching && check_beat_valid && (check_beat_index == 4'd2);

    always_ff @(posedge clk) begin
      if (fetch_start && (fetch_parity_q == 1'(p))) begin
        job_ring_index_q[p]  <= fetch_index_q;
        job_start_cycle_q[p] <= cycle_d;
      end
    end

    // Address bits at and above ADDR_W are dropped here. A PBCH job's RNTI fields are replaced
    // as they arrive by the single RNTI 0, so the units downstream need no PBCH case for them.
    logic header_pbch;

    assign header_pbch = check_beat_data[44];

    always_ff @(posedge clk) begin
      if (header_beat) begin
        job_header_q[p].job_tag       <= check_beat_data[15:0];
        job_header_q[p].num_cce       <= check_beat_data[23:16];
        job_header_q[p].num_cand      <= check_beat_data[31:24];
        job_header_q[p].num_rnti      <= header_pbch ? 4'd1 : check_beat_data[35:32];
        job_header_q[p].osd_enable    <= check_beat_data[40];
        job_header_q[p].dup_enable    <= !header_pbch && check_beat_data[41];
        job_header_q[p].adaptive      <= check_beat_data[42];
        job_header_q[p].early_reject  <= check_beat_data[43];
        job_header_q[p].pbch          <= header_pbch;
        job_header_q[p].osd_rnti_mask <= header_pbch ? 8'h01 : check_beat_data[55:48];
        job_header_q[p].cycle_budget  <= check_beat_data[95:64];
        job_header_q[p].occasion      <= check_beat_data[103:96];
      end
      if (address_beat) begin
        job_header_q[p].result_addr <= HostAddrW'(check_beat_data[ADDR_W-1:0]);
        job_header_q[p].status_addr <= HostAddrW'(check_beat_data[64+:ADDR_W]);
      end
      if (rnti_beat) job_header_q[p].rnti <= job_header_q[p].pbch ? '0 : check_beat_data;
    end

    always_ff @(posedge clk) begin
      if (fetch_accept && (fetch_parity_q == 1'(p))) begin
        if (check_done.header_code != CheckNone) begin
          job_check_code_q[p]  <= check_done.header_code;
          job_check_index_q[p] <= NoCandidate;
        end else begin
          job_check_code_q[p]  <= check_done.cand_code;
          job_check_index_q[p] <= check_done.cand_index;
        end
      end
    end

    // The report comes one cycle after the beat, so the count is taken back by one.
    always_ff @(posedge clk) begin
      if ((job_state_q[p] == JOB_STREAM) && sbuf_eng_first_valid &&
          (sbuf_eng_first_bank == 1'(p))) begin
        job_first_cycle_q[p] <= eng_wr_cycle - CycleW'(1);
      end
    end

    always_ff @(posedge clk) begin
      if ((job_state_q[p] == JOB_STREAM) && sbuf_eng_done_valid &&
          (sbuf_eng_done.bank == 1'(p))) begin
        job_cce_arrived_q[p] <= sbuf_eng_done.cce_arrived;
        job_flags_q[p]       <= sbuf_eng_done.flags;
      end
    end

    always_ff @(posedge clk) begin
      if ((job_state_q[p] == JOB_SCHED) && sched_eng_done_valid &&
          (sched_eng_done.parity == 1'(p))) begin
        job_result_q[p] <= sched_eng_done;
      end
    end
  end

  // ABORT
  // The register pulse reaches the soft buffer and the scheduler in its own cycle, so that no
  // beat is taken and no decode starts for a held job from that cycle on.
  logic sched_abort_repeat;
  logic sched_abort_repeat_q;

  // A job loaded for the scheduler before the pulse and taken after it gets the pulse again in
  // the cycle after its hand-off, long before its first decode can start.
  assign sched_abort_repeat = sched_take && job_aborted_q[eng_sched_job.parity];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_abort_repeat_q <= 1'b0;
    end else begin
      sched_abort_repeat_q <= sched_abort_repeat;
    end
  end

  assign eng_sbuf_abort  = regs_eng_abort;
  assign eng_sched_abort = regs_eng_abort || sched_abort_repeat_q;

  // COMPLETION AND REGISTER REPORTS
  logic       done_parity;
  logic       done_malformed;
  logic       done_completed_malformed;
  job_event_t done_event;

  assign done_parity = wr_eng_done.parity;
  assign done_malformed = job_malformed_q[done_parity];
  assign done_completed_malformed = done_malformed && !job_aborted_q[done_parity];

  always_comb begin
    done_event = '0;
    done_event.malformed = done_completed_malformed;
    if (!done_malformed) begin
      done_event.stream_error = |job_flags_q[done_parity];
      done_event.records      = CandW'(job_header_q[done_parity].num_cand);
      done_event.passes       = job_result_q[done_parity].passes;
      done_event.osd_attempts = job_result_q[done_parity].osd_attempts;
      done_event.osd_passes   = job_result_q[done_parity].osd_passes;
      done_event.escalations  = job_result_q[done_parity].escalations;
      done_event.rejections   = job_result_q[done_parity].rejections;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_regs_head <= '0;
    end else if (wr_eng_done_valid) begin
      eng_regs_head <= (eng_regs_head + RingIndexW'(1)) & ring_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_regs_job_valid <= 1'b0;
    end else begin
      eng_regs_job_valid <= wr_eng_done_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_eng_done_valid) eng_regs_job <= done_event;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_regs_error_valid <= 1'b0;
      eng_regs_error_code  <= ENGINE_ERROR_NONE;
      eng_regs_error_index <= '0;
    end else begin
      eng_regs_error_valid <= write_error_now || fetch_error_now;
      if (write_error_now) begin
        eng_regs_error_code  <= ENGINE_ERROR_WRITE;
        eng_regs_error_index <= job_ring_index_q[done_parity];
      end else if (fetch_error_now) begin
        eng_regs_error_code  <= check_done.read_error ? ENGINE_ERROR_DESC_READ :
            ENGINE_ERROR_STATUS_ADDR;
        eng_regs_error_index <= fetch_index_q;
      end
    end
  end

  // HALT
  // The engine halts on its own report, because ENABLE from the registers falls two cycles later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q <= 1'b0;
    end else if (write_error_now || fetch_error_now || regs_eng_enable_set) begin
      halted_q <= write_error_now || fetch_error_now;
    end
  end

  // STATUS
  logic [1:0] held_count;

  assign held_count = 2'(job_state_d[0] != JOB_FREE) + 2'(job_state_d[1] != JOB_FREE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_regs_jobs_held <= '0;
      eng_regs_idle      <= 1'b1;
    end else begin
      eng_regs_jobs_held <= held_count;
      eng_regs_idle      <= (held_count == '0) && (fetch_state_d == FETCH_IDLE);
    end
  end

endmodule
