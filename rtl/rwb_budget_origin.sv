// Origin of a job's OSD budget, the later of its first beat and the previous job's exit.
module rwb_budget_origin
  import rwb_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic [CycleW-1:0] eng_origin_cycle,             // free-running, one step a cycle
    input  logic              collect_origin_exit,          // previous job leaves the scheduler
    input  logic              collect_origin_take,          // job hand-off
    input  logic [CycleW-1:0] eng_origin_first_beat_cycle,
    output logic [CycleW-1:0] origin_collect_cycle          // loaded at the hand-off
);

  localparam int unsigned StaleW = CycleW - 2;

  logic [CycleW-1:0] exit_cycle_q;
  logic              exit_stale_q;
  logic              exit_stale_set;
  logic [CycleW-1:0] origin_d;

  // EXIT CYCLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_cycle_q <= '0;
    end else if (collect_origin_exit) begin
      exit_cycle_q <= eng_origin_cycle;
    end
  end

  // STALE EXIT
  // The difference of two cycles shows their order only within 2**31 cycles, which a long idle
  // gap breaks. The counter steps by one, so its low bits first meet the exit's again exactly
  // 2**30 cycles after the exit, and an equality costs less than a subtract.
  // The flag is set at reset, when no job has left and the first beat is the origin.
  assign exit_stale_set = (eng_origin_cycle[StaleW-1:0] == exit_cycle_q[StaleW-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_stale_q <= 1'b1;
    end else if (collect_origin_exit || exit_stale_set) begin
      exit_stale_q <= !collect_origin_exit;
    end
  end

  // ORIGIN
  // A first beat comes after the previous occasion's last beat, so it can precede the previous
  // job's exit only by that job's decode time. Its job is then handed off when its own occasion
  // ends, long before the flag is set, so a stale exit always came before the first beat.
  assign origin_d = exit_stale_q ||
      ((eng_origin_first_beat_cycle - exit_cycle_q) < (CycleW'(1) << (CycleW - 1))) ?
      eng_origin_first_beat_cycle : exit_cycle_q;

  always_ff @(posedge clk) begin
    if (collect_origin_take) origin_collect_cycle <= origin_d;
  end

endmodule
