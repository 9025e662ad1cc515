// Gathers one pair's OSD table during its build and offers it to the table store.
module rwb_osd_table_build
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // BUILD FEED
    input logic                           cc_table_clear,
    input logic                           cc_table_row_valid,
    input logic          [OsdCrcRows-1:0] cc_table_row,           // bit t of r_k, 0 for padding
    input logic                           cc_table_info_valid,
    input logic          [        KW-1:0] cc_table_info_count,    // information positions so far
    input logic          [      PosW-2:0] cc_table_info_pair,
    input logic          [           1:0] cc_table_info,
    input pos_entry_t    [           1:0] cc_table_info_entry,
    input logic                           cc_table_offer_valid,
    input code_params_t                   cc_table_offer_params,
    input osd_table_wr_t                  cc_table_offer_dest,

    // STORE
    output logic          cc_otab_wr_valid,
    input  logic          cc_otab_wr_ready,
    output osd_table_wr_t cc_otab_wr_dest,
    output osd_table_t    cc_otab_wr
);

  // INFORMATION POSITIONS
  // Positions arrive in ascending order, one pair a cycle, so entry j is the j-th information
  // position. Entries past K stay FROZEN at position 0.
  logic       [PosW-1:0] first_pos;
  pos_entry_t            first_entry;
  logic                  first_we;
  logic                  second_we;

  assign first_pos = {cc_table_info_pair, !cc_table_info[0]};
  assign first_entry = cc_table_info[0] ? cc_table_info_entry[0] : cc_table_info_entry[1];
  assign first_we = cc_table_info_valid && (|cc_table_info) && (cc_table_info_count < KW'(OsdMaxK));
  assign second_we = cc_table_info_valid && (&cc_table_info) &&
      (cc_table_info_count + KW'(1) < KW'(OsdMaxK));

  for (genvar entry = 0; entry < OsdMaxK; entry++) begin : g_entry
    logic first_hit;
    logic second_hit;

    assign first_hit  = first_we && (cc_table_info_count == KW'(entry));
    assign second_hit = second_we && (cc_table_info_count + KW'(1) == KW'(entry));

    always_ff @(posedge clk) begin
      if (cc_table_clear) begin
        cc_otab_wr.info_pos[entry]  <= '0;
        cc_otab_wr.info_kind[entry] <= '{kind: POS_FROZEN, index: '0};
      end else if (first_hit) begin
        cc_otab_wr.info_pos[entry]  <= first_pos;
        cc_otab_wr.info_kind[entry] <= first_entry;
      end else if (second_hit) begin
        cc_otab_wr.info_pos[entry]  <= {cc_table_info_pair, 1'b1};
        cc_otab_wr.info_kind[entry] <= cc_table_info_entry[1];
      end
    end
  end

  // CRC ROWS
  // Rows arrive from k = A' - 1 down and shift in at bit 0, so r_k lands on bit k after A'
  // steps.
  always_ff @(posedge clk) begin
    if (cc_table_clear) begin
      cc_otab_wr.crc_rows <= '0;
    end else if (cc_table_row_valid) begin
      for (int unsigned row = 0; row < OsdCrcRows; row++) begin
        cc_otab_wr.crc_rows[row] <= {cc_otab_wr.crc_rows[row][OsdMaxA-2:0], cc_table_row[row]};
      end
    end
  end

  // OFFER
  always_ff @(posedge clk) begin
    if (cc_table_offer_valid) begin
      cc_otab_wr.params <= cc_table_offer_params;
      cc_otab_wr_dest   <= cc_table_offer_dest;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_otab_wr_valid <= 1'b0;
    end else if (cc_table_offer_valid || cc_otab_wr_ready) begin
      cc_otab_wr_valid <= cc_table_offer_valid;
    end
  end

endmodule
