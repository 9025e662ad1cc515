// Hard decisions, magnitude order and penalty sums of every path's node LLRs.
module rwb_node_prep
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic flush_valid,

    // NODE LLRS
    input logic                                       ld_prep_node_valid,
    input node_kind_e                                 ld_prep_node_kind,
    input logic       [NLog2W-1:0]                    ld_prep_node_size_log2,
    input logic                                       ld_prep_node_last,
    input logic                                       ld_prep_node_last_chunk,
    input logic       [ Paths-1:0][Pes-1:0][LlrW-1:0] ld_prep_node_llr,

    // NODE DATA
    output logic                                           prep_lm_valid,
    output node_kind_e                                     prep_lm_kind,
    output logic       [NLog2W-1:0]                        prep_lm_size_log2,
    output logic                                           prep_lm_last,
    output logic                                           prep_lm_last_chunk,
    output logic       [ Paths-1:0][    Pes-1:0]           prep_lm_hard,
    output logic       [ Paths-1:0]                        prep_lm_parity,
    output logic       [ Paths-1:0][MetricW-1:0]           prep_lm_negative_sum,
    output logic       [ Paths-1:0][MetricW-1:0]           prep_lm_positive_sum,
    output logic       [ Paths-1:0][  Paths-1:0][MagW-1:0] prep_lm_sorted_magnitude,
    output logic       [ Paths-1:0][  Paths-1:0][ Pes-1:0] prep_lm_sorted_onehot
);

  localparam int unsigned RankW = $clog2(Pes) + 1;
  localparam int unsigned Groups = 4;
  localparam int unsigned GroupLanes = Pes / Groups;
  localparam int unsigned GroupSumW = MagW + $clog2(GroupLanes);

  typedef struct packed {
    node_kind_e        kind;
    logic [NLog2W-1:0] size_log2;
    logic              last;
    logic              last_chunk;
  } node_meta_t;

  // Balanced trees, so that neither the ranks nor the sums become a ripple chain
  function automatic logic [RankW-1:0] count_ones(input logic [Pes-1:0] bits);
    logic [RankW-1:0] level[Pes];
    for (int unsigned lane = 0; lane < Pes; lane++) level[lane] = RankW'(bits[lane]);
    for (int unsigned width = Pes / 2; width >= 1; width = width / 2) begin
      for (int unsigned index = 0; index < width; index++) begin
        level[index] = level[2*index] + level[2*index+1];
      end
    end
    return level[0];
  endfunction

  function automatic logic [GroupSumW-1:0] group_sum(input logic [GroupLanes-1:0][MagW-1:0] values,
                                                     input logic [GroupLanes-1:0] enable);
    logic [GroupSumW-1:0] level[GroupLanes];
    for (int unsigned lane = 0; lane < GroupLanes; lane++) begin
      level[lane] = enable[lane] ? GroupSumW'(values[lane]) : '0;
    end
    for (int unsigned width = GroupLanes / 2; width >= 1; width = width / 2) begin
      for (int unsigned index = 0; index < width; index++) begin
        level[index] = level[2*index] + level[2*index+1];
      end
    end
    return level[0];
  endfunction

  function automatic logic [MetricW-1:0] total(input logic [Groups-1:0][GroupSumW-1:0] sums);
    return (MetricW'(sums[0]) + MetricW'(sums[1])) + (MetricW'(sums[2]) + MetricW'(sums[3]));
  endfunction

  // MAGNITUDE STAGE
  logic                                              valid_p2;
  node_meta_t                                        meta_p2;
  logic       [  Pes-1:0]                            lane_valid;
  logic       [  Pes-1:0]                            lane_valid_p2;
  logic       [Paths-1:0][   Pes-1:0]                hard_p2;
  logic       [Paths-1:0][   Pes-1:0][     MagW-1:0] magnitude_p2;

  // RANK STAGE
  logic                                              valid_p3;
  node_meta_t                                        meta_p3;
  logic       [  Pes-1:0]                            lane_valid_p3;
  logic       [Paths-1:0][   Pes-1:0]                hard_p3;
  logic       [Paths-1:0][   Pes-1:0][     MagW-1:0] magnitude_p3;
  logic       [Paths-1:0][   Pes-1:0][    RankW-1:0] rank;
  logic       [Paths-1:0][   Pes-1:0][    RankW-1:0] rank_p3;
  logic       [Paths-1:0][Groups-1:0][GroupSumW-1:0] negative_group;
  logic       [Paths-1:0][Groups-1:0][GroupSumW-1:0] positive_group;
  logic       [Paths-1:0][Groups-1:0][GroupSumW-1:0] negative_group_p3;
  logic       [Paths-1:0][Groups-1:0][GroupSumW-1:0] positive_group_p3;

  // SORTED STAGE
  logic       [Paths-1:0][ Paths-1:0][      Pes-1:0] sorted_onehot;
  logic       [Paths-1:0][ Paths-1:0][     MagW-1:0] sorted_magnitude;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2      <= 1'b0;
      valid_p3      <= 1'b0;
      prep_lm_valid <= 1'b0;
    end else if (flush_valid) begin
      valid_p2      <= 1'b0;
      valid_p3      <= 1'b0;
      prep_lm_valid <= 1'b0;
    end else begin
      valid_p2      <= ld_prep_node_valid;
      valid_p3      <= valid_p2;
      prep_lm_valid <= valid_p3;
    end
  end

  // MAGNITUDES
  // An LLR of -128 never reaches a node, so the magnitude fits in seven bits.
  always_comb begin
    for (int unsigned lane = 0; lane < Pes; lane++) begin
      lane_valid[lane] = (lane < (1 << ld_prep_node_size_log2)) ||
          (ld_prep_node_size_log2 > NLog2W'(MaxFastLog2));
    end
  end

  always_ff @(posedge clk) begin
    if (ld_prep_node_valid) begin
      meta_p2.kind       <= ld_prep_node_kind;
      meta_p2.size_log2  <= ld_prep_node_size_log2;
      meta_p2.last       <= ld_prep_node_last;
      meta_p2.last_chunk <= ld_prep_node_last_chunk;
      lane_valid_p2      <= lane_valid;
      for (int unsigned path = 0; path < Paths; path++) begin
        for (int unsigned lane = 0; lane < Pes; lane++) begin
          logic [LlrW-1:0] value;
          value = ld_prep_node_llr[path][lane];
          hard_p2[path][lane] <= value[LlrW-1] && lane_valid[lane];
          magnitude_p2[path][lane] <= value[LlrW-1] ? -value[MagW-1:0] : value[MagW-1:0];
        end
      end
    end
  end

  // RANKS AND SUMS
  // A lane's rank is the number of valid lanes ahead of it by (magnitude, lane). The sums are
  // taken in four groups here and added in the next stage.
  always_comb begin
    for (int unsigned path = 0; path < Paths; path++) begin
      for (int unsigned lane = 0; lane < Pes; lane++) begin
        logic [Pes-1:0] ahead;
        for (int unsigned other = 0; other < Pes; other++) begin
          if (other < lane) begin
            ahead[other] = lane_valid_p2[other] &&
                (magnitude_p2[path][other] <= magnitude_p2[path][lane]);
          end else begin
            ahead[other] = lane_valid_p2[other] && other != lane &&
                (magnitude_p2[path][other] < magnitude_p2[path][lane]);
          end
        end
        rank[path][lane] = count_ones(ahead);
      end
      for (int unsigned group = 0; group < Groups; group++) begin
        logic [GroupLanes-1:0][MagW-1:0] values;
        logic [GroupLanes-1:0] negative;
        logic [GroupLanes-1:0] positive;
        for (int unsigned lane = 0; lane < GroupLanes; lane++) begin
          values[lane] = magnitude_p2[path][GroupLanes*group+lane];
          negative[lane] = lane_valid_p2[GroupLanes*group+lane] &&
              hard_p2[path][GroupLanes*group+lane];
          positive[lane] = lane_valid_p2[GroupLanes*group+lane] &&
              !hard_p2[path][GroupLanes*group+lane];
        end
        negative_group[path][group] = group_sum(values, negative);
        positive_group[path][group] = group_sum(values, positive);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p2) begin
      meta_p3           <= meta_p2;
      lane_valid_p3     <= lane_valid_p2;
      hard_p3           <= hard_p2;
      magnitude_p3      <= magnitude_p2;
      rank_p3           <= rank;
      negative_group_p3 <= negative_group;
      positive_group_p3 <= positive_group;
    end
  end

  // ORDER
  // Only the first eight positions of the order are ever examined.
  always_comb begin
    for (int unsigned path = 0; path < Paths; path++) begin
      for (int unsigned place = 0; place < Paths; place++) begin
        sorted_magnitude[path][place] = '0;
        for (int unsigned lane = 0; lane < Pes; lane++) begin
          sorted_onehot[path][place][lane] = lane_valid_p3[lane] &&
              (rank_p3[path][lane] == RankW'(place));
          if (sorted_onehot[path][place][lane]) begin
            sorted_magnitude[path][place] |= magnitude_p3[path][lane];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p3) begin
      prep_lm_kind             <= meta_p3.kind;
      prep_lm_size_log2        <= meta_p3.size_log2;
      prep_lm_last             <= meta_p3.last;
      prep_lm_last_chunk       <= meta_p3.last_chunk;
      prep_lm_hard             <= hard_p3;
      prep_lm_sorted_magnitude <= sorted_magnitude;
      prep_lm_sorted_onehot    <= sorted_onehot;
      for (int unsigned path = 0; path < Paths; path++) begin
        prep_lm_parity[path]       <= ^hard_p3[path];
        prep_lm_negative_sum[path] <= total(negative_group_p3[path]);
        prep_lm_positive_sum[path] <= total(positive_group_p3[path]);
      end
    end
  end

endmodule
