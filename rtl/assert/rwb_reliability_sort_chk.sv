// Handshake, progress and rank range checks for rwb_reliability_sort.
module rwb_reliability_sort_chk
  import rwb_pkg::*;
#(
    parameter int unsigned DONE_BOUND = 300
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        osd_sort_start_valid,
    input logic [NLog2W-1:0]           osd_sort_start_n_log2,
    input logic                        osd_sort_mag_valid,
    input logic                        osd_sort_mag_ready,
    input logic [       3:0][MagW-1:0] osd_sort_mag,
    input logic                        sort_osd_done_valid,
    input logic                        osd_sort_rank_req_valid,
    input logic [  PosW-1:0]           osd_sort_rank_req_index,
    input logic                        sort_osd_rank_valid,
    input logic                        prefix_done,
    input logic [    PosW:0]           prefix_total,
    input logic                        place_valid_p2,
    input logic [       3:0][PosW-1:0] place_rank_p2
);

  logic          sorting_q;
  logic          sorted_q;
  logic [PosW:0] size_q;
  logic [   9:0] idle_age_q;

  // Age counts the cycles that the sorter itself holds, so it stops while a beat is awaited.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sorting_q  <= 1'b0;
      sorted_q   <= 1'b0;
      size_q     <= '0;
      idle_age_q <= '0;
    end else if (osd_sort_start_valid) begin
      sorting_q  <= 1'b1;
      sorted_q   <= 1'b0;
      size_q     <= (PosW + 1)'(1) << osd_sort_start_n_log2;
      idle_age_q <= '0;
    end else if (sort_osd_done_valid) begin
      sorting_q <= 1'b0;
      sorted_q  <= 1'b1;
    end else if (sorting_q && !osd_sort_mag_ready) begin
      idle_age_q <= idle_age_q + 10'd1;
    end
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !osd_sort_mag_ready && !sort_osd_done_valid
      && !sort_osd_rank_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        osd_sort_start_valid,
        osd_sort_mag_valid,
        osd_sort_mag_ready,
        sort_osd_done_valid,
        osd_sort_rank_req_valid,
        sort_osd_rank_valid
      }
  ));

  // START AND BEATS
  a_start_size :
  assert property (@(posedge clk) disable iff (!rst_n) osd_sort_start_valid |->
      (osd_sort_start_n_log2 >= NLog2W'(MinNLog2)) && (osd_sort_start_n_log2 <= NLog2W'(MaxNLog2)));

  // A beat offered with the start pulse belongs to no sort.
  a_no_beat_with_start :
  assert property (@(posedge clk) disable iff (!rst_n) osd_sort_start_valid |->
      !osd_sort_mag_valid);

  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n) osd_sort_mag_valid && !osd_sort_mag_ready &&
      !osd_sort_start_valid |=> osd_sort_mag_valid && $stable(
      osd_sort_mag
  ));

  a_ready_in_sort :
  assert property (@(posedge clk) disable iff (!rst_n) osd_sort_mag_ready |-> sorting_q);

  // PROGRESS
  a_done_for_start :
  assert property (@(posedge clk) disable iff (!rst_n) sort_osd_done_valid |-> sorting_q);

  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sorting_q |-> idle_age_q < 10'(DONE_BOUND));

  // Every position lands in exactly one bin, so the prefix pass ends at N.
  a_prefix_total :
  assert property (@(posedge clk) disable iff (!rst_n) prefix_done |-> prefix_total == size_q);

  for (genvar lane = 0; lane < 4; lane++) begin : g_rank_range
    a_rank_range :
    assert property (@(posedge clk) disable iff (!rst_n) place_valid_p2 |->
        (PosW + 1)'(place_rank_p2[lane]) < size_q);
  end

  // READ PORT
  a_read_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) osd_sort_rank_req_valid |-> sorted_q &&
      ((PosW + 1)'(osd_sort_rank_req_index) < size_q));

  a_rank_answer :
  assert property (@(posedge clk) disable iff (!rst_n) osd_sort_rank_req_valid |=>
      sort_osd_rank_valid);

endmodule

bind rwb_reliability_sort rwb_reliability_sort_chk u_rwb_reliability_sort_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .osd_sort_start_valid   (osd_sort_start_valid),
    .osd_sort_start_n_log2  (osd_sort_start_n_log2),
    .osd_sort_mag_valid     (osd_sort_mag_valid),
    .osd_sort_mag_ready     (osd_sort_mag_ready),
    .osd_sort_mag           (osd_sort_mag),
    .sort_osd_done_valid    (sort_osd_done_valid),
    .osd_sort_rank_req_valid(osd_sort_rank_req_valid),
    .osd_sort_rank_req_index(osd_sort_rank_req_index),
    .sort_osd_rank_valid    (sort_osd_rank_valid),
    .prefix_done            (prefix_done),
    .prefix_total           (prefix_total),
    .place_valid_p2         (place_valid_p2),
    .place_rank_p2          (place_rank_p2)
);
