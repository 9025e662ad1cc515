// Formal form of the rwb_list_manager_chk list invariants, under the same labels.
module rwb_list_invariant_props
  import rwb_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         crc_lm_start_valid,
    input logic                         busy_q,
    input logic                         valid_m2,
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
  logic [  Pes-1:0] node_lanes;
  logic             same_path;

  always_comb begin
    rank_seen    = '0;
    active_count = '0;
    placed_count = '0;
    same_path    = 1'b0;
    for (int unsigned lane = 0; lane < Pes; lane++) node_lanes[lane] = (lane < (1 << size_log2_q));
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      if (active_q[slot]) begin
        rank_seen |= Paths'(1) << rank_q[slot];
        active_count += 1'b1;
      end
      placed_count += (PathW + 1)'(place_active[slot]);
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
      if (valid_m2) begin
        a_list_grows :
        assert (placed_count == ((active_count >= (PathW + 1)'(4)) ? (PathW + 1)'(Paths) :
                                 2 * active_count));
      end
    end
  end

endmodule

bind rwb_list_manager rwb_list_invariant_props u_list_invariant_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .crc_lm_start_valid(crc_lm_start_valid),
    .busy_q            (busy_q),
    .valid_m2          (valid_m2),
    .place_active      (place_active),
    .active_q          (active_q),
    .rank_q            (rank_q),
    .origin_q          (origin_q),
    .bits_q            (bits_q),
    .size_log2_q       (size_log2_q)
);
