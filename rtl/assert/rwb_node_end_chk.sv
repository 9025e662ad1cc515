// Position port and alive mask checks for rwb_node_end.
module rwb_node_end_chk
  import rwb_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  lm_end_start_valid,
    input logic                                  lm_end_busy,
    input logic                                  info_node,
    input logic     [          3:0]              rows_pending_q,
    input logic                                  dec_cc_pos_req_valid,
    input logic                                  cc_dec_pos_valid,
    input pos_row_t [ PosLanes-1:0]              cc_dec_pos,
    input logic                                  lm_end_update_valid,
    input logic     [    Paths-1:0][  Paths-1:0] lm_end_update_source,
    input logic     [    Paths-1:0]              lm_end_update_active,
    input logic     [    Paths-1:0][MaxRnti-1:0] alive_q,
    input logic     [ListLanes-1:0]              lm_end_lane_hold,
    input logic                                  end_lm_dead,
    input logic     [ListLanes-1:0]              end_lm_lane_dead
);

  localparam int unsigned LaneSlots = Paths / ListLanes;

  logic [MaxRnti-1:0] alive_idle;

  always_comb begin
    alive_idle = '0;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      if (!lm_end_update_active[slot]) alive_idle |= alive_q[slot];
    end
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !dec_cc_pos_req_valid);

  // POSITION PORT
  // Rows answer two cycles after the request, and every answer is awaited.
  a_rows_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_cc_pos_req_valid && !lm_end_start_valid |=> ##1 cc_dec_pos_valid);

  a_rows_known :
  assert property (@(posedge clk) disable iff (!rst_n) cc_dec_pos_valid |-> !$isunknown(
      cc_dec_pos
  ));

  a_rows_awaited :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_dec_pos_valid && lm_end_busy && !info_node |-> rows_pending_q != '0);

  // A node's rows are all in before the next node's LLRs arrive.
  a_rows_before_next :
  assert property (@(posedge clk) disable iff (!rst_n) info_node |-> rows_pending_q == '0);

  // UPDATE
  a_update_sources :
  assert property (@(posedge clk) disable iff (!rst_n) lm_end_update_valid |-> $onehot(
      lm_end_update_source[0]
  ) && $onehot(
      lm_end_update_source[1]
  ) && $onehot(
      lm_end_update_source[2]
  ) && $onehot(
      lm_end_update_source[3]
  ) && $onehot(
      lm_end_update_source[4]
  ) && $onehot(
      lm_end_update_source[5]
  ) && $onehot(
      lm_end_update_source[6]
  ) && $onehot(
      lm_end_update_source[7]
  ));

  a_alive_only_live :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      lm_end_update_valid
  ) && !$past(
      lm_end_start_valid
  ) |-> alive_idle == '0);

  // LANES
  // A held lane keeps its alive masks, and the dead flags follow the masks just written.
  logic [ListLanes-1:0] lane_empty;

  always_comb begin
    for (int unsigned lane = 0; lane < ListLanes; lane++) begin
      lane_empty[lane] = alive_q[LaneSlots*lane] == '0 && alive_q[LaneSlots*lane+1] == '0;
    end
  end

  for (genvar lane = 0; lane < ListLanes; lane++) begin : g_lane
    a_held_alive_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        lm_end_update_valid && lm_end_lane_hold[lane] && !lm_end_start_valid |=>
        $stable(
        alive_q[LaneSlots*lane]
    ) && $stable(
        alive_q[LaneSlots*lane+1]
    ));
  end

  a_dead_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      lm_end_update_valid && !lm_end_start_valid |=>
      end_lm_lane_dead == lane_empty && end_lm_dead == (alive_q == '0));

endmodule

bind rwb_node_end rwb_node_end_chk u_rwb_node_end_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .lm_end_start_valid  (lm_end_start_valid),
    .lm_end_busy         (lm_end_busy),
    .info_node           (info_node),
    .rows_pending_q      (rows_pending_q),
    .dec_cc_pos_req_valid(dec_cc_pos_req_valid),
    .cc_dec_pos_valid    (cc_dec_pos_valid),
    .cc_dec_pos          (cc_dec_pos),
    .lm_end_update_valid (lm_end_update_valid),
    .lm_end_update_source(lm_end_update_source),
    .lm_end_update_active(lm_end_update_active),
    .alive_q             (alive_q),
    .lm_end_lane_hold    (lm_end_lane_hold),
    .end_lm_dead         (end_lm_dead),
    .end_lm_lane_dead    (end_lm_lane_dead)
);
