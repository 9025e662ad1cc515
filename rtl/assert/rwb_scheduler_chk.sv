// Record, job and handshake checks for rwb_scheduler.
module rwb_scheduler_chk
  import rwb_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            eng_sched_job_valid,
    input logic                            eng_sched_job_ready,
    input logic           [     CandW-1:0] eng_sched_job_num_cand,
    input logic                            eng_sched_job_parity,
    input logic                            eng_sched_job_osd_enable,
    input logic                            eng_sched_job_adaptive,
    input logic                            eng_sched_job_early_reject,
    input logic                            eng_sched_job_pbch,
    input logic                            eng_sched_abort,
    input logic                            sched_eng_cand_req_valid,
    input logic                            sched_eng_cand_req_parity,
    input logic           [     CandW-1:0] sched_eng_cand_req_index,
    input logic                            eng_sched_cand_valid,
    input logic                            sched_eng_done_valid,
    input job_result_t                     sched_eng_done,
    input logic                            sched_sbuf_gather_valid,
    input logic                            sched_sbuf_gather_ready,
    input gather_req_t                     sched_sbuf_gather,
    input logic                            sched_cc_req_valid,
    input logic                            sched_cc_req_ready,
    input construct_req_t                  sched_cc_req,
    input logic                            cc_sched_done_valid,
    input logic                            sched_rr_req_valid,
    input logic                            sched_rr_req_ready,
    input recover_req_t                    sched_rr_req,
    input logic                            rr_sched_done_valid,
    input logic                            sched_dec_start_valid,
    input logic                            sched_dec_start_ready,
    input decode_req_t                     sched_dec_start,
    input logic                            dec_sched_done_valid,
    input logic           [ ListLanes-1:0] dec_sched_done_escalate,
    input logic                            sched_dec_member_valid,
    input logic                            sched_dec_member_ready,
    input logic           [   MaxRnti-1:0] sched_dec_member_mask,
    input logic           [ ListLaneW-1:0] sched_dec_member_lane,
    input logic                            dec_sched_result_valid,
    input logic                            dec_sched_result_pass,
    input logic                            dec_sched_result_rejected,
    input logic           [  PayloadW-1:0] dec_sched_result_payload,
    input logic           [     RntiW-1:0] dec_sched_result_rnti_value,
    input logic           [RntiIndexW-1:0] dec_sched_result_rnti_index,
    input logic                            sched_osdq_job_valid,
    input logic                            sched_osdq_member_valid,
    input logic           [     CandW-1:0] sched_osdq_member_index,
    input logic           [           2:0] sched_osdq_member_flags,
    input logic                            sched_rbuf_wr_valid,
    input logic                            sched_rbuf_wr_half,
    input logic           [     CandW-1:0] sched_rbuf_wr_index,
    input result_record_t                  sched_rbuf_wr_record
);

  logic                 job_accept;
  logic                 job_held_q;
  logic                 job_parity_q;
  logic [    CandW-1:0] job_num_cand_q;
  logic                 job_abort_q;
  logic                 job_osd_q;
  logic [  MaxCand-1:0] job_cands_q;
  logic [  MaxCand-1:0] written_q;
  logic [          7:0] pass_count_q;
  logic                 cc_accept;
  logic                 rr_accept;
  logic                 start_accept;
  logic                 member_accept;
  logic [          1:0] cc_open_q;
  logic [          1:0] rr_open_q;
  logic                 decoding_q;
  logic [    SlotW-1:0] decode_slot_q;
  logic                 query_open_q;
  logic                 osdq_job_open_q;
  logic                 job_adaptive_q;
  logic                 decode_two_path_q;
  logic [ListLanes-1:0] decode_lanes_q;
  logic                 decode_half_q;
  logic [    SlotW-1:0] group_slot_q;
  logic [ListLanes-1:0] escalate_left_q;
  logic [ListLanes-1:0] escalate_first;
  logic [          7:0] escalation_count_q;
  logic                 job_early_reject_q;
  logic                 result_rejected;
  logic                 decode_rejected_q;
  logic                 decode_results_q;
  logic [          7:0] rejection_count_q;
  logic                 job_pbch_q;
  logic                 result_pass;

  assign job_accept    = eng_sched_job_valid && eng_sched_job_ready;
  assign cc_accept     = sched_cc_req_valid && sched_cc_req_ready;
  assign rr_accept     = sched_rr_req_valid && sched_rr_req_ready;
  assign start_accept  = sched_dec_start_valid && sched_dec_start_ready;
  assign member_accept = sched_dec_member_valid && sched_dec_member_ready;

  // JOB TRACKING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_held_q         <= 1'b0;
      job_parity_q       <= 1'b0;
      job_num_cand_q     <= '0;
      job_abort_q        <= 1'b0;
      job_osd_q          <= 1'b0;
      job_adaptive_q     <= 1'b0;
      job_early_reject_q <= 1'b0;
      job_pbch_q         <= 1'b0;
      job_cands_q        <= '0;
    end else if (job_accept) begin
      job_held_q         <= 1'b1;
      job_parity_q       <= eng_sched_job_parity;
      job_num_cand_q     <= eng_sched_job_num_cand;
      job_abort_q        <= eng_sched_abort;
      job_osd_q          <= eng_sched_job_osd_enable;
      job_adaptive_q     <= eng_sched_job_adaptive;
      job_early_reject_q <= eng_sched_job_early_reject;
      job_pbch_q         <= eng_sched_job_pbch;
      for (int unsigned i = 0; i < MaxCand; i++) begin
        job_cands_q[i] <= (CandW'(i) < eng_sched_job_num_cand);
      end
    end else begin
      if (sched_eng_done_valid) job_held_q <= 1'b0;
      if (eng_sched_abort && job_held_q) job_abort_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q    <= '0;
      pass_count_q <= '0;
    end else if (job_accept) begin
      written_q    <= '0;
      pass_count_q <= '0;
    end else if (sched_rbuf_wr_valid) begin
      written_q[sched_rbuf_wr_index] <= 1'b1;
      if (sched_rbuf_wr_record.outcome == OUTCOME_PASS) pass_count_q <= pass_count_q + 1'b1;
    end
  end

  // WORK IN FLIGHT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_open_q <= '0;
      rr_open_q <= '0;
    end else begin
      cc_open_q <= cc_open_q + 2'(cc_accept) - 2'(cc_sched_done_valid);
      rr_open_q <= rr_open_q + 2'(rr_accept) - 2'(rr_sched_done_valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoding_q    <= 1'b0;
      decode_slot_q <= '0;
      query_open_q  <= 1'b0;
    end else begin
      if (start_accept) begin
        decoding_q    <= 1'b1;
        decode_slot_q <= sched_dec_start.slot;
      end else if (dec_sched_done_valid) begin
        decoding_q <= 1'b0;
      end
      if (member_accept) query_open_q <= 1'b1;
      else if (dec_sched_result_valid) query_open_q <= 1'b0;
    end
  end

  // ESCALATION TRACKING
  assign escalate_first = escalate_left_q & (~escalate_left_q + ListLanes'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_two_path_q  <= 1'b0;
      decode_lanes_q     <= '0;
      decode_half_q      <= 1'b0;
      group_slot_q       <= '0;
      escalate_left_q    <= '0;
      escalation_count_q <= '0;
    end else begin
      if (start_accept) begin
        decode_two_path_q <= sched_dec_start.two_path;
        if (sched_dec_start.two_path) begin
          decode_lanes_q <= sched_dec_start.lane_valid;
          decode_half_q  <= sched_dec_start.half;
          group_slot_q   <= sched_dec_start.slot;
        end
      end
      if (job_accept) begin
        escalate_left_q <= '0;
      end else if (start_accept && !sched_dec_start.two_path) begin
        escalate_left_q <= escalate_left_q & ~escalate_first;
      end else if (dec_sched_done_valid && decoding_q && decode_two_path_q) begin
        escalate_left_q <= dec_sched_done_escalate & decode_lanes_q;
      end
      if (job_accept) begin
        escalation_count_q <= '0;
      end else if (dec_sched_done_valid && decoding_q && job_adaptive_q && !decode_two_path_q) begin
        escalation_count_q <= escalation_count_q + 1'b1;
      end
    end
  end

  // REJECTION TRACKING
  // A rejection is counted once per decode, at its first member result.
  assign result_rejected = dec_sched_result_valid && dec_sched_result_rejected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_rejected_q <= 1'b0;
      decode_results_q  <= 1'b0;
      rejection_count_q <= '0;
    end else begin
      if (job_accept || start_accept) begin
        decode_rejected_q <= 1'b0;
        decode_results_q  <= 1'b0;
      end else if (dec_sched_result_valid) begin
        decode_rejected_q <= dec_sched_result_rejected;
        decode_results_q  <= 1'b1;
      end
      if (job_accept) begin
        rejection_count_q <= '0;
      end else if (result_rejected && !decode_rejected_q) begin
        rejection_count_q <= rejection_count_q + 1'b1;
      end
    end
  end

  // OSD QUEUE ORDER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      osdq_job_open_q <= 1'b0;
    end else if (sched_osdq_job_valid) begin
      osdq_job_open_q <= 1'b1;
    end else if (sched_eng_done_valid) begin
      osdq_job_open_q <= 1'b0;
    end
  end

  // RESET
  // The first sample is left out, because a simulator that starts in two states with the reset
  // already low sees no reset edge before the first clock.
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !eng_sched_job_ready &&
      !sched_eng_cand_req_valid && !sched_eng_done_valid && !sched_sbuf_gather_valid &&
      !sched_cc_req_valid && !sched_rr_req_valid && !sched_dec_start_valid &&
      !sched_dec_member_valid && !sched_rbuf_wr_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        eng_sched_job_ready,
        sched_eng_cand_req_valid,
        sched_eng_done_valid,
        sched_sbuf_gather_valid,
        sched_cc_req_valid,
        sched_rr_req_valid,
        sched_dec_start_valid,
        sched_dec_member_valid,
        sched_rbuf_wr_valid
      }
  ));

  // JOB HANDSHAKE
  a_ready_only_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) eng_sched_job_ready |-> !job_held_q);

  a_done_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) sched_eng_done_valid |-> job_held_q);

  a_done_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_eng_done_valid |-> sched_eng_done.parity == job_parity_q);

  // OSD passes rewrite FAIL records written here into PASS records.
  a_done_passes :
  assert property (@(posedge clk) disable iff (!rst_n) sched_eng_done_valid |->
      sched_eng_done.passes == pass_count_q + sched_eng_done.osd_passes);

  a_done_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_eng_done_valid |-> sched_eng_done.aborted == job_abort_q);

  // Only PASS records can be duplicates.
  a_done_duplicates :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_eng_done_valid |-> sched_eng_done.duplicates <= sched_eng_done.passes);

  a_done_osd_off :
  assert property (@(posedge clk) disable iff (!rst_n) sched_eng_done_valid && !job_osd_q |->
      sched_eng_done.osd_attempts == '0 && sched_eng_done.osd_passes == '0);

  a_done_escalations :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_eng_done_valid |-> sched_eng_done.escalations == escalation_count_q);

  a_done_rejections :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_eng_done_valid |-> sched_eng_done.rejections == rejection_count_q);

  a_done_rejections_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_eng_done_valid && !job_early_reject_q |-> sched_eng_done.rejections == '0);

  a_done_osd_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_eng_done_valid |-> sched_eng_done.osd_passes <= sched_eng_done.passes);

  // CANDIDATE READS
  a_cand_req_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) sched_eng_cand_req_valid |->
      job_held_q && sched_eng_cand_req_index < job_num_cand_q &&
      sched_eng_cand_req_parity == job_parity_q);

  a_cand_response_timing :
  assert property (@(posedge clk) disable iff (!rst_n) eng_sched_cand_valid |-> $past(
      sched_eng_cand_req_valid
  ));

  // RECORDS
  // Each index below num_cand is written exactly once between the job's accept and its done.
  a_write_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) sched_rbuf_wr_valid |-> job_held_q);

  a_write_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rbuf_wr_valid |-> sched_rbuf_wr_half == job_parity_q);

  a_write_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rbuf_wr_valid |-> sched_rbuf_wr_index < job_num_cand_q);

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rbuf_wr_valid |-> !written_q[sched_rbuf_wr_index]);

  a_done_all_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_eng_done_valid |-> !sched_rbuf_wr_valid && (written_q | ~job_cands_q) == '1);

  a_aborted_only_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rbuf_wr_valid && sched_rbuf_wr_record.outcome == OUTCOME_ABORTED |-> job_abort_q);

  a_outcome_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rbuf_wr_valid |-> sched_rbuf_wr_record.outcome inside {OUTCOME_FAIL, OUTCOME_PASS,
      OUTCOME_INVALID, OUTCOME_UNDERRUN, OUTCOME_ABORTED});

  a_non_pass_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rbuf_wr_valid && sched_rbuf_wr_record.outcome != OUTCOME_PASS |->
      sched_rbuf_wr_record.payload == '0 && sched_rbuf_wr_record.rnti_value == '0 &&
      sched_rbuf_wr_record.rnti_index == '0 && sched_rbuf_wr_record.confidence == '0 &&
      !sched_rbuf_wr_record.multiple_match);

  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n) sched_rbuf_wr_valid |->
      sched_rbuf_wr_record.reserved7b == '0 && sched_rbuf_wr_record.reserved7a == '0 &&
      sched_rbuf_wr_record.reserved6 == '0 && sched_rbuf_wr_record.reserved5 == '0 &&
      sched_rbuf_wr_record.kept_index == '0 && !sched_rbuf_wr_record.duplicate &&
      !sched_rbuf_wr_record.osd && !sched_rbuf_wr_record.osd_skipped);

  a_check_code :
  assert property (@(posedge clk) disable iff (!rst_n) sched_rbuf_wr_valid |->
      (sched_rbuf_wr_record.check_code != CheckNone) ==
      (sched_rbuf_wr_record.outcome == OUTCOME_INVALID));

  a_undecoded_metric :
  assert property (@(posedge clk) disable iff (!rst_n) sched_rbuf_wr_valid &&
      sched_rbuf_wr_record.outcome inside {OUTCOME_INVALID, OUTCOME_UNDERRUN, OUTCOME_ABORTED}
      |-> sched_rbuf_wr_record.metric == '0);

  a_valid_pair :
  assert property (@(posedge clk) disable iff (!rst_n) sched_rbuf_wr_valid &&
      sched_rbuf_wr_record.outcome != OUTCOME_INVALID |->
      sched_rbuf_wr_record.al_log2 <= AlW'(MaxAlLog2) && sched_rbuf_wr_record.dci_size != '0 &&
      sched_rbuf_wr_record.dci_size <= SizeW'(MaxA));

  // RECORD FLAGS
  a_flags_adaptive :
  assert property (@(posedge clk) disable iff (!rst_n) sched_rbuf_wr_valid && !job_adaptive_q |->
      !sched_rbuf_wr_record.two_path && !sched_rbuf_wr_record.escalated);

  a_flags_list_only :
  assert property (@(posedge clk) disable iff (!rst_n) sched_rbuf_wr_valid &&
      !(sched_rbuf_wr_record.outcome inside {OUTCOME_PASS, OUTCOME_FAIL}) |->
      !sched_rbuf_wr_record.two_path && !sched_rbuf_wr_record.escalated &&
      !sched_rbuf_wr_record.rejected);

  a_flags_one :
  assert property (@(posedge clk) disable iff (!rst_n) sched_rbuf_wr_valid && job_adaptive_q &&
      sched_rbuf_wr_record.outcome inside {OUTCOME_PASS, OUTCOME_FAIL} |->
      sched_rbuf_wr_record.two_path != sched_rbuf_wr_record.escalated);

  // EARLY REJECTION
  // Only an eight-path decode of a job with early_reject is rejected, and every member of it is
  // a FAIL.
  a_result_rejected :
  assert property (@(posedge clk) disable iff (!rst_n) result_rejected |->
      !dec_sched_result_pass && job_early_reject_q && !decode_two_path_q);

  a_result_rejected_all :
  assert property (@(posedge clk) disable iff (!rst_n) dec_sched_result_valid && decode_results_q
      |-> dec_sched_result_rejected == decode_rejected_q);

  a_record_rejected :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rbuf_wr_valid && sched_rbuf_wr_record.rejected |->
      $past(
      result_rejected
  ) && sched_rbuf_wr_record.outcome == OUTCOME_FAIL && !sched_rbuf_wr_record.two_path);

  a_record_rejected_kept :
  assert property (@(posedge clk) disable iff (!rst_n) sched_rbuf_wr_valid && $past(
      result_rejected
  ) |-> sched_rbuf_wr_record.rejected);

  a_record_rejected_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rbuf_wr_valid && !job_early_reject_q |-> !sched_rbuf_wr_record.rejected);

  // The queue's entry names the decode's flags as its record does.
  a_osdq_member_flags :
  assert property (@(posedge clk) disable iff (!rst_n) sched_osdq_member_valid |->
      sched_rbuf_wr_valid && sched_osdq_member_index == sched_rbuf_wr_index &&
      sched_osdq_member_flags == {sched_rbuf_wr_record.rejected, sched_rbuf_wr_record.escalated,
                                  sched_rbuf_wr_record.two_path});

  // PBCH RECORDS
  // A PDCCH pass keeps the decoder's payload, and a PBCH pass leaves the stage with the write.
  assign result_pass = dec_sched_result_valid && dec_sched_result_pass;

  a_record_payload_pdcch :
  assert property (@(posedge clk) disable iff (!rst_n) sched_rbuf_wr_valid && !job_pbch_q && $past(
      result_pass
  ) |-> sched_rbuf_wr_record.payload == $past(
      dec_sched_result_payload
  ));

  a_record_payload_pbch :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rbuf_wr_valid && job_pbch_q && sched_rbuf_wr_record.outcome == OUTCOME_PASS |->
      sched_rbuf_wr_record.payload[PayloadW-1:PbchA] == '0 &&
      sched_rbuf_wr_record.rnti_index == '0 && sched_rbuf_wr_record.rnti_value == '0);

  a_record_pbch_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rbuf_wr_valid && job_pbch_q && sched_rbuf_wr_record.outcome != OUTCOME_INVALID |->
      sched_rbuf_wr_record.dci_size == SizeW'(PbchA) &&
      sched_rbuf_wr_record.al_log2 == PbchAlLog2);

  a_result_pbch_rnti :
  assert property (@(posedge clk) disable iff (!rst_n) result_pass && job_pbch_q |->
      dec_sched_result_rnti_index == '0 && dec_sched_result_rnti_value == '0);

  c_pbch_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      sched_rbuf_wr_valid && job_pbch_q && sched_rbuf_wr_record.outcome == OUTCOME_PASS);

  c_rejected_record :
  cover property (@(posedge clk) disable iff (!rst_n)
      sched_rbuf_wr_valid && sched_rbuf_wr_record.rejected);

  c_rejected_escalation :
  cover property (@(posedge clk) disable iff (!rst_n)
      sched_rbuf_wr_valid && sched_rbuf_wr_record.rejected && sched_rbuf_wr_record.escalated);

  c_rejected_merged :
  cover property (@(posedge clk) disable iff (!rst_n) result_rejected && decode_rejected_q);

  // ADAPTIVE STARTS
  a_start_release :
  assert property (@(posedge clk) disable iff (!rst_n) sched_dec_start_valid && !job_adaptive_q |->
      !sched_dec_start.two_path && sched_dec_start.lane == '0);

  a_two_path_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dec_start_valid && sched_dec_start.two_path |->
      sched_dec_start.lane_valid[0] && sched_dec_start.lane == '0);

  // Escalations follow their two-path decode, lowest lane first, from the same half and slot,
  // and no other decode starts before them.
  a_escalation_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dec_start_valid && job_adaptive_q && escalate_left_q != '0 |->
      !sched_dec_start.two_path && (ListLanes'(1) << sched_dec_start.lane) == escalate_first &&
      sched_dec_start.half == decode_half_q && sched_dec_start.slot == group_slot_q);

  a_escalation_only_escalated :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dec_start_valid && job_adaptive_q && escalate_left_q == '0 |->
      sched_dec_start.two_path);

  a_member_lane :
  assert property (@(posedge clk) disable iff (!rst_n) sched_dec_member_valid |->
      (decode_two_path_q ? decode_lanes_q[sched_dec_member_lane] &&
       !escalate_left_q[sched_dec_member_lane] : sched_dec_member_lane == '0));

  // HELD REQUESTS
  a_cc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_cc_req_valid && !sched_cc_req_ready |=> sched_cc_req_valid && $stable(
      sched_cc_req
  ));

  a_gather_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_sbuf_gather_valid && !sched_sbuf_gather_ready |=> sched_sbuf_gather_valid &&
      $stable(
      sched_sbuf_gather
  ));

  a_rr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rr_req_valid && !sched_rr_req_ready |=> sched_rr_req_valid && $stable(
      sched_rr_req
  ));

  a_start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dec_start_valid && !sched_dec_start_ready |=> sched_dec_start_valid &&
      $stable(
      sched_dec_start
  ));

  // A start is withdrawn in the cycle of an abort pulse, which is safe only because the decode
  // path takes every start in its first cycle.
  a_start_taken_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dec_start_valid |-> sched_dec_start_ready);

  a_no_start_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_accept |-> !job_abort_q && !(eng_sched_abort && job_held_q));

  a_member_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dec_member_valid && !sched_dec_member_ready |=> sched_dec_member_valid &&
      $stable(
      sched_dec_member_mask
  ));

  a_requests_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) sched_cc_req_valid ||
      sched_sbuf_gather_valid || sched_rr_req_valid || sched_dec_start_valid ||
      sched_dec_member_valid |-> job_held_q);

  a_gather_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_sbuf_gather_valid |-> sched_sbuf_gather.bank == job_parity_q);

  // WORK IN FLIGHT
  a_cc_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_sched_done_valid |-> cc_open_q != '0 || cc_accept);

  a_rr_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      rr_sched_done_valid |-> rr_open_q != '0 || rr_accept);

  a_open_limit :
  assert property (@(posedge clk) disable iff (!rst_n) cc_open_q <= 2'd2 && rr_open_q <= 2'd2);

  a_one_decode :
  assert property (@(posedge clk) disable iff (!rst_n) sched_dec_start_valid |-> !decoding_q);

  a_decode_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dec_sched_done_valid |-> decoding_q);

  a_member_after_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dec_member_valid |-> !decoding_q && !sched_dec_start_valid);

  // The decode path escalates only used lanes of a two-path decode.
  a_escalate_used :
  assert property (@(posedge clk) disable iff (!rst_n) dec_sched_done_valid && decoding_q |->
      (dec_sched_done_escalate & ~(decode_two_path_q ? decode_lanes_q : '0)) == '0);

  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dec_sched_result_valid |-> query_open_q);

  a_cc_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_cc_req_valid |-> !(decoding_q && sched_cc_req.slot == decode_slot_q));

  // A job leaves the scheduler only with nothing outstanding, so no late done or result can
  // land in the next job.
  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) sched_eng_done_valid |->
      cc_open_q == '0 && rr_open_q == '0 && !decoding_q && !query_open_q);

  // The queue's proof of its wait bits' reset value assumes this order.
  a_osdq_job_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_osdq_member_valid |-> osdq_job_open_q && !sched_osdq_job_valid);

  // OVERLAP
  c_build_during_decode :
  cover property (@(posedge clk) disable iff (!rst_n) decoding_q && cc_open_q != '0);

  c_recover_during_decode :
  cover property (@(posedge clk) disable iff (!rst_n) decoding_q && rr_open_q != '0);

  c_escalation :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_accept && job_adaptive_q && !sched_dec_start.two_path);

  c_abort_with_escalations :
  cover property (@(posedge clk) disable iff (!rst_n)
      eng_sched_abort && job_held_q && escalate_left_q != '0);

  c_abort_while_decoding :
  cover property (@(posedge clk) disable iff (!rst_n) eng_sched_abort && job_held_q && decoding_q);

endmodule

bind rwb_scheduler rwb_scheduler_chk u_rwb_scheduler_chk (
    .clk(clk),
    .rst_n(rst_n),
    .eng_sched_job_valid(eng_sched_job_valid),
    .eng_sched_job_ready(eng_sched_job_ready),
    .eng_sched_job_num_cand(eng_sched_job.num_cand),
    .eng_sched_job_parity(eng_sched_job.parity),
    .eng_sched_job_osd_enable(eng_sched_job.osd_enable),
    .eng_sched_job_adaptive(eng_sched_job.adaptive),
    .eng_sched_job_early_reject(eng_sched_job.early_reject),
    .eng_sched_job_pbch(eng_sched_job.pbch),
    .eng_sched_abort(eng_sched_abort),
    .sched_eng_cand_req_valid(sched_eng_cand_req_valid),
    .sched_eng_cand_req_parity(sched_eng_cand_req_parity),
    .sched_eng_cand_req_index(sched_eng_cand_req_index),
    .eng_sched_cand_valid(eng_sched_cand_valid),
    .sched_eng_done_valid(sched_eng_done_valid),
    .sched_eng_done(sched_eng_done),
    .sched_sbuf_gather_valid(sched_sbuf_gather_valid),
    .sched_sbuf_gather_ready(sched_sbuf_gather_ready),
    .sched_sbuf_gather(sched_sbuf_gather),
    .sched_cc_req_valid(sched_cc_req_valid),
    .sched_cc_req_ready(sched_cc_req_ready),
    .sched_cc_req(sched_cc_req),
    .cc_sched_done_valid(cc_sched_done_valid),
    .sched_rr_req_valid(sched_rr_req_valid),
    .sched_rr_req_ready(sched_rr_req_ready),
    .sched_rr_req(sched_rr_req),
    .rr_sched_done_valid(rr_sched_done_valid),
    .sched_dec_start_valid(sched_dec_start_valid),
    .sched_dec_start_ready(sched_dec_start_ready),
    .sched_dec_start(sched_dec_start),
    .dec_sched_done_valid(dec_sched_done_valid),
    .dec_sched_done_escalate(dec_sched_done_escalate),
    .sched_dec_member_valid(sched_dec_member_valid),
    .sched_dec_member_ready(sched_dec_member_ready),
    .sched_dec_member_mask(sched_dec_member_mask),
    .sched_dec_member_lane(sched_dec_member_lane),
    .dec_sched_result_valid(dec_sched_result_valid),
    .dec_sched_result_pass(dec_sched_result.pass),
    .dec_sched_result_rejected(dec_sched_result.rejected),
    .dec_sched_result_payload(dec_sched_result.payload),
    .dec_sched_result_rnti_value(dec_sched_result.rnti_value),
    .dec_sched_result_rnti_index(dec_sched_result.rnti_index),
    .sched_osdq_job_valid(sched_osdq_job_valid),
    .sched_osdq_member_valid(sched_osdq_member_valid),
    .sched_osdq_member_index(sched_osdq_member.index),
    .sched_osdq_member_flags({
      sched_osdq_member.decode.rejected,
      sched_osdq_member.decode.escalated,
      sched_osdq_member.decode.two_path
    }),
    .sched_rbuf_wr_valid(sched_rbuf_wr_valid),
    .sched_rbuf_wr_half(sched_rbuf_wr_half),
    .sched_rbuf_wr_index(sched_rbuf_wr_index),
    .sched_rbuf_wr_record(sched_rbuf_wr_record)
);
