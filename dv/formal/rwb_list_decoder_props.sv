// Formal form of the rwb_list_decoder_chk pointer and clone properties, under the same labels.
module rwb_list_decoder_props
  import rwb_pkg::*;
#(
    parameter int unsigned PtrStages = MaxNLog2 - 1
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            crc_ld_start_valid,
    input logic                                            lm_ld_clone_valid,
    input clone_cmd_t                                      lm_ld_clone,
    input logic                                            exec_e,
    input logic                                            op_leaf_e,
    input logic                                            op_root_e,
    input logic       [NLog2W-1:0]                         op_stage_e,
    input logic       [ChunkW-1:0]                         op_chunk_e,
    input logic                                            node_wait_q,
    input logic                                            ld_lm_node_valid,
    input logic                                            frozen_pending_q,
    input logic                                            update_valid,
    input logic       [ Paths-1:0]                         slot_hold,
    input logic       [ Paths-1:0][PtrStages:1][PathW-1:0] pointer_q,
    input logic       [ Paths-1:0][PtrStages:1][PathW-1:0] pointer_source,
    input logic       [ Paths-1:0][  Paths-1:0]            parent_pointer_e
);

  // SHADOW POINTERS
  // The stamps of the simulation checker become one bit per pointer: current while the entry it
  // names still holds the data it was set to. Every stage write covers all eight slots at once,
  // so a write that moves the pointers makes every pointer of the stage current, and a write of
  // a node's own stage, which moves none, makes every pointer of the stage stale. A held lane
  // writes nothing, and its pointers name slots of the same lane only, so its bits stay as they
  // are until the next start.
  logic [ Paths-1:0][PtrStages:1][PathW-1:0] shadow_slot_q;
  logic [ Paths-1:0][PtrStages:1]            current_q;
  logic [ Paths-1:0][PtrStages:1][PathW-1:0] shadow_slot_source;
  logic [ Paths-1:0][PtrStages:1]            current_source;
  logic                                      writes_stage;
  logic                                      writes_node_stage;
  logic [NLog2W-1:0]                         parent_stage;

  assign writes_stage = exec_e && !op_leaf_e && op_chunk_e == '0;
  assign writes_node_stage = exec_e && op_leaf_e && op_chunk_e == '0;
  assign parent_stage = op_stage_e + 1'b1;

  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      shadow_slot_source[slot] = shadow_slot_q[slot];
      current_source[slot]     = current_q[slot];
      if (update_valid && !slot_hold[slot]) begin
        for (int unsigned source = 0; source < Paths; source++) begin
          if (lm_ld_clone.source[slot][source]) begin
            shadow_slot_source[slot] = shadow_slot_q[source];
            current_source[slot]     = current_q[source];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_slot_q <= '0;
      current_q     <= '0;
    end else if (crc_ld_start_valid) begin
      current_q <= '0;
    end else begin
      shadow_slot_q <= shadow_slot_source;
      current_q     <= current_source;
      for (int unsigned slot = 0; slot < Paths; slot++) begin
        for (int unsigned stage = 1; stage <= PtrStages; stage++) begin
          if (writes_node_stage && op_stage_e == NLog2W'(stage) && !slot_hold[slot]) begin
            current_q[slot][stage] <= 1'b0;
          end
          if (writes_stage && op_stage_e == NLog2W'(stage) && !slot_hold[slot]) begin
            shadow_slot_q[slot][stage] <= PathW'(slot);
            current_q[slot][stage]     <= 1'b1;
          end
        end
      end
    end
  end

  // READS AND HELD POINTERS
  logic [Paths-1:0] lane_ok;
  logic             pointers_held;

  always_comb begin
    pointers_held = 1'b1;
    for (int unsigned lane = 0; lane < Paths; lane++) begin
      logic [Paths-1:0] read_onehot;
      lane_ok[lane] = 1'b1;
      read_onehot   = '0;
      for (int unsigned source = 0; source < Paths; source++) begin
        if (lm_ld_clone.source[lane][source]) read_onehot |= parent_pointer_e[source];
      end
      for (int unsigned stage = 1; stage <= PtrStages; stage++) begin
        if (parent_stage == NLog2W'(stage)) begin
          lane_ok[lane] = current_source[lane][stage] &&
              (pointer_source[lane][stage] == shadow_slot_source[lane][stage]) &&
              (read_onehot == Paths'(1) << shadow_slot_source[lane][stage]);
        end
        if (current_q[lane][stage] && pointer_q[lane][stage] != shadow_slot_q[lane][stage]) begin
          pointers_held = 1'b0;
        end
      end
    end
  end

  logic past_rst_n_q;
  logic past_waiting_q;

  always_ff @(posedge clk) begin
    past_rst_n_q   <= rst_n;
    past_waiting_q <= node_wait_q && !lm_ld_clone_valid;
  end

  always_comb begin
    if (rst_n) begin
      if (exec_e && !op_root_e) a_pointer_current : assert ((lane_ok | slot_hold) == '1);
      if (past_rst_n_q) a_pointer_held : assert (pointers_held);
      if (lm_ld_clone_valid) a_clone_when_waiting : assert (node_wait_q);
      if (past_rst_n_q && past_waiting_q) a_node_after_clone : assert (!ld_lm_node_valid);
      a_update_exclusive : assert (!(frozen_pending_q && lm_ld_clone_valid));
    end
  end

endmodule

bind rwb_list_decoder rwb_list_decoder_props u_list_decoder_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .crc_ld_start_valid(crc_ld_start_valid),
    .lm_ld_clone_valid (lm_ld_clone_valid),
    .lm_ld_clone       (lm_ld_clone),
    .exec_e            (exec_e),
    .op_leaf_e         (op_e.leaf),
    .op_root_e         (op_e.root),
    .op_stage_e        (op_e.stage),
    .op_chunk_e        (op_e.chunk),
    .node_wait_q       (node_wait_q),
    .ld_lm_node_valid  (ld_lm_node_valid),
    .frozen_pending_q  (frozen_pending_q),
    .update_valid      (update_valid),
    .slot_hold         (slot_hold),
    .pointer_q         (pointer_q),
    .pointer_source    (pointer_source),
    .parent_pointer_e  (parent_pointer_e)
);
