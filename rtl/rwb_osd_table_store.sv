// OSD table store: 40 tables of 256-bit words in one single-port SRAM.
module rwb_osd_table_store
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // WRITE FROM CONSTRUCTION
    input  logic          cc_otab_wr_valid,
    output logic          cc_otab_wr_ready,
    input  osd_table_wr_t cc_otab_wr_dest,
    input  osd_table_t    cc_otab_wr,

    // READ FOR THE OSD
    input  logic                              osd_otab_req_valid,
    output logic                              osd_otab_req_ready,
    input  osd_table_wr_t                     osd_otab_req,
    output logic                              otab_osd_word_valid,
    output logic          [              3:0] otab_osd_word_index,
    output logic          [OsdTableWordW-1:0] otab_osd_word
);

  localparam int unsigned TableW = $bits(osd_table_t);
  localparam int unsigned TableWords = (TableW + OsdTableWordW - 1) / OsdTableWordW;
  localparam int unsigned EntriesPerParity = OsdEntries / 2;
  localparam int unsigned StoreDepth = OsdEntries * TableWords;
  localparam int unsigned StoreAddrW = $clog2(StoreDepth);
  localparam int unsigned WordIndexW = 4;
  localparam int unsigned ImageWords = 2 ** WordIndexW;
  localparam int unsigned TableSlotW = $clog2(OsdEntries);

  typedef enum logic [1:0] {
    STORE_IDLE  = 2'd0,
    STORE_WRITE = 2'd1,
    STORE_READ  = 2'd2
  } store_state_e;

  function automatic logic [StoreAddrW-1:0] table_base(input osd_table_wr_t dest);
    logic [TableSlotW-1:0] slot;
    slot = TableSlotW'(dest.entry) + (dest.parity ? TableSlotW'(EntriesPerParity) : '0);
    return StoreAddrW'(slot) * StoreAddrW'(TableWords);
  endfunction

  // ARBITRATION
  // Each side waits for at most one operation of the other, because the side that did not go
  // last has priority when both are waiting.
  store_state_e                                                   state_q;
  store_state_e                                                   state_d;
  logic                                                           read_first_q;
  logic                                                           grant_write;
  logic                                                           grant_read;
  logic                                                           word_last;
  logic         [              WordIndexW-1:0]                    word_q;
  logic         [              StoreAddrW-1:0]                    addr_q;
  logic         [ImageWords*OsdTableWordW-1:0]                    write_image;
  logic         [              ImageWords-1:0][OsdTableWordW-1:0] write_words;

  assign grant_write = (state_q == STORE_IDLE) && cc_otab_wr_valid &&
      (!osd_otab_req_valid || !read_first_q);
  assign grant_read = (state_q == STORE_IDLE) && osd_otab_req_valid &&
      (!cc_otab_wr_valid || read_first_q);
  assign word_last = (word_q == WordIndexW'(TableWords - 1));

  always_comb begin
    state_d = state_q;
    case (state_q)
      STORE_IDLE: begin
        if (grant_write) state_d = STORE_WRITE;
        else if (grant_read) state_d = STORE_READ;
      end
      STORE_WRITE, STORE_READ: if (word_last) state_d = STORE_IDLE;
      default: state_d = STORE_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STORE_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_first_q <= 1'b0;
    end else if (grant_write || grant_read) begin
      read_first_q <= grant_write;
    end
  end

  // WORD COUNT AND ADDRESS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
      addr_q <= '0;
    end else if (grant_write) begin
      word_q <= '0;
      addr_q <= table_base(cc_otab_wr_dest);
    end else if (grant_read) begin
      word_q <= '0;
      addr_q <= table_base(osd_otab_req);
    end else if (state_q != STORE_IDLE) begin
      word_q <= word_q + 1'b1;
      addr_q <= addr_q + 1'b1;
    end
  end

  // READIES
  // A write takes its words from the port while valid is held, and the handshake comes with
  // the last word, so no copy of the table is kept here. A read is taken in the cycle after its
  // grant, while its first word is already being read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_otab_wr_ready   <= 1'b0;
      osd_otab_req_ready <= 1'b0;
    end else begin
      cc_otab_wr_ready   <= (state_q == STORE_WRITE) && (word_q == WordIndexW'(TableWords - 2));
      osd_otab_req_ready <= grant_read;
    end
  end

  // TABLE WORDS
  // The image is padded to 16 words so that every count selects a word, the unused ones zero.
  assign write_image = (ImageWords * OsdTableWordW)'(cc_otab_wr);
  assign write_words = write_image;

  // SRAM
  logic ram_en;
  logic ram_we;

  assign ram_en = (state_q != STORE_IDLE);
  assign ram_we = (state_q == STORE_WRITE);

  rwb_ram_1p #(
      .DEPTH(StoreDepth),
      .WIDTH(OsdTableWordW)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (addr_q),
      .wdata(write_words[word_q]),
      .rdata(otab_osd_word)
  );

  // READ WORDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otab_osd_word_valid <= 1'b0;
    end else begin
      otab_osd_word_valid <= (state_q == STORE_READ);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == STORE_READ) otab_osd_word_index <= word_q;
  end

endmodule
