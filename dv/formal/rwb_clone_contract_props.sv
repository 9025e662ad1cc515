// Formal form of the clone command rules of rwb_list_manager_chk, under the same labels.
module rwb_clone_contract_props
  import rwb_pkg::*;
#(
    parameter bit ASSUMED = 1'b0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        start_valid,
    input logic        stop_valid,
    input logic        node_valid,
    input leaf_event_t node,
    input logic        clone_valid,
    input clone_cmd_t  clone
);

  // NODE WAITING
  // An information node waits from the event of its last chunk to its clone. A start or stop in
  // the cycle before the event ends the node in the datapath, so that event opens no wait.
  logic restart_q;
  logic waiting_q;
  logic waiting;

  assign waiting = waiting_q || (node_valid && node.last_chunk && node.kind != NODE_RATE0 &&
                                 !restart_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= 1'b0;
      waiting_q <= 1'b0;
    end else begin
      restart_q <= start_valid || stop_valid;
      waiting_q <= waiting && !clone_valid && !start_valid && !stop_valid;
    end
  end

  logic [Paths-1:0][Paths-1:0] identity;
  logic                        clone_onehot;

  for (genvar slot = 0; slot < Paths; slot++) begin : g_identity
    assign identity[slot] = Paths'(1) << slot;
  end

  always_comb begin
    clone_onehot = 1'b1;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      if (clone.source[slot] == '0 || (clone.source[slot] & (clone.source[slot] - 1'b1)) != '0) begin
        clone_onehot = 1'b0;
      end
    end
  end

  // CLONE COMMANDS
  if (ASSUMED) begin : g_assumed
    always_comb begin
      if (rst_n) begin
        if (clone_valid) a_clone_answers_node : assume (waiting);
        if (clone_valid) a_clone_onehot : assume (clone_onehot);
        if (!clone_valid)
          a_clone_idle_identity : assume (clone.source == identity && clone.decision == '0);
      end
    end
  end else begin : g_asserted
    always_comb begin
      if (rst_n) begin
        if (clone_valid) a_clone_answers_node : assert (waiting);
        if (clone_valid) a_clone_onehot : assert (clone_onehot);
        if (!clone_valid)
          a_clone_idle_identity : assert (clone.source == identity && clone.decision == '0);
      end
    end
  end

endmodule
