// AXI4-Stream source that plays a list of beats and idle gaps.
module rwb_axis_source_bfm
  import rwb_bfm_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input longint unsigned cycle,

    output logic [127:0] tdata,
    output logic         tvalid,
    input  logic         tready,
    output logic         tlast,
    output logic [  8:0] tuser
);

  int unsigned stall = 0;  // percent of cycles a beat is held back
  bit running;

  typedef struct {
    int unsigned  gap;   // idle cycles before the beat
    bit           hold;  // offered only once a release cycle is set
    logic [8:0]   user;  // first-beat flag in bit 0, occasion number above it
    logic         last;
    logic [127:0] data;
  } beat_t;

  beat_t beats[$];
  int unsigned gap_pending;
  int unsigned wait_left;
  bit wait_loaded;
  bit first_cycle;
  longint unsigned taken;
  longint unsigned release_offers;  // beats offered in the first cycle after a reset release
  int unsigned parse_errors;

  // HELD BEATS
  // A beat marked hold is offered from release_cycle on, and never while it is 0. The cycle each
  // held beat was first offered is kept for the testbench.
  bit hold_pending;
  bit hold_offered;
  longint unsigned release_cycle;
  longint unsigned held_offers[$];

  // LOADING
  // Returns 0 for a line it cannot read.
  function automatic bit add_line(string text);
    string words[$];
    split_words(text, words);
    if (words.size() == 0) return 1'b1;
    if (words[0] == "hold") begin
      if (words.size() != 1) return 1'b0;
      hold_pending = 1'b1;
      return 1'b1;
    end
    if (words[0] == "gap") begin
      if (words.size() != 2 || !is_decimal(words[1])) return 1'b0;
      gap_pending += int'(decimal_value(words[1]));
      return 1'b1;
    end
    if (words.size() != 3 || !is_hex(
            words[0], 3
        ) || hex_value(
            words[0]
        ) > 128'h1FF || !(words[1] inside {"0", "1"}) || !is_hex(
            words[2]
        ))
      return 1'b0;
    push_beat(9'(hex_value(words[0])), words[1] == "1", hex_value(words[2]));
    return 1'b1;
  endfunction

  function automatic void push_beat(logic [8:0] user, logic last, logic [127:0] data);
    beat_t item;
    item.gap  = gap_pending;
    item.hold = hold_pending;
    item.user = user;
    item.last = last;
    item.data = data;
    beats.push_back(item);
    gap_pending  = 0;
    hold_pending = 1'b0;
  endfunction

  // Returns the number of beats loaded, or -1 when the file is missing or bad.
  function automatic int load(string path);
    int handle = $fopen(path, "r");
    string text;
    int line_number = 0;
    int loaded_before = beats.size();
    if (handle == 0) begin
      $error("stream: cannot open %s", path);
      parse_errors++;
      return -1;
    end
    while ($fgets(
        text, handle
    ) != 0) begin
      line_number++;
      if (!add_line(text)) begin
        $error("stream: %s:%0d cannot be read: %s", path, line_number, text);
        parse_errors++;
      end
    end
    $fclose(handle);
    return parse_errors == 0 ? beats.size() - loaded_before : -1;
  endfunction

  function automatic bit done();
    return beats.size() == 0;
  endfunction

  function automatic bit held(longint unsigned next_cycle);
    return beats[0].hold && (release_cycle == 0 || next_cycle < release_cycle);
  endfunction

  // A beat will be offered in the first cycle after a release
  function automatic bit offer_due();
    if (!running || beats.size() == 0 || held(cycle + 1)) return 1'b0;
    return wait_loaded ? wait_left == 0 : beats[0].gap == 0;
  endfunction

  initial begin
    tvalid = 1'b0;
    tdata  = '0;
    tlast  = 1'b0;
    tuser  = '0;
  end

  // DRIVE
  // A beat that was offered when the reset came is offered again after the
  // release, because it was never taken.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
      first_cycle = 1'b1;
    end else begin
      if (tvalid && tready) begin
        if (beats[0].hold) begin
          release_cycle = 0;
          hold_offered  = 1'b0;
        end
        void'(beats.pop_front());
        wait_loaded = 1'b0;
        taken++;
      end

      if (!(tvalid && !tready)) begin
        automatic bit offer = 1'b0;
        if (running && beats.size() > 0) begin
          if (!wait_loaded) begin
            wait_left   = beats[0].gap;
            wait_loaded = 1'b1;
          end
          if (wait_left > 0) wait_left--;
          else if (beats[0].hold) offer = !held(cycle + 1);
          else offer = first_cycle || $urandom_range(99) >= stall;
        end
        tvalid <= offer;
        if (offer) begin
          tdata <= beats[0].data;
          tuser <= beats[0].user;
          tlast <= beats[0].last;
          if (first_cycle) release_offers++;
          if (beats[0].hold && !hold_offered) begin
            hold_offered = 1'b1;
            held_offers.push_back(cycle + 1);
          end
        end
      end
      first_cycle = 1'b0;
    end
  end

endmodule
