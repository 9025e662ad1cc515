// Position rows of each node, and the syndromes, payloads and RNTI alive masks at its end.
module rwb_node_end
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONTROL
    input logic                            lm_end_start_valid,
    input logic [  SlotW-1:0]              lm_end_start_slot,
    input logic [  Paths-1:0][MaxRnti-1:0] lm_end_start_alive,
    input logic [MaxRnti-1:0][  RntiW-1:0] lm_end_start_rnti,
    input logic [   CrcW-1:0]              lm_end_start_offset,
    input logic                            lm_end_busy,

    // NODE LLRS ARRIVING
    input logic                    lm_end_node_valid,
    input node_kind_e              lm_end_node_kind,
    input logic       [  PosW-1:0] lm_end_node_first,
    input logic       [NLog2W-1:0] lm_end_node_size_log2,

    // CONSTRUCTION POSITIONS
    output logic                    dec_cc_pos_req_valid,
    output logic     [   SlotW-1:0] dec_cc_pos_req_slot,
    output logic     [  PosW-2-1:0] dec_cc_pos_req_word,
    input  logic                    cc_dec_pos_valid,
    input  pos_row_t [PosLanes-1:0] cc_dec_pos,
    output logic                    end_lm_rows_ready,

    // NODE END
    input logic                            lm_end_update_valid,
    input logic [    Paths-1:0][Paths-1:0] lm_end_update_source,
    input logic [    Paths-1:0][  Pes-1:0] lm_end_update_u,
    input logic [    Paths-1:0]            lm_end_update_active,
    input logic [ListLanes-1:0]            lm_end_lane_hold,

    // PATH STATE
    output logic                               end_lm_dead,
    output logic [ListLanes-1:0]               end_lm_lane_dead,
    output logic [    Paths-1:0][ MaxRnti-1:0] end_lm_alive,
    output logic [    Paths-1:0][PayloadW-1:0] end_lm_payload
);

  localparam int unsigned WordW = PosW - 2;
  localparam int unsigned WordCountW = 4;
  localparam int unsigned LaneW = $clog2(Pes);
  localparam int unsigned LaneSlots = Paths / ListLanes;

  // Words of a node's positions, one for a REP node or a node below four positions
  function automatic logic [WordCountW-1:0] word_count(input node_kind_e kind,
                                                       input logic [NLog2W-1:0] size_log2);
    if (kind == NODE_REP || size_log2 <= NLog2W'(2)) return WordCountW'(1);
    return WordCountW'(1 << (size_log2 - NLog2W'(2)));
  endfunction

  logic     [     SlotW-1:0]               slot_q;
  logic     [      CrcW-1:0]               seen_q;
  logic     [   MaxRnti-1:0][    CrcW-1:0] target_q;
  logic     [     Paths-1:0][    CrcW-1:0] syndrome_q;
  logic     [     Paths-1:0][ MaxRnti-1:0] alive_q;
  logic     [     Paths-1:0][PayloadW-1:0] payload_q;
  logic                                    info_node;

  // POSITION ROWS
  logic     [     WordW-1:0]               fetch_word_q;
  logic     [WordCountW-1:0]               fetch_count_q;
  logic     [WordCountW-1:0]               rows_pending_q;
  logic     [     WordW-1:0]               request_word_q;
  logic     [     WordW-1:0]               answer_word_q;
  logic                                    answer_expected_q;
  logic     [      PosW-1:0]               node_first_q;
  logic     [    NLog2W-1:0]               node_size_log2_q;
  pos_row_t [       Pes-1:0]               row_q;
  logic     [       Pes-1:0]               row_valid_q;
  logic     [       Pes-1:0]               answer_lane_hit;
  logic     [       Pes-1:0][PosLanes-1:0] answer_lane_from;
  logic     [       Pes-1:0][    CrcW-1:0] lane_row;
  logic     [       Pes-1:0]               lane_payload;
  logic     [       Pes-1:0]               lane_crc;

  // UPDATE
  logic     [      CrcW-1:0]               seen_next;
  logic     [     Paths-1:0][    CrcW-1:0] delta;
  logic     [     Paths-1:0][    CrcW-1:0] syndrome_source;
  logic     [     Paths-1:0][ MaxRnti-1:0] alive_source;
  logic     [     Paths-1:0][    CrcW-1:0] syndrome_next;
  logic     [     Paths-1:0][ MaxRnti-1:0] alive_next;
  logic     [     Paths-1:0][PayloadW-1:0] payload_next;
  logic     [      MaxA-1:0]               payload_hit;
  logic     [      MaxA-1:0][     Pes-1:0] payload_lane;
  logic                                    all_dead;
  logic     [ ListLanes-1:0]               lane_dead;
  logic     [     Paths-1:0]               slot_update;

  // START
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (lm_end_start_valid) begin
      slot_q <= lm_end_start_slot;
    end
  end

  // Each RNTI is tested against the CRC offset with the RNTI on p_8 to p_23, most significant
  // bit on p_8.
  always_ff @(posedge clk) begin
    if (lm_end_start_valid) begin
      for (int unsigned rnti = 0; rnti < MaxRnti; rnti++) begin
        target_q[rnti] <= lm_end_start_offset;
        for (int unsigned bit_index = 0; bit_index < RntiW; bit_index++) begin
          target_q[rnti][CrcW-1-bit_index] <= lm_end_start_offset[CrcW-1-bit_index] ^
              lm_end_start_rnti[rnti][bit_index];
        end
      end
    end
  end

  // POSITION ROWS
  // A node's rows are read as its LLRs arrive, which is well ahead of its last split. A REP node
  // reads only the word of its last position.
  assign info_node = lm_end_node_valid && lm_end_node_kind != NODE_RATE0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_word_q     <= '0;
      fetch_count_q    <= '0;
      node_first_q     <= '0;
      node_size_log2_q <= '0;
    end else if (lm_end_start_valid || !lm_end_busy) begin
      fetch_count_q <= '0;
    end else if (info_node) begin
      node_first_q     <= lm_end_node_first;
      node_size_log2_q <= lm_end_node_size_log2;
      fetch_count_q    <= word_count(lm_end_node_kind, lm_end_node_size_log2);
      fetch_word_q     <= WordW'(lm_end_node_first >> 2);
      if (lm_end_node_kind == NODE_REP) begin
        fetch_word_q <= WordW'((lm_end_node_first + PosW'((1 << lm_end_node_size_log2) - 1)) >> 2);
      end
    end else if (fetch_count_q != '0) begin
      fetch_word_q  <= fetch_word_q + 1'b1;
      fetch_count_q <= fetch_count_q - 1'b1;
    end
  end

  assign dec_cc_pos_req_slot = slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_cc_pos_req_valid <= 1'b0;
      dec_cc_pos_req_word  <= '0;
      answer_expected_q    <= 1'b0;
      answer_word_q        <= '0;
      request_word_q       <= '0;
    end else begin
      dec_cc_pos_req_valid <= fetch_count_q != '0 && lm_end_busy && !lm_end_start_valid;
      answer_expected_q    <= dec_cc_pos_req_valid;
      if (fetch_count_q != '0) dec_cc_pos_req_word <= fetch_word_q;
      if (dec_cc_pos_req_valid) request_word_q <= dec_cc_pos_req_word;
      if (answer_expected_q) answer_word_q <= request_word_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_pending_q <= '0;
    end else if (lm_end_start_valid) begin
      rows_pending_q <= '0;
    end else if (info_node) begin
      rows_pending_q <= word_count(lm_end_node_kind, lm_end_node_size_log2);
    end else if (cc_dec_pos_valid && rows_pending_q != '0) begin
      rows_pending_q <= rows_pending_q - 1'b1;
    end
  end

  assign end_lm_rows_ready = (rows_pending_q == '0);

  // Lane j of the node is position first + j. Lanes that were not read count as frozen.
  always_comb begin
    answer_lane_hit  = '0;
    answer_lane_from = '0;
    for (int unsigned lane = 0; lane < PosLanes; lane++) begin
      logic [PosW-1:0] position;
      logic [PosW-1:0] node_lane;
      position  = {answer_word_q, 2'(lane)};
      node_lane = position - node_first_q;
      if (position >= node_first_q && node_lane < PosW'(1 << node_size_log2_q)) begin
        answer_lane_hit[node_lane[LaneW-1:0]]  = 1'b1;
        answer_lane_from[node_lane[LaneW-1:0]] = PosLanes'(1) << lane;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= '0;
    end else if (info_node) begin
      row_valid_q <= '0;
    end else if (cc_dec_pos_valid) begin
      row_valid_q <= row_valid_q | answer_lane_hit;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < Pes; lane++) begin
      if (cc_dec_pos_valid && answer_lane_hit[lane]) begin
        for (int unsigned from = 0; from < PosLanes; from ++) begin
          if (answer_lane_from[lane][from]) row_q[lane] <= cc_dec_pos[from];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Pes; lane++) begin
      lane_row[lane]     = row_valid_q[lane] ? row_q[lane].row : '0;
      lane_payload[lane] = row_valid_q[lane] && row_q[lane].entry.kind == POS_PAYLOAD;
      lane_crc[lane]     = row_valid_q[lane] && row_q[lane].entry.kind == POS_CRC;
    end
  end

  // NODE END UPDATE
  // Every information bit of the node enters the syndrome at once, then the alive masks are
  // tested against every CRC bit decided so far.
  always_comb begin
    seen_next = seen_q;
    for (int unsigned lane = 0; lane < Pes; lane++) begin
      if (lane_crc[lane]) seen_next = seen_next | lane_row[lane];
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < MaxA; k++) begin
      for (int unsigned lane = 0; lane < Pes; lane++) begin
        payload_lane[k][lane] = lane_payload[lane] && row_q[lane].entry.index == 8'(k);
      end
      payload_hit[k] = payload_lane[k] != '0;
    end
  end

  always_comb begin
    all_dead = 1'b1;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      delta[slot] = '0;
      for (int unsigned lane = 0; lane < Pes; lane++) begin
        if (lm_end_update_u[slot][lane]) delta[slot] = delta[slot] ^ lane_row[lane];
      end
      syndrome_source[slot] = '0;
      payload_next[slot]    = '0;
      alive_source[slot]    = '0;
      for (int unsigned source = 0; source < Paths; source++) begin
        if (lm_end_update_source[slot][source]) begin
          syndrome_source[slot] |= syndrome_q[source];
          payload_next[slot] |= payload_q[source];
          alive_source[slot] |= alive_q[source];
        end
      end
      syndrome_next[slot] = syndrome_source[slot] ^ delta[slot];
      for (int unsigned k = 0; k < MaxA; k++) begin
        if (payload_hit[k]) payload_next[slot][k] = (payload_lane[k] & lm_end_update_u[slot]) != '0;
      end
      for (int unsigned rnti = 0; rnti < MaxRnti; rnti++) begin
        alive_next[slot][rnti] = alive_source[slot][rnti] && lm_end_update_active[slot] &&
            (((syndrome_next[slot] ^ target_q[rnti]) & seen_next) == '0);
      end
      if (alive_next[slot] != '0) all_dead = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (lm_end_start_valid || lm_end_update_valid) begin
      seen_q <= lm_end_start_valid ? '0 : seen_next;
    end
  end

  // LANES
  // The slots of a held lane keep their syndromes, payloads and alive masks.
  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      slot_update[slot] = lm_end_update_valid && !lm_end_lane_hold[slot/LaneSlots];
    end
    for (int unsigned lane = 0; lane < ListLanes; lane++) begin
      lane_dead[lane] = 1'b1;
      for (int unsigned slot = LaneSlots * lane; slot < LaneSlots * (lane + 1); slot++) begin
        if (alive_next[slot] != '0) lane_dead[lane] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      if (lm_end_start_valid) begin
        syndrome_q[slot] <= '0;
        payload_q[slot]  <= '0;
      end else if (slot_update[slot]) begin
        syndrome_q[slot] <= syndrome_next[slot];
        payload_q[slot]  <= payload_next[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q          <= '0;
      end_lm_dead      <= 1'b0;
      end_lm_lane_dead <= '0;
    end else if (lm_end_start_valid) begin
      alive_q          <= lm_end_start_alive;
      end_lm_dead      <= 1'b0;
      end_lm_lane_dead <= '0;
    end else if (lm_end_update_valid) begin
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        if (slot_update[slot]) alive_q[slot] <= alive_next[slot];
      end
      end_lm_dead      <= all_dead;
      end_lm_lane_dead <= lane_dead;
    end
  end

  assign end_lm_alive   = alive_q;
  assign end_lm_payload = payload_q;

endmodule
