// Types shared by the bus models and the testbenches that read their logs.
package rwb_bfm_pkg;

  typedef enum logic [1:0] {
    BUS_READ_ISSUE,
    BUS_WRITE_ISSUE,
    BUS_WRITE_ANSWER
  } bus_kind_e;

  // One entry of the memory model's bus log. Cycles are the testbench cycle
  // count seen at the clock edge that sampled the event.
  typedef struct packed {
    bus_kind_e   kind;
    logic [31:0] serial;
    logic [63:0] address;
    logic [8:0]  beats;
    logic [63:0] issue_cycle;  // first cycle a valid of the burst was seen
    logic [63:0] cycle;
    logic [1:0]  response;
  } bus_event_t;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // TEXT FILES
  // Simulators differ in what $sscanf returns on a short line, so lines are
  // split into words first and each word is checked and converted alone.
  function automatic void split_words(input string text, output string words[$]);
    string word = "";
    words.delete();
    for (int i = 0; i < text.len(); i++) begin
      byte character = text[i];
      if (character == "#") break;
      if (character inside {8'h20, 8'h09, 8'h0A, 8'h0D}) begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(character)};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  function automatic bit is_hex(string word, int max_digits = 32);
    if (word.len() == 0 || word.len() > max_digits) return 1'b0;
    for (int i = 0; i < word.len(); i++) begin
      byte character = word[i];
      if (!((character >= "0" && character <= "9") || (character >= "a" && character <= "f") ||
            (character >= "A" && character <= "F") || character == "_"))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit is_decimal(string word);
    if (word.len() == 0 || word.len() > 18) return 1'b0;
    for (int i = 0; i < word.len(); i++) if (word[i] < "0" || word[i] > "9") return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic [127:0] hex_value(string word);
    logic [127:0] value = '0;
    void'($sscanf(word, "%h", value));
    return value;
  endfunction

  function automatic longint unsigned decimal_value(string word);
    longint unsigned value = 0;
    for (int i = 0; i < word.len(); i++) value = value * 10 + longint'(word[i]) - 48;
    return value;
  endfunction

endpackage
