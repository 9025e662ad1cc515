// Unit bench of the decode path against the reference model's list decoder.
module tb_decode;
  import rwb_pkg::*;

  localparam int unsigned DecodeTimeout = 20000;
  localparam int unsigned NeedClone = 1;
  localparam int unsigned NeedReuse = 2;
  localparam int unsigned NeedKill = 4;
  localparam int unsigned NeedEarly = 8;

  class decode_case;
    string name;
    int n_log2;
    int dci_size;
    int needs;
    int perf;
    logic [CrcW-1:0] crc_offset;
    logic [MaxRnti-1:0] union_mask;
    logic [RntiW-1:0] rnti[MaxRnti];
    pos_entry_t map[$];
    node_entry_t nodes[$];
    logic [CrcW-1:0] rows[$];
    logic [LlrW-1:0] llr[$];
    int early;
    int offset;
    int paths;
    int final_metric[$];
    logic [MaxRnti-1:0] final_alive[$];
    member_result_t expected[$];
    logic [MaxRnti-1:0] member_mask[$];
    int rank[$];  // by final position, the rank before the re-rank
    logic [PayloadW-1:0] payload[$];

    // EARLY REJECTION
    bit early_reject;
    reject_threshold_t reject_threshold;
    logic [SoftSumW-1:0] soft_sum;
    int reject_node;  // node at whose end the model rejects the decode, or -1
    string twin;  // earlier case whose decode takes as many cycles, or "-"

    // PBCH
    bit pbch;
    logic [SoftSumW-1:0] pbch_floor;

    // TWO-PATH DECODE OF A LANE
    int escalate;
    int two_early;
    int two_offset;
    int two_paths;
    int two_metric[$];
    logic [MaxRnti-1:0] two_alive[$];
    int two_rank[$];
    logic [PayloadW-1:0] two_payload[$];
    member_result_t two_expected[$];
  endclass

  typedef struct {
    logic [MaxRnti-1:0]   mask;
    logic [ListLaneW-1:0] lane;
    member_result_t       expected;
    string                name;
  } member_query_t;

  class decode_group;
    string name;
    int threshold;
    int lanes;
    int perf;
    logic [ListLanes-1:0] lane_valid;
    decode_case lane_case[ListLanes];  // null for an unused lane
    logic [MaxRnti-1:0] idle_mask[ListLanes];
    logic [LlrW-1:0] idle_llr[ListLanes][$];
    bit early_reject;
    reject_threshold_t reject_threshold;
    logic [SoftSumW-1:0] soft_sum;
    bit pbch;
    logic [SoftSumW-1:0] pbch_floor;
  endclass

  logic                                        clk;
  logic                                        rst_n;

  // DUT PORTS
  logic                                        rr_dec_llr_valid;
  logic                                        rr_dec_llr_half;
  logic           [LlrWordAddrW-1:0]           rr_dec_llr_addr;
  logic           [       Lanes-1:0][LlrW-1:0] rr_dec_llr_data;
  logic                                        dec_cc_node_req_valid;
  logic           [       SlotW-1:0]           dec_cc_node_req_slot;
  logic           [  NodeIndexW-1:0]           dec_cc_node_req_index;
  logic                                        cc_dec_node_valid;
  node_entry_t                                 cc_dec_node;
  logic                                        dec_cc_pos_req_valid;
  logic           [       SlotW-1:0]           dec_cc_pos_req_slot;
  logic           [      PosW-2-1:0]           dec_cc_pos_req_word;
  logic                                        pos_valid_d1;
  pos_row_t       [    PosLanes-1:0]           pos_row_d1;
  logic                                        cc_dec_pos_valid;
  pos_row_t       [    PosLanes-1:0]           cc_dec_pos;
  logic                                        sched_dec_start_valid;
  logic                                        sched_dec_start_ready;
  decode_req_t                                 sched_dec_start;
  logic                                        dec_sched_done_valid;
  logic           [   ListLanes-1:0]           dec_sched_done_escalate;
  logic                                        sched_dec_member_valid;
  logic                                        sched_dec_member_ready;
  logic           [     MaxRnti-1:0]           sched_dec_member_mask;
  logic           [   ListLaneW-1:0]           sched_dec_member_lane;
  logic                                        dec_sched_result_valid;
  member_result_t                              dec_sched_result;

  // BENCH STATE
  decode_case                                  cases                   [$];
  decode_group                                 groups                  [$];
  pos_entry_t                                  slot_map                [2]      [    MaxN];
  logic           [        CrcW-1:0]           slot_rows               [2]      [     256];
  node_entry_t                                 slot_nodes              [2]      [MaxNodes];
  member_result_t                              result_queue            [$];
  string                                       result_names            [$];
  int unsigned                                 cycle;
  int unsigned                                 failures;
  int unsigned                                 case_failures;
  int unsigned                                 passed_cases;
  int unsigned                                 failed_cases;
  int unsigned                                 clone_count;
  int unsigned                                 reuse_count;
  int unsigned                                 kill_count;
  int unsigned                                 early_count;
  int unsigned                                 split_count;
  int unsigned                                 split_cycles;
  bit                                          two_path_running;
  int unsigned                                 final_count;
  int unsigned                                 node_end_count;
  int unsigned                                 decode_cycles           [string];
  string                                       vector_path;
  string                                       unit_dir;

  rwb_decode_path u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rr_dec_llr_valid       (rr_dec_llr_valid),
      .rr_dec_llr_half        (rr_dec_llr_half),
      .rr_dec_llr_addr        (rr_dec_llr_addr),
      .rr_dec_llr_data        (rr_dec_llr_data),
      .dec_cc_node_req_valid  (dec_cc_node_req_valid),
      .dec_cc_node_req_slot   (dec_cc_node_req_slot),
      .dec_cc_node_req_index  (dec_cc_node_req_index),
      .cc_dec_node_valid      (cc_dec_node_valid),
      .cc_dec_node            (cc_dec_node),
      .dec_cc_pos_req_valid   (dec_cc_pos_req_valid),
      .dec_cc_pos_req_slot    (dec_cc_pos_req_slot),
      .dec_cc_pos_req_word    (dec_cc_pos_req_word),
      .cc_dec_pos_valid       (cc_dec_pos_valid),
      .cc_dec_pos             (cc_dec_pos),
      .sched_dec_start_valid  (sched_dec_start_valid),
      .sched_dec_start_ready  (sched_dec_start_ready),
      .sched_dec_start        (sched_dec_start),
      .dec_sched_done_valid   (dec_sched_done_valid),
      .dec_sched_done_escalate(dec_sched_done_escalate),
      .sched_dec_member_valid (sched_dec_member_valid),
      .sched_dec_member_ready (sched_dec_member_ready),
      .sched_dec_member_mask  (sched_dec_member_mask),
      .sched_dec_member_lane  (sched_dec_member_lane),
      .dec_sched_result_valid (dec_sched_result_valid),
      .dec_sched_result       (dec_sched_result)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // WATCHDOG
  // A case that makes no progress for this long ends the run, so a hang anywhere in the bench
  // fails by cycle count and not by wall time.
  localparam int unsigned StallLimit = 50_000;
  int unsigned progress_cycle;
  always @(posedge clk) begin
    if (cycle - progress_cycle > StallLimit) begin
      $fatal(1, "watchdog: no case finished for %0d cycles", StallLimit);
    end
  end

  // CONSTRUCTION READ PORTS
  // The node port answers a cycle after the request and the position port two cycles after.
  // Indices past the program read as zero entries, as construction's table does.
  function automatic pos_row_t position_row(int slot, int position);
    pos_row_t row;
    row.entry = slot_map[slot][position];
    case (row.entry.kind)
      POS_PAYLOAD: row.row = slot_rows[slot][row.entry.index];
      POS_CRC: row.row = CrcW'(1) << row.entry.index[4:0];
      default: row.row = '0;
    endcase
    return row;
  endfunction

  always @(posedge clk) begin
    cc_dec_node_valid <= dec_cc_node_req_valid;
    cc_dec_node <= dec_cc_node_req_valid ? slot_nodes[dec_cc_node_req_slot][dec_cc_node_req_index] :
        node_entry_t'('x);
    pos_valid_d1 <= dec_cc_pos_req_valid;
    for (int lane = 0; lane < PosLanes; lane++) begin
      pos_row_d1[lane] <= dec_cc_pos_req_valid ?
          position_row(int'(dec_cc_pos_req_slot), PosLanes * int'(dec_cc_pos_req_word) + lane) : 'x;
    end
    cc_dec_pos_valid <= pos_valid_d1;
    cc_dec_pos       <= pos_row_d1;
  end

  // COVERAGE COUNTERS
  // Placement and kill events are read from the list manager, so that each directed case can
  // show it reached what it was written for.
  always @(posedge clk) begin
    if (rst_n && u_dut.u_list_manager.valid_m2) begin
      for (int slot = 0; slot < Paths; slot++) begin
        if (u_dut.u_list_manager.place_active[slot] &&
            u_dut.u_list_manager.place_source[slot] != Paths'(1) << slot) begin
          clone_count <= clone_count + 1;
          if (u_dut.u_list_manager.active_q[slot]) reuse_count <= reuse_count + 1;
        end
      end
    end
    if (rst_n && u_dut.u_list_manager.lm_ld_clone_valid &&
        !u_dut.u_list_manager.u_node_end.all_dead) begin
      for (int slot = 0; slot < Paths; slot++) begin
        if (u_dut.u_list_manager.active_q[slot] &&
            u_dut.u_list_manager.u_node_end.alive_next[slot] == '0 &&
            u_dut.u_list_manager.u_node_end.alive_source[slot] != '0) begin
          kill_count <= kill_count + 1;
        end
      end
    end
    if (rst_n && u_dut.lm_crc_final_valid && u_dut.lm_crc_final_early != '0) begin
      early_count <= early_count + 1;
    end
    if (rst_n && u_dut.lm_crc_final_valid) final_count <= final_count + 1;
    if (rst_n && u_dut.u_list_manager.lm_ld_clone_valid) node_end_count <= node_end_count + 1;
  end

  // SPLIT LOOP
  // Cycles from one split's launch to the next one of the same node. Two-path decodes are left
  // out, so the figure stays that of the eight-path loop.
  int unsigned last_split_cycle;
  bit          node_first_split;
  always @(posedge clk) begin
    if (rst_n && u_dut.u_list_manager.node_start) node_first_split <= 1'b1;
    if (rst_n && u_dut.u_list_manager.split_go_q && !two_path_running) begin
      if (!node_first_split) begin
        split_count  <= split_count + 1;
        split_cycles <= split_cycles + (cycle - last_split_cycle);
      end
      node_first_split <= 1'b0;
      last_split_cycle <= cycle;
    end
  end

  // RESULT MONITOR
  always @(posedge clk) begin
    if (rst_n && dec_sched_result_valid) begin
      if (result_queue.size() == 0) begin
        $error("result with no query outstanding");
        failures <= failures + 1;
      end else begin
        check_result(result_names[0], result_queue[0], dec_sched_result);
        void'(result_queue.pop_front());
        void'(result_names.pop_front());
      end
    end
  end

  function automatic void fail(string message);
    $error("%s", message);
    failures++;
    case_failures++;
  endfunction

  function automatic void check_result(string name, member_result_t expected,
                                       member_result_t actual);
    if (actual.pass !== expected.pass) begin
      fail($sformatf("%s: pass %0b, model %0b", name, actual.pass, expected.pass));
    end
    if (actual.multiple_match !== expected.multiple_match) begin
      fail($sformatf(
           "%s: multiple_match %0b, model %0b", name, actual.multiple_match, expected.multiple_match
           ));
    end
    if (actual.rnti_index !== expected.rnti_index) begin
      fail($sformatf("%s: rnti_index %0d, model %0d", name, actual.rnti_index, expected.rnti_index
           ));
    end
    if (actual.rnti_value !== expected.rnti_value) begin
      fail($sformatf("%s: rnti_value %h, model %h", name, actual.rnti_value, expected.rnti_value));
    end
    if (actual.metric !== expected.metric) begin
      fail($sformatf("%s: metric %0d, model %0d", name, actual.metric, expected.metric));
    end
    if (actual.confidence !== expected.confidence) begin
      fail($sformatf("%s: confidence %0d, model %0d", name, actual.confidence, expected.confidence
           ));
    end
    if (actual.payload !== expected.payload) begin
      fail($sformatf("%s: payload %h, model %h", name, actual.payload, expected.payload));
    end
    if (actual.rejected !== expected.rejected) begin
      fail($sformatf("%s: rejected %0b, model %0b", name, actual.rejected, expected.rejected));
    end
  endfunction

  // VECTOR FILE
  task automatic read_members(int fd, decode_case item, output member_result_t results[$]);
    string word;
    int values;
    int member_count;
    results.delete();
    values = $fscanf(fd, " %s %d", word, member_count);
    if (word != "members") $fatal(1, "vector file: expected members in %s", item.name);
    for (int member = 0; member < member_count; member++) begin
      member_result_t expected;
      int pass;
      int multiple;
      int index;
      int metric;
      int confidence;
      int rejected;
      logic [31:0] value;
      logic [PayloadW-1:0] payload;
      logic [RntiW-1:0] rnti_value;
      values = $fscanf(
          fd,
          " %s %h %d %d %d %h %d %d %h %d",
          word,
          value,
          pass,
          multiple,
          index,
          rnti_value,
          metric,
          confidence,
          payload,
          rejected
      );
      if (values != 10) $fatal(1, "vector file: short member line in %s", item.name);
      if (results.size() >= item.member_mask.size()) item.member_mask.push_back(MaxRnti'(value));
      else if (item.member_mask[results.size()] != MaxRnti'(value))
        $fatal(1, "vector file: member masks differ in %s", item.name);
      expected.rnti_value     = rnti_value;
      expected.pass           = pass[0];
      expected.multiple_match = multiple[0];
      expected.rnti_index     = RntiIndexW'(index);
      expected.metric         = RecordMetricW'(metric);
      expected.confidence     = ConfidenceW'(confidence);
      expected.payload        = payload;
      expected.rejected       = rejected[0];
      results.push_back(expected);
    end
  endtask

  task automatic read_case(int fd, decode_case item);
    string word;
    int count;
    int values;
    int kind;
    int index;
    logic [31:0] value;
    values = $fscanf(
        fd,
        " %s %d %d %h %h %d %d",
        item.name,
        item.n_log2,
        item.dci_size,
        item.crc_offset,
        item.union_mask,
        item.needs,
        item.perf
    );
    begin
      int bit_value;
      logic [31:0] slope;
      values = $fscanf(fd, " %s %d %h %h %d %d %s", word, bit_value, value, slope, count,
                       item.reject_node, item.twin);
      if (word != "reject" || values != 7) begin
        $fatal(1, "vector file: expected reject in %s, found %s", item.name, word);
      end
      item.early_reject = bit_value[0];
      item.reject_threshold = '{slope: RejectSlopeW'(slope), base: RejectBaseW'(value)};
      item.soft_sum = SoftSumW'(count);
      values = $fscanf(fd, " %s %d %d", word, bit_value, count);
      if (word != "pbch" || values != 3) begin
        $fatal(1, "vector file: expected pbch in %s, found %s", item.name, word);
      end
      item.pbch = bit_value[0];
      item.pbch_floor = SoftSumW'(count);
    end
    values = $fscanf(fd, " %s", word);
    for (int r = 0; r < MaxRnti; r++) values = $fscanf(fd, " %h", item.rnti[r]);
    values = $fscanf(fd, " %s", word);
    for (int position = 0; position < (1 << item.n_log2); position++) begin
      pos_entry_t entry;
      values = $fscanf(fd, " %d %d", kind, index);
      entry.kind = pos_kind_e'(kind);
      entry.index = 8'(index);
      item.map.push_back(entry);
    end
    values = $fscanf(fd, " %s %d", word, count);
    if (word != "nodes") $fatal(1, "vector file: expected nodes in %s, found %s", item.name, word);
    if (count < 1) $fatal(1, "vector file: empty node program in %s", item.name);
    for (int node = 0; node < count; node++) begin
      node_entry_t entry;
      int size_log2;
      int first;
      int frozen_count;
      values = $fscanf(fd, " %d %d %d %d", kind, size_log2, first, frozen_count);
      if (values != 4) $fatal(1, "vector file: short nodes line in %s", item.name);
      entry.kind         = node_kind_e'(kind);
      entry.size_log2    = NLog2W'(size_log2);
      entry.first        = PosW'(first);
      entry.last         = (node == count - 1);
      entry.frozen_count = FrozenCountW'(frozen_count);
      item.nodes.push_back(entry);
    end
    values = $fscanf(fd, " %s %d", word, count);
    if (word != "rows") $fatal(1, "vector file: expected rows in %s, found %s", item.name, word);
    for (int k = 0; k < count; k++) begin
      values = $fscanf(fd, " %h", value);
      item.rows.push_back(CrcW'(value));
    end
    values = $fscanf(fd, " %s", word);
    for (int position = 0; position < (1 << item.n_log2); position++) begin
      values = $fscanf(fd, " %h", value);
      item.llr.push_back(LlrW'(value));
    end
    values = $fscanf(fd, " %s %d %d %d", word, item.early, item.offset, item.paths);
    for (int place = 0; place < item.paths; place++) begin
      int metric;
      values = $fscanf(fd, " %d %h", metric, value);
      item.final_metric.push_back(metric);
      item.final_alive.push_back(MaxRnti'(value));
    end
    values = $fscanf(fd, " %s", word);
    if (word != "ranks") $fatal(1, "vector file: expected ranks in %s, found %s", item.name, word);
    for (int place = 0; place < item.paths; place++) begin
      int rank;
      logic [PayloadW-1:0] payload;
      values = $fscanf(fd, " %d %h", rank, payload);
      item.rank.push_back(rank);
      item.payload.push_back(payload);
    end
    read_members(fd, item, item.expected);
  endtask

  // The lane's eight-path decode is read as a case, then its two-path final list and members.
  task automatic read_group(int fd, decode_group group);
    string word;
    int values;
    int lane;
    int escalate;
    logic [31:0] value;
    begin
      int bit_value;
      int soft_sum;
      int pbch;
      int pbch_floor;
      logic [31:0] base;
      logic [31:0] slope;
      values = $fscanf(
          fd,
          " %s %d %d %h %d %d %h %h %d %d %d",
          group.name,
          group.threshold,
          group.lanes,
          value,
          group.perf,
          bit_value,
          base,
          slope,
          soft_sum,
          pbch,
          pbch_floor
      );
      if (values != 11) $fatal(1, "vector file: short group line in %s", group.name);
      group.early_reject = bit_value[0];
      group.reject_threshold = '{slope: RejectSlopeW'(slope), base: RejectBaseW'(base)};
      group.soft_sum = SoftSumW'(soft_sum);
      group.pbch = pbch[0];
      group.pbch_floor = SoftSumW'(pbch_floor);
    end
    group.lane_valid = ListLanes'(value);
    for (int g = 0; g < group.lanes; g++) begin
      values = $fscanf(fd, " %s %d", word, lane);
      if (lane != g) $fatal(1, "vector file: lane %0d out of order in %s", lane, group.name);
      if (word == "idle") begin
        int count;
        values = $fscanf(fd, " %h %d %s", value, count, word);
        group.idle_mask[g] = MaxRnti'(value);
        group.lane_case[g] = null;
        for (int position = 0; position < count; position++) begin
          values = $fscanf(fd, " %h", value);
          group.idle_llr[g].push_back(LlrW'(value));
        end
        continue;
      end
      if (word != "lane") $fatal(1, "vector file: expected lane in %s, found %s", group.name, word);
      values = $fscanf(fd, " %d %s", escalate, word);
      if (word != "case") $fatal(1, "vector file: expected case in %s, found %s", group.name, word);
      group.lane_case[g] = new();
      read_case(fd, group.lane_case[g]);
      group.lane_case[g].escalate = escalate;
      begin
        decode_case item;
        item = group.lane_case[g];
        values = $fscanf(fd, " %s %d %d %d", word, item.two_early, item.two_offset, item.two_paths);
        if (word != "two") $fatal(1, "vector file: expected two in %s, found %s", item.name, word);
        for (int place = 0; place < item.two_paths; place++) begin
          int metric;
          int rank;
          logic [PayloadW-1:0] payload;
          values = $fscanf(fd, " %d %h %d %h", metric, value, rank, payload);
          item.two_metric.push_back(metric);
          item.two_alive.push_back(MaxRnti'(value));
          item.two_rank.push_back(rank);
          item.two_payload.push_back(payload);
        end
        read_members(fd, item, item.two_expected);
      end
    end
  endtask

  task automatic read_cases(string path);
    int fd;
    string word;
    int values;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      values = $fscanf(fd, " %s", word);
      if (values != 1 || word == "done") break;
      if (word == "case") begin
        decode_case item;
        item = new();
        read_case(fd, item);
        cases.push_back(item);
        groups.push_back(null);
      end else if (word == "group") begin
        decode_group group;
        group = new();
        read_group(fd, group);
        cases.push_back(null);
        groups.push_back(group);
      end else begin
        $fatal(1, "vector file: expected case or group, found %s", word);
      end
    end
    $fclose(fd);
  endtask

  // CHANNEL AND CONSTRUCTION LOADING
  task automatic write_channel(decode_case item, logic half);
    int words;
    words = (1 << item.n_log2) / Lanes;
    for (int word = 0; word < words; word++) begin
      while ($urandom_range(
          3
      ) == 0) begin
        rr_dec_llr_valid <= 1'b0;
        rr_dec_llr_data  <= 'x;
        @(posedge clk);
      end
      rr_dec_llr_valid <= 1'b1;
      rr_dec_llr_half  <= half;
      rr_dec_llr_addr  <= LlrWordAddrW'(word);
      for (int lane = 0; lane < Lanes; lane++) rr_dec_llr_data[lane] <= item.llr[Lanes*word+lane];
      @(posedge clk);
    end
    rr_dec_llr_valid <= 1'b0;
    rr_dec_llr_data  <= 'x;
  endtask

  // Lane g of a group goes to LLR index g*N of the half, and an unused lane gets its own values,
  // which the decode must not read.
  task automatic write_group_channel(decode_group group, logic half);
    int n_size;
    int words;
    n_size = 1 << first_lane(group).n_log2;
    words  = n_size / Lanes;
    for (int g = 0; g < group.lanes; g++) begin
      for (int word = 0; word < words; word++) begin
        while ($urandom_range(
            3
        ) == 0) begin
          rr_dec_llr_valid <= 1'b0;
          rr_dec_llr_data  <= 'x;
          @(posedge clk);
        end
        rr_dec_llr_valid <= 1'b1;
        rr_dec_llr_half  <= half;
        rr_dec_llr_addr  <= LlrWordAddrW'(g * words + word);
        for (int lane = 0; lane < Lanes; lane++) begin
          rr_dec_llr_data[lane] <= (group.lane_case[g] != null) ?
              group.lane_case[g].llr[Lanes*word+lane] : group.idle_llr[g][Lanes*word+lane];
        end
        @(posedge clk);
      end
    end
    rr_dec_llr_valid <= 1'b0;
    rr_dec_llr_data  <= 'x;
  endtask

  function automatic decode_case first_lane(decode_group group);
    for (int g = 0; g < group.lanes; g++) if (group.lane_case[g] != null) return group.lane_case[g];
    $fatal(1, "%s: no used lane", group.name);
    return null;
  endfunction

  function automatic void load_slot(decode_case item, int slot);
    for (int position = 0; position < MaxN; position++) slot_map[slot][position] = pos_entry_t'('x);
    for (int position = 0; position < (1 << item.n_log2); position++) begin
      slot_map[slot][position] = item.map[position];
    end
    for (int k = 0; k < 256; k++) slot_rows[slot][k] = (k < item.rows.size()) ? item.rows[k] : 'x;
    if (item.nodes.size() > MaxNodes) $fatal(1, "%s: %0d nodes", item.name, item.nodes.size());
    for (int node = 0; node < MaxNodes; node++) begin
      slot_nodes[slot][node] = (node < item.nodes.size()) ? item.nodes[node] : '0;
    end
  endfunction

  task automatic load_item(int number, int unsigned delay);
    load_slot((groups[number] != null) ? first_lane(groups[number]) : cases[number], number % 2);
    repeat (delay) @(posedge clk);
    if (groups[number] != null) write_group_channel(groups[number], number[0]);
    else write_channel(cases[number], number[0]);
  endtask

  // ONE DECODE
  task automatic start_decode(decode_case item, int slot, logic half, output int unsigned start,
                              input decode_group group = null, input int lane = 0);
    decode_req_t request;
    request      = '0;
    request.rnti = '0;
    for (int r = 0; r < MaxRnti; r++) request.rnti[r] = item.rnti[r];
    request.union_mask        = item.union_mask;
    request.params.crc_offset = item.crc_offset;
    request.params.n_log2     = NLog2W'(item.n_log2);
    request.params.dci_size   = SizeW'(item.dci_size);
    request.slot              = SlotW'(slot);
    request.half              = half;
    request.lane              = ListLaneW'(lane);
    request.early_reject      = item.early_reject;
    request.reject_threshold  = item.reject_threshold;
    request.soft_sum          = item.soft_sum;
    request.pbch              = item.pbch;
    request.pbch_floor        = item.pbch_floor;

    // An escalation leaves the group's lane fields in place, which an eight-path decode ignores.
    if (group != null) begin
      request.esc_threshold = EscThresholdW'(group.threshold);
      request.lane_valid    = group.lane_valid;
      for (int g = 0; g < group.lanes; g++) begin
        request.lane_mask[g] = (group.lane_case[g] != null) ? group.lane_case[g].union_mask :
            group.idle_mask[g];
      end
    end
    issue_start(request, start);
  endtask

  task automatic start_two_path(decode_group group, int slot, logic half,
                                output int unsigned start);
    decode_req_t request;
    decode_case  item;
    item = first_lane(group);
    request = '0;
    for (int r = 0; r < MaxRnti; r++) request.rnti[r] = item.rnti[r];
    request.params.crc_offset = item.crc_offset;
    request.params.n_log2     = NLog2W'(item.n_log2);
    request.params.dci_size   = SizeW'(item.dci_size);
    request.slot              = SlotW'(slot);
    request.half              = half;
    request.two_path          = 1'b1;
    request.esc_threshold     = EscThresholdW'(group.threshold);
    request.early_reject      = group.early_reject;
    request.reject_threshold  = group.reject_threshold;
    request.soft_sum          = group.soft_sum;
    request.pbch              = group.pbch;
    request.pbch_floor        = group.pbch_floor;
    request.lane_valid        = group.lane_valid;
    for (int g = 0; g < group.lanes; g++) begin
      request.lane_mask[g] = (group.lane_case[g] != null) ? group.lane_case[g].union_mask :
          group.idle_mask[g];
    end

    // union_mask is ignored at two paths, so it gets a random value.
    request.union_mask = MaxRnti'($urandom);
    issue_start(request, start);
  endtask

  task automatic issue_start(decode_req_t request, output int unsigned start);
    sched_dec_start_valid <= 1'b1;
    sched_dec_start       <= request;
    do @(posedge clk); while (!sched_dec_start_ready);
    start = cycle;
    sched_dec_start_valid <= 1'b0;
    sched_dec_start       <= 'x;
  endtask

  task automatic wait_done(decode_case item, int unsigned start, output bit timed_out);
    logic [ListLanes-1:0] escalate;
    wait_escalate(item.name, start, timed_out, escalate);
    if (!timed_out && escalate !== '0) begin
      fail($sformatf("%s: eight-path decode escalates %b", item.name, escalate));
    end
  endtask

  task automatic wait_escalate(string name, int unsigned start, output bit timed_out,
                               output logic [ListLanes-1:0] escalate);
    timed_out = 1'b0;
    escalate  = 'x;
    while (!dec_sched_done_valid) begin
      @(posedge clk);
      if (cycle - start > DecodeTimeout) begin
        fail($sformatf("%s: no done within %0d cycles", name, DecodeTimeout));
        timed_out = 1'b1;
        return;
      end
    end
    escalate = dec_sched_done_escalate;
  endtask

  // The final list is read in re-rank order from the list manager and the CRC check.
  function automatic void check_final(decode_case item);
    int paths;
    paths = 0;
    for (int slot = 0; slot < Paths; slot++) paths += int'(u_dut.u_list_manager.active_q[slot]);
    if (paths != item.paths)
      fail($sformatf("%s: %0d paths, model %0d", item.name, paths, item.paths));
    if (int'(u_dut.u_list_manager.lm_crc_final_early) != item.early) begin
      fail($sformatf(
           "%s: early end %0b, model %0d",
           item.name,
           u_dut.u_list_manager.lm_crc_final_early,
           item.early
           ));
    end
    if (int'(u_dut.u_list_manager.offset_q) != item.offset) begin
      fail($sformatf(
           "%s: offset %0d, model %0d", item.name, u_dut.u_list_manager.offset_q, item.offset));
    end
    for (int slot = 0; slot < Paths; slot++) begin
      int place;
      if (!u_dut.u_list_manager.active_q[slot]) continue;
      place = int'(u_dut.u_crc_check.position_q[slot]);
      if (place >= item.paths) continue;
      if (int'(u_dut.u_list_manager.metric_q[slot]) != item.final_metric[place]) begin
        fail($sformatf(
             "%s: metric at position %0d is %0d, model %0d",
             item.name,
             place,
             u_dut.u_list_manager.metric_q[slot],
             item.final_metric[place]
             ));
      end
      if (u_dut.u_list_manager.lm_crc_alive[slot] !== item.final_alive[place]) begin
        fail($sformatf(
             "%s: alive mask at position %0d is %h, model %h",
             item.name,
             place,
             u_dut.u_list_manager.lm_crc_alive[slot],
             item.final_alive[place]
             ));
      end
    end
  endfunction

  // FINAL LIST
  // The list manager's final list, slot by slot, against the model's list by rank. The lane
  // fields are widened so that the bench also builds against a decode path with one lane.
  function automatic void check_list(
      string name, int lane, int slots, int early, int offset, int paths, int dci_size,
      int metric[$], logic [MaxRnti-1:0] alive[$], int rank[$], logic [PayloadW-1:0] payload[$]);
    logic [ListLanes-1:0]              final_early;
    logic [ListLanes-1:0][OffsetW-1:0] final_offset;
    logic [    Paths-1:0]              rank_seen;
    logic [ PayloadW-1:0]              payload_mask;
    int                                active;
    final_early  = ListLanes'(u_dut.lm_crc_final_early);
    final_offset = (ListLanes * OffsetW)'(u_dut.lm_crc_offset);
    payload_mask = '0;
    for (int j = 0; j < dci_size; j++) payload_mask[j] = 1'b1;
    if (final_early[lane] !== early[0]) begin
      fail($sformatf("%s: lane %0d early end %b, model %0d", name, lane, final_early[lane], early));
    end
    if (slots == Paths && final_early[ListLanes-1:1] !== '0) begin
      fail($sformatf("%s: early end %b at eight paths", name, final_early));
    end
    if (final_offset[lane] !== OffsetW'(offset)) begin
      fail($sformatf("%s: lane %0d offset %0d, model %0d", name, lane, final_offset[lane], offset));
    end
    active    = 0;
    rank_seen = '0;
    for (int slot = slots * lane; slot < slots * (lane + 1); slot++) begin
      int place;
      int path_rank;
      if (u_dut.lm_crc_active[slot] !== 1'b1) continue;
      active++;
      path_rank = int'(u_dut.lm_crc_rank[slot]);
      place = -1;
      for (int p = 0; p < paths; p++) if (rank[p] == path_rank) place = p;
      if (place < 0 || rank_seen[path_rank]) begin
        fail($sformatf("%s: slot %0d has rank %0d", name, slot, path_rank));
        continue;
      end
      rank_seen[path_rank] = 1'b1;
      if (int'(u_dut.lm_crc_metric[slot]) != metric[place]) begin
        fail($sformatf(
             "%s: slot %0d rank %0d metric %0d, model %0d",
             name,
             slot,
             path_rank,
             u_dut.lm_crc_metric[slot],
             metric[place]
             ));
      end
      if (u_dut.lm_crc_alive[slot] !== alive[place]) begin
        fail($sformatf(
             "%s: slot %0d rank %0d alive %h, model %h",
             name,
             slot,
             path_rank,
             u_dut.lm_crc_alive[slot],
             alive[place]
             ));
      end

      // Payloads of a decode that ended early reach no record, so they are not compared.
      if (early == 0 && (u_dut.lm_crc_payload[slot] & payload_mask) !== payload[place]) begin
        fail($sformatf(
             "%s: slot %0d rank %0d payload %h, model %h",
             name,
             slot,
             path_rank,
             u_dut.lm_crc_payload[slot] & payload_mask,
             payload[place]
             ));
      end
    end
    if (active != paths) begin
      fail($sformatf("%s: lane %0d has %0d active slots, model %0d paths", name, lane, active, paths
           ));
    end
  endfunction

  // The final list is announced once per decode, when every used lane has ended.
  function automatic void check_final_count(string name, int unsigned finals);
    if (finals != 1) fail($sformatf("%s: %0d final lists, one expected", name, finals));
  endfunction

  // A decode ends rejected exactly when the model rejects it, and then after as many node ends as
  // the model's program has up to the rejecting node. RATE0 nodes have no node end.
  function automatic void check_reject(decode_case item, int unsigned ends, bit count_ends);
    int expected_ends;
    if (u_dut.lm_crc_final_rejected !== (item.reject_node >= 0)) begin
      fail($sformatf(
           "%s: rejected %b, model node %0d",
           item.name,
           u_dut.lm_crc_final_rejected,
           item.reject_node
           ));
    end
    if (item.reject_node < 0 || !count_ends) return;
    expected_ends = 0;
    for (int node = 0; node <= item.reject_node; node++) begin
      if (item.nodes[node].kind != NODE_RATE0) expected_ends++;
    end
    if (ends != expected_ends) begin
      fail($sformatf(
           "%s: rejected after %0d node ends, model after %0d (node %0d)",
           item.name,
           ends,
           expected_ends,
           item.reject_node
           ));
    end
  endfunction

  // A twin decodes the same values as an earlier case with a limit that rejects nothing, and must
  // take exactly as many cycles.
  function automatic void check_twin(decode_case item, int unsigned cycles);
    decode_cycles[item.name] = cycles;
    if (item.twin == "-") return;
    if (!decode_cycles.exists(item.twin)) begin
      fail($sformatf("%s: twin %s has not run", item.name, item.twin));
    end else if (decode_cycles[item.twin] != cycles) begin
      fail($sformatf(
           "%s: %0d cycles, twin %s %0d", item.name, cycles, item.twin, decode_cycles[item.twin]));
    end
  endfunction

  function automatic void check_eight_path_list(decode_case item);
    check_list(item.name, 0, Paths, item.early, item.offset, item.paths, item.dci_size,
               item.final_metric, item.final_alive, item.rank, item.payload);
  endfunction

  function automatic void check_group_lists(decode_group group);
    if (u_dut.lm_crc_final_rejected !== 1'b0)
      fail($sformatf("%s: two-path decode rejected", group.name));
    for (int g = 0; g < ListLanes; g++) begin
      decode_case item;
      item = (g < group.lanes) ? group.lane_case[g] : null;
      if (item == null) begin
        if (u_dut.lm_crc_active[2*g+:2] !== 2'b00) begin
          fail($sformatf(
               "%s: unused lane %0d has active slots %b", group.name, g, u_dut.lm_crc_active[2*g+:2]
               ));
        end
        continue;
      end
      check_list($sformatf("%s two-path", item.name), g, 2, item.two_early, item.two_offset,
                 item.two_paths, item.dci_size, item.two_metric, item.two_alive, item.two_rank,
                 item.two_payload);
    end
  endfunction

  task automatic query_members(decode_case item);
    member_query_t queries[$];
    add_queries(queries, item, 0, 1'b0);
    issue_queries(queries);
  endtask

  function automatic void add_queries(ref member_query_t queries[$], input decode_case item,
                                      input int lane, input bit two_path);
    for (int member = 0; member < item.member_mask.size(); member++) begin
      member_query_t query;
      query.mask = item.member_mask[member];
      query.lane = ListLaneW'(lane);
      query.expected = two_path ? item.two_expected[member] : item.expected[member];
      query.name = $sformatf(
          "%s%s member %0d mask %h",
          item.name,
          two_path ? " two-path" : "",
          member,
          item.member_mask[member]
      );
      queries.push_back(query);
    end
  endfunction

  // The queries of every lane go out in one loop. Verilator orders nonblocking writes to one
  // signal by their place in the code, so a second call in the same step would lose its first
  // query to the trailing deassert of the first call.
  task automatic issue_queries(member_query_t queries[$]);
    foreach (queries[number]) begin
      while ($urandom_range(
          2
      ) == 0) begin
        sched_dec_member_valid <= 1'b0;
        sched_dec_member_mask  <= 'x;
        @(posedge clk);
      end
      result_queue.push_back(queries[number].expected);
      result_names.push_back(queries[number].name);
      sched_dec_member_valid <= 1'b1;
      sched_dec_member_mask  <= queries[number].mask;
      sched_dec_member_lane  <= queries[number].lane;
      do @(posedge clk); while (!sched_dec_member_ready);
    end
    sched_dec_member_valid <= 1'b0;
    sched_dec_member_mask  <= 'x;
    sched_dec_member_lane  <= 'x;
  endtask

  function automatic void check_coverage(decode_case item, int unsigned clones, int unsigned reuses,
                                         int unsigned kills, int unsigned earlies);
    if ((item.needs & NeedClone) != 0 && clones == 0) begin
      fail($sformatf("%s: no clone was placed in another slot", item.name));
    end
    if ((item.needs & NeedReuse) != 0 && reuses == 0) begin
      fail($sformatf("%s: no slot was reused", item.name));
    end
    if ((item.needs & NeedKill) != 0 && kills == 0) begin
      fail($sformatf("%s: no CRC bit killed a survivor", item.name));
    end
    if ((item.needs & NeedEarly) != 0 && earlies == 0) begin
      fail($sformatf("%s: the decode did not end early", item.name));
    end
  endfunction

  task automatic run_case(int number, bit reset_midway);
    decode_case  item;
    int unsigned start;
    int unsigned clones;
    int unsigned reuses;
    int unsigned kills;
    int unsigned earlies;
    int unsigned finals;
    int unsigned ends;
    int unsigned decode_time;
    bit          timed_out;
    item = cases[number];
    case_failures = 0;
    clones = clone_count;
    reuses = reuse_count;
    kills = kill_count;
    earlies = early_count;
    finals = final_count;
    ends = node_end_count;

    // The next case's values and map go into the other half and slot while this one decodes.
    fork
      begin
        start_decode(item, number % 2, number[0], start);
        if (reset_midway) begin
          repeat ($urandom_range(200, 20)) @(posedge clk);
          reset_block();
          write_channel(item, number[0]);
          start_decode(item, number % 2, number[0], start);
        end
        wait_done(item, start, timed_out);
        decode_time = cycle - start;
      end
      begin
        if (number + 1 < cases.size() && !reset_midway) load_item(number + 1, $urandom_range(40));
      end
    join

    if (!timed_out) begin
      if (item.perf != 0) begin
        $display("PERF case=%s n=%0d k=%0d nodes=%0d cycles=%0d", item.name, 1 << item.n_log2,
                 ((item.dci_size > 12) ? item.dci_size : 12) + CrcW, item.nodes.size(),
                 cycle - start);
        if (item.n_log2 == MaxNLog2 && item.dci_size == MaxA) begin
          $display("PERF candidate_cycles=%0d", cycle - start);
        end
      end
      @(posedge clk);
      if (!reset_midway) check_final_count(item.name, final_count - finals);
      check_final(item);
      check_eight_path_list(item);
      check_reject(item, node_end_count - ends, !reset_midway);
      if (!reset_midway) check_twin(item, decode_time);
      query_members(item);
      while (result_queue.size() != 0) @(posedge clk);
      check_coverage(item, clone_count - clones, reuse_count - reuses, kill_count - kills,
                     early_count - earlies);
    end
    if (case_failures == 0) passed_cases++;
    else failed_cases++;
    progress_cycle = cycle;
    $display("case %0d %s: N=%0d A=%0d cycles=%0d %s", number, item.name, 1 << item.n_log2,
             item.dci_size, cycle - start, (case_failures == 0) ? "ok" : "FAILED");
    if (case_failures != 0 && $test$plusargs("stop_on_failure")) begin
      $fatal(1, "tb_decode: stopped at the first failed case");
    end
    if (reset_midway && number + 1 < cases.size()) load_item(number + 1, 0);
  endtask

  // TWO-PATH DECODE
  // The bench plays the scheduler: one two-path decode of the group, its lanes checked against
  // the model, then an eight-path decode of each escalated lane in lane order.
  task automatic run_group(int number, bit reset_midway);
    decode_group                 group;
    decode_case                  item;
    int unsigned                 start;
    int unsigned                 eight_start;
    logic        [ListLanes-1:0] escalate;
    logic        [ListLanes-1:0] expected;
    bit                          timed_out;
    int unsigned                 finals;
    int unsigned                 ends;
    group = groups[number];
    case_failures = 0;
    expected = '0;
    for (int g = 0; g < group.lanes; g++) begin
      if (group.lane_case[g] != null) expected[g] = (group.lane_case[g].escalate != 0);
    end

    fork
      begin
        two_path_running = 1'b1;
        start_two_path(group, number % 2, number[0], start);
        if (reset_midway) begin
          repeat ($urandom_range(120, 20)) @(posedge clk);
          reset_block();
          write_group_channel(group, number[0]);
          start_two_path(group, number % 2, number[0], start);
        end
        finals = final_count;
        wait_escalate(group.name, start, timed_out, escalate);
        if (!timed_out) begin
          if (escalate !== expected) begin
            fail($sformatf("%s: escalate %b, model %b", group.name, escalate, expected));
          end
          if (group.perf == 2) $display("PERF four_lane_cycles=%0d", cycle - start);
          @(posedge clk);
          check_group_lists(group);
          check_final_count(group.name, final_count - finals);

          // The timed candidate goes straight on to its eight-path decode, as the scheduler
          // does, because no record takes the two-path result of an escalated lane.
          if (group.perf != 1) begin
            member_query_t queries[$];
            for (int g = 0; g < group.lanes; g++) begin
              if (group.lane_case[g] != null) add_queries(queries, group.lane_case[g], g, 1'b1);
            end
            issue_queries(queries);
            while (result_queue.size() != 0) @(posedge clk);
          end
        end
        two_path_running = 1'b0;

        // ESCALATIONS
        for (int g = 0; g < group.lanes && !timed_out; g++) begin
          if (!expected[g]) continue;
          item   = group.lane_case[g];
          finals = final_count;
          ends   = node_end_count;
          start_decode(item, number % 2, number[0], eight_start, group, g);
          wait_done(item, eight_start, timed_out);
          if (timed_out) break;
          if (group.perf == 1) $display("PERF escalated_cycles=%0d", cycle - start);
          @(posedge clk);
          check_final_count(item.name, final_count - finals);
          check_final(item);
          check_eight_path_list(item);
          check_reject(item, node_end_count - ends, 1'b1);
          query_members(item);
          while (result_queue.size() != 0) @(posedge clk);
        end
      end
      begin
        if (number + 1 < cases.size() && !reset_midway) load_item(number + 1, $urandom_range(40));
      end
    join

    if (reset_midway && number + 1 < cases.size()) load_item(number + 1, 0);
    if (case_failures == 0) passed_cases++;
    else failed_cases++;
    progress_cycle = cycle;
    $display("group %0d %s: N=%0d A=%0d lanes %b escalated %b cycles=%0d %s", number, group.name,
             1 << first_lane(group).n_log2, first_lane(group).dci_size, group.lane_valid, expected,
             cycle - start, (case_failures == 0) ? "ok" : "FAILED");
    if (case_failures != 0 && $test$plusargs("stop_on_failure")) begin
      $fatal(1, "tb_decode: stopped at the first failed group");
    end
  endtask

  // Reset in mid-decode. The start that follows is driven in the first cycle after release, and
  // ready must hold it off until the block is out of reset.
  task automatic reset_block();
    rst_n <= 1'b0;
    sched_dec_start_valid <= 1'b0;
    sched_dec_member_valid <= 1'b0;
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b1;
  endtask

  // MAIN
  initial begin
    int seed;
    int reset_case;
    int reset_group;
    // The reset falls after time zero so that every asynchronous reset sees an edge.
    rst_n = 1'b1;
    #0.1 rst_n = 1'b0;
    cycle                  = 0;
    failures               = 0;
    passed_cases           = 0;
    failed_cases           = 0;
    clone_count            = 0;
    reuse_count            = 0;
    kill_count             = 0;
    early_count            = 0;
    final_count            = 0;
    node_end_count         = 0;
    split_count            = 0;
    split_cycles           = 0;
    rr_dec_llr_valid       = 1'b0;
    rr_dec_llr_half        = 1'b0;
    rr_dec_llr_addr        = '0;
    rr_dec_llr_data        = 'x;
    sched_dec_start_valid  = 1'b0;
    sched_dec_start        = 'x;
    sched_dec_member_valid = 1'b0;
    sched_dec_member_mask  = 'x;
    sched_dec_member_lane  = 'x;
    two_path_running       = 1'b0;

    if (!$value$plusargs("vectors=%s", vector_path)) begin
      if (!$value$plusargs("unit_dir=%s", unit_dir))
        $fatal(1, "tb_decode: no +unit_dir or +vectors");
      vector_path = {unit_dir, "/decode_vectors.txt"};
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$test$plusargs("no_gen")) begin
      if ($system(
              $sformatf(
                  "python3 dv/unit/decode/gen_decode.py --out %s --seed %0d", vector_path, seed
              )
          ) != 0) begin
        $fatal(1, "vector generator failed");
      end
    end
    read_cases(vector_path);
    $display("tb_decode: %0d cases and two-path decodes from %s", cases.size(), vector_path);

    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;

    load_item(0, 0);
    reset_case = cases.size() / 2;
    while (groups[reset_case] != null) reset_case++;
    reset_group = cases.size() / 4;
    while (reset_group < cases.size() && (groups[reset_group] == null ||
                                          groups[reset_group].lanes < ListLanes)) begin
      reset_group++;
    end
    for (int number = 0; number < cases.size(); number++) begin
      if (groups[number] != null) run_group(number, number == reset_group);
      else run_case(number, number == reset_case);
    end

    repeat (10) @(posedge clk);
    if (split_count != 0) begin
      $display("PERF split_cycles=%0d.%02d over %0d splits", split_cycles / split_count,
               (100 * split_cycles / split_count) % 100, split_count);
    end
    if (failures != 0) $error("tb_decode: %0d mismatches", failures);
    $display("%0d passed, %0d failed", passed_cases, failed_cases);
    $finish;
  end

endmodule
