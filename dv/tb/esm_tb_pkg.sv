// Top-level testbench classes

package esm_tb_pkg;

  `include "esm_params.vh"
  `include "esm_timing.vh"
  `include "esm_tuser.vh"

  // Drive at the falling edge, sample this long after it
  localparam realtime SETTLE = 0.2ns;

  // Report at most this many mismatches in full
  localparam int MAX_REPORTS = 12;

  // Xorshift generator, the same sequence in every simulator
  class esm_rng;
    local bit [31:0] state;

    function new(int unsigned seed);
      state = seed ^ 32'h9E37_79B9;
      if (state == 0) state = 32'h1234_5678;
      repeat (4) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + next() % (high - low + 1);
    endfunction

    function bit percent(int unsigned chance);
      return (next() % 100) < chance;
    endfunction
  endclass

  // One layer or SINR stream beat, or a marker from the test sequence
  class esm_beat;
    logic [511:0] tdata;
    logic [63:0] tkeep;
    logic [39:0] tuser;
    logic tlast;
    longint cycle;
    bit marker;
    int keep_from_slot;
  endclass

  // Read a small text file whole
  function automatic bit read_text(string path, output string text);
    int fd;
    string line;
    text = "";
    fd   = $fopen(path, "r");
    if (fd == 0) return 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      text = {text, line};
    end
    $fclose(fd);
    return 1;
  endfunction

  // Position of pattern in text from a start index, or -1
  function automatic int find(string text, string pattern, int from = 0);
    int length = pattern.len();
    for (int i = from; i + length <= text.len(); i++) begin
      if (text.substr(i, i + length - 1) == pattern) return i;
    end
    return -1;
  endfunction

  // Index of the bracket that closes the one at open
  function automatic int closing(string text, int open);
    int depth = 0;
    for (int i = open; i < text.len(); i++) begin
      if (text[i] == "[" || text[i] == "{") depth++;
      if (text[i] == "]" || text[i] == "}") begin
        depth--;
        if (depth == 0) return i;
      end
    end
    return -1;
  endfunction

  // Next decimal integer at or after pos, pos moves past it
  function automatic bit next_int(string text, ref int pos, input int limit, output longint value);
    bit negative = 0;
    bit digits = 0;
    value = 0;
    while (pos < limit && !(text[pos] inside {["0" : "9"]})) begin
      negative = (text[pos] == "-");
      pos++;
    end
    while (pos < limit && text[pos] inside {["0" : "9"]}) begin
      value  = value * 10 + longint'(text[pos]) - 48;
      digits = 1;
      pos++;
    end
    if (negative) value = -value;
    return digits;
  endfunction

  // Integer value of "key" in a JSON text
  function automatic bit json_int(string text, string key, output longint value);
    int pos = find(text, {"\"", key, "\""});
    value = 0;
    if (pos < 0) return 0;
    pos += key.len() + 2;
    return next_int(text, pos, text.len(), value);
  endfunction

  // Every integer inside the list or object that follows "key", flattened
  function automatic bit json_ints(string text, string key, ref longint values[$]);
    int pos = find(text, {"\"", key, "\""});
    int open;
    int stop;
    longint value;
    values.delete();
    if (pos < 0) return 0;
    open = pos + key.len() + 2;
    while (open < text.len() && !(text[open] inside {"[", "{"})) open++;
    stop = closing(text, open);
    if (stop < 0) return 0;
    pos = open + 1;
    while (next_int(text, pos, stop, value)) values.push_back(value);
    return 1;
  endfunction

  `include "esm_tb_case.sv"
  `include "esm_tb_cover.sv"
  `include "esm_tb_radio.sv"
  `include "esm_tb_sink.sv"
  `include "esm_tb_axil.sv"
  `include "esm_tb_axi_mem.sv"
  `include "esm_tb_beat_file.sv"
  `include "esm_tb_scoreboard.sv"
  `include "esm_tb_sinr.sv"
  `include "esm_tb_export.sv"
  `include "esm_tb_options.sv"
  `include "esm_tb_option_env.sv"

endpackage
