// Handshake, order and fairness checks for rwb_osd_table_store.
module rwb_osd_table_store_chk
  import rwb_pkg::*;
#(
    parameter int unsigned WAIT_BOUND = 24
) (
    input logic                clk,
    input logic                rst_n,
    input logic                cc_otab_wr_valid,
    input logic                cc_otab_wr_ready,
    input osd_table_wr_t       cc_otab_wr_dest,
    input osd_table_t          cc_otab_wr,
    input logic                osd_otab_req_valid,
    input logic                osd_otab_req_ready,
    input osd_table_wr_t       osd_otab_req,
    input logic                otab_osd_word_valid,
    input logic          [3:0] otab_osd_word_index,
    input logic                ram_en,
    input logic                ram_we,
    input logic          [1:0] state_q
);

  localparam int unsigned TableWords = ($bits(osd_table_t) + OsdTableWordW - 1) / OsdTableWordW;
  localparam logic [3:0] LastIndex = 4'(TableWords - 1);

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |->
      !cc_otab_wr_ready && !osd_otab_req_ready && !otab_osd_word_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cc_otab_wr_ready, osd_otab_req_ready, otab_osd_word_valid, ram_en}
  ));

  // REQUESTS
  // The store writes from the port before the handshake, so a write must hold its table.
  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) cc_otab_wr_valid && !cc_otab_wr_ready
      |=> cc_otab_wr_valid && $stable(
      cc_otab_wr_dest
  ) && $stable(
      cc_otab_wr
  ));

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) osd_otab_req_valid && !osd_otab_req_ready
      |=> osd_otab_req_valid && $stable(
      osd_otab_req
  ));

  a_write_entry :
  assert property (@(posedge clk) disable iff (!rst_n) cc_otab_wr_valid |->
      cc_otab_wr_dest.entry < OsdEntryW'(OsdEntries / 2));

  a_read_entry :
  assert property (@(posedge clk) disable iff (!rst_n) osd_otab_req_valid |->
      osd_otab_req.entry < OsdEntryW'(OsdEntries / 2));

  // ORDER
  a_first_word :
  assert property (@(posedge clk) disable iff (!rst_n) osd_otab_req_valid && osd_otab_req_ready
      |=> otab_osd_word_valid && otab_osd_word_index == '0);

  a_words_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      otab_osd_word_valid && otab_osd_word_index != LastIndex
      |=> otab_osd_word_valid && otab_osd_word_index == $past(
      otab_osd_word_index
  ) + 4'd1);

  a_words_end :
  assert property (@(posedge clk) disable iff (!rst_n) otab_osd_word_valid |->
      otab_osd_word_index <= LastIndex);

  a_write_ends_on_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) cc_otab_wr_valid && cc_otab_wr_ready |->
      ram_en && ram_we ##1 !ram_we);

  a_one_side :
  assert property (@(posedge clk) disable iff (!rst_n) ram_en && !ram_we |-> state_q == 2'd2);

  // FAIRNESS
  a_write_served :
  assert property (@(posedge clk) disable iff (!rst_n) cc_otab_wr_valid |->
      ##[0:WAIT_BOUND] cc_otab_wr_ready);

  a_read_served :
  assert property (@(posedge clk) disable iff (!rst_n) osd_otab_req_valid |->
      ##[0:WAIT_BOUND] osd_otab_req_ready);

endmodule

bind rwb_osd_table_store rwb_osd_table_store_chk u_rwb_osd_table_store_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cc_otab_wr_valid   (cc_otab_wr_valid),
    .cc_otab_wr_ready   (cc_otab_wr_ready),
    .cc_otab_wr_dest    (cc_otab_wr_dest),
    .cc_otab_wr         (cc_otab_wr),
    .osd_otab_req_valid (osd_otab_req_valid),
    .osd_otab_req_ready (osd_otab_req_ready),
    .osd_otab_req       (osd_otab_req),
    .otab_osd_word_valid(otab_osd_word_valid),
    .otab_osd_word_index(otab_osd_word_index),
    .ram_en             (ram_en),
    .ram_we             (ram_we),
    .state_q            (state_q)
);
