  logic                         dec_cc_node_req_valid;
  logic        [     SlotW-1:0] dec_cc_node_req_slot;
  logic        [NodeIndexW-1:0] dec_cc_node_req_index;
  logic                         ld_lm_node_valid;
  leaf_event_t                  ld_lm_node;

  rwb_formal_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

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
      .cc_dec_node_valid    (node_valid),
      .cc_dec_node          (program_entry),
      .crc_ld_start_valid   (start_valid),
      .crc_ld_start_n_log2  (start_n_log2),
      .crc_ld_start_slot    (start_slot),
      .crc_ld_start_half    (start_half),
      .crc_ld_start_two_path(start_two_path),
      .crc_ld_start_lane    (start_lane),
      .lm_ld_stop_valid     (stop_valid),
      .lm_ld_lane_hold      (lane_hold),
      .ld_lm_node_valid     (ld_lm_node_valid),
      .ld_lm_node           (ld_lm_node),
      .lm_ld_clone_valid    (clone_valid),
      .lm_ld_clone          (clone)
  );

  // MANAGER CONTRACT
  rwb_clone_contract_props #(
      .ASSUMED(1'b1)
  ) u_clone_contract (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(start_valid),
      .stop_valid (stop_valid),
      .node_valid (ld_lm_node_valid),
      .node       (ld_lm_node),
      .clone_valid(clone_valid),
      .clone      (clone)
  );
