  rwb_formal_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic                                     dec_cc_pos_req_valid;
  logic       [    SlotW-1:0]               dec_cc_pos_req_slot;
  logic       [   PosW-2-1:0]               dec_cc_pos_req_word;
  logic       [          1:0]               pos_delay_q;
  logic                                     lm_ld_clone_valid;
  clone_cmd_t                               lm_ld_clone;
  logic                                     lm_ld_stop_valid;
  logic       [ListLanes-1:0]               lm_ld_lane_hold;
  logic                                     lm_crc_final_valid;
  logic       [ListLanes-1:0]               lm_crc_final_early;
  logic                                     lm_crc_final_rejected;
  logic       [    Paths-1:0][ MetricW-1:0] lm_crc_metric;
  logic       [    Paths-1:0][   PathW-1:0] lm_crc_rank;
  logic       [    Paths-1:0]               lm_crc_active;
  logic       [    Paths-1:0][ MaxRnti-1:0] lm_crc_alive;
  logic       [    Paths-1:0][PayloadW-1:0] lm_crc_payload;
  logic       [ListLanes-1:0][ OffsetW-1:0] lm_crc_offset;

  // REJECTION PRODUCTS
  // The CRC check gives S * BASE and S * SLOPE a cycle after the start and holds them until the
  // next one.
  logic [ SoftSumW+RejectBaseW-1:0] reject_base_q;
  logic [SoftSumW+RejectSlopeW-1:0] reject_slope_q;

  always_ff @(posedge clk) begin
    if (start_valid) begin
      reject_base_q  <= start_reject_base;
      reject_slope_q <= start_reject_slope;
    end
  end

  // LIST MANAGER
  rwb_list_manager u_list_manager (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .crc_lm_start_valid       (start_valid),
      .crc_lm_start_slot        (start_slot),
      .crc_lm_start_mask        (start_mask),
      .crc_lm_start_rnti        (start_rnti),
      .crc_lm_start_offset      (start_offset),
      .crc_lm_start_two_path    (start_two_path),
      .crc_lm_start_lane_valid  (start_lane_valid),
      .crc_lm_start_lane_mask   (start_lane_mask),
      .crc_lm_start_reject      (start_reject),
      .crc_lm_start_reject_base (reject_base_q),
      .crc_lm_start_reject_slope(reject_slope_q),
      .ld_lm_node_valid         (ld_lm_node_valid),
      .ld_lm_node               (ld_lm_node),
      .lm_ld_clone_valid        (lm_ld_clone_valid),
      .lm_ld_clone              (lm_ld_clone),
      .lm_ld_stop_valid         (lm_ld_stop_valid),
      .lm_ld_lane_hold          (lm_ld_lane_hold),
      .dec_cc_pos_req_valid     (dec_cc_pos_req_valid),
      .dec_cc_pos_req_slot      (dec_cc_pos_req_slot),
      .dec_cc_pos_req_word      (dec_cc_pos_req_word),
      .cc_dec_pos_valid         (pos_delay_q[1]),
      .cc_dec_pos               (position_rows),
      .lm_crc_final_valid       (lm_crc_final_valid),
      .lm_crc_final_early       (lm_crc_final_early),
      .lm_crc_final_rejected    (lm_crc_final_rejected),
      .lm_crc_metric            (lm_crc_metric),
      .lm_crc_rank              (lm_crc_rank),
      .lm_crc_active            (lm_crc_active),
      .lm_crc_alive             (lm_crc_alive),
      .lm_crc_payload           (lm_crc_payload),
      .lm_crc_offset            (lm_crc_offset)
  );

  // POSITION PORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_delay_q <= '0;
    end else begin
      pos_delay_q <= {pos_delay_q[0], dec_cc_pos_req_valid};
    end
  end
