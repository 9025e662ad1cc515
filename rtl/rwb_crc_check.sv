// Decode start and end, final re-rank of the list, and the per-member CRC and RNTI verdicts.
module rwb_crc_check
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SCHEDULER
    input  logic                           sched_dec_start_valid,
    output logic                           sched_dec_start_ready,
    input  decode_req_t                    sched_dec_start,
    output logic                           dec_sched_done_valid,
    output logic           [ListLanes-1:0] dec_sched_done_escalate,
    input  logic                           sched_dec_member_valid,
    output logic                           sched_dec_member_ready,
    input  logic           [  MaxRnti-1:0] sched_dec_member_mask,
    input  logic           [ListLaneW-1:0] sched_dec_member_lane,
    output logic                           dec_sched_result_valid,
    output member_result_t                 dec_sched_result,

    // LIST UNITS
    output logic                                    crc_list_start_valid,
    output decode_req_t                             crc_list_start,
    output logic                                    crc_lm_start_reject,
    output logic        [ SoftSumW+RejectBaseW-1:0] crc_lm_start_reject_base,  // S * BASE
    output logic        [SoftSumW+RejectSlopeW-1:0] crc_lm_start_reject_slope, // S * SLOPE

    input logic                               lm_crc_final_valid,
    input logic [ListLanes-1:0]               lm_crc_final_early,
    input logic                               lm_crc_final_rejected,
    input logic [    Paths-1:0][ MetricW-1:0] lm_crc_metric,
    input logic [    Paths-1:0][   PathW-1:0] lm_crc_rank,
    input logic [    Paths-1:0]               lm_crc_active,
    input logic [    Paths-1:0][ MaxRnti-1:0] lm_crc_alive,
    input logic [    Paths-1:0][PayloadW-1:0] lm_crc_payload,
    input logic [ListLanes-1:0][ OffsetW-1:0] lm_crc_offset
);

  typedef enum logic [2:0] {
    CHECK_IDLE    = 3'd0,
    CHECK_DRAIN   = 3'd1,
    CHECK_RUN     = 3'd2,
    CHECK_RANK    = 3'd3,
    CHECK_RESULTS = 3'd4
  } check_state_e;

  localparam int unsigned ProductW = RejectBaseW + SoftSumW;
  localparam int unsigned HalfW = SoftSumW / 2;
  localparam int unsigned FactorW = RejectBaseW / 2;  // half of BASE or SLOPE
  localparam int unsigned PartW = FactorW + HalfW;

  check_state_e                               state_q;
  check_state_e                               state_d;
  logic                                       start_take;
  logic                                       member_take;
  logic                                       launch;
  logic         [  PayloadW-1:0]              payload_mask_q;
  logic         [   MaxRnti-1:0][  RntiW-1:0] rnti_q;

  // LIST ORDER
  logic                                       two_path;
  logic         [     Paths-1:0][  Paths-1:0] same_list;
  logic         [     Paths-1:0]              slot_early;
  logic         [     Paths-1:0][  PathW-1:0] position;
  logic         [     Paths-1:0][  PathW-1:0] position_q;
  logic         [       PathW:0]              path_count;
  logic         [ ListLanes-1:0]              single_path;  // the lane's list holds one path
  logic         [ ListLanes-1:0]              single_path_q;
  logic         [ ListLanes-1:0][MetricW-1:0] front_metric;
  logic         [ ListLanes-1:0][MetricW-1:0] second_metric;
  logic         [ ListLanes-1:0][MetricW-1:0] front_metric_q;
  logic         [ ListLanes-1:0][MetricW-1:0] second_metric_q;

  // EARLY REJECTION
  logic         [           1:0][FactorW-1:0] base_half;
  logic         [           1:0][FactorW-1:0] slope_half;
  logic         [           1:0][  HalfW-1:0] sum_half;
  logic         [           3:0][  PartW-1:0] base_part_q;  // BASE half, then S half
  logic         [           3:0][  PartW-1:0] slope_part_q;
  logic         [  ProductW-1:0]              base_product;
  logic         [  ProductW-1:0]              slope_product;

  // PBCH FLOOR
  logic         [ ListLanes-1:0]              floor_pass_q;
  logic                                       floor_q1;

  // ESCALATION VERDICT
  logic         [ ListLanes-1:0]              lane_alive;
  logic         [ ListLanes-1:0]              lane_alive_q;
  logic         [     Paths-1:0][  OffsetW:0] slot_sum_q;
  logic         [     Paths-1:0]              slot_within;
  logic         [ ListLanes-1:0]              front_within;
  logic         [ ListLanes-1:0]              escalate;

  // QUERY PIPELINE
  logic                                       valid_q1;
  logic         [   MaxRnti-1:0]              mask_q1;
  logic         [ ListLaneW-1:0]              lane_q1;
  logic         [     Paths-1:0]              lane_slots_q1;
  logic         [     Paths-1:0]              meets;
  logic         [     Paths-1:0]              position_hit;
  logic         [     PathW-1:0]              select_position;
  logic         [     PathW-1:0]              select_slot;
  logic         [       PathW:0]              meet_count;
  logic                                       valid_q2;
  logic                                       pass_q2;
  logic                                       rejected_q2;
  logic         [     PathW-1:0]              slot_q2;
  logic         [   MaxRnti-1:0]              matches_q2;
  logic                                       others_q2;
  logic                                       front_q2;
  logic         [   OffsetW-1:0]              offset_q2;
  logic         [   MetricW-1:0]              front_metric_q2;
  logic         [   MetricW-1:0]              second_metric_q2;
  logic                                       single_path_q2;
  logic         [RntiIndexW-1:0]              rnti_index;
  logic         [  RntiIndexW:0]              match_count;
  logic         [   MetricW-1:0]              result_metric;
  logic         [     OffsetW:0]              metric_sum;

  // CONTROL
  assign start_take = sched_dec_start_valid && sched_dec_start_ready;
  assign member_take = sched_dec_member_valid && sched_dec_member_ready;

  // A start waits for queries already in flight, since they read the list it clears.
  assign launch = (state_q == CHECK_DRAIN) && !valid_q1 && !valid_q2;

  always_comb begin
    state_d = state_q;
    case (state_q)
      CHECK_IDLE, CHECK_RESULTS: if (start_take) state_d = CHECK_DRAIN;
      CHECK_DRAIN: if (launch) state_d = CHECK_RUN;
      CHECK_RUN: if (lm_crc_final_valid) state_d = CHECK_RANK;
      CHECK_RANK: state_d = CHECK_RESULTS;
      default: state_d = CHECK_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q                 <= CHECK_IDLE;
      sched_dec_start_ready   <= 1'b0;
      sched_dec_member_ready  <= 1'b0;
      crc_list_start_valid    <= 1'b0;
      dec_sched_done_valid    <= 1'b0;
      dec_sched_done_escalate <= '0;
    end else begin
      state_q                 <= state_d;
      sched_dec_start_ready   <= (state_d == CHECK_IDLE) || (state_d == CHECK_RESULTS);
      sched_dec_member_ready  <= (state_d == CHECK_RESULTS);
      crc_list_start_valid    <= launch;
      dec_sched_done_valid    <= (state_q == CHECK_RANK);
      dec_sched_done_escalate <= (state_q == CHECK_RANK) ? escalate : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (start_take) crc_list_start <= sched_dec_start;
  end

  // EARLY REJECTION
  // The test flag is formed from the start register while the start waits in CHECK_DRAIN, and is
  // ready with the launch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_lm_start_reject <= 1'b0;
    end else if (state_q == CHECK_DRAIN) begin
      crc_lm_start_reject <= crc_list_start.early_reject && !crc_list_start.two_path &&
          (crc_list_start.reject_threshold.base != RejectBaseOff);
    end
  end

  // S * BASE and S * SLOPE take two cycles each, because a whole 16 x 16 multiply misses the
  // clock, and so did 16 x 8 halves in synthesis. The four 8 x 8 products of the halves of S and
  // of BASE or SLOPE are formed in CHECK_DRAIN and added while crc_list_start_valid is high, so
  // both follow the start by a cycle, long before the first node end.
  assign base_half  = crc_list_start.reject_threshold.base;
  assign slope_half = crc_list_start.reject_threshold.slope;
  assign sum_half   = crc_list_start.soft_sum;

  always_ff @(posedge clk) begin
    if (state_q == CHECK_DRAIN) begin
      for (int unsigned part = 0; part < 4; part++) begin
        base_part_q[part]  <= PartW'(base_half[part/2]) * PartW'(sum_half[part%2]);
        slope_part_q[part] <= PartW'(slope_half[part/2]) * PartW'(sum_half[part%2]);
      end
    end
  end

  assign base_product = ProductW'(base_part_q[0]) + (ProductW'(base_part_q[1]) << HalfW) +
      (ProductW'(base_part_q[2]) << FactorW) +
      (ProductW'(base_part_q[3]) << (FactorW + HalfW));
  assign slope_product = ProductW'(slope_part_q[0]) + (ProductW'(slope_part_q[1]) << HalfW) +
      (ProductW'(slope_part_q[2]) << FactorW) +
      (ProductW'(slope_part_q[3]) << (FactorW + HalfW));

  always_ff @(posedge clk) begin
    if (crc_list_start_valid) begin
      crc_lm_start_reject_base  <= base_product;
      crc_lm_start_reject_slope <= slope_product;
    end
  end

  // PBCH FLOOR
  // Each lane's verdict is taken from the start register in CHECK_DRAIN, a two-path lane with
  // its own S. A lane under the floor gives its members no path to select.
  always_ff @(posedge clk) begin
    if (state_q == CHECK_DRAIN) begin
      for (int unsigned list_lane = 0; list_lane < ListLanes; list_lane++) begin
        floor_pass_q[list_lane] <= !crc_list_start.pbch || ((crc_list_start.two_path ?
            crc_list_start.lane_soft_sum[list_lane] : crc_list_start.soft_sum) >=
            crc_list_start.pbch_floor);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_take) begin
      rnti_q <= sched_dec_start.rnti;
      for (int unsigned bit_index = 0; bit_index < PayloadW; bit_index++) begin
        payload_mask_q[bit_index] <= (bit_index < 32'(sched_dec_start.params.dci_size));
      end
    end
  end

  // RE-RANK
  // The final order is by (metric, rank) over the live slots of one list, which at two paths is
  // the slot's own lane. After an early end the rank order stands.
  assign two_path = crc_list_start.two_path;

  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      for (int unsigned other = 0; other < Paths; other++) begin
        same_list[slot][other] = !two_path || (slot / 2 == other / 2);
      end
      slot_early[slot] = two_path ? lm_crc_final_early[slot/2] : lm_crc_final_early[0];
    end
  end

  always_comb begin
    path_count = '0;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      path_count += (PathW + 1)'(lm_crc_active[slot]);
      position[slot] = '0;
      for (int unsigned other = 0; other < Paths; other++) begin
        position[slot] += PathW'(same_list[slot][other] && lm_crc_active[other] &&
                                 ({lm_crc_metric[other], lm_crc_rank[other]} <
                                  {lm_crc_metric[slot], lm_crc_rank[slot]}));
      end
      if (slot_early[slot]) position[slot] = lm_crc_rank[slot];
    end
    for (int unsigned list_lane = 0; list_lane < ListLanes; list_lane++) begin
      single_path[list_lane] = lm_crc_active[2*list_lane] != lm_crc_active[2*list_lane+1];
    end
    if (!two_path) single_path[0] = (path_count == (PathW + 1)'(1));
  end

  always_ff @(posedge clk) begin
    if (state_q == CHECK_RUN && lm_crc_final_valid) begin
      position_q    <= position;
      single_path_q <= single_path;
    end
  end

  // PLACES 0 AND 1
  // At eight paths every lane entry sees the whole list, and only entry 0 is read.
  always_comb begin
    for (int unsigned list_lane = 0; list_lane < ListLanes; list_lane++) begin
      front_metric[list_lane]  = '0;
      second_metric[list_lane] = '0;
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        if (lm_crc_active[slot] && same_list[slot][2*list_lane]) begin
          if (position_q[slot] == '0) front_metric[list_lane] |= lm_crc_metric[slot];
          if (position_q[slot] == PathW'(1)) second_metric[list_lane] |= lm_crc_metric[slot];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == CHECK_RANK) begin
      front_metric_q  <= front_metric;
      second_metric_q <= second_metric;
    end
  end

  // ESCALATION VERDICT
  // Each slot's sum of offset and metric is registered with the places, so the ranking cycle only
  // compares it with the threshold and picks the lane's place 0. A threshold of 65,535 passes
  // every sum, which stands for the saturation of the sum at 65,535.
  always_comb begin
    for (int unsigned list_lane = 0; list_lane < ListLanes; list_lane++) begin
      lane_alive[list_lane] = 1'b0;
      for (int unsigned slot = 2 * list_lane; slot < 2 * list_lane + 2; slot++) begin
        if (lm_crc_active[slot] && lm_crc_alive[slot] != '0) lane_alive[list_lane] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == CHECK_RUN && lm_crc_final_valid) begin
      lane_alive_q <= lane_alive;
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        slot_sum_q[slot] <= {1'b0, lm_crc_offset[slot/2]} + (OffsetW + 1)'(lm_crc_metric[slot]);
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      slot_within[slot] = (crc_list_start.esc_threshold == '1) ||
          (slot_sum_q[slot] <= (OffsetW + 1)'(crc_list_start.esc_threshold));
    end
    for (int unsigned list_lane = 0; list_lane < ListLanes; list_lane++) begin
      front_within[list_lane] = (lm_crc_active[2*list_lane] && position_q[2*list_lane] == '0) ?
          slot_within[2*list_lane] : slot_within[2*list_lane+1];
      escalate[list_lane] = two_path && crc_list_start.lane_valid[list_lane] &&
          !lane_alive_q[list_lane] && front_within[list_lane];
    end
  end

  // QUERY STAGE 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
    end else begin
      valid_q1 <= member_take;
      valid_q2 <= valid_q1;
    end
  end

  // A query reads the lane it names at two paths and the whole list at eight.
  always_ff @(posedge clk) begin
    if (member_take) begin
      mask_q1  <= sched_dec_member_mask;
      lane_q1  <= two_path ? sched_dec_member_lane : '0;
      floor_q1 <= floor_pass_q[two_path?sched_dec_member_lane : '0];
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        lane_slots_q1[slot] <= !two_path || (slot / 2 == 32'(sched_dec_member_lane));
      end
    end
  end

  // The selected path is the first in list order whose alive mask meets the member's mask.
  always_comb begin
    meet_count = '0;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      meets[slot] = floor_q1 && lane_slots_q1[slot] && lm_crc_active[slot] &&
          ((lm_crc_alive[slot] & mask_q1) != '0);
      meet_count += (PathW + 1)'(meets[slot]);
    end
    for (int unsigned place = 0; place < Paths; place++) begin
      position_hit[place] = 1'b0;
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        if (meets[slot] && position_q[slot] == PathW'(place)) position_hit[place] = 1'b1;
      end
    end
    select_position = '0;
    for (int place = Paths - 1; place >= 0; place--) begin
      if (position_hit[place]) select_position = PathW'(place);
    end
    select_slot = '0;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      if (meets[slot] && position_q[slot] == select_position) select_slot = PathW'(slot);
    end
  end

  // Every member of a rejected decode fails with the offset alone as its metric.
  always_ff @(posedge clk) begin
    if (valid_q1) begin
      pass_q2          <= (meets != '0) && !lm_crc_final_rejected;
      rejected_q2      <= lm_crc_final_rejected;
      slot_q2          <= select_slot;
      matches_q2       <= lm_crc_alive[select_slot] & mask_q1;
      others_q2        <= (meet_count > (PathW + 1)'(1));
      front_q2         <= (select_position == '0);
      offset_q2        <= lm_crc_offset[lane_q1];
      front_metric_q2  <= lm_crc_final_rejected ? '0 : front_metric_q[lane_q1];
      second_metric_q2 <= second_metric_q[lane_q1];
      single_path_q2   <= single_path_q[lane_q1];
    end
  end

  // QUERY STAGE 2
  always_comb begin
    rnti_index  = '0;
    match_count = '0;
    for (int index = MaxRnti - 1; index >= 0; index--) begin
      if (matches_q2[index]) rnti_index = RntiIndexW'(index);
    end
    for (int unsigned index = 0; index < MaxRnti; index++) begin
      match_count += (RntiIndexW + 1)'(matches_q2[index]);
    end
  end

  assign result_metric = pass_q2 ? lm_crc_metric[slot_q2] : front_metric_q2;
  assign metric_sum = {1'b0, offset_q2} + (OffsetW + 1)'(result_metric);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_sched_result_valid <= 1'b0;
    end else begin
      dec_sched_result_valid <= valid_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q2) begin
      dec_sched_result.pass <= pass_q2;
      dec_sched_result.rejected <= rejected_q2;
      dec_sched_result.multiple_match <= pass_q2 &&
          (others_q2 || match_count > (RntiIndexW + 1)'(1));
      dec_sched_result.rnti_index <= pass_q2 ? rnti_index : '0;
      dec_sched_result.rnti_value <= pass_q2 ? rnti_q[rnti_index] : '0;
      dec_sched_result.metric <= (metric_sum > (OffsetW + 1)'(16'hFFFF)) ? 16'hFFFF :
          metric_sum[RecordMetricW-1:0];
      dec_sched_result.confidence <= '0;
      if (pass_q2 && front_q2) begin
        dec_sched_result.confidence <= single_path_q2 ? ConfidenceW'(MetricMax) :
            second_metric_q2 - front_metric_q2;
      end
      dec_sched_result.payload <= pass_q2 ? (lm_crc_payload[slot_q2] & payload_mask_q) : '0;
    end
  end

endmodule
