// Program size, alignment and read range checks for rwb_node_classify.
module rwb_node_classify_chk
  import rwb_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  cc_node_class_valid,
    input logic                  cc_node_start_valid,
    input logic [     SlotW-1:0] cc_node_start_slot,
    input logic                  node_cc_done_valid,
    input logic                  dec_cc_node_req_valid,
    input logic [     SlotW-1:0] dec_cc_node_req_slot,
    input logic [NodeIndexW-1:0] dec_cc_node_req_index,
    input logic                  walk_active_q,
    input logic [        PosW:0] cursor_q,
    input logic [  NodeIndexW:0] count_q,
    input logic [     SlotW-1:0] slot_q,
    input logic [    NLog2W-1:0] best_size
);

  localparam int unsigned Slots = 2 ** SlotW;

  logic [Slots-1:0][NodeIndexW:0] program_size_q;
  logic [Slots-1:0]               program_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      program_size_q  <= '0;
      program_ready_q <= '0;
    end else if (cc_node_start_valid) begin
      program_ready_q[cc_node_start_slot] <= 1'b0;
    end else if (node_cc_done_valid) begin
      program_size_q[slot_q]  <= count_q;
      program_ready_q[slot_q] <= 1'b1;
    end
  end

  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !node_cc_done_valid);

  // The node table and the odd positions read the class mask during the walk.
  a_class_steady :
  assert property (@(posedge clk) disable iff (!rst_n) (cc_node_start_valid || walk_active_q) |->
      !cc_node_class_valid);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cc_node_start_valid |-> !walk_active_q);

  // Every allowed pair fits the program store.
  a_program_fits :
  assert property (@(posedge clk) disable iff (!rst_n) walk_active_q |->
      count_q < (NodeIndexW + 1)'(MaxNodes));

  a_node_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) walk_active_q |->
      ((cursor_q & (((PosW + 1)'(1) << best_size) - (PosW + 1)'(1))) == '0) &&
      (best_size <= NLog2W'(MaxNLog2)));

  // The decoder may read ahead of the last entry and drop what it gets, so only the slot is
  // checked here, and the index against the program in the cover below.
  a_read_built_slot :
  assert property (@(posedge clk) disable iff (!rst_n) dec_cc_node_req_valid |->
      program_ready_q[dec_cc_node_req_slot]);

  c_read_past_program :
  cover property (@(posedge clk) disable iff (!rst_n) dec_cc_node_req_valid &&
      ((NodeIndexW + 1)'(dec_cc_node_req_index) >= program_size_q[dec_cc_node_req_slot]));

endmodule

bind rwb_node_classify rwb_node_classify_chk u_rwb_node_classify_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cc_node_class_valid  (cc_node_class_valid),
    .cc_node_start_valid  (cc_node_start_valid),
    .cc_node_start_slot   (cc_node_start_slot),
    .node_cc_done_valid   (node_cc_done_valid),
    .dec_cc_node_req_valid(dec_cc_node_req_valid),
    .dec_cc_node_req_slot (dec_cc_node_req_slot),
    .dec_cc_node_req_index(dec_cc_node_req_index),
    .walk_active_q        (walk_active_q),
    .cursor_q             (cursor_q),
    .count_q              (count_q),
    .slot_q               (slot_q),
    .best_size            (best_size)
);
