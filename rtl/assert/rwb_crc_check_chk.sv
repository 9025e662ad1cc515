// Start, done and member handshake checks for rwb_crc_check.
module rwb_crc_check_chk
  import rwb_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       sched_dec_start_valid,
    input logic                                       sched_dec_start_ready,
    input decode_req_t                                sched_dec_start,
    input logic                                       dec_sched_done_valid,
    input logic           [            ListLanes-1:0] dec_sched_done_escalate,
    input logic                                       sched_dec_member_valid,
    input logic                                       sched_dec_member_ready,
    input logic           [              MaxRnti-1:0] sched_dec_member_mask,
    input logic           [            ListLaneW-1:0] sched_dec_member_lane,
    input logic                                       dec_sched_result_valid,
    input member_result_t                             dec_sched_result,
    input logic                                       crc_list_start_valid,
    input logic                                       crc_list_start_two_path,
    input logic           [          RejectBaseW-1:0] crc_list_start_base,
    input logic                                       crc_lm_start_reject,
    input logic           [ SoftSumW+RejectBaseW-1:0] crc_lm_start_reject_base,
    input logic           [SoftSumW+RejectSlopeW-1:0] crc_lm_start_reject_slope,
    input logic                                       lm_crc_final_valid,
    input logic                                       lm_crc_final_rejected,
    input logic           [              OffsetW-1:0] lm_crc_offset
);

  logic       start_take;
  logic       member_take;
  logic [1:0] open_q;
  logic [1:0] queries_q;

  assign start_take  = sched_dec_start_valid && sched_dec_start_ready;
  assign member_take = sched_dec_member_valid && sched_dec_member_ready;

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !sched_dec_start_ready && !sched_dec_member_ready &&
      !dec_sched_done_valid && !dec_sched_result_valid && !crc_list_start_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        sched_dec_start_valid,
        sched_dec_start_ready,
        sched_dec_member_valid,
        sched_dec_member_ready,
        dec_sched_done_valid,
        dec_sched_result_valid
      }
  ));

  // INPUT HANDSHAKES
  a_start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dec_start_valid && !sched_dec_start_ready |=> sched_dec_start_valid &&
      $stable(
      sched_dec_start
  ));

  a_member_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dec_member_valid && !sched_dec_member_ready |=> sched_dec_member_valid &&
      $stable(
      sched_dec_member_mask
  ));

  a_start_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) sched_dec_start_valid |-> !$isunknown(
      sched_dec_start
  ));

  // ONE DONE PER START
  // open_q counts accepted starts whose done has not yet been sent.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (start_take != dec_sched_done_valid) begin
      open_q <= start_take ? open_q + 1'b1 : open_q - 1'b1;
    end
  end

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) dec_sched_done_valid |-> open_q == 2'd1);

  a_one_decode_open :
  assert property (@(posedge clk) disable iff (!rst_n) start_take |-> open_q == '0);

  a_no_member_while_decoding :
  assert property (@(posedge clk) disable iff (!rst_n) member_take |-> open_q == '0);

  a_final_after_launch :
  assert property (@(posedge clk) disable iff (!rst_n) lm_crc_final_valid |-> open_q == 2'd1);

  // A list decode starts only once the last one has given its final list.
  logic list_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_open_q <= 1'b0;
    end else if (crc_list_start_valid || lm_crc_final_valid) begin
      list_open_q <= crc_list_start_valid;
    end
  end

  a_list_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(crc_list_start_valid && list_open_q));

  // LANES
  // The lanes of the decode last started, for the verdict and the member queries.
  logic                 two_path_q;
  logic [ListLanes-1:0] lane_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      two_path_q   <= 1'b0;
      lane_valid_q <= '0;
    end else if (start_take) begin
      two_path_q   <= sched_dec_start.two_path;
      lane_valid_q <= sched_dec_start.lane_valid;
    end
  end

  a_escalate_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(dec_sched_done_escalate));

  a_escalate_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dec_sched_done_valid |-> dec_sched_done_escalate == '0);

  a_escalate_used_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_sched_done_valid |-> (dec_sched_done_escalate & ~(lane_valid_q & {ListLanes{two_path_q}}))
      == '0);

  a_member_lane_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      member_take && two_path_q |-> lane_valid_q[sched_dec_member_lane]);

  a_two_path_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_take && sched_dec_start.two_path |-> sched_dec_start.lane_valid[0]);

  // ONE RESULT PER MEMBER
  a_result_follows_member :
  assert property (@(posedge clk) disable iff (!rst_n) member_take |-> ##3 dec_sched_result_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queries_q <= '0;
    end else begin
      queries_q <= {queries_q[0], member_take};
    end
  end

  a_result_asked :
  assert property (@(posedge clk) disable iff (!rst_n) dec_sched_result_valid |-> $past(
      queries_q[1]
  ));

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) dec_sched_result_valid |-> !$isunknown(
      dec_sched_result
  ));

  a_fail_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_sched_result_valid && !dec_sched_result.pass |-> dec_sched_result.payload == '0 &&
      dec_sched_result.confidence == '0 && !dec_sched_result.multiple_match);

  // EARLY REJECTION
  // Only an eight-path decode started with early_reject and a BASE other than all ones can be
  // rejected, and each of its members then fails with the offset alone as its metric.
  logic                             reject_test_q;
  logic [ SoftSumW+RejectBaseW-1:0] reject_base_q;
  logic [SoftSumW+RejectSlopeW-1:0] reject_slope_q;
  logic [        RecordMetricW-1:0] offset_metric;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reject_test_q  <= 1'b0;
      reject_base_q  <= '0;
      reject_slope_q <= '0;
    end else if (start_take) begin
      reject_test_q <= sched_dec_start.early_reject && !sched_dec_start.two_path &&
          (sched_dec_start.reject_threshold.base != RejectBaseOff);
      reject_base_q <= (SoftSumW + RejectBaseW)'(sched_dec_start.reject_threshold.base) *
          (SoftSumW + RejectBaseW)'(sched_dec_start.soft_sum);
      reject_slope_q <= (SoftSumW + RejectSlopeW)'(sched_dec_start.reject_threshold.slope) *
          (SoftSumW + RejectSlopeW)'(sched_dec_start.soft_sum);
    end
  end

  a_reject_launch :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_list_start_valid |-> crc_lm_start_reject == reject_test_q);

  a_reject_base_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_list_start_valid && crc_list_start_base == RejectBaseOff |->
      !crc_lm_start_reject);

  a_reject_two_path_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_list_start_valid && crc_list_start_two_path |-> !crc_lm_start_reject);

  // The products follow the launch by a cycle.
  a_reject_products :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_list_start_valid && reject_test_q |=> crc_lm_start_reject_base == reject_base_q &&
      crc_lm_start_reject_slope == reject_slope_q);

  assign offset_metric = (lm_crc_offset > OffsetW'(16'hFFFF)) ? 16'hFFFF :
      lm_crc_offset[RecordMetricW-1:0];

  a_reject_tested :
  assert property (@(posedge clk) disable iff (!rst_n)
      lm_crc_final_valid && lm_crc_final_rejected |-> reject_test_q);

  a_result_rejected :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_sched_result_valid |-> dec_sched_result.rejected == lm_crc_final_rejected);

  a_rejected_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_sched_result_valid && dec_sched_result.rejected |-> !dec_sched_result.pass &&
      dec_sched_result.payload == '0 && dec_sched_result.confidence == '0 &&
      dec_sched_result.rnti_index == '0 && dec_sched_result.rnti_value == '0 &&
      !dec_sched_result.multiple_match && dec_sched_result.metric == offset_metric);

  // PBCH FLOOR
  // A member passes only when the S of its lane, taken at the start, is at the floor or above.
  logic                 member_floor;
  logic [ListLanes-1:0] lane_floor_q;
  logic [          2:0] query_floor_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_floor_q <= '0;
    end else if (start_take) begin
      for (int unsigned list_lane = 0; list_lane < ListLanes; list_lane++) begin
        lane_floor_q[list_lane] <= !sched_dec_start.pbch || ((sched_dec_start.two_path ?
            sched_dec_start.lane_soft_sum[list_lane] : sched_dec_start.soft_sum) >=
            sched_dec_start.pbch_floor);
      end
    end
  end

  assign member_floor = lane_floor_q[two_path_q?sched_dec_member_lane : '0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_floor_q <= '0;
    end else begin
      query_floor_q <= {query_floor_q[1:0], !member_take || member_floor};
    end
  end

  a_pbch_pass_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_sched_result_valid && dec_sched_result.pass |-> query_floor_q[2]);

