// Position words of both construction slots, read four positions at a time with their CRC rows.
module rwb_position_store
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // WRITES FROM THE SCAN
    input logic                      scan_store_wr_valid,
    input logic       [   SlotW-1:0] scan_store_wr_slot,
    input logic       [    PosW-3:0] scan_store_wr_word,
    input pos_entry_t [PosLanes-1:0] scan_store_wr_data,
    input logic                      scan_store_a_padded_valid,
    input logic       [   SlotW-1:0] scan_store_a_padded_slot,
    input logic       [   SizeW-1:0] scan_store_a_padded,

    // DECODER READ PORT
    input  logic                    dec_cc_pos_req_valid,
    input  logic     [   SlotW-1:0] dec_cc_pos_req_slot,
    input  logic     [    PosW-3:0] dec_cc_pos_req_word,
    output logic                    cc_dec_pos_valid,
    output pos_row_t [PosLanes-1:0] cc_dec_pos
);

  localparam int unsigned Slots = 2 ** SlotW;
  localparam int unsigned WordDepth = MaxN / PosLanes;
  localparam int unsigned WordW = PosLanes * $bits(pos_entry_t);
  localparam int unsigned DistanceW = 8;

  // SLOT STORAGE
  // Each slot keeps A' - 1, the distance of payload row 0, so a read subtracts only the index.
  logic       [Slots-1:0]                pos_re;
  pos_entry_t [Slots-1:0][ PosLanes-1:0] pos_rdata;
  logic       [Slots-1:0][DistanceW-1:0] slot_top_distance_q;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    assign pos_re[slot] = dec_cc_pos_req_valid && (dec_cc_pos_req_slot == SlotW'(slot));

    always_ff @(posedge clk) begin
      if (scan_store_a_padded_valid && (scan_store_a_padded_slot == SlotW'(slot))) begin
        slot_top_distance_q[slot] <= DistanceW'(scan_store_a_padded - SizeW'(1));
      end
    end

    rwb_ram_1r1w #(
        .DEPTH(WordDepth),
        .WIDTH(WordW)
    ) u_positions (
        .clk  (clk),
        .we   (scan_store_wr_valid && (scan_store_wr_slot == SlotW'(slot))),
        .waddr(scan_store_wr_word),
        .wdata(scan_store_wr_data),
        .re   (pos_re[slot]),
        .raddr(dec_cc_pos_req_word),
        .rdata(pos_rdata[slot])
    );
  end

  // READ PIPELINE
  // The word leaves the slot RAM in the first cycle, and each payload lane looks its row up in
  // the second. Row k of the slot's A' is entry A' - 1 - k of the row table.
  logic                                     pos_valid_p1;
  logic       [PosLanes-1:0][    SlotW-1:0] pos_slot_p1;
  pos_entry_t [PosLanes-1:0]                pos_lane_p1;
  logic       [PosLanes-1:0][DistanceW-1:0] pos_distance_p1;
  logic       [PosLanes-1:0][     CrcW-1:0] pos_payload_row_p1;
  pos_row_t   [PosLanes-1:0]                pos_row_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_valid_p1     <= 1'b0;
      cc_dec_pos_valid <= 1'b0;
    end else begin
      pos_valid_p1     <= dec_cc_pos_req_valid;
      cc_dec_pos_valid <= pos_valid_p1;
    end
  end

  // One copy of the slot per lane keeps the fan-out of each select low on the path to the row
  // table. The copies are equal in every cycle.
  always_ff @(posedge clk) begin
    if (dec_cc_pos_req_valid) pos_slot_p1 <= {PosLanes{dec_cc_pos_req_slot}};
  end

  for (genvar lane = 0; lane < PosLanes; lane++) begin : g_lane
    assign pos_lane_p1[lane] = pos_rdata[pos_slot_p1[lane]][lane];
    assign pos_distance_p1[lane] = slot_top_distance_q[pos_slot_p1[lane]] -
        DistanceW'(pos_lane_p1[lane].index);

    always_comb begin
      pos_row_p1[lane].entry = pos_lane_p1[lane];
      unique case (pos_lane_p1[lane].kind)
        POS_PAYLOAD: pos_row_p1[lane].row = pos_payload_row_p1[lane];
        POS_CRC:     pos_row_p1[lane].row = CrcW'(1) << pos_lane_p1[lane].index[4:0];
        default:     pos_row_p1[lane].row = '0;
      endcase
    end
  end

  rwb_construct_rom #(
      .TABLE      (ROM_CRC_ROW),
      .PORTS      (PosLanes),
      .WIDTH      (CrcW),
      .INDEX_WIDTH(DistanceW)
  ) u_row_rom (
      .index(pos_distance_p1),
      .value(pos_payload_row_p1)
  );

  always_ff @(posedge clk) begin
    if (pos_valid_p1) cc_dec_pos <= pos_row_p1;
  end

endmodule
