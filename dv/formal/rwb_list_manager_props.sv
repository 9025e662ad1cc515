// Formal form of the rwb_list_manager_chk list invariants, under the same labels.
module rwb_list_manager_props
  import rwb_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         crc_lm_start_valid,
    input logic                         busy_q,
    input logic                         split_go_q,
    input logic                         valid_m2,
    input logic                         valid_m3,
    input logic                         end_pending_q,
    input logic                         lm_ld_stop_valid,
    input logic                         lm_crc_final_valid,
    input logic                         lm_crc_final_early,
    input logic [ Paths-1:0][Paths-1:0] place_source,
    input logic [ Paths-1:0]            place_active,
    input logic [ Paths-1:0]            active_q,
    input logic [ Paths-1:0][PathW-1:0] rank_q,
    input logic [ Paths-1:0][PathW-1:0] origin_q,
    input logic [ Paths-1:0][  Pes-1:0] bits_q,
    input logic [NLog2W-1:0]            size_log2_q
);

  logic past_rst_n_q;
  logic past_start_q;
  logic past_full_q;

  always_ff @(posedge clk) begin
    past_rst_n_q <= rst_n;
    past_start_q <= crc_lm_start_valid;
    past_full_q  <= (active_q == '1);
  end

  // COUNTS
  logic [Paths-1:0] rank_seen;
  logic [  PathW:0] active_count;
  logic [  PathW:0] placed_count;
  logic [Paths-1:0] source_used;
  logic             source_twice;
  logic [  Pes-1:0] node_lanes;
  logic             same_path;
  logic [      3:0] split_stages;

  assign split_stages = {split_go_q, valid_m2, valid_m3, end_pending_q};

  always_comb begin
    rank_seen    = '0;
    active_count = '0;
    placed_count = '0;
    source_used  = '0;
    source_twice = 1'b0;
    same_path    = 1'b0;
    for (int unsigned lane = 0; lane < Pes; lane++) node_lanes[lane] = (lane < (1 << size_log2_q));
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      if (active_q[slot]) begin
        rank_seen |= Paths'(1) << rank_q[slot];
        active_count += 1'b1;
      end
      placed_count += (PathW + 1)'(place_active[slot]);
      if (place_active[slot] && place_source[slot] != Paths'(1) << slot) begin
        if ((source_used & place_source[slot]) != '0) source_twice = 1'b1;
        source_used |= place_source[slot];
      end
      for (int unsigned other = slot + 1; other < Paths; other++) begin
        if (active_q[slot] && active_q[other] && origin_q[slot] == origin_q[other] &&
            ((bits_q[slot] ^ bits_q[other]) & node_lanes) == '0) begin
          same_path = 1'b1;
        end
      end
    end
  end

  // LIST INVARIANTS
  always_comb begin
    if (rst_n) begin
      if (busy_q) begin
        a_ranks_distinct : assert (rank_seen == Paths'((1 << active_count) - 1));
        a_paths_distinct : assert (!same_path);
      end
      if (past_rst_n_q && past_full_q && !past_start_q) begin
        a_full_stays_full : assert (active_q == '1);
      end
      a_one_split : assert ((split_stages & (split_stages - 1'b1)) == '0);
      if (lm_ld_stop_valid) a_stop_is_early_end : assert (lm_crc_final_valid && lm_crc_final_early);
      if (valid_m2) begin
        a_place_from_live : assert (!source_twice);
        a_list_grows :
        assert (placed_count == ((active_count >= (PathW + 1)'(4)) ? (PathW + 1)'(Paths) :
                                 2 * active_count));
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      f_list_full : cover (busy_q && active_q == '1 && valid_m3);
      f_split_full : cover (busy_q && past_full_q && valid_m3);
      f_node_end_full : cover (busy_q && active_q == '1 && end_pending_q && !valid_m3);
    end
  end

endmodule

bind rwb_list_manager rwb_list_manager_props u_list_manager_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .crc_lm_start_valid(crc_lm_start_valid),
    .busy_q            (busy_q),
    .split_go_q        (split_go_q),
    .valid_m2          (valid_m2),
    .valid_m3          (valid_m3),
    .end_pending_q     (end_pending_q),
    .lm_ld_stop_valid  (lm_ld_stop_valid),
    .lm_crc_final_valid(lm_crc_final_valid),
    .lm_crc_final_early(lm_crc_final_early),
    .place_source      (place_source),
    .place_active      (place_active),
    .active_q          (active_q),
    .rank_q            (rank_q),
    .origin_q          (origin_q),
    .bits_q            (bits_q),
    .size_log2_q       (size_log2_q)
);
