// List decoder and list manager joined as in the decode path, running two-path lanes.
module rwb_list_lanes_joined_env
  import rwb_pkg::*;
#(
    parameter int unsigned NLog2 = 6
) (
    input logic clk,
    input logic rst_n,

    input logic                                                 start_valid,
    input logic        [                SlotW-1:0]              start_slot,
    input logic        [              MaxRnti-1:0]              start_mask,
    input logic        [            ListLanes-1:0]              start_lane_valid,
    input logic        [            ListLanes-1:0][MaxRnti-1:0] start_lane_mask,
    input logic        [              MaxRnti-1:0][  RntiW-1:0] start_rnti,
    input logic        [                 CrcW-1:0]              start_offset,
    input logic                                                 start_reject,
    input logic        [ SoftSumW+RejectBaseW-1:0]              start_reject_base,
    input logic        [SoftSumW+RejectSlopeW-1:0]              start_reject_slope,
    input node_entry_t                                          program_entry,
    input pos_row_t    [             PosLanes-1:0]              position_rows
);

  localparam int unsigned CursorW = PosW + 1;

  logic                         dec_cc_node_req_valid;
  logic        [     SlotW-1:0] dec_cc_node_req_slot;
  logic        [NodeIndexW-1:0] dec_cc_node_req_index;
  logic                         cc_dec_node_valid;
  logic                         ld_lm_node_valid;
  leaf_event_t                  ld_lm_node;

  // TWO-PATH TIE-OFF
  logic                         start_two_path;

  assign start_two_path = 1'b1;

  `include "rwb_list_manager_hookup.svh"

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

  // DATAPATH CONTRACT
  // Port forms of the decoder rules that the list_lanes proof assumes, checked here against the
  // decoder itself. The wait opens with the LLRs of an information node and closes with the
  // clone, a start or a stop.
  logic hold_q;
  logic waiting;
  logic past_rst_n_q = 1'b0;  // formal start only
  logic past_hold_q = 1'b0;  // formal start only
  logic node_kind_ok;

  assign waiting = (ld_lm_node_valid && ld_lm_node.kind != NODE_RATE0) || hold_q;
  assign node_kind_ok = (ld_lm_node.kind == NODE_RATE0) ||
      (ld_lm_node.kind == NODE_RATE1 && ld_lm_node.size_log2 <= NLog2W'(MaxFastLog2)) ||
      (ld_lm_node.kind == NODE_REP && ld_lm_node.size_log2 >= NLog2W'(1) &&
       ld_lm_node.size_log2 <= NLog2W'(MaxFastLog2)) ||
      (ld_lm_node.kind == NODE_SPC && ld_lm_node.size_log2 >= NLog2W'(2) &&
       ld_lm_node.size_log2 <= NLog2W'(MaxFastLog2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= waiting && !lm_ld_clone_valid && !start_valid && !lm_ld_stop_valid;
    end
  end

  always_ff @(posedge clk) begin
    past_rst_n_q <= rst_n;
    past_hold_q  <= waiting && !lm_ld_clone_valid;
  end

  always_comb begin
    if (rst_n) begin
      if (past_rst_n_q && past_hold_q) a_node_after_clone : assert (!ld_lm_node_valid);
      if (ld_lm_node_valid) a_node_kind_size : assert (node_kind_ok);
    end
  end

  // START
  // The CRC check starts a decode only once the last one has given its final list. The
  // dispatcher fills the lanes of a group from lane 0 up, min(4, 512 / N) of them at most.
  localparam int unsigned UsedLanes = ((512 >> NLog2) < ListLanes) ? (512 >> NLog2) : ListLanes;

  logic decode_open_q;
  logic lanes_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_open_q <= 1'b0;
    end else if (start_valid || lm_crc_final_valid) begin
      decode_open_q <= start_valid;
    end
  end

  always_comb begin
    lanes_ok = start_lane_valid[0];
    for (int unsigned lane = 1; lane < ListLanes; lane++) begin
      if (start_lane_valid[lane] && (!start_lane_valid[lane-1] || lane >= UsedLanes)) begin
        lanes_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) f_start_idle : assume (!(start_valid && decode_open_q));
    if (rst_n && start_valid) f_start_lanes : assume (lanes_ok);
  end

  // REACHABILITY
  // A split on a full lane is seen at its compares, the last step within the bound.
  logic       decode_seen_q;
  logic       open_before_q = 1'b0;  // formal start only
  logic       full_before_q = 1'b0;  // formal start only
  logic [1:0] lane_full;
  logic [1:0] lane_split;

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      lane_full[lane] = u_list_manager.active_q[2*lane+:2] == 2'b11;
      lane_split[lane] = u_list_manager.valid_m2 && !u_list_manager.lane_hold_q[lane] &&
          lane_full[lane];
    end
  end

  always_ff @(posedge clk) begin
    open_before_q <= decode_open_q;
    full_before_q <= lane_full[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_seen_q <= 1'b0;
    end else if (lm_crc_final_valid) begin
      decode_seen_q <= 1'b1;
    end
  end

  always_comb begin
    f_reset_lane_full : cover (!rst_n && open_before_q && full_before_q);
    if (rst_n) begin
      f_lane_full : cover (lane_full[0]);
      f_lane_clone_full : cover (lm_ld_clone_valid && lane_full[0]);
      f_lane_split_full : cover (lane_split[0]);
      f_two_lanes_split_full : cover (lane_split == 2'b11);
      f_lane_ends_alone :
      cover (u_list_manager.lane_hold_q[1:0] == 2'b10 && u_list_manager.busy_q && lane_full[1]);
      f_stop : cover (lm_ld_stop_valid && full_before_q);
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
