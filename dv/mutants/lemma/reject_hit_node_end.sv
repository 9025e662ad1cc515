// Fails when the list manager reads its rejection verdict after a decode's start and before the
// next node end, given that the CRC check starts a list decode only after the last one's final
// list.
module reject_hit_node_end (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic final_valid,
    input logic load,
    input logic read
);

  logic started_q = 1'b0;  // formal start only
  logic open_q;
  logic loaded_q;

  // The run starts in reset.
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // CRC check order, checked in simulation by a_list_start_idle of rwb_crc_check_chk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (start || final_valid) begin
      open_q <= start;
    end
  end

  always_comb begin
    if (rst_n) assume (!(start && open_q));
  end

  // The start wins over a node end in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (start) begin
      loaded_q <= 1'b0;
    end else if (load) begin
      loaded_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) assert (!read || loaded_q);
  end

endmodule

bind rwb_list_manager reject_hit_node_end u_reject_hit_node_end (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (crc_lm_start_valid),
    .final_valid(lm_crc_final_valid),
    .load       (node_end),
    .read       (busy_q && update_done_q)
);
