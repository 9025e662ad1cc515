// Cover points of the test plan on the lanes of a two-path decode, bound into the list manager.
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
    input logic [ListLanes-1:0] lm_crc_final_early
);

  // TRACKING
  logic                 running;
  logic                 two_path;
  logic [ListLanes-1:0] lanes_used;
  logic [ListLanes-1:0] early_before;
  logic [ListLanes-1:0] lane_ends;
  logic [ListLanes-1:0] lanes_running;

  initial begin
    running      = 1'b0;
    two_path     = 1'b0;
    lanes_used   = '0;
    early_before = '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      running      <= 1'b0;
      two_path     <= 1'b0;
      lanes_used   <= '0;
      early_before <= '0;
    end else begin
      if (crc_lm_start_valid) begin
        running    <= 1'b1;
        two_path   <= crc_lm_start_two_path;
        lanes_used <= crc_lm_start_lane_valid;
      end else if (lm_crc_final_valid) begin
        running <= 1'b0;
      end
      early_before <= lm_crc_final_early;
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

endmodule

bind rwb_list_manager tb_list_cover u_tb_list_cover (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .crc_lm_start_valid     (crc_lm_start_valid),
    .crc_lm_start_two_path  (crc_lm_start_two_path),
    .crc_lm_start_lane_valid(crc_lm_start_lane_valid),
    .lm_ld_lane_hold        (lm_ld_lane_hold),
    .lm_crc_final_valid     (lm_crc_final_valid),
    .lm_crc_final_early     (lm_crc_final_early)
);
