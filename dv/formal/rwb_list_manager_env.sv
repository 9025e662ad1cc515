// List manager alone at eight paths, with the list decoder's side of the handshake free.
module rwb_list_manager_env
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                  start_valid,
    input logic        [   SlotW-1:0]            start_slot,
    input logic        [ MaxRnti-1:0]            start_mask,
    input logic        [ MaxRnti-1:0][RntiW-1:0] start_rnti,
    input logic        [    CrcW-1:0]            start_offset,
    input logic                                  start_reject,
    input logic        [SoftSumW-1:0]            start_reject_limit,
    input logic                                  node_valid,
    input leaf_event_t                           node,
    input pos_row_t    [PosLanes-1:0]            position_rows
);

  logic                                    dec_cc_pos_req_valid;
  logic       [   SlotW-1:0]               dec_cc_pos_req_slot;
  logic       [  PosW-2-1:0]               dec_cc_pos_req_word;
  logic       [         1:0]               pos_delay_q;
  logic                                    clone_valid;
  clone_cmd_t                              clone;
  logic                                    stop_valid;
  logic                                    final_valid;
  logic       [ListLanes-1:0]              final_early;
  logic       [ListLanes-1:0]              lane_hold;
  logic       [   Paths-1:0][ MetricW-1:0] final_metric;
  logic       [   Paths-1:0][   PathW-1:0] final_rank;
  logic       [   Paths-1:0]               final_active;
  logic       [   Paths-1:0][ MaxRnti-1:0] final_alive;
  logic       [   Paths-1:0][PayloadW-1:0] final_payload;
  logic       [ListLanes-1:0][OffsetW-1:0] final_offset;

  rwb_formal_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // EARLY REJECTION
  // The CRC check gives the limit a cycle after the start and holds it until the next one.
  logic [SoftSumW-1:0] reject_limit_q;
  logic                final_rejected;

  always_ff @(posedge clk) begin
    if (start_valid) reject_limit_q <= start_reject_limit;
  end

  always_comb begin
    if (rst_n) f_reject_end : cover (final_valid && final_rejected);
  end

  rwb_list_manager u_list_manager (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .crc_lm_start_valid       (start_valid),
      .crc_lm_start_slot        (start_slot),
      .crc_lm_start_mask        (start_mask),
      .crc_lm_start_rnti        (start_rnti),
      .crc_lm_start_offset      (start_offset),
      .crc_lm_start_two_path    (1'b0),
      .crc_lm_start_lane_valid  ('0),
      .crc_lm_start_lane_mask   ('0),
      .crc_lm_start_reject      (start_reject),
      .crc_lm_start_reject_limit(reject_limit_q),
      .ld_lm_node_valid         (node_valid),
      .ld_lm_node               (node),
      .lm_ld_clone_valid        (clone_valid),
      .lm_ld_clone              (clone),
      .lm_ld_stop_valid         (stop_valid),
      .lm_ld_lane_hold          (lane_hold),
      .dec_cc_pos_req_valid     (dec_cc_pos_req_valid),
      .dec_cc_pos_req_slot      (dec_cc_pos_req_slot),
      .dec_cc_pos_req_word      (dec_cc_pos_req_word),
      .cc_dec_pos_valid         (pos_delay_q[1]),
      .cc_dec_pos               (position_rows),
      .lm_crc_final_valid       (final_valid),
      .lm_crc_final_early       (final_early),
      .lm_crc_final_rejected    (final_rejected),
      .lm_crc_metric            (final_metric),
      .lm_crc_rank              (final_rank),
      .lm_crc_active            (final_active),
      .lm_crc_alive             (final_alive),
      .lm_crc_payload           (final_payload),
      .lm_crc_offset            (final_offset)
  );

  // POSITION PORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_delay_q <= '0;
    end else begin
      pos_delay_q <= {pos_delay_q[0], dec_cc_pos_req_valid};
    end
  end

  // PROOF AIDS
  always_comb begin
    if (rst_n) begin
      f_eight_paths : assert (!u_list_manager.two_path_q && u_list_manager.lane_hold_q == '0);
    end
  end

  // REACHABILITY
  logic       full_q;
  logic [1:0] full_splits_q;
  logic       full_clone_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q        <= 1'b0;
      full_splits_q <= '0;
      full_clone_q  <= 1'b0;
    end else begin
      full_q <= u_list_manager.active_q == '1;
      if (start_valid) begin
        full_splits_q <= '0;
        full_clone_q  <= 1'b0;
      end else begin
        if (full_q && u_list_manager.valid_m3 && full_splits_q != '1) begin
          full_splits_q <= full_splits_q + 1'b1;
        end
        if (full_q && clone_valid) full_clone_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      f_clone_full : cover (clone_valid && full_q);
      f_two_splits_full : cover (full_splits_q == 2'd1 && full_q && u_list_manager.valid_m3);
      f_split_after_clone_full : cover (full_clone_q && full_q && u_list_manager.valid_m3);
      f_stop_full : cover (stop_valid && full_q);
      f_restart_full : cover (start_valid && full_q);
    end
  end

endmodule
