// List decoder and list manager joined as in the decode path, under the construction contract.
module rwb_list_env
  import rwb_pkg::*;
#(
    parameter int unsigned NLog2 = 6
) (
    input logic clk,
    input logic rst_n,

    input logic                                               start_valid,
    input logic        [                SlotW-1:0]            start_slot,
    input logic        [              MaxRnti-1:0]            start_mask,
    input logic        [              MaxRnti-1:0][RntiW-1:0] start_rnti,
    input logic        [                 CrcW-1:0]            start_offset,
    input logic                                               start_reject,
    input logic        [ SoftSumW+RejectBaseW-1:0]            start_reject_base,
    input logic        [SoftSumW+RejectSlopeW-1:0]            start_reject_slope,
    input node_entry_t                                        program_entry,
    input pos_row_t    [             PosLanes-1:0]            position_rows
);

  localparam int unsigned CursorW = PosW + 1;

  logic                                      dec_cc_node_req_valid;
  logic        [     SlotW-1:0]              dec_cc_node_req_slot;
  logic        [NodeIndexW-1:0]              dec_cc_node_req_index;
  logic                                      cc_dec_node_valid;
  logic                                      ld_lm_node_valid;
  leaf_event_t                               ld_lm_node;

  // EIGHT-PATH TIE-OFFS
  logic                                      start_two_path;
  logic        [ ListLanes-1:0]              start_lane_valid;
  logic        [ ListLanes-1:0][MaxRnti-1:0] start_lane_mask;

  assign start_two_path   = 1'b0;
  assign start_lane_valid = '0;
  assign start_lane_mask  = '0;

  `include "rwb_list_manager_hookup.svh"

  // EARLY REJECTION
  always_comb begin
    if (rst_n) f_reject_end : cover (lm_crc_final_valid && lm_crc_final_rejected);
  end

  // LIST DECODER
  rwb_list_decoder u_list_decoder (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rr_dec_llr_valid     (1'b0),
      .rr_dec_llr_half      (1'b0),
      .rr_dec_llr_addr      ('0),
      .rr_dec_llr_data      ('0),
      .dec_cc_node_req_valid(dec_cc_node_req_valid),
      .dec_cc_node_req_slot (dec_cc_node_req_slot),
      .dec_cc_node_req_index(dec_cc_node_req_index),
      .cc_dec_node_valid    (cc_dec_node_valid),
      .cc_dec_node          (program_entry),
      .crc_ld_start_valid   (start_valid),
      .crc_ld_start_n_log2  (NLog2W'(NLog2)),
      .crc_ld_start_slot    (start_slot),
      .crc_ld_start_half    (1'b0),
      .crc_ld_start_two_path(start_two_path),
      .crc_ld_start_lane    ('0),
      .lm_ld_stop_valid     (lm_ld_stop_valid),
      .lm_ld_lane_hold      (lm_ld_lane_hold),
      .ld_lm_node_valid     (ld_lm_node_valid),
      .ld_lm_node           (ld_lm_node),
      .lm_ld_clone_valid    (lm_ld_clone_valid),
      .lm_ld_clone          (lm_ld_clone)
  );

  // CLONE COMMANDS
  rwb_clone_contract_props #(
      .ASSUMED(1'b0)
  ) u_clone_contract (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(start_valid),
      .stop_valid (lm_ld_stop_valid),
      .node_valid (ld_lm_node_valid),
      .node       (ld_lm_node),
      .clone_valid(lm_ld_clone_valid),
      .clone      (lm_ld_clone)
  );

  // READ PORT TIMING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_dec_node_valid <= 1'b0;
    end else begin
      cc_dec_node_valid <= dec_cc_node_req_valid;
    end
  end

  // START
  // The CRC check starts a decode only once the last one has given its final list.
  logic decode_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_open_q <= 1'b0;
    end else if (start_valid || lm_crc_final_valid) begin
      decode_open_q <= start_valid;
    end
  end

  always_comb begin
    if (rst_n) f_start_idle : assume (!(start_valid && decode_open_q));
  end

  // REACHABILITY
  logic decode_seen_q;
  logic open_before_q = 1'b0;  // formal start only
  logic full_before_q = 1'b0;  // formal start only

  always_ff @(posedge clk) begin
    open_before_q <= decode_open_q;
    full_before_q <= u_list_manager.active_q == '1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_seen_q <= 1'b0;
    end else if (lm_crc_final_valid) begin
      decode_seen_q <= 1'b1;
    end
  end

  always_comb begin
    f_reset_in_decode : cover (!rst_n && open_before_q);
    f_reset_full : cover (!rst_n && open_before_q && full_before_q);
    if (rst_n) begin
      f_stop : cover (lm_ld_stop_valid);
      f_stop_full : cover (lm_ld_stop_valid && full_before_q);
      f_restart : cover (start_valid && decode_seen_q);
    end
  end

  // NODE PROGRAM
  // The answer to each request taken by the sequencer is the next node of a valid program: it
  // starts where the last one ended, is aligned to its size, keeps to its kind's sizes and is
  // marked last when it reaches N.
  logic               answer_pending_q;
  logic               program_done_q;
  logic [CursorW-1:0] cursor_q;
  logic               answer_taken;
  logic [CursorW-1:0] node_end_position;

  assign answer_taken = answer_pending_q && !start_valid && !lm_ld_stop_valid && !program_done_q;
  assign node_end_position = cursor_q + (CursorW'(1) << program_entry.size_log2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_pending_q <= 1'b0;
      program_done_q   <= 1'b0;
      cursor_q         <= '0;
    end else if (start_valid) begin
      answer_pending_q <= 1'b0;
      program_done_q   <= 1'b0;
      cursor_q         <= '0;
    end else begin
      answer_pending_q <= dec_cc_node_req_valid && !lm_ld_stop_valid;
      if (answer_taken) begin
        program_done_q <= program_entry.last;
        cursor_q       <= node_end_position;
      end
    end
  end

  always_comb begin
    if (rst_n && answer_taken) begin
      f_program_first : assume (CursorW'(program_entry.first) == cursor_q);
      f_program_size : assume (program_entry.size_log2 < NLog2W'(NLog2));
      f_program_aligned :
      assume ((CursorW'(program_entry.first) &
                                  ((CursorW'(1) << program_entry.size_log2) - 1'b1)) == '0);
      f_program_last : assume (program_entry.last == (node_end_position == CursorW'(1 << NLog2)));
      f_program_kind :
      assume (
          (program_entry.kind == NODE_RATE0) ||
          (program_entry.kind == NODE_RATE1 && program_entry.size_log2 <= NLog2W'(MaxFastLog2)) ||
          (program_entry.kind == NODE_REP && program_entry.size_log2 >= NLog2W'(1) &&
           program_entry.size_log2 <= NLog2W'(MaxFastLog2)) ||
          (program_entry.kind == NODE_SPC && program_entry.size_log2 >= NLog2W'(2) &&
           program_entry.size_log2 <= NLog2W'(MaxFastLog2)));
    end
  end

endmodule
