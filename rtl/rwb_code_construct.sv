// Code construction of one (DCI size, level) pair into a slot, read back by the decoder.
module rwb_code_construct
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // BUILD REQUEST
    input  logic            sched_cc_req_valid,
    output logic            sched_cc_req_ready,
    input  construct_req_t  sched_cc_req,
    output logic            cc_sched_done_valid,
    output construct_done_t cc_sched_done,

    // OSD TABLE
    output logic          cc_otab_wr_valid,
    input  logic          cc_otab_wr_ready,
    output osd_table_wr_t cc_otab_wr_dest,
    output osd_table_t    cc_otab_wr,

    // DECODER READ PORTS
    input  logic                         dec_cc_node_req_valid,
    input  logic        [     SlotW-1:0] dec_cc_node_req_slot,
    input  logic        [NodeIndexW-1:0] dec_cc_node_req_index,
    output logic                         cc_dec_node_valid,
    output node_entry_t                  cc_dec_node,
    input  logic                         dec_cc_pos_req_valid,
    input  logic        [     SlotW-1:0] dec_cc_pos_req_slot,
    input  logic        [      PosW-3:0] dec_cc_pos_req_word,
    output logic                         cc_dec_pos_valid,
    output pos_row_t    [  PosLanes-1:0] cc_dec_pos
);

  localparam int unsigned MapAddrW = PosW - 1;  // pair of positions
  localparam int unsigned RowAddrW = $clog2(MaxA);
  localparam int unsigned MinPadded = 12;
  localparam int unsigned LongW = 15;  // 9 * E and 8 * E

  // CRC-24C without the x^24 term, and the CRC of the 24-one preset, both in degree order
  localparam logic [CrcW-1:0] CrcPoly = 24'hB2B117;
  localparam logic [CrcW-1:0] CrcPreset = 24'h32E241;

  typedef enum logic [2:0] {
    BUILD_IDLE   = 3'd0,
    BUILD_PARAMS = 3'd1,
    BUILD_WALK   = 3'd2,
    BUILD_SCAN   = 3'd3,
    BUILD_NODES  = 3'd4,
    BUILD_FINISH = 3'd5,
    BUILD_TABLE  = 3'd6
  } build_state_e;

  // HELPERS
  function automatic logic [3:0] ceil_log2(input logic [EW-1:0] value);
    logic [EW-1:0] below;
    below = value - EW'(1);
    ceil_log2 = '0;
    for (int unsigned bit_index = 0; bit_index < EW; bit_index++) begin
      if (below[bit_index]) ceil_log2 = 4'(bit_index + 1);
    end
  endfunction

  function automatic logic [CrcW-1:0] times_x(input logic [CrcW-1:0] value);
    return {value[CrcW-2:0], 1'b0} ^ (value[CrcW-1] ? CrcPoly : '0);
  endfunction

  function automatic logic [CrcW-1:0] bit_reverse(input logic [CrcW-1:0] value);
    for (int unsigned bit_index = 0; bit_index < CrcW; bit_index++) begin
      bit_reverse[bit_index] = value[CrcW-1-bit_index];
    end
  endfunction

  // BUILD CONTROL
  build_state_e         state_q;
  build_state_e         state_d;
  logic                 state_en;
  logic           [1:0] params_step_q;
  construct_req_t       req_q;
  logic                 req_accept;
  logic                 walk_done;
  logic                 perm_done;
  logic                 scan_done;
  logic                 rows_done;
  logic                 walk_start;
  logic                 scan_start;
  logic                 nodes_start;
  logic                 nodes_done;
  logic                 table_offer;
  logic                 table_taken;
  logic                 build_finish;

  assign req_accept = sched_cc_req_valid && sched_cc_req_ready;
  assign walk_start = (state_q == BUILD_PARAMS) && (params_step_q == 2'd3);
  assign scan_start = (state_q == BUILD_WALK) && walk_done && perm_done;
  assign nodes_start = (state_q == BUILD_SCAN) && scan_done;
  assign table_offer = (state_q == BUILD_FINISH) && rows_done && req_q.osd_write;
  assign table_taken = cc_otab_wr_valid && cc_otab_wr_ready;
  assign build_finish = ((state_q == BUILD_FINISH) && rows_done && !req_q.osd_write) || table_taken;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      BUILD_IDLE:   if (req_accept) state_d = BUILD_PARAMS;
      BUILD_PARAMS: if (walk_start) state_d = BUILD_WALK;
      BUILD_WALK:   if (scan_start) state_d = BUILD_SCAN;
      BUILD_SCAN:   if (nodes_start) state_d = BUILD_NODES;
      BUILD_NODES:  if (nodes_done) state_d = BUILD_FINISH;
      BUILD_FINISH: begin
        if (table_offer) begin
          state_d = BUILD_TABLE;
        end else if (build_finish) begin
          state_d = BUILD_IDLE;
        end
      end
      BUILD_TABLE:  if (table_taken) state_d = BUILD_IDLE;
      default:      state_d = BUILD_IDLE;
    endcase
  end

  assign state_en = (state_d != state_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BUILD_IDLE;
    end else if (state_en) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      params_step_q <= '0;
    end else if (state_q == BUILD_PARAMS) begin
      params_step_q <= params_step_q + 2'd1;
    end
  end

  // Ready is a flop of its own, so it is low in reset and drops in the cycle after an accept.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_cc_req_ready <= 1'b0;
    end else begin
      sched_cc_req_ready <= (state_d == BUILD_IDLE);
    end
  end

  always_ff @(posedge clk) begin
    if (req_accept) req_q <= sched_cc_req;
  end

  // PARAMETERS
  logic [SizeW-1:0] a_padded_q;
  logic [SizeW-1:0] a_padded_d;
  logic [KW-1:0] k_q;
  logic [EW-1:0] e_q;
  logic [3:0] e_log2_q;
  logic [3:0] k_log2_q;
  logic [LongW-1:0] e_times_8_q;
  logic [LongW-1:0] e_times_9_q;
  logic [LongW-1:0] k_times_16_q;
  logic [LongW-1:0] k_times_16_d;
  logic [LongW-1:0] e_times_7;
  logic [LongW-1:0] e_half_times_9;
  logic [3:0] n1;
  logic [3:0] n2;
  logic [3:0] n_min;
  logic [NLog2W-1:0] n_log2_q;
  logic [NLog2W-1:0] n_log2_d;
  logic [EW-1:0] n_size_d;
  logic [EW-1:0] n_size_q;
  logic [LongW-1:0] n_times_3_q;
  logic [EW-1:0] puncture_base_high_q;  // N/2 + N/4
  logic [EW-1:0] puncture_base_low_q;  // N/2 + N/16
  rm_mode_e rm_mode_q;
  rm_mode_e rm_mode_d;
  logic [PosW-1:0] puncture_count_q;  // N - E
  logic [PosW-1:0] puncture_low_q;  // positions 0 to puncture_low_q - 1 are pre-frozen
  logic [PosW-1:0] puncture_low_d;
  logic [2:0] subblock_shift_q;  // log2(N/32)
  logic [PosW-1:0] subblock_mask_q;
  logic params_size_en;
  logic params_log_en;
  logic params_n_en;
  logic params_mode_en;

  assign params_size_en = (state_q == BUILD_PARAMS) && (params_step_q == 2'd0);
  assign params_log_en  = (state_q == BUILD_PARAMS) && (params_step_q == 2'd1);
  assign params_n_en    = (state_q == BUILD_PARAMS) && (params_step_q == 2'd2);
  assign params_mode_en = (state_q == BUILD_PARAMS) && (params_step_q == 2'd3);

  assign a_padded_d = (req_q.dci_size < SizeW'(MinPadded)) ? SizeW'(MinPadded) : req_q.dci_size;

  always_ff @(posedge clk) begin
    if (params_size_en) begin
      a_padded_q <= a_padded_d;
      k_q        <= KW'(a_padded_d) + KW'(CrcW);
      e_q        <= EW'(ValuesPerCce) << req_q.al_log2;
    end
  end

  assign k_times_16_d = LongW'(k_q) << 4;

  always_ff @(posedge clk) begin
    if (params_log_en) begin
      e_log2_q     <= ceil_log2(e_q);
      k_log2_q     <= ceil_log2(EW'(k_q));
      e_times_8_q  <= LongW'(e_q) << 3;
      e_times_9_q  <= (LongW'(e_q) << 3) + LongW'(e_q);
      k_times_16_q <= k_times_16_d;
    end
  end

  assign e_half_times_9 = (LongW'(9) << (e_log2_q - 4'd1));
  assign n1 = ((e_times_8_q <= e_half_times_9) && (k_times_16_q < e_times_9_q)) ?
      e_log2_q - 4'd1 : e_log2_q;
  assign n2 = k_log2_q + 4'd3;

  always_comb begin
    n_min = (n1 < n2) ? n1 : n2;
    if (n_min > 4'(MaxNLog2)) n_min = 4'(MaxNLog2);
    if (n_min < 4'(MinNLog2)) n_min = 4'(MinNLog2);
    n_log2_d = NLog2W'(n_min);
  end

  // The code size and the sums that rate matching takes from it are registered with n, so that
  // the mode step starts from flops.
  assign n_size_d = EW'(1) << n_log2_d;

  always_ff @(posedge clk) begin
    if (params_n_en) begin
      n_log2_q             <= n_log2_d;
      n_size_q             <= n_size_d;
      n_times_3_q          <= (LongW'(n_size_d) << 1) + LongW'(n_size_d);
      puncture_base_high_q <= (n_size_d >> 1) + (n_size_d >> 2);
      puncture_base_low_q  <= (n_size_d >> 1) + (n_size_d >> 4);
    end
  end

  assign e_times_7 = e_times_8_q - LongW'(e_q);

  always_comb begin
    if (e_q >= n_size_q) begin
      rm_mode_d = RM_REPETITION;
    end else if (k_times_16_q <= e_times_7) begin
      rm_mode_d = RM_PUNCTURE;
    end else begin
      rm_mode_d = RM_SHORTEN;
    end

    // Both limits are exact ceilings because N is a power of two.
    if ((LongW'(e_q) << 2) >= n_times_3_q) begin
      puncture_low_d = PosW'(puncture_base_high_q - (e_q >> 1));
    end else begin
      puncture_low_d = PosW'(puncture_base_low_q - (e_q >> 2));
    end
  end

  always_ff @(posedge clk) begin
    if (params_mode_en) begin
      rm_mode_q        <= rm_mode_d;
      puncture_count_q <= PosW'(n_size_q - e_q);
      puncture_low_q   <= puncture_low_d;
      subblock_shift_q <= 3'(n_log2_q - NLog2W'(MinNLog2));
      subblock_mask_q  <= PosW'((n_size_q >> MinNLog2) - EW'(1));
    end
  end

  // CODE
  construct_code_t code;

  assign code = '{
          k: k_q,
          e: e_q,
          n_log2: n_log2_q,
          rm_mode: rm_mode_q,
          puncture_count: puncture_count_q,
          puncture_low: puncture_low_q,
          subblock_shift: subblock_shift_q,
          subblock_mask: subblock_mask_q,
          dci_size: req_q.dci_size,
          a_padded: a_padded_q
      };

  // WALK AND SCAN
  construct_scan_t                 scan;
  logic            [          1:0] scan_counted;
  logic                            perm_even_re;
  logic            [PermAddrW-1:0] perm_even_raddr;
  logic            [       KW-1:0] perm_even_rdata;
  logic                            perm_odd_re;
  logic            [PermAddrW-1:0] perm_odd_raddr;
  logic            [       KW-1:0] perm_odd_rdata;

  rwb_construct_walk u_walk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cc_walk_start       (walk_start),
      .cc_walk_clear       (params_size_en),
      .cc_scan_start       (scan_start),
      .cc_walk_code        (code),
      .walk_cc_done        (walk_done),
      .walk_cc_scan_done   (scan_done),
      .walk_cc_scan        (scan),
      .walk_cc_scan_counted(scan_counted),
      .walk_perm_even_re   (perm_even_re),
      .walk_perm_even_raddr(perm_even_raddr),
      .perm_walk_even_rdata(perm_even_rdata),
      .walk_perm_odd_re    (perm_odd_re),
      .walk_perm_odd_raddr (perm_odd_raddr),
      .perm_walk_odd_rdata (perm_odd_rdata)
  );

  // INTERLEAVER COMPACTION
  rwb_construct_interleave u_interleave (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cc_perm_start       (walk_start),
      .cc_perm_k           (k_q),
      .perm_cc_done        (perm_done),
      .walk_perm_even_re   (perm_even_re),
      .walk_perm_even_raddr(perm_even_raddr),
      .perm_walk_even_rdata(perm_even_rdata),
      .walk_perm_odd_re    (perm_odd_re),
      .walk_perm_odd_raddr (perm_odd_raddr),
      .perm_walk_odd_rdata (perm_odd_rdata)
  );


  // CLASSIFIER FEED
  // Padding positions leave the scan as FROZEN, so the classifier counts them as frozen.
  logic [1:0] class_bits_s1;

  assign class_bits_s1 = {scan.entry[1].kind != POS_FROZEN, scan.entry[0].kind != POS_FROZEN};

  rwb_node_classify u_node_classify (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cc_node_class_valid  (scan.valid),
      .cc_node_class        (class_bits_s1),
      .cc_node_counted      (scan_counted),
      .cc_node_start_valid  (nodes_start),
      .cc_node_start_slot   (req_q.slot),
      .cc_node_start_n_log2 (n_log2_q),
      .node_cc_done_valid   (nodes_done),
      .dec_cc_node_req_valid(dec_cc_node_req_valid),
      .dec_cc_node_req_slot (dec_cc_node_req_slot),
      .dec_cc_node_req_index(dec_cc_node_req_index),
      .cc_dec_node_valid    (cc_dec_node_valid),
      .cc_dec_node          (cc_dec_node)
  );

  // CRC ROWS AND OFFSET
  // Row k is x^(24 + A' - 1 - k) mod g, so the rows are formed from k = A' - 1 down, one
  // multiply by x apart. The offset starts from the preset CRC and takes one step per row, and
  // a zero preset keeps it at 0 in the code parameters and the OSD table alike.
  logic                rows_active_q;
  logic [RowAddrW-1:0] rows_index_q;
  logic [    CrcW-1:0] rows_word_q;
  logic [    CrcW-1:0] offset_word_q;
  logic                rows_en;

  assign rows_en = walk_start || rows_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_active_q <= 1'b0;
    end else if (rows_en) begin
      rows_active_q <= walk_start || (rows_index_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (walk_start) begin
      rows_index_q  <= RowAddrW'(a_padded_q - SizeW'(1));
      rows_word_q   <= CrcPoly;
      offset_word_q <= req_q.zero_preset ? '0 : CrcPreset;
    end else if (rows_active_q) begin
      rows_index_q  <= rows_index_q - RowAddrW'(1);
      rows_word_q   <= times_x(rows_word_q);
      offset_word_q <= times_x(offset_word_q);
    end
  end

  assign rows_done = !rows_active_q;

  // CODE PARAMETERS
  code_params_t params;

  assign params = '{
          crc_offset: bit_reverse(offset_word_q),
          rm_mode: rm_mode_q,
          n_log2: n_log2_q,
          e: e_q,
          k: k_q,
          a_padded: a_padded_q,
          dci_size: req_q.dci_size,
          al_log2: req_q.al_log2
      };

  // OSD TABLE
  logic [OsdCrcRows-1:0] table_row;

  assign table_row = OsdCrcRows'(bit_reverse(
      rows_word_q
  )) & {OsdCrcRows{rows_index_q < RowAddrW'(req_q.dci_size)}};

  rwb_osd_table_build u_osd_table_build (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cc_table_clear       (params_size_en && req_q.osd_write),
      .cc_table_row_valid   (rows_active_q && req_q.osd_write),
      .cc_table_row         (table_row),
      .cc_table_info_valid  (scan.valid && req_q.osd_write),
      .cc_table_info_count  (scan.count),
      .cc_table_info_pair   (scan.pair),
      .cc_table_info        (scan.info),
      .cc_table_info_entry  (scan.entry),
      .cc_table_offer_valid (table_offer),
      .cc_table_offer_params(params),
      .cc_table_offer_dest  ('{entry: req_q.osd_entry, parity: req_q.osd_parity}),
      .cc_otab_wr_valid     (cc_otab_wr_valid),
      .cc_otab_wr_ready     (cc_otab_wr_ready),
      .cc_otab_wr_dest      (cc_otab_wr_dest),
      .cc_otab_wr           (cc_otab_wr)
  );

  // POSITION WORDS
  // Two pairs make one word of four positions, lane 0 lowest.
  pos_entry_t [1:0] word_low_q;

  always_ff @(posedge clk) begin
    if (scan.valid && !scan.pair[0]) word_low_q <= scan.entry;
  end

  rwb_position_store u_position_store (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .scan_store_wr_valid      (scan.valid && scan.pair[0]),
      .scan_store_wr_slot       (req_q.slot),
      .scan_store_wr_word       (scan.pair[MapAddrW-1:1]),
      .scan_store_wr_data       ({scan.entry, word_low_q}),
      .scan_store_a_padded_valid(walk_start),
      .scan_store_a_padded_slot (req_q.slot),
      .scan_store_a_padded      (a_padded_q),
      .dec_cc_pos_req_valid     (dec_cc_pos_req_valid),
      .dec_cc_pos_req_slot      (dec_cc_pos_req_slot),
      .dec_cc_pos_req_word      (dec_cc_pos_req_word),
      .cc_dec_pos_valid         (cc_dec_pos_valid),
      .cc_dec_pos               (cc_dec_pos)
  );

  // DONE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_sched_done_valid <= 1'b0;
    end else begin
      cc_sched_done_valid <= build_finish;
    end
  end

  always_ff @(posedge clk) begin
    if (build_finish) begin
      cc_sched_done.slot   <= req_q.slot;
      cc_sched_done.params <= params;
    end
  end

endmodule
