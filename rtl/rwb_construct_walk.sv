// Reliability walk, information mask and position scan of one construction.
module rwb_construct_walk
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONTROL
    input  logic                  cc_walk_start,
    input  logic                  cc_walk_clear,
    input  logic                  cc_scan_start,
    input  construct_code_t       cc_walk_code,
    output logic                  walk_cc_done,
    output logic                  walk_cc_scan_done,
    output construct_scan_t       walk_cc_scan,
    output logic            [1:0] walk_cc_scan_counted, // frozen and not pre-frozen

    // INTERLEAVER READS
    output logic                 walk_perm_even_re,
    output logic [PermAddrW-1:0] walk_perm_even_raddr,
    input  logic [       KW-1:0] perm_walk_even_rdata,
    output logic                 walk_perm_odd_re,
    output logic [PermAddrW-1:0] walk_perm_odd_raddr,
    input  logic [       KW-1:0] perm_walk_odd_rdata
);

  localparam int unsigned WalkLanes = 8;
  localparam int unsigned WalkRowW = 7;  // 1024 entries, 8 a row
  localparam int unsigned EntryW = 10;
  localparam int unsigned BlockW = 5;
  localparam int unsigned MapAddrW = PosW - 1;  // pair of positions

  function automatic pos_entry_t classify(input logic [KW-1:0] source,
                                          input logic [SizeW-1:0] dci_size,
                                          input logic [SizeW-1:0] a_padded);
    classify = '{kind: POS_FROZEN, index: '0};
    if (source >= KW'(a_padded)) begin
      classify = '{kind: POS_CRC, index: 8'(source - KW'(a_padded))};
    end else if (source < KW'(dci_size)) begin
      classify = '{kind: POS_PAYLOAD, index: 8'(source)};
    end
  endfunction

  // RELIABILITY WALK
  logic                             walk_issue_q;
  logic [ WalkRowW-1:0]             walk_row_q;
  logic [       KW-1:0]             walk_remaining_q;
  logic [WalkLanes-1:0][EntryW-1:0] walk_rom_index;
  logic [WalkLanes-1:0][EntryW-1:0] walk_rom_position;
  logic                             walk_valid_w1;
  logic [WalkLanes-1:0][EntryW-1:0] walk_position_w1;
  logic [WalkLanes-1:0][BlockW-1:0] walk_block_w1;
  logic [WalkLanes-1:0][BlockW-1:0] walk_block_inverse_w1;
  logic [WalkLanes-1:0]             walk_eligible_w1;
  logic                             walk_valid_w2;
  logic [WalkLanes-1:0]             walk_eligible_w2;
  logic [WalkLanes-1:0][  PosW-1:0] walk_position_w2;
  logic [WalkLanes-1:0]             walk_accept_w2;
  logic [          3:0]             walk_found_w2;
  logic                             walk_valid_w3;
  logic [WalkLanes-1:0]             walk_accept_w3;
  logic [WalkLanes-1:0][  PosW-1:0] walk_position_w3;
  logic                             walk_issue_en;

  assign walk_issue_en = cc_walk_start || walk_issue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_issue_q <= 1'b0;
    end else if (walk_issue_en) begin
      walk_issue_q <= cc_walk_start ||
          ((walk_row_q != WalkRowW'(2 ** WalkRowW - 1)) && (walk_remaining_q != '0));
    end
  end

  always_ff @(posedge clk) begin
    if (cc_walk_start) begin
      walk_row_q <= '0;
    end else if (walk_issue_q) begin
      walk_row_q <= walk_row_q + WalkRowW'(1);
    end
  end

  for (genvar lane = 0; lane < WalkLanes; lane++) begin : g_walk_index
    assign walk_rom_index[lane] = {~walk_row_q, 3'(WalkLanes - 1 - lane)};
  end

  rwb_construct_rom #(
      .TABLE(ROM_RELIABILITY),
      .PORTS(WalkLanes),
      .WIDTH(EntryW)
  ) u_reliability_rom (
      .index(walk_rom_index),
      .value(walk_rom_position)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_w1 <= 1'b0;
      walk_valid_w2 <= 1'b0;
      walk_valid_w3 <= 1'b0;
    end else begin
      walk_valid_w1 <= walk_issue_q;
      walk_valid_w2 <= walk_valid_w1;
      walk_valid_w3 <= walk_valid_w2;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_issue_q) walk_position_w1 <= walk_rom_position;
  end

  // A position is inverted through the sub-block pattern to its k, which is compared with N - E
  // or E.
  for (genvar lane = 0; lane < WalkLanes; lane++) begin : g_walk_classify
    logic [EntryW-1:0] rate_matched_index;
    logic              in_range;
    logic              pre_frozen;

    assign walk_block_w1[lane] = BlockW'(walk_position_w1[lane] >> cc_walk_code.subblock_shift);
    assign rate_matched_index = (EntryW'(walk_block_inverse_w1[lane]) << cc_walk_code.subblock_shift) |
        (walk_position_w1[lane] & EntryW'(cc_walk_code.subblock_mask));
    assign in_range = (walk_position_w1[lane] >> cc_walk_code.n_log2) == '0;

    always_comb begin
      unique case (cc_walk_code.rm_mode)
        RM_PUNCTURE:
        pre_frozen = (rate_matched_index < EntryW'(cc_walk_code.puncture_count)) ||
            (walk_position_w1[lane] < EntryW'(cc_walk_code.puncture_low));
        RM_SHORTEN: pre_frozen = (EW'(rate_matched_index) >= cc_walk_code.e);
        default: pre_frozen = 1'b0;
      endcase
    end

    assign walk_eligible_w1[lane] = in_range && !pre_frozen;
  end

  rwb_construct_rom #(
      .TABLE(ROM_SUBBLOCK_INVERSE),
      .PORTS(WalkLanes),
      .WIDTH(BlockW)
  ) u_walk_subblock_rom (
      .index(walk_block_w1),
      .value(walk_block_inverse_w1)
  );

  always_ff @(posedge clk) begin
    if (walk_valid_w1) begin
      walk_eligible_w2 <= walk_eligible_w1;
      for (int unsigned lane = 0; lane < WalkLanes; lane++) begin
        walk_position_w2[lane] <= PosW'(walk_position_w1[lane]);
      end
    end
  end

  // Only the first walk_remaining_q eligible lanes are taken, in lane order.
  always_comb begin
    walk_found_w2 = '0;
    for (int unsigned lane = 0; lane < WalkLanes; lane++) begin
      walk_accept_w2[lane] = walk_eligible_w2[lane] && (KW'(walk_found_w2) < walk_remaining_q);
      walk_found_w2 = walk_found_w2 + 4'(walk_eligible_w2[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (cc_walk_start) begin
      walk_remaining_q <= cc_walk_code.k;
    end else if (walk_valid_w2) begin
      walk_remaining_q <= (KW'(walk_found_w2) < walk_remaining_q) ?
          walk_remaining_q - KW'(walk_found_w2) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_valid_w2) begin
      walk_accept_w3   <= walk_accept_w2;
      walk_position_w3 <= walk_position_w2;
    end
  end

  assign walk_cc_done = !walk_issue_q && !walk_valid_w1 && !walk_valid_w2 && !walk_valid_w3;

  // INFORMATION MASK
  logic [MaxN-1:0] info_mask_q;
  logic [MaxN-1:0] info_mask_set;
  logic            info_mask_clear;
  logic            info_mask_shift;
  logic            info_mask_en;

  always_comb begin
    info_mask_set = '0;
    for (int unsigned lane = 0; lane < WalkLanes; lane++) begin
      if (walk_accept_w3[lane]) info_mask_set |= MaxN'(1) << walk_position_w3[lane];
    end
  end

  assign info_mask_clear = cc_walk_clear;
  assign info_mask_en = info_mask_clear || walk_valid_w3 || info_mask_shift;

  always_ff @(posedge clk) begin
    if (info_mask_en) begin
      if (info_mask_clear) begin
        info_mask_q <= '0;
      end else if (info_mask_shift) begin
        info_mask_q <= info_mask_q >> 2;
      end else begin
        info_mask_q <= info_mask_q | info_mask_set;
      end
    end
  end

  // POSITION SCAN
  // Information position j takes compacted entry j, read one cycle ahead.
  logic                      scan_issue_q;
  logic       [MapAddrW-1:0] scan_pair_q;
  logic       [      KW-1:0] scan_count_q;
  logic       [         1:0] scan_info;
  logic                      scan_valid_s1;
  logic       [MapAddrW-1:0] scan_pair_s1;
  logic       [         1:0] scan_info_s1;
  logic                      scan_odd_s1;
  logic       [      KW-1:0] scan_first_s1;
  logic       [      KW-1:0] scan_second_s1;
  pos_entry_t                scan_entry_even_s1;
  pos_entry_t                scan_entry_odd_s1;
  logic                      scan_last;
  logic                      scan_issue_en;
  logic       [      KW-1:0] scan_count_s1;
  logic       [      EW-1:0] n_size;

  assign scan_info = info_mask_q[1:0];
  assign info_mask_shift = scan_issue_q;
  assign n_size = EW'(1) << cc_walk_code.n_log2;
  assign scan_last = (scan_pair_q == MapAddrW'((n_size >> 1) - EW'(1)));
  assign scan_issue_en = cc_scan_start || scan_issue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_issue_q <= 1'b0;
    end else if (scan_issue_en) begin
      scan_issue_q <= cc_scan_start || !scan_last;
    end
  end

  always_ff @(posedge clk) begin
    if (cc_scan_start) begin
      scan_pair_q  <= '0;
      scan_count_q <= '0;
    end else if (scan_issue_q) begin
      scan_pair_q  <= scan_pair_q + MapAddrW'(1);
      scan_count_q <= scan_count_q + KW'(scan_info[0]) + KW'(scan_info[1]);
    end
  end

  // Each table is read only when one of its entries is used, so no read passes entry K - 1.
  assign walk_perm_even_re = scan_issue_q && (scan_count_q[0] ? (&scan_info) : (|scan_info));
  assign walk_perm_odd_re = scan_issue_q && (scan_count_q[0] ? (|scan_info) : (&scan_info));
  assign walk_perm_even_raddr = PermAddrW'((scan_count_q + KW'(1)) >> 1);
  assign walk_perm_odd_raddr = PermAddrW'(scan_count_q >> 1);


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_s1 <= 1'b0;
    end else begin
      scan_valid_s1 <= scan_issue_q;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_issue_q) begin
      scan_pair_s1 <= scan_pair_q;
      scan_info_s1 <= scan_info;
      scan_odd_s1  <= scan_count_q[0];
    end
  end

  assign scan_first_s1  = scan_odd_s1 ? perm_walk_odd_rdata : perm_walk_even_rdata;
  assign scan_second_s1 = scan_odd_s1 ? perm_walk_even_rdata : perm_walk_odd_rdata;

  always_comb begin
    scan_entry_even_s1 = '{kind: POS_FROZEN, index: '0};
    scan_entry_odd_s1  = '{kind: POS_FROZEN, index: '0};
    if (scan_info_s1[0]) begin
      scan_entry_even_s1 = classify(scan_first_s1, cc_walk_code.dci_size, cc_walk_code.a_padded);
    end
    if (scan_info_s1[1]) begin
      scan_entry_odd_s1 = classify(
        scan_info_s1[0] ? scan_second_s1 : scan_first_s1,
        cc_walk_code.dci_size,
        cc_walk_code.a_padded
      );
    end
  end

  assign walk_cc_scan_done = !scan_issue_q && !scan_valid_s1;

  always_ff @(posedge clk) begin
    if (scan_issue_q) scan_count_s1 <= scan_count_q;
  end

  // COUNTED FROZEN POSITIONS
  // Each scanned position is inverted through the sub-block pattern as in the walk, so that a
  // frozen position can be told from one frozen by rate matching.
  logic [1:0][BlockW-1:0] scan_block;
  logic [1:0][BlockW-1:0] scan_block_inverse;
  logic [1:0]             scan_pre_frozen;
  logic [1:0]             scan_pre_frozen_s1;

  for (genvar lane = 0; lane < 2; lane++) begin : g_scan_pre_frozen
    logic [EntryW-1:0] position;
    logic [EntryW-1:0] rate_matched_index;

    assign position = EntryW'({scan_pair_q, 1'(lane)});
    assign scan_block[lane] = BlockW'(position >> cc_walk_code.subblock_shift);
    assign rate_matched_index = (EntryW'(scan_block_inverse[lane]) << cc_walk_code.subblock_shift) |
        (position & EntryW'(cc_walk_code.subblock_mask));

    always_comb begin
      unique case (cc_walk_code.rm_mode)
        RM_PUNCTURE:
        scan_pre_frozen[lane] = (rate_matched_index < EntryW'(cc_walk_code.puncture_count)) ||
            (position < EntryW'(cc_walk_code.puncture_low));
        RM_SHORTEN: scan_pre_frozen[lane] = (EW'(rate_matched_index) >= cc_walk_code.e);
        default: scan_pre_frozen[lane] = 1'b0;
      endcase
    end
  end

  rwb_construct_rom #(
      .TABLE(ROM_SUBBLOCK_INVERSE),
      .PORTS(2),
      .WIDTH(BlockW)
  ) u_scan_subblock_rom (
      .index(scan_block),
      .value(scan_block_inverse)
  );

  always_ff @(posedge clk) begin
    if (scan_issue_q) scan_pre_frozen_s1 <= scan_pre_frozen;
  end

  assign walk_cc_scan_counted = {
    scan_entry_odd_s1.kind == POS_FROZEN && !scan_pre_frozen_s1[1],
    scan_entry_even_s1.kind == POS_FROZEN && !scan_pre_frozen_s1[0]
  };

  assign walk_cc_scan = '{
          valid: scan_valid_s1,
          pair: scan_pair_s1,
          info: scan_info_s1,
          count: scan_count_s1,
          entry: {scan_entry_odd_s1, scan_entry_even_s1}
      };

endmodule
