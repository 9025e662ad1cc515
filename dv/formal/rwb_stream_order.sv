// Follows one freely chosen entry through a valid-ready queue and checks its data and order.
module rwb_stream_order #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,

    // FOLLOWED ENTRY
    output logic             model_empty,
    output logic             tracked_pop,
    output logic [WIDTH-1:0] tracked_data
);

  localparam int unsigned LevelW = $clog2(DEPTH + 2);

  // The solver drives pick freely and so chooses which push to follow.
  (* anyseq *)
  logic              pick;

  logic              in_push;
  logic              out_pop;
  logic [LevelW-1:0] level_q;
  logic              tracked_q;
  logic [ WIDTH-1:0] tracked_data_q;
  logic [LevelW-1:0] ahead_q;
  logic              take;
  logic              leave;

  assign in_push = in_valid && in_ready;
  assign out_pop = out_valid && out_ready;
  assign take    = pick && in_push && !tracked_q;
  assign leave   = tracked_q && out_pop && (ahead_q == '0);

  assign model_empty  = (level_q == '0);
  assign tracked_pop  = leave;
  assign tracked_data = tracked_data_q;

  // OCCUPANCY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (in_push != out_pop) begin
      level_q <= in_push ? level_q + 1'b1 : level_q - 1'b1;
    end
  end

  // TRACKED ENTRY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
    end else if (take || leave) begin
      tracked_q <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      tracked_data_q <= in_data;
      ahead_q        <= level_q - LevelW'(out_pop);
    end else if (tracked_q && out_pop) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  // CHECKS
  always_comb begin
    if (rst_n) begin
      f_level_bound : assert (level_q <= LevelW'(DEPTH));
      if (tracked_q) begin
        f_tracked_inside : assert (ahead_q < level_q);
        if (ahead_q == '0) begin
          f_tracked_at_head : assert (out_valid && out_data == tracked_data_q);
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      c_full : cover (level_q == LevelW'(DEPTH) && tracked_q && ahead_q == LevelW'(DEPTH - 1));
      c_pass_through : cover (leave && !in_ready);
    end
  end

endmodule
