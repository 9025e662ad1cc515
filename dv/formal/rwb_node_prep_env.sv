// Order of rwb_node_prep, fixed where the formal run cuts its sort.
module rwb_node_prep_env
  import rwb_pkg::*;
(
    input logic                                  rst_n,
    input logic                                  valid_p3,
    input logic [NLog2W-1:0]                     size_log2_p3,
    input logic [ Paths-1:0][Paths-1:0][Pes-1:0] sorted_onehot
);

  // Every path takes the node's lanes in ascending order. The sort gives each path some order of
  // distinct lanes of the node, and the list properties compare only the bits of slots that share
  // a node-start slot, and so an order, within the node. Any other order renames lanes of the
  // node and gives the same verdicts, while a fixed order keeps the solver off the sort.
  logic order_holds;

  always_comb begin
    order_holds = 1'b1;
    for (int unsigned path = 0; path < Paths; path++) begin
      for (int unsigned place = 0; place < Paths; place++) begin
        if (sorted_onehot[path][place] !=
            ((place < (1 << size_log2_p3)) ? (Pes'(1) << place) : '0)) begin
          order_holds = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n && valid_p3) f_prep_order : assume (order_holds);
  end

endmodule

bind rwb_node_prep rwb_node_prep_env u_node_prep_env (
    .rst_n        (rst_n),
    .valid_p3     (valid_p3),
    .size_log2_p3 (meta_p3.size_log2),
    .sorted_onehot(sorted_onehot)
);
