// Formal form of the rwb_list_manager_chk early rejection properties, same labels.
module rwb_list_reject_props
  import rwb_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              crc_lm_start_valid,
    input logic                              crc_lm_start_two_path,
    input logic                              crc_lm_start_reject,
    input logic [  OffsetW-1:0]              limit_offset,
    input logic                              grow_valid_q,
    input logic                              grow_add_q,
    input logic                              lm_ld_clone_valid,
    input logic                              lm_ld_stop_valid,
    input logic                              lm_crc_final_valid,
    input logic [ListLanes-1:0]              lm_crc_final_early,
    input logic                              lm_crc_final_rejected,
    input logic [ListLanes-1:0][OffsetW-1:0] lm_crc_offset,
    input logic                              busy_q,
    input logic                              two_path_q,
    input logic                              reject_on_q,
    input logic                              reject_hit_q,
    input logic                              update_done_q,
    input logic                              node_end
);

  logic over_limit;

  assign over_limit = lm_crc_offset[0] > limit_offset;

  // START FIELDS
  logic asked_q;
  logic two_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked_q <= 1'b0;
      two_q   <= 1'b0;
    end else if (crc_lm_start_valid) begin
      asked_q <= crc_lm_start_reject;
      two_q   <= crc_lm_start_two_path;
    end
  end

  // HISTORY
  // Node ends as the clone command shows them, and those whose offset was over the limit.
  logic [1:0] clone_q;
  logic [1:0] over_q;
  logic       past_start_off_q;
  logic       past_start_q;
  logic       past_idle_q;
  logic       past_rejected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clone_q          <= '0;
      over_q           <= '0;
      past_start_off_q <= 1'b0;
      past_start_q     <= 1'b0;
      past_idle_q      <= 1'b0;
      past_rejected_q  <= 1'b0;
    end else begin
      clone_q <= crc_lm_start_valid ? '0 : {clone_q[0], lm_ld_clone_valid};
      over_q <= crc_lm_start_valid ? '0 :
          {over_q[0], lm_ld_clone_valid && asked_q && !two_q && over_limit};
      past_start_off_q <= crc_lm_start_valid && !crc_lm_start_reject;
      past_start_q <= crc_lm_start_valid;
      past_idle_q <= !busy_q && !crc_lm_start_valid;
      past_rejected_q <= lm_crc_final_rejected;
    end
  end

  // EARLY REJECTION
  always_comb begin
    if (rst_n) begin
      if (past_start_off_q) a_reject_off : assert (!reject_on_q);
      if (lm_crc_final_rejected) begin
        a_reject_asked : assert (asked_q);
        a_reject_only_on : assert (reject_on_q && !two_path_q);
      end
      if (two_q) a_reject_two_path_never : assert (!lm_crc_final_rejected);
      if (past_start_q) a_reject_limit_taken : assert (!node_end);
      if (lm_crc_final_valid && asked_q && !two_q) begin
        a_reject_verdict : assert (lm_crc_final_rejected == over_limit);
      end
      if (over_q[1]) a_reject_at_node_end : assert (lm_crc_final_valid && lm_crc_final_rejected);
      if (lm_crc_final_valid && lm_crc_final_rejected) begin
        a_reject_node_end_only : assert (clone_q[1]);
        a_reject_stops : assert (lm_ld_stop_valid && lm_crc_final_early == ListLanes'(1));
      end
      if (lm_crc_final_rejected && !lm_crc_final_valid) begin
        a_reject_no_later_node : assert (!busy_q && !lm_ld_clone_valid && !lm_ld_stop_valid);
      end
      if (past_idle_q) a_reject_held : assert (lm_crc_final_rejected == past_rejected_q);
      if (node_end && reject_on_q) a_reject_limit_ready : assert (!grow_valid_q && !grow_add_q);
    end
  end


  // PROOF AIDS
  // The start fields are kept twice, here and in the list manager, and a node end is followed
  // by its update and then by the end of the decode or the next node.
  always_comb begin
    if (rst_n) begin
      f_asked_on : assert ((asked_q && !two_q) == reject_on_q && two_q == two_path_q);
      if (lm_ld_clone_valid) f_clone_busy : assert (busy_q && !update_done_q);
      if (clone_q[0]) f_clone_update : assert (update_done_q && busy_q);
      if (over_q[0]) f_over_hit : assert (reject_hit_q);
    end
  end

endmodule

bind rwb_list_manager rwb_list_reject_props u_list_reject_props (
    .clk                  (clk),
    .rst_n                (rst_n),
    .crc_lm_start_valid   (crc_lm_start_valid),
    .crc_lm_start_two_path(crc_lm_start_two_path),
    .crc_lm_start_reject  (crc_lm_start_reject),
    .limit_offset         (limit_offset),
    .grow_valid_q         (grow_valid_q),
    .grow_add_q           (grow_add_q),
    .lm_ld_clone_valid    (lm_ld_clone_valid),
    .lm_ld_stop_valid     (lm_ld_stop_valid),
    .lm_crc_final_valid   (lm_crc_final_valid),
    .lm_crc_final_early   (lm_crc_final_early),
    .lm_crc_final_rejected(lm_crc_final_rejected),
    .lm_crc_offset        (lm_crc_offset),
    .busy_q               (busy_q),
    .two_path_q           (two_path_q),
    .reject_on_q          (reject_on_q),
    .reject_hit_q         (reject_hit_q),
    .update_done_q        (update_done_q),
    .node_end             (node_end)
);
