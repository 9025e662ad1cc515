// Handshake, slot ownership and completeness checks for rwb_code_construct.
module rwb_code_construct_chk
  import rwb_pkg::*;
#(
    parameter int unsigned BUILD_BOUND = 600
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        sched_cc_req_valid,
    input logic                        sched_cc_req_ready,
    input construct_req_t              sched_cc_req,
    input logic                        cc_sched_done_valid,
    input construct_done_t             cc_sched_done,
    input logic                        cc_otab_wr_valid,
    input logic                        cc_otab_wr_ready,
    input osd_table_wr_t               cc_otab_wr_dest,
    input osd_table_t                  cc_otab_wr,
    input logic                        dec_cc_node_req_valid,
    input logic            [SlotW-1:0] dec_cc_node_req_slot,
    input logic                        cc_dec_node_valid,
    input logic                        dec_cc_pos_req_valid,
    input logic            [SlotW-1:0] dec_cc_pos_req_slot,
    input logic                        cc_dec_pos_valid
);

  logic             req_accept;
  logic             table_taken;
  logic             building_q;
  logic [SlotW-1:0] building_slot_q;
  logic             building_table_q;
  logic             table_taken_q;
  logic [     10:0] build_age_q;

  assign req_accept  = sched_cc_req_valid && sched_cc_req_ready;
  assign table_taken = cc_otab_wr_valid && cc_otab_wr_ready;

  // The build bound leaves out the cycles that the table waits for the store.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      building_q       <= 1'b0;
      building_slot_q  <= '0;
      building_table_q <= 1'b0;
      table_taken_q    <= 1'b0;
      build_age_q      <= '0;
    end else begin
      if (req_accept) begin
        building_q       <= 1'b1;
        building_slot_q  <= sched_cc_req.slot;
        building_table_q <= sched_cc_req.osd_write;
        table_taken_q    <= 1'b0;
        build_age_q      <= '0;
      end else if (cc_sched_done_valid) begin
        building_q <= 1'b0;
      end else if (building_q && !cc_otab_wr_valid) begin
        build_age_q <= build_age_q + 11'd1;
      end
      if (table_taken) table_taken_q <= 1'b1;
    end
  end

  // RESET
  // The first sample is left out, because a simulator that starts in two states with the reset
  // already low sees no reset edge before the first clock.
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !sched_cc_req_ready && !cc_sched_done_valid
      && !cc_dec_node_valid && !cc_dec_pos_valid && !cc_otab_wr_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        sched_cc_req_valid,
        sched_cc_req_ready,
        cc_sched_done_valid,
        cc_otab_wr_valid,
        cc_otab_wr_ready,
        dec_cc_node_req_valid,
        cc_dec_node_valid,
        dec_cc_pos_req_valid,
        cc_dec_pos_valid
      }
  ));

  // REQUEST
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) sched_cc_req_valid && !sched_cc_req_ready
      |=> sched_cc_req_valid && $stable(
      sched_cc_req
  ));

  a_req_legal :
  assert property (@(posedge clk) disable iff (!rst_n) sched_cc_req_valid |->
      (sched_cc_req.al_log2 <= AlW'(MaxAlLog2)) && (sched_cc_req.dci_size != '0) &&
      (sched_cc_req.dci_size <= SizeW'(MaxA)) &&
      (!sched_cc_req.osd_write || (sched_cc_req.dci_size <= SizeW'(OsdMaxA))));

  // The next request may be taken in the cycle that reports the previous build.
  a_one_build :
  assert property (@(posedge clk) disable iff (!rst_n) req_accept |-> !building_q ||
      cc_sched_done_valid);

  a_done_for_build :
  assert property (@(posedge clk) disable iff (!rst_n) cc_sched_done_valid |-> building_q &&
      (cc_sched_done.slot == building_slot_q));

  a_build_bound :
  assert property (@(posedge clk) disable iff (!rst_n) building_q |->
      build_age_q < 11'(BUILD_BOUND));

  // RESULT
  a_done_sizes :
  assert property (@(posedge clk) disable iff (!rst_n) cc_sched_done_valid |->
      (cc_sched_done.params.k == KW'(cc_sched_done.params.a_padded) + KW'(CrcW)) &&
      (cc_sched_done.params.n_log2 >= NLog2W'(MinNLog2)) &&
      (cc_sched_done.params.n_log2 <= NLog2W'(MaxNLog2)) &&
      (cc_sched_done.params.e == EW'(ValuesPerCce) << cc_sched_done.params.al_log2));

  // OSD TABLE
  a_table_held :
  assert property (@(posedge clk) disable iff (!rst_n) cc_otab_wr_valid && !cc_otab_wr_ready |=>
      cc_otab_wr_valid && $stable(
      cc_otab_wr
  ) && $stable(
      cc_otab_wr_dest
  ));

  a_table_for_build :
  assert property (@(posedge clk) disable iff (!rst_n) cc_otab_wr_valid |-> building_q &&
      building_table_q && !table_taken_q);

  a_table_before_done :
  assert property (@(posedge clk) disable iff (!rst_n) cc_sched_done_valid |->
      (table_taken_q == building_table_q) && !cc_otab_wr_valid);

  a_table_known :
  assert property (@(posedge clk) disable iff (!rst_n) cc_otab_wr_valid |-> !$isunknown(
      {cc_otab_wr, cc_otab_wr_dest}
  ));

  // READ PORTS
  a_node_read_slot_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dec_cc_node_req_valid && building_q |->
      dec_cc_node_req_slot != building_slot_q);

  a_pos_read_slot_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dec_cc_pos_req_valid && building_q |->
      dec_cc_pos_req_slot != building_slot_q);

  a_node_answer :
  assert property (@(posedge clk) disable iff (!rst_n) dec_cc_node_req_valid |=> cc_dec_node_valid);

  a_pos_answer :
  assert property (@(posedge clk) disable iff (!rst_n) dec_cc_pos_req_valid |-> ##2
      cc_dec_pos_valid);

endmodule

bind rwb_code_construct rwb_code_construct_chk u_rwb_code_construct_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sched_cc_req_valid   (sched_cc_req_valid),
    .sched_cc_req_ready   (sched_cc_req_ready),
    .sched_cc_req         (sched_cc_req),
    .cc_sched_done_valid  (cc_sched_done_valid),
    .cc_sched_done        (cc_sched_done),
    .cc_otab_wr_valid     (cc_otab_wr_valid),
    .cc_otab_wr_ready     (cc_otab_wr_ready),
    .cc_otab_wr_dest      (cc_otab_wr_dest),
    .cc_otab_wr           (cc_otab_wr),
    .dec_cc_node_req_valid(dec_cc_node_req_valid),
    .dec_cc_node_req_slot (dec_cc_node_req_slot),
    .cc_dec_node_valid    (cc_dec_node_valid),
    .dec_cc_pos_req_valid (dec_cc_pos_req_valid),
    .dec_cc_pos_req_slot  (dec_cc_pos_req_slot),
    .cc_dec_pos_valid     (cc_dec_pos_valid)
);
