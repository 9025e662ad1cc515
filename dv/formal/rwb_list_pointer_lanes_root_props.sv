// Formal form of the rwb_list_decoder_chk root read property, under the same label.
module rwb_list_pointer_lanes_root_props
  import rwb_pkg::*;
#(
    parameter int unsigned ChanGroups = MaxN / Lanes
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     crc_ld_start_valid,
    input logic        [     NLog2W-1:0]           crc_ld_start_n_log2,
    input logic                                     crc_ld_start_half,
    input logic                                     crc_ld_start_two_path,
    input logic        [  ListLaneW-1:0]           crc_ld_start_lane,
    input logic        [  ListLanes-1:0]           lm_ld_lane_hold,
    input logic                                     seq_ld_op_valid,
    input logic                                     seq_ld_op_ready,
    input logic                                     seq_ld_op_root,
    input logic        [     ChunkW-1:0]           seq_ld_op_chunk,
    input logic                                     exec_e,
    input logic                                     op_root_e,
    input logic        [Lanes*LlrW-1:0]            channel_group [2] [ChanGroups],
    input logic        [        Pes-1:0][LlrW-1:0] lane_lower    [Paths],
    input logic        [        Pes-1:0][LlrW-1:0] lane_upper    [Paths]
);

  localparam int unsigned PesLog2 = $clog2(Pes);
  localparam int unsigned GroupLog2 = $clog2(Lanes);
  localparam int unsigned LaneSlots = Paths / ListLanes;

  typedef logic [Pes-1:0][LlrW-1:0] llr_word_t;

  // DECODE SETTINGS
  logic [ListLanes-1:0] held_q;
  logic [    Paths-1:0] slot_held;
  logic                 two_path_q;
  logic [ListLaneW-1:0] lane_q;
  logic [   NLog2W-1:0] n_log2_q;
  logic                 half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= '0;
      two_path_q <= 1'b0;
      lane_q     <= '0;
      n_log2_q   <= NLog2W'(MinNLog2);
      half_q     <= 1'b0;
    end else if (crc_ld_start_valid) begin
      held_q     <= '0;
      two_path_q <= crc_ld_start_two_path;
      lane_q     <= crc_ld_start_lane;
      n_log2_q   <= crc_ld_start_n_log2;
      half_q     <= crc_ld_start_half;
    end else begin
      held_q <= lm_ld_lane_hold;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) slot_held[slot] = held_q[slot/LaneSlots];
  end

  // ROOT WORDS
  // The words a lane should read are taken from the channel at LLR index region * N, and at
  // N/2 further on for the upper word, in the cycle the root step enters execute. Positions are
  // counted in groups of 16 LLRs, the channel's write width.
  localparam int unsigned GroupW = GroupLog2 + 4;

  logic      [ListLanes-1:0] region_fits;
  llr_word_t [ListLanes-1:0] expect_lower;
  llr_word_t [ListLanes-1:0] expect_upper;
  llr_word_t [ListLanes-1:0] expect_lower_e;
  llr_word_t [ListLanes-1:0] expect_upper_e;
  logic      [ListLanes-1:0] fits_e;

  always_comb begin
    for (int unsigned list_lane = 0; list_lane < ListLanes; list_lane++) begin
      logic [GroupW-1:0] region;
      logic [GroupW-1:0] base;
      logic [GroupW-1:0] size;
      logic [GroupW-1:0] lower;
      logic [GroupW-1:0] upper;
      region = two_path_q ? GroupW'(list_lane) : GroupW'(lane_q);
      size = GroupW'(1) << (n_log2_q - NLog2W'(GroupLog2));
      base = region << (n_log2_q - NLog2W'(GroupLog2));
      lower = base + GroupW'({seq_ld_op_chunk, 1'b0});
      upper = lower + (size >> 1);
      region_fits[list_lane] = base + size <= GroupW'(ChanGroups);
      expect_lower[list_lane] = {channel_group[half_q][5'(lower+1'b1)],
                                 channel_group[half_q][5'(lower)]};
      expect_upper[list_lane] = {channel_group[half_q][5'(upper+1'b1)],
                                 channel_group[half_q][5'(upper)]};
      if (n_log2_q == NLog2W'(PesLog2)) begin
        expect_lower[list_lane] = llr_word_t'(channel_group[half_q][5'(base)]);
        expect_upper[list_lane] = llr_word_t'(channel_group[half_q][5'(base+1'b1)]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned list_lane = 0; list_lane < ListLanes; list_lane++) begin
      if (seq_ld_op_valid && seq_ld_op_ready && seq_ld_op_root && !held_q[list_lane]) begin
        expect_lower_e[list_lane] <= expect_lower[list_lane];
        expect_upper_e[list_lane] <= expect_upper[list_lane];
        fits_e[list_lane]         <= region_fits[list_lane];
      end
    end
  end

  logic [Paths-1:0] root_ok;

  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      root_ok[slot] = fits_e[slot/LaneSlots] &&
          lane_lower[slot] == expect_lower_e[slot/LaneSlots] &&
          lane_upper[slot] == expect_upper_e[slot/LaneSlots];
    end
  end

  always_comb begin
    if (rst_n) begin
      if (exec_e && op_root_e) a_root_region : assert ((root_ok | slot_held) == '1);
    end
  end

endmodule

bind rwb_list_decoder rwb_list_pointer_lanes_root_props u_list_pointer_lanes_root_props (
    .clk                  (clk),
    .rst_n                (rst_n),
    .crc_ld_start_valid   (crc_ld_start_valid),
    .crc_ld_start_n_log2  (crc_ld_start_n_log2),
    .crc_ld_start_half    (crc_ld_start_half),
    .crc_ld_start_two_path(crc_ld_start_two_path),
    .crc_ld_start_lane    (crc_ld_start_lane),
    .lm_ld_lane_hold      (lm_ld_lane_hold),
    .seq_ld_op_valid      (seq_ld_op_valid),
    .seq_ld_op_ready      (seq_ld_op_ready),
    .seq_ld_op_root       (seq_ld_op.root),
    .seq_ld_op_chunk      (seq_ld_op.chunk),
    .exec_e               (exec_e),
    .op_root_e            (op_e.root),
    .channel_group        (channel_group),
    .lane_lower           (lane_lower),
    .lane_upper           (lane_upper)
);
