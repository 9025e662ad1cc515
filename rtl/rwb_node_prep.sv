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

  typedef struct packed {
    node_kind_e        kind;
    logic [NLog2W-1:0] size_log2;
    logic              last;
    logic              last_chunk;
  } node_meta_t;

  // MAGNITUDE STAGE
  logic                                           valid_p2;
  node_meta_t                                     meta_p2;
  logic       [  Pes-1:0]                         lane_valid_p2;
  logic       [Paths-1:0][    Pes-1:0]            hard_p2;
  logic       [Paths-1:0][    Pes-1:0][ MagW-1:0] magnitude_p2;
  logic       [  Pes-1:0]                         lane_valid;

  // RANK STAGE
  logic                                           valid_p3;
  node_meta_t                                     meta_p3;
  logic       [  Pes-1:0]                         lane_valid_p3;
  logic       [Paths-1:0][    Pes-1:0]            hard_p3;
  logic       [Paths-1:0][    Pes-1:0][ MagW-1:0] magnitude_p3;
  logic       [Paths-1:0][    Pes-1:0][RankW-1:0] rank;
  logic       [Paths-1:0][    Pes-1:0][RankW-1:0] rank_p3;
  logic       [Paths-1:0][MetricW-1:0]            negative_sum;
  logic       [Paths-1:0][MetricW-1:0]            positive_sum;
  logic       [Paths-1:0][MetricW-1:0]            negative_sum_p3;
  logic       [Paths-1:0][MetricW-1:0]            positive_sum_p3;

  // SORTED STAGE
  logic       [Paths-1:0][  Paths-1:0][  Pes-1:0] sorted_onehot;
  logic       [Paths-1:0][  Paths-1:0][ MagW-1:0] sorted_magnitude;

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
  // A lane's rank is the number of valid lanes ahead of it by (magnitude, lane).
  always_comb begin
    for (int unsigned path = 0; path < Paths; path++) begin
      negative_sum[path] = '0;
      positive_sum[path] = '0;
      for (int unsigned lane = 0; lane < Pes; lane++) begin
        rank[path][lane] = '0;
        for (int unsigned other = 0; other < Pes; other++) begin
          if (other != lane) begin
            rank[path][lane] += RankW'(lane_valid_p2[other] && (
                (magnitude_p2[path][other] < magnitude_p2[path][lane]) ||
                (magnitude_p2[path][other] == magnitude_p2[path][lane] && other < lane)));
          end
        end
        if (lane_valid_p2[lane]) begin
          if (hard_p2[path][lane]) negative_sum[path] += MetricW'(magnitude_p2[path][lane]);
          else positive_sum[path] += MetricW'(magnitude_p2[path][lane]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p2) begin
      meta_p3         <= meta_p2;
      lane_valid_p3   <= lane_valid_p2;
      hard_p3         <= hard_p2;
      magnitude_p3    <= magnitude_p2;
      rank_p3         <= rank;
      negative_sum_p3 <= negative_sum;
      positive_sum_p3 <= positive_sum;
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
      prep_lm_negative_sum     <= negative_sum_p3;
      prep_lm_positive_sum     <= positive_sum_p3;
      prep_lm_sorted_magnitude <= sorted_magnitude;
      prep_lm_sorted_onehot    <= sorted_onehot;
      for (int unsigned path = 0; path < Paths; path++) begin
        prep_lm_parity[path] <= ^hard_p3[path];
      end
    end
  end

endmodule
