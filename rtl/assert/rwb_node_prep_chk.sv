// Order and pipeline checks for rwb_node_prep.
module rwb_node_prep_chk
  import rwb_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   flush_valid,
    input logic                                   ld_prep_node_valid,
    input logic                                   prep_lm_valid,
    input logic [NLog2W-1:0]                      prep_lm_size_log2,
    input logic [ Paths-1:0][Paths-1:0][MagW-1:0] prep_lm_sorted_magnitude,
    input logic [ Paths-1:0][Paths-1:0][ Pes-1:0] prep_lm_sorted_onehot
);

  logic [Paths-1:0] order_ok;
  logic [      3:0] places;

  // The first min(8, m) places each name one lane, no lane twice, in ascending magnitude.
  assign places = (prep_lm_size_log2 >= NLog2W'(3)) ? 4'(Paths) : 4'(1 << prep_lm_size_log2);

  always_comb begin
    for (int unsigned path = 0; path < Paths; path++) begin
      logic [Pes-1:0] named;
      order_ok[path] = 1'b1;
      named = '0;
      // A path of an unused or ended two-path lane sorts unknown LLRs that no split reads, and
      // the list decoder's checker holds every running path's node LLRs known.
      if ($isunknown({prep_lm_sorted_magnitude[path], prep_lm_sorted_onehot[path]})) continue;
      for (int unsigned place = 0; place < Paths; place++) begin
        if (place < places) begin
          if (!$onehot(prep_lm_sorted_onehot[path][place])) order_ok[path] = 1'b0;
          if ((named & prep_lm_sorted_onehot[path][place]) != '0) order_ok[path] = 1'b0;
          named |= prep_lm_sorted_onehot[path][place];
          if (place > 0 && prep_lm_sorted_magnitude[path][place] <
              prep_lm_sorted_magnitude[path][place-1]) begin
            order_ok[path] = 1'b0;
          end
        end else if (prep_lm_sorted_onehot[path][place] != '0) begin
          order_ok[path] = 1'b0;
        end
      end
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      prep_lm_valid && prep_lm_size_log2 <= NLog2W'(MaxFastLog2) |-> order_ok == '1);

  // A node's data leaves three cycles after its LLRs unless the pipeline is flushed.
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_prep_node_valid && !flush_valid ##1 !flush_valid ##1 !flush_valid |=> prep_lm_valid);

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) prep_lm_valid |-> $past(
      ld_prep_node_valid, 3
  ));

endmodule

bind rwb_node_prep rwb_node_prep_chk u_rwb_node_prep_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .flush_valid             (flush_valid),
    .ld_prep_node_valid      (ld_prep_node_valid),
    .prep_lm_valid           (prep_lm_valid),
    .prep_lm_size_log2       (prep_lm_size_log2),
    .prep_lm_sorted_magnitude(prep_lm_sorted_magnitude),
    .prep_lm_sorted_onehot   (prep_lm_sorted_onehot)
);
