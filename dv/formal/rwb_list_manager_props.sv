// Formal form of the rwb_list_manager_chk split, placement and stop properties, same labels.
module rwb_list_manager_props
  import rwb_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         busy_q,
    input logic                         split_go_q,
    input logic                         valid_m2,
    input logic                         valid_m3,
    input logic                         end_pending_q,
    input logic                         lm_ld_stop_valid,
    input logic                         lm_crc_final_valid,
    input logic [ListLanes-1:0]         lm_crc_final_early,
    input logic [ Paths-1:0][Paths-1:0] place_source,
    input logic [ Paths-1:0]            place_active,
    input logic [ Paths-1:0]            active_q
);

  logic past_full_q;

  always_ff @(posedge clk) past_full_q <= (active_q == '1);

  // PLACEMENT
  logic [Paths-1:0] source_used;
  logic             source_twice;
  logic [      3:0] split_stages;

  assign split_stages = {split_go_q, valid_m2, valid_m3, end_pending_q};

  always_comb begin
    source_used  = '0;
    source_twice = 1'b0;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      if (place_active[slot] && place_source[slot] != Paths'(1) << slot) begin
        if ((source_used & place_source[slot]) != '0) source_twice = 1'b1;
        source_used |= place_source[slot];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_one_split : assert ((split_stages & (split_stages - 1'b1)) == '0);
      if (lm_ld_stop_valid) begin
        a_stop_is_early_end : assert (lm_crc_final_valid && lm_crc_final_early != '0);
      end
      if (valid_m2) a_place_from_live : assert (!source_twice);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      f_list_full : cover (busy_q && active_q == '1 && valid_m3);
      f_split_full : cover (busy_q && past_full_q && valid_m3);
      f_node_end_full : cover (busy_q && active_q == '1 && end_pending_q && !valid_m3);
    end
  end

endmodule

bind rwb_list_manager rwb_list_manager_props u_list_manager_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .busy_q            (busy_q),
    .split_go_q        (split_go_q),
    .valid_m2          (valid_m2),
    .valid_m3          (valid_m3),
    .end_pending_q     (end_pending_q),
    .lm_ld_stop_valid  (lm_ld_stop_valid),
    .lm_crc_final_valid(lm_crc_final_valid),
    .lm_crc_final_early(lm_crc_final_early),
    .place_source      (place_source),
    .place_active      (place_active),
    .active_q          (active_q)
);
