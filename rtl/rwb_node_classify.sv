// Cuts the decoding tree of a built code into its node program and serves it to the decoder.
module rwb_node_classify
  import rwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CLASS BITS FROM THE SCAN
    input logic       cc_node_class_valid,
    input logic [1:0] cc_node_class,
    input logic [1:0] cc_node_counted,      // frozen and not pre-frozen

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
  localparam int unsigned CursorW = PosW + 1;  // runs up to MaxN
  localparam int unsigned Sizes = MaxNLog2 + 1;

  function automatic int unsigned trailing_zeros(input int unsigned position);
    trailing_zeros = 0;
    while ((trailing_zeros < MaxNLog2) && (((position >> trailing_zeros) & 1) == 0)) begin
      trailing_zeros++;
    end
  endfunction

  // CLASS MASK
  // Bit MaxN - N + j holds position j once the scan is over, because the scan shifts two
  // positions in from the top for every pair.
  logic [MaxN-1:0] class_q;
  logic [MaxN-1:0] counted_q;

  always_ff @(posedge clk) begin
    if (cc_node_class_valid) begin
      class_q   <= {cc_node_class, class_q[MaxN-1:2]};
      counted_q <= {cc_node_counted, counted_q[MaxN-1:2]};
    end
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

  // NODE TABLE
  // Every position keeps the largest aligned fast node that starts there, found from the finished
  // class mask when the walk starts. The walk is then a table read and an add, because the window
  // tests and the size search did not fit in one cycle together with the cursor update.
  logic       [MaxN-1:0][      NLog2W-1:0] table_size;
  node_kind_e [MaxN-1:0]                   table_kind;
  logic       [MaxN-1:0][FrozenCountW-1:0] table_frozen;

  for (genvar level = 0; level < Sizes; level++) begin : g_level
    localparam int unsigned Nodes = MaxN >> level;
    localparam bit Small = (level <= MaxFastLog2);
    logic       [Nodes-1:0][level:0] frozen;  // counted positions of each aligned block
    logic       [Nodes-1:0]          rate0;
    logic       [Nodes-1:0]          rate1;
    logic       [Nodes-1:0]          rep;  // only the last position set
    logic       [Nodes-1:0]          spc;  // only the first position clear
    node_kind_e [Nodes-1:0]          kind;

    if (level == 0) begin : g_leaf
      assign rate0 = ~class_q;
      assign rate1 = class_q;
      assign rep   = class_q;
      assign spc   = ~class_q;
      for (genvar node = 0; node < Nodes; node++) begin : g_frozen
        assign frozen[node] = counted_q[node];
      end
    end else begin : g_join
      logic [Nodes-1:0] fast;

      for (genvar node = 0; node < Nodes; node++) begin : g_node
        assign frozen[node] = (level + 1)'(g_level[level-1].frozen[2*node]) +
            (level + 1)'(g_level[level-1].frozen[2*node+1]);
        assign rate0[node] = g_level[level-1].rate0[2*node] && g_level[level-1].rate0[2*node+1];
        assign rate1[node] = g_level[level-1].rate1[2*node] && g_level[level-1].rate1[2*node+1];
        assign rep[node] = g_level[level-1].rate0[2*node] && g_level[level-1].rep[2*node+1];
        assign spc[node] = g_level[level-1].spc[2*node] && g_level[level-1].rate1[2*node+1];
      end

      if (!Small) begin : g_rate0_only
        assign fast = rate0;
      end else if (level == 1) begin : g_no_spc
        assign fast = rate0 | rate1 | rep;
      end else begin : g_all
        assign fast = rate0 | rate1 | rep | spc;
      end
    end

    for (genvar node = 0; node < Nodes; node++) begin : g_kind
      always_comb begin
        if (rate0[node]) begin
          kind[node] = NODE_RATE0;
        end else if (rate1[node]) begin
          kind[node] = NODE_RATE1;
        end else if (rep[node]) begin
          kind[node] = NODE_REP;
        end else if (spc[node]) begin
          kind[node] = NODE_SPC;
        end else begin
          kind[node] = NODE_RATE0;
        end
      end
    end
  end

  for (genvar position = 0; position < MaxN; position++) begin : g_position
    localparam int unsigned Levels = trailing_zeros(position) + 1;
    localparam int unsigned LevelW = (Levels > 1) ? $clog2(Levels) : 1;
    node_kind_e [Levels-1:0] level_kind;

    for (genvar level = 0; level < Levels; level++) begin : g_kind
      assign level_kind[level] = g_level[level].kind[position>>level];
    end

    // Odd positions only ever start a single-position node, read straight from the class mask.
    if (Levels == 1) begin : g_single
      assign table_size[position]   = '0;
      assign table_kind[position]   = level_kind[0];
      assign table_frozen[position] = FrozenCountW'(counted_q[position]);
    end else begin : g_stored
      logic       [LevelW-1:0]             size_d;
      node_kind_e                          kind_d;
      logic       [Levels-1:0]             frozen_d;
      logic       [LevelW-1:0]             size_q;
      node_kind_e                          kind_q;
      logic       [Levels-1:0]             frozen_q;
      logic       [Levels-1:1]             level_fit;
      logic       [Levels-1:0][Levels-1:0] level_frozen;

      for (genvar level = 0; level < Levels; level++) begin : g_frozen
        assign level_frozen[level] = Levels'(g_level[level].frozen[position>>level]);
      end

      for (genvar level = 1; level < Levels; level++) begin : g_fit
        assign level_fit[level] = g_level[level].g_join.fast[position>>level] &&
            (NLog2W'(level) <= cc_node_start_n_log2);
      end

      always_comb begin
        size_d   = '0;
        kind_d   = level_kind[0];
        frozen_d = level_frozen[0];
        for (int unsigned level = 1; level < Levels; level++) begin
          if (level_fit[level]) begin
            size_d   = LevelW'(level);
            kind_d   = level_kind[level];
            frozen_d = level_frozen[level];
          end
        end
      end

      always_ff @(posedge clk) begin
        if (cc_node_start_valid) begin
          size_q   <= size_d;
          kind_q   <= kind_d;
          frozen_q <= frozen_d;
        end
      end

      assign table_size[position]   = NLog2W'(size_q);
      assign table_kind[position]   = kind_q;
      assign table_frozen[position] = FrozenCountW'(frozen_q);
    end
  end

  // NODE AT THE CURSOR
  logic       [      NLog2W-1:0] best_size;
  node_kind_e                    best_kind;
  logic       [FrozenCountW-1:0] best_frozen;

  assign best_size   = table_size[cursor_q[PosW-1:0]];
  assign best_kind   = table_kind[cursor_q[PosW-1:0]];
  assign best_frozen = table_frozen[cursor_q[PosW-1:0]];
  assign cursor_next = cursor_q + (CursorW'(1) << best_size);
  assign walk_last   = (cursor_next == CursorW'(MaxN));

  // PROGRAM STORE
  // The entry is registered before the write, to keep the fan-out to the store off the walk.
  node_entry_t                  store_q        [Slots][MaxNodes];
  node_entry_t                  entry_p1;
  logic                         entry_valid_p1;
  logic        [NodeIndexW-1:0] entry_index_p1;
  logic        [     SlotW-1:0] entry_slot_p1;
  logic                         entry_en;

  assign entry_en = walk_active_q && (count_q < (NodeIndexW + 1)'(MaxNodes));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_p1 <= 1'b0;
    end else begin
      entry_valid_p1 <= entry_en;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_en) begin
      entry_p1 <= '{
          frozen_count: best_frozen,
          kind: best_kind,
          size_log2: best_size,
          first: PosW'(cursor_q) & ((PosW'(1) << n_log2_q) - PosW'(1)),
          last: walk_last
      };
      entry_index_p1 <= count_q[NodeIndexW-1:0];
      entry_slot_p1 <= slot_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      for (int unsigned entry = 0; entry < MaxNodes; entry++) begin
        if (entry_valid_p1 && (entry_slot_p1 == SlotW'(slot)) &&
            (entry_index_p1 == NodeIndexW'(entry))) begin
          store_q[slot][entry] <= entry_p1;
        end
      end
    end
  end

  // DONE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_cc_done_valid <= 1'b0;
    end else begin
      node_cc_done_valid <= entry_valid_p1 && entry_p1.last;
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