endmodule

bind rwb_crc_check rwb_crc_check_chk u_rwb_crc_check_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .sched_dec_start_valid    (sched_dec_start_valid),
    .sched_dec_start_ready    (sched_dec_start_ready),
    .sched_dec_start          (sched_dec_start),
    .dec_sched_done_valid     (dec_sched_done_valid),
    .dec_sched_done_escalate  (dec_sched_done_escalate),
    .sched_dec_member_valid   (sched_dec_member_valid),
    .sched_dec_member_ready   (sched_dec_member_ready),
    .sched_dec_member_mask    (sched_dec_member_mask),
    .sched_dec_member_lane    (sched_dec_member_lane),
    .dec_sched_result_valid   (dec_sched_result_valid),
    .dec_sched_result         (dec_sched_result),
    .crc_list_start_valid     (crc_list_start_valid),
    .crc_list_start_two_path  (crc_list_start.two_path),
    .crc_list_start_base      (crc_list_start.reject_threshold.base),
    .crc_lm_start_reject      (crc_lm_start_reject),
    .crc_lm_start_reject_base (crc_lm_start_reject_base),
    .crc_lm_start_reject_slope(crc_lm_start_reject_slope),
    .lm_crc_final_valid       (lm_crc_final_valid),
    .lm_crc_final_rejected    (lm_crc_final_rejected),
    .lm_crc_offset            (lm_crc_offset[0])
);
