// Cuts the decoding tree of a built code into its node program and serves it to the decoder.
module rwb_node_classify
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CLASS BITS FROM THE SCAN
    input logic       cc_node_class_valid,
    input logic [1:0] cc_node_class,

    // PROGRAM BUILD
    input  logic              cc_node_start_valid,
    input  logic [ SlotW-1:0] cc_node_start_slot,
    input  logic [NLog2W-1:0] cc_node_start_n_log2,
    output logic              node_cc_done_valid,

    // DECODER READ PORT
    input  logic                         dec_cc_node_req_valid,
    input  logic        [     SlotW-1:0] dec_cc_node_req_slot,
    input  logic        [NodeIndexW-1:0] dec_cc_node_req_index,
    output logic                         cc_dec_node_valid,
    output node_entry_t                  cc_dec_node
);

  localparam int unsigned Slots = 2 ** SlotW;
  localparam int unsigned BlockSize = 2 ** MaxFastLog2;
  localparam int unsigned Blocks = MaxN / BlockSize;
  localparam int unsigned BlockIndexW = $clog2(Blocks);
  localparam int unsigned CursorW = PosW + 1;  // runs up to MaxN
  localparam int unsigned Sizes = MaxNLog2 + 1;

  // CLASS MASK
  // Bit MaxN - N + j holds position j once the scan is over, because the scan shifts two
  // positions in from the top for every pair.
  logic [MaxN-1:0] class_q;

  always_ff @(posedge clk) begin
    if (cc_node_class_valid) class_q <= {cc_node_class, class_q[MaxN-1:2]};
  end

  // WALK CONTROL
  logic                walk_active_q;
  logic [ CursorW-1:0] cursor_q;
  logic [NodeIndexW:0] count_q;
  logic [   SlotW-1:0] slot_q;
  logic [  NLog2W-1:0] n_log2_q;
  logic                walk_last;
  logic                walk_en;
  logic [ CursorW-1:0] cursor_next;

  assign walk_en = cc_node_start_valid || walk_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
    end else if (walk_en) begin
      walk_active_q <= cc_node_start_valid || !walk_last;
    end
  end

  always_ff @(posedge clk) begin
    if (cc_node_start_valid) begin
      cursor_q <= CursorW'(MaxN) - (CursorW'(1) << cc_node_start_n_log2);
      count_q  <= '0;
      slot_q   <= cc_node_start_slot;
      n_log2_q <= cc_node_start_n_log2;
    end else if (walk_active_q) begin
      cursor_q <= cursor_next;
      count_q  <= count_q + (NodeIndexW + 1)'(1);
    end
  end

  // NODE AT THE CURSOR
  // Every aligned node that starts at the cursor is tested, and the largest fast one is taken.
  // Nodes up to 32 positions lie inside one block and are read from a window of it, larger ones
  // can only be RATE0 and are read from the per-block summary.
  logic       [     Blocks-1:0] block_any;
  logic       [BlockIndexW-1:0] block_index;
  logic       [MaxFastLog2-1:0] block_offset;
  logic       [  BlockSize-1:0] block_word;
  logic       [  BlockSize-1:0] window;
  logic       [     Blocks-1:0] blocks_ahead;
  logic       [      Sizes-1:0] size_aligned;
  logic       [      Sizes-1:0] size_fast;
  node_kind_e [      Sizes-1:0] size_kind;
  logic       [     NLog2W-1:0] best_size;
  node_kind_e                   best_kind;

  for (genvar block = 0; block < Blocks; block++) begin : g_block_any
    assign block_any[block] = |class_q[block*BlockSize+:BlockSize];
  end

  assign block_index  = cursor_q[PosW-1:MaxFastLog2];
  assign block_offset = cursor_q[MaxFastLog2-1:0];
  assign block_word   = class_q[block_index*BlockSize+:BlockSize];
  assign window       = block_word >> block_offset;
  assign blocks_ahead = block_any >> block_index;

  always_comb begin
    for (int unsigned size_log2 = 0; size_log2 < Sizes; size_log2++) begin
      size_aligned[size_log2] = ((cursor_q & ((CursorW'(1) << size_log2) - CursorW'(1))) == '0) &&
          (NLog2W'(size_log2) <= n_log2_q);
    end
  end

  for (genvar size_log2 = 0; size_log2 <= MaxFastLog2; size_log2++) begin : g_small
    localparam int unsigned Size = 2 ** size_log2;
    logic [Size-1:0] part;
    logic            rate0;
    logic            rate1;
    logic            rep;
    logic            spc;

    assign part  = window[Size-1:0];
    assign rate0 = !(|part);
    assign rate1 = &part;
    if (size_log2 >= 1) begin : g_rep
      assign rep = part[Size-1] && !(|part[Size-2:0]);
    end else begin : g_no_rep
      assign rep = 1'b0;
    end
    if (size_log2 >= 2) begin : g_spc
      assign spc = !part[0] && (&part[Size-1:1]);
    end else begin : g_no_spc
      assign spc = 1'b0;
    end

    assign size_fast[size_log2] = rate0 || rate1 || rep || spc;
    assign size_kind[size_log2] = rate0 ? NODE_RATE0 : rate1 ? NODE_RATE1 : rep ? NODE_REP :
        NODE_SPC;
  end

  for (genvar size_log2 = MaxFastLog2 + 1; size_log2 < Sizes; size_log2++) begin : g_large
    localparam int unsigned Span = 2 ** (size_log2 - MaxFastLog2);
    assign size_fast[size_log2] = !(|blocks_ahead[Span-1:0]);
    assign size_kind[size_log2] = NODE_RATE0;
  end

  // A single position is always RATE0 or RATE1, so the search always finds a node.
  always_comb begin
    best_size = '0;
    best_kind = size_kind[0];
    for (int unsigned size_log2 = 1; size_log2 < Sizes; size_log2++) begin
      if (size_aligned[size_log2] && size_fast[size_log2]) begin
        best_size = NLog2W'(size_log2);
        best_kind = size_kind[size_log2];
      end
    end
  end

  assign cursor_next = cursor_q + (CursorW'(1) << best_size);
  assign walk_last   = (cursor_next == CursorW'(MaxN));

  // PROGRAM STORE
  node_entry_t store_q     [Slots][MaxNodes];
  node_entry_t store_wdata;
  logic        store_we;

  assign store_we = walk_active_q && (count_q < (NodeIndexW + 1)'(MaxNodes));
  assign store_wdata = '{
          kind: best_kind,
          size_log2: best_size,
          first: PosW'(cursor_q) & ((PosW'(1) << n_log2_q) - PosW'(1)),
          last: walk_last
      };

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      for (int unsigned entry = 0; entry < MaxNodes; entry++) begin
        if (store_we && (slot_q == SlotW'(slot)) &&
            (count_q[NodeIndexW-1:0] == NodeIndexW'(entry))) begin
          store_q[slot][entry] <= store_wdata;
        end
      end
    end
  end

  // DONE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_cc_done_valid <= 1'b0;
    end else begin
      node_cc_done_valid <= walk_active_q && walk_last;
    end
  end

  // READ PORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_dec_node_valid <= 1'b0;
    end else begin
      cc_dec_node_valid <= dec_cc_node_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_cc_node_req_valid) cc_dec_node <= store_q[dec_cc_node_req_slot][dec_cc_node_req_index];
  end

endmodule
