// Formal form of the rwb_list_decoder_chk lane and hold properties, under the same labels.
module rwb_list_pointer_lanes_props
  import rwb_pkg::*;
#(
    parameter int unsigned PtrStages = MaxNLog2 - 1,
    parameter int unsigned BetaW = MaxN - 1,
    parameter int unsigned SmallStages = 5
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          crc_ld_start_valid,
    input logic                                          crc_ld_start_two_path,
    input logic [ListLanes-1:0]                          lm_ld_lane_hold,
    input logic [    Paths-1:0][PtrStages:1][PathW-1:0] pointer_q,
    input logic [    BetaW-1:0]                          beta_q         [Paths],
    input logic [    Paths-1:0][      Pes-1:0]          decision_q,
    input logic [    Paths-1:0][          1:0]          bank_we,
    input logic [      Pes-1:0][     LlrW-1:0]          small_word     [Paths] [1:SmallStages],
    input logic [ListLanes-1:0][      Pes-1:0][LlrW-1:0] root_lower_e,
    input logic [ListLanes-1:0][      Pes-1:0][LlrW-1:0] root_upper_e
);

  localparam int unsigned LaneSlots = Paths / ListLanes;

  // LANE HOLD
  logic [ListLanes-1:0] held_q;
  logic [    Paths-1:0] slot_held;
  logic                 two_path_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= '0;
      two_path_q <= 1'b0;
    end else if (crc_ld_start_valid) begin
      held_q     <= '0;
      two_path_q <= crc_ld_start_two_path;
    end else begin
      held_q <= lm_ld_lane_hold;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) slot_held[slot] = held_q[slot/LaneSlots];
  end

  // POINTERS WITHIN THE LANE
  logic pointer_in_lane;

  always_comb begin
    pointer_in_lane = 1'b1;
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      for (int unsigned stage = 1; stage <= PtrStages; stage++) begin
        if (32'(pointer_q[slot][stage]) / LaneSlots != slot / LaneSlots) pointer_in_lane = 1'b0;
      end
    end
  end

  // HELD SLOTS
  logic [Paths-1:0]                         held_check_q;
  logic [BetaW-1:0]                         beta_past_q     [Paths];
  logic [Paths-1:0][PtrStages:1][PathW-1:0] pointer_past_q;
  logic [Paths-1:0][    Pes-1:0]            decision_past_q;
  logic [  Pes-1:0][   LlrW-1:0]            small_past_q    [Paths] [1:SmallStages];
  logic [ListLanes-1:0][Pes-1:0][LlrW-1:0]  root_lower_past_q;
  logic [ListLanes-1:0][Pes-1:0][LlrW-1:0]  root_upper_past_q;
  logic [Paths-1:0]                         held_state;
  logic [Paths-1:0]                         bank_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_check_q <= '0;
    end else begin
      held_check_q <= slot_held & {Paths{!crc_ld_start_valid}};
    end
  end

  always_ff @(posedge clk) begin
    beta_past_q     <= beta_q;
    pointer_past_q  <= pointer_q;
    decision_past_q <= decision_q;
    small_past_q      <= small_word;
    root_lower_past_q <= root_lower_e;
    root_upper_past_q <= root_upper_e;
  end

  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      bank_write[slot] = bank_we[slot] != '0;
      held_state[slot] = beta_q[slot] == beta_past_q[slot] &&
          pointer_q[slot] == pointer_past_q[slot] && decision_q[slot] == decision_past_q[slot] &&
          small_word[slot] == small_past_q[slot] &&
          root_lower_e[slot/LaneSlots] == root_lower_past_q[slot/LaneSlots] &&
          root_upper_e[slot/LaneSlots] == root_upper_past_q[slot/LaneSlots];
    end
  end

  logic past_rst_n_q;

  always_ff @(posedge clk) past_rst_n_q <= rst_n;

  always_comb begin
    if (rst_n) begin
      if (two_path_q) a_pointer_in_lane : assert (pointer_in_lane);
      a_held_no_bank_write : assert ((bank_write & slot_held) == '0);
      if (past_rst_n_q) a_held_state : assert ((held_state | ~held_check_q) == '1);
    end
  end

endmodule

bind rwb_list_decoder rwb_list_pointer_lanes_props u_list_pointer_lanes_props (
    .clk                  (clk),
    .rst_n                (rst_n),
    .crc_ld_start_valid   (crc_ld_start_valid),
    .crc_ld_start_two_path(crc_ld_start_two_path),
    .lm_ld_lane_hold      (lm_ld_lane_hold),
    .pointer_q            (pointer_q),
    .beta_q               (beta_q),
    .decision_q           (decision_q),
    .bank_we              (bank_we),
    .small_word           (small_word),
    .root_lower_e         (root_lower_e),
    .root_upper_e         (root_upper_e)
);
