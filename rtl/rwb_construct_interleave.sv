// Input interleaver compaction for K, into even and odd tables read by the scan.
module rwb_construct_interleave
  import rwb_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          cc_perm_start,
    input  logic [KW-1:0] cc_perm_k,
    output logic          perm_cc_done,

    // SCAN READS
    input  logic                 walk_perm_even_re,
    input  logic [PermAddrW-1:0] walk_perm_even_raddr,
    output logic [       KW-1:0] perm_walk_even_rdata,
    input  logic                 walk_perm_odd_re,
    input  logic [PermAddrW-1:0] walk_perm_odd_raddr,
    output logic [       KW-1:0] perm_walk_odd_rdata
);

  localparam int unsigned PermPairW = 7;

  // INTERLEAVER COMPACTION
  // Entries of at least 164 - K are kept in order and lowered by 164 - K. They are split into even
  // and odd tables so that the scan can read two consecutive entries in one cycle.
  logic                         perm_issue_q;
  logic [PermPairW-1:0]         perm_pair_q;
  logic [          1:0][KW-1:0] perm_rom_index;
  logic [          1:0][KW-1:0] perm_rom_value;
  logic [       KW-1:0]         perm_skip;
  logic                         perm_valid_c1;
  logic [          1:0]         perm_keep_c1;
  logic [          1:0][KW-1:0] perm_value_c1;
  logic [       KW-1:0]         perm_count_q;
  logic [       KW-1:0]         perm_first_c1;
  logic [       KW-1:0]         perm_second_c1;
  logic                         perm_both_c1;
  logic                         perm_any_c1;
  logic                         perm_even_we;
  logic [PermAddrW-1:0]         perm_even_waddr;
  logic [       KW-1:0]         perm_even_wdata;
  logic                         perm_odd_we;
  logic [PermAddrW-1:0]         perm_odd_waddr;
  logic [       KW-1:0]         perm_odd_wdata;
  logic                         perm_issue_en;

  assign perm_issue_en = cc_perm_start || perm_issue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perm_issue_q <= 1'b0;
    end else if (perm_issue_en) begin
      perm_issue_q <= cc_perm_start || (perm_pair_q != PermPairW'(PermDepth - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (cc_perm_start) begin
      perm_pair_q <= '0;
    end else if (perm_issue_q) begin
      perm_pair_q <= perm_pair_q + PermPairW'(1);
    end
  end

  assign perm_rom_index[0] = {perm_pair_q, 1'b0};
  assign perm_rom_index[1] = {perm_pair_q, 1'b1};
  assign perm_skip = KW'(MaxK) - cc_perm_k;

  rwb_construct_rom #(
      .TABLE(ROM_INTERLEAVER),
      .PORTS(2),
      .WIDTH(KW)
  ) u_interleaver_rom (
      .index(perm_rom_index),
      .value(perm_rom_value)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perm_valid_c1 <= 1'b0;
    end else begin
      perm_valid_c1 <= perm_issue_q;
    end
  end

  always_ff @(posedge clk) begin
    if (perm_issue_q) begin
      for (int unsigned port = 0; port < 2; port++) begin
        perm_keep_c1[port]  <= perm_rom_value[port] >= perm_skip;
        perm_value_c1[port] <= perm_rom_value[port] - perm_skip;
      end
    end
  end

  assign perm_both_c1 = perm_valid_c1 && (&perm_keep_c1);
  assign perm_any_c1 = perm_valid_c1 && (|perm_keep_c1);
  assign perm_first_c1 = perm_keep_c1[0] ? perm_value_c1[0] : perm_value_c1[1];
  assign perm_second_c1 = perm_value_c1[1];

  assign perm_even_we = perm_count_q[0] ? perm_both_c1 : perm_any_c1;
  assign perm_even_waddr = PermAddrW'((perm_count_q + KW'(1)) >> 1);
  assign perm_even_wdata = perm_count_q[0] ? perm_second_c1 : perm_first_c1;
  assign perm_odd_we = perm_count_q[0] ? perm_any_c1 : perm_both_c1;
  assign perm_odd_waddr = PermAddrW'(perm_count_q >> 1);
  assign perm_odd_wdata = perm_count_q[0] ? perm_first_c1 : perm_second_c1;

  always_ff @(posedge clk) begin
    if (cc_perm_start) begin
      perm_count_q <= '0;
    end else if (perm_valid_c1) begin
      perm_count_q <= perm_count_q + KW'(perm_keep_c1[0]) + KW'(perm_keep_c1[1]);
    end
  end

  assign perm_cc_done = !perm_issue_q && !perm_valid_c1;

  rwb_ram_1r1w #(
      .DEPTH(PermDepth),
      .WIDTH(KW)
  ) u_perm_even (
      .clk  (clk),
      .we   (perm_even_we),
      .waddr(perm_even_waddr),
      .wdata(perm_even_wdata),
      .re   (walk_perm_even_re),
      .raddr(walk_perm_even_raddr),
      .rdata(perm_walk_even_rdata)
  );

  rwb_ram_1r1w #(
      .DEPTH(PermDepth),
      .WIDTH(KW)
  ) u_perm_odd (
      .clk  (clk),
      .we   (perm_odd_we),
      .waddr(perm_odd_waddr),
      .wdata(perm_odd_wdata),
      .re   (walk_perm_odd_re),
      .raddr(walk_perm_odd_raddr),
      .rdata(perm_walk_odd_rdata)
  );

endmodule
