// Cover points of the test plan on two-path lanes and early rejection, bound into the list manager.
module tb_list_cover
  import rwb_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 crc_lm_start_valid,
    input logic                 crc_lm_start_two_path,
    input logic [ListLanes-1:0] crc_lm_start_lane_valid,
    input logic [ListLanes-1:0] lm_ld_lane_hold,
    input logic                 lm_crc_final_valid,
    input logic [ListLanes-1:0] lm_crc_final_early,
    input logic                 node_end,
    input logic                 last_end_q,
    input logic                 reject_hit_q,
    input logic                 stop_end
);

  // TRACKING
  logic                 running;
  logic                 two_path;
  logic [ListLanes-1:0] lanes_used;
  logic [ListLanes-1:0] early_before;
  logic [ListLanes-1:0] lane_ends;
  logic [ListLanes-1:0] lanes_running;
  logic [          1:0] node_ends;  // since the start, held at 3
  logic                 reject_stop;

  initial begin
    running      = 1'b0;
    two_path     = 1'b0;
    lanes_used   = '0;
    early_before = '0;
    node_ends    = '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      running      <= 1'b0;
      two_path     <= 1'b0;
      lanes_used   <= '0;
      early_before <= '0;
      node_ends    <= '0;
    end else begin
      if (crc_lm_start_valid) begin
        running    <= 1'b1;
        two_path   <= crc_lm_start_two_path;
        lanes_used <= crc_lm_start_lane_valid;
      end else if (lm_crc_final_valid) begin
        running <= 1'b0;
      end
      early_before <= lm_crc_final_early;
      if (crc_lm_start_valid) node_ends <= '0;
      else if (node_end && node_ends != '1) node_ends <= node_ends + 1'b1;
    end
  end

  // A lane ends early when its bit of lm_crc_final_early rises. The rise is taken, not the level,
  // because the bits of the decode before hold until the start clears them.
  assign lane_ends     = lm_crc_final_early & ~early_before & lanes_used;
  assign lanes_running = ~lm_ld_lane_hold & ~lane_ends & lanes_used;

  // LANES
  cp_lane_ends_early_while_other_runs :
  cover property (@(posedge clk) rst_n && running && two_path && !crc_lm_start_valid &&
                  !lm_crc_final_valid && lane_ends != '0 && lanes_running != '0);

  // EARLY REJECTION
  assign reject_stop = rst_n && stop_end && reject_hit_q;

  cp_reject_first_node_end :
  cover property (@(posedge clk) reject_stop && node_ends == 2'd1);

  cp_reject_last_node_end :
  cover property (@(posedge clk) reject_stop && last_end_q);

endmodule

bind rwb_list_manager tb_list_cover u_tb_list_cover (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .crc_lm_start_valid     (crc_lm_start_valid),
    .crc_lm_start_two_path  (crc_lm_start_two_path),
    .crc_lm_start_lane_valid(crc_lm_start_lane_valid),
    .lm_ld_lane_hold        (lm_ld_lane_hold),
    .lm_crc_final_valid     (lm_crc_final_valid),
    .lm_crc_final_early     (lm_crc_final_early),
    .node_end               (node_end),
    .last_end_q             (last_end_q),
    .reject_hit_q           (reject_hit_q),
    .stop_end               (stop_end)
);
