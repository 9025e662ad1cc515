// Stable counting sort of the channel reliabilities into a rank table for the OSD.
module rwb_reliability_sort
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // START AND MAGNITUDES
    input  logic                        osd_sort_start_valid,
    input  logic [NLog2W-1:0]           osd_sort_start_n_log2,
    input  logic                        osd_sort_mag_valid,
    output logic                        osd_sort_mag_ready,
    input  logic [       3:0][MagW-1:0] osd_sort_mag,
    output logic                        sort_osd_done_valid,

    // RANK TABLE
    input  logic            osd_sort_rank_req_valid,
    input  logic [PosW-1:0] osd_sort_rank_req_index,
    output logic            sort_osd_rank_valid,
    output logic [PosW-1:0] sort_osd_rank_pos
);

  localparam int unsigned SortLanes = 4;
  localparam int unsigned Bins = 2 ** MagW;
  localparam int unsigned BinW = PosW + 1;  // a bin can hold all 512 positions
  localparam int unsigned SortBeatW = PosW - 2;
  localparam int unsigned Beats = MaxN / SortLanes;
  localparam int unsigned PrefixBins = 8;
  localparam int unsigned PrefixSteps = Bins / PrefixBins;
  localparam int unsigned PrefixStepW = $clog2(PrefixSteps);
  localparam int unsigned HalfEntries = MaxN / 2;
  localparam int unsigned LaneCountW = 3;

  typedef enum logic [2:0] {
    SORT_IDLE   = 3'd0,
    SORT_INPUT  = 3'd1,
    SORT_PREFIX = 3'd2,
    SORT_PLACE  = 3'd3,
    SORT_DRAIN  = 3'd4
  } sort_state_e;

  // CONTROL
  sort_state_e                   state_q;
  sort_state_e                   state_d;
  logic                          state_en;
  logic        [  SortBeatW-1:0] last_beat_q;
  logic        [  SortBeatW-1:0] input_beat_q;
  logic        [  SortBeatW-1:0] place_beat_q;
  logic        [PrefixStepW-1:0] prefix_step_q;
  logic                          beat_take;
  logic                          input_done;
  logic                          prefix_done;
  logic                          place_last;
  logic                          place_issue;
  logic                          place_valid_p1;
  logic                          place_valid_p2;
  logic                          drain_done;

  assign beat_take = osd_sort_mag_valid && osd_sort_mag_ready;
  assign place_issue = (state_q == SORT_PLACE);
  assign place_last = place_issue && (place_beat_q == last_beat_q);
  assign prefix_done = (state_q == SORT_PREFIX) && (prefix_step_q == PrefixStepW'(PrefixSteps - 1));
  assign drain_done = (state_q == SORT_DRAIN) && !place_valid_p1 && !place_valid_p2;

  always_comb begin
    state_d = state_q;
    if (osd_sort_start_valid) begin
      state_d = SORT_INPUT;
    end else begin
      unique case (state_q)
        SORT_IDLE:   state_d = SORT_IDLE;
        SORT_INPUT:  if (input_done) state_d = SORT_PREFIX;
        SORT_PREFIX: if (prefix_done) state_d = SORT_PLACE;
        SORT_PLACE:  if (place_last) state_d = SORT_DRAIN;
        SORT_DRAIN:  if (drain_done) state_d = SORT_IDLE;
        default:     state_d = SORT_IDLE;
      endcase
    end
  end

  assign state_en = (state_d != state_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SORT_IDLE;
    end else if (state_en) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk) begin
    if (osd_sort_start_valid) begin
      last_beat_q <= SortBeatW'(((BinW'(1) << osd_sort_start_n_log2) >> 2) - BinW'(1));
    end
  end

  // INPUT
  // Beats are registered before they count, so the histogram sees no input port delay.
  logic                           beat_valid_q;
  logic [SortLanes-1:0][MagW-1:0] beat_mag_q;
  logic [SortBeatW-1:0]           beat_word_q;
  logic                           input_en;

  assign input_en = osd_sort_start_valid || beat_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      osd_sort_mag_ready <= 1'b0;
    end else if (input_en) begin
      osd_sort_mag_ready <= osd_sort_start_valid || (input_beat_q != last_beat_q);
    end
  end

  always_ff @(posedge clk) begin
    if (osd_sort_start_valid) begin
      input_beat_q <= '0;
    end else if (beat_take) begin
      input_beat_q <= input_beat_q + SortBeatW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_take && !osd_sort_start_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      beat_mag_q  <= osd_sort_mag;
      beat_word_q <= input_beat_q;
    end
  end

  // The last beat has been counted once ready is low and the registered beat is gone.
  assign input_done = (state_q == SORT_INPUT) && !osd_sort_mag_ready && !beat_valid_q;

  // MAGNITUDE STORE
  logic [Beats-1:0][SortLanes-1:0][MagW-1:0] mag_store_q;

  always_ff @(posedge clk) begin
    for (int unsigned word = 0; word < Beats; word++) begin
      if (beat_valid_q && (beat_word_q == SortBeatW'(word))) mag_store_q[word] <= beat_mag_q;
    end
  end

  // PLACEMENT READ
  logic [SortLanes-1:0][MagW-1:0] place_mag_p1;
  logic [SortBeatW-1:0]           place_word_p1;

  always_ff @(posedge clk) begin
    if (osd_sort_start_valid || prefix_done) begin
      place_beat_q <= '0;
    end else if (place_issue) begin
      place_beat_q <= place_beat_q + SortBeatW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_valid_p1 <= 1'b0;
    end else begin
      place_valid_p1 <= place_issue && !osd_sort_start_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (place_issue) begin
      place_mag_p1  <= mag_store_q[place_beat_q];
      place_word_p1 <= place_beat_q;
    end
  end

  // BINS
  // One array holds the histogram while the beats arrive, the start rank of every bin after the
  // prefix pass, and the next free rank of every bin during placement. Both counting steps add
  // the number of lanes that hit each bin.
  logic [     Bins-1:0][      BinW-1:0] bin_q;
  logic [SortLanes-1:0][      MagW-1:0] count_mag;
  logic                                 count_valid;
  logic [     Bins-1:0][LaneCountW-1:0] bin_hits;

  assign count_valid = beat_valid_q || place_valid_p1;
  assign count_mag   = place_valid_p1 ? place_mag_p1 : beat_mag_q;

  always_comb begin
    for (int unsigned bin = 0; bin < Bins; bin++) begin
      bin_hits[bin] = '0;
      for (int unsigned lane = 0; lane < SortLanes; lane++) begin
        bin_hits[bin] += LaneCountW'(count_mag[lane] == MagW'(bin));
      end
    end
  end

  // PREFIX PASS
  // The top eight bins take their start ranks in descending order, and the array rotates up by
  // eight, so after 16 steps every bin is back in its place.
  logic [      BinW-1:0]           prefix_running_q;
  logic [PrefixBins-1:0][BinW-1:0] prefix_start;
  logic [      BinW-1:0]           prefix_total;
  logic                            prefix_step;

  assign prefix_step = (state_q == SORT_PREFIX);

  always_comb begin
    prefix_total = prefix_running_q;
    for (int bin = PrefixBins - 1; bin >= 0; bin--) begin
      prefix_start[bin] = prefix_total;
      prefix_total      = prefix_total + bin_q[Bins-PrefixBins+bin];
    end
  end

  always_ff @(posedge clk) begin
    if (osd_sort_start_valid) begin
      prefix_step_q    <= '0;
      prefix_running_q <= '0;
    end else if (prefix_step) begin
      prefix_step_q    <= prefix_step_q + PrefixStepW'(1);
      prefix_running_q <= prefix_total;
    end
  end

  always_ff @(posedge clk) begin
    if (osd_sort_start_valid) begin
      bin_q <= '0;
    end else if (prefix_step) begin
      bin_q <= {bin_q[Bins-PrefixBins-1:0], prefix_start};
    end else if (count_valid) begin
      for (int unsigned bin = 0; bin < Bins; bin++) begin
        bin_q[bin] <= bin_q[bin] + BinW'(bin_hits[bin]);
      end
    end
  end

  // RANKS
  // Lanes of one beat that share a bin take consecutive ranks in lane order, which keeps the
  // sort stable.
  logic [SortLanes-1:0][PosW-1:0] place_rank;
  logic [SortLanes-1:0][PosW-1:0] place_rank_p2;
  logic [SortLanes-1:0][PosW-1:0] place_pos_p2;

  always_comb begin
    for (int unsigned lane = 0; lane < SortLanes; lane++) begin
      logic [LaneCountW-1:0] ahead;
      ahead = '0;
      for (int unsigned other = 0; other < lane; other++) begin
        ahead += LaneCountW'(place_mag_p1[other] == place_mag_p1[lane]);
      end
      place_rank[lane] = PosW'(bin_q[place_mag_p1[lane]]) + PosW'(ahead);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_valid_p2 <= 1'b0;
    end else begin
      place_valid_p2 <= place_valid_p1 && !osd_sort_start_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (place_valid_p1) begin
      place_rank_p2 <= place_rank;
      for (int unsigned lane = 0; lane < SortLanes; lane++) begin
        place_pos_p2[lane] <= {place_word_p1, 2'(lane)};
      end
    end
  end

  // RANK TABLE
  // Two halves of 256 entries, each written by all four lanes. Ranks of one beat are distinct.
  logic [HalfEntries-1:0][PosW-1:0] table_low_q;
  logic [HalfEntries-1:0][PosW-1:0] table_high_q;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < SortLanes; lane++) begin
      for (int unsigned entry = 0; entry < HalfEntries; entry++) begin
        if (place_valid_p2 && (place_rank_p2[lane] == PosW'(entry))) begin
          table_low_q[entry] <= place_pos_p2[lane];
        end
        if (place_valid_p2 && (place_rank_p2[lane] == PosW'(HalfEntries + entry))) begin
          table_high_q[entry] <= place_pos_p2[lane];
        end
      end
    end
  end

  // DONE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_osd_done_valid <= 1'b0;
    end else begin
      sort_osd_done_valid <= drain_done && !osd_sort_start_valid;
    end
  end

  // READ PORT
  logic read_high;

  assign read_high = osd_sort_rank_req_index[PosW-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_osd_rank_valid <= 1'b0;
    end else begin
      sort_osd_rank_valid <= osd_sort_rank_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (osd_sort_rank_req_valid) begin
      sort_osd_rank_pos <= read_high ? table_high_q[osd_sort_rank_req_index[PosW-2:0]] :
          table_low_q[osd_sort_rank_req_index[PosW-2:0]];
    end
  end

endmodule
