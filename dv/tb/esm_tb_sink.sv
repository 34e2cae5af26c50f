// Demapper sink with programmable backpressure

// Longest single hold-off that must not drop a live beat
localparam longint SKID_BUDGET_CYCLES = 256;

// Hold-off started by a presented layer beat
class esm_holdoff_trigger;
  string text;
  longint cycles;
  longint delay;
  int slot = -1;
  int symbol = -1;
  int prb = -1;
  int subcarrier = -1;
  bit backlog;
  longint fired_cycle = -1;

  // Value of a field such as prb12, the name followed by digits only
  local function bit field(string token, string label, output int value);
    longint number;
    int pos = label.len();
    value = -1;
    if (token.len() <= pos || token.substr(0, pos - 1) != label) return 0;
    for (int i = pos; i < token.len(); i++) if (!(token[i] inside {["0" : "9"]})) return 0;
    void'(next_int(token, pos, token.len(), number));
    value = int'(number);
    return 1;
  endfunction

  // Parse N@FIELD.FIELD.. with the fields slotS, symS, prbP, scC, backlog and afterD
  function bit parse(string entry);
    int at = find(entry, "@");
    int pos = 0;
    int start;
    int value;
    string token;
    if (at < 1 || at == entry.len() - 1) return 0;
    text = entry.substr(at + 1, entry.len() - 1);
    for (int i = 0; i < at; i++) if (!(entry[i] inside {["0" : "9"]})) return 0;
    void'(next_int(entry, pos, at, cycles));
    if (cycles < 1) return 0;

    // Fields between the dots
    start = at + 1;
    for (int i = start; i <= entry.len(); i++) begin
      if (i < entry.len() && entry[i] != ".") continue;
      if (i == start) return 0;
      token = entry.substr(start, i - 1);
      start = i + 1;
      if (token == "backlog") backlog = 1;
      else if (field(token, "slot", value)) slot = value;
      else if (field(token, "sym", value)) symbol = value;
      else if (field(token, "prb", value)) prb = value;
      else if (field(token, "sc", value)) subcarrier = value;
      else if (field(token, "after", value)) delay = longint'(value);
      else return 0;
    end
    return symbol >= 0 && prb >= 0 && subcarrier >= 0;
  endfunction

  function bit selects(logic [LAYER_TUSER_W-1:0] tuser);
    if (slot >= 0 && int'(tuser[LTU_SLOT_LSB+:SLOT_W]) != slot) return 0;
    if (int'(tuser[LTU_SYM_LSB+:SYM_W]) != symbol) return 0;
    if (int'(tuser[LTU_PRB_LSB+:PRB_W]) != prb) return 0;
    if (int'(tuser[LTU_SC_LSB+:SC_IN_PRB_W]) != subcarrier) return 0;
    return tuser[LTU_BACKLOG_BIT] == backlog;
  endfunction
endclass

class esm_layer_sink;
  virtual esm_layer_if vif;
  virtual esm_sys_if sys;
  esm_rng rng;
  mailbox #(esm_beat) beats;

  // Backpressure: none, random (percent of cycles ready), a hold-off of
  // holdoff_cycles starting after holdoff_beat beats were taken, or hold-offs
  // started by the beats that the triggers name
  string mode = "none";
  int ready_percent = 100;
  longint holdoff_cycles;
  longint holdoff_beat;
  esm_holdoff_trigger triggers[$];

  // Name in messages
  string name = "sink";

  // Test controls and results
  bit force_stall;
  bit holding;
  longint accepted;
  longint first_cycle;
  longint last_cycle;
  longint held_cycles;
  local longint hold_left;
  local bit hold_done;
  local esm_holdoff_trigger armed;
  local esm_holdoff_trigger running;
  local esm_holdoff_trigger draining;
  local longint delay_left;
  local longint drain_beats;
  local longint drain_live;
  local int drain_idle;
  local int drain_errors;

  function new(virtual esm_layer_if vif, virtual esm_sys_if sys, esm_rng rng,
               mailbox#(esm_beat) beats);
    this.vif   = vif;
    this.sys   = sys;
    this.rng   = rng;
    this.beats = beats;
  endfunction

  // Parse none, random:P, holdoff:N:B or trigger:N@FIELDS,N@FIELDS..
  function bit configure(string setting);
    int first = find(setting, ":");
    int second;
    longint value;
    int pos;
    if (setting == "none" || setting == "") begin
      mode = "none";
      return 1;
    end
    if (first < 0) return 0;
    mode = setting.substr(0, first - 1);
    pos  = first;
    if (mode == "random") begin
      if (!next_int(setting, pos, setting.len(), value) || value < 1 || value > 100) return 0;
      ready_percent = int'(value);
      $display("%s: ready in %0d%% of cycles", name, ready_percent);
      return 1;
    end
    if (mode == "holdoff") begin
      second = find(setting, ":", first + 1);
      if (second < 0) return 0;
      if (!next_int(setting, pos, second, value)) return 0;
      holdoff_cycles = value;
      pos = second;
      if (!next_int(setting, pos, setting.len(), value)) return 0;
      holdoff_beat = value;
      $display("%s: hold-off of %0d cycles after beat %0d", name, holdoff_cycles, holdoff_beat);
      return 1;
    end
    if (mode == "trigger") return parse_triggers(setting.substr(first + 1, setting.len() - 1));
    return 0;
  endfunction

  // Trigger list, comma separated. Only the layer stream carries the layer TUSER.
  local function bit parse_triggers(string list);
    int start = 0;
    if (vif == null || list == "") return 0;
    for (int i = 0; i <= list.len(); i++) begin
      esm_holdoff_trigger trigger;
      if (i < list.len() && list[i] != ",") continue;
      if (i == start) return 0;
      trigger = new();
      if (!trigger.parse(list.substr(start, i - 1))) begin
        $display("%s: cannot parse the trigger %s", name, list.substr(start, i - 1));
        return 0;
      end
      triggers.push_back(trigger);
      $display("%s: hold-off of %0d cycles at trigger %s", name, trigger.cycles, trigger.text);
      start = i + 1;
    end
    return 1;
  endfunction

  // Longest hold-off that the mode applies, 0 without one
  function longint longest_holdoff();
    longint longest = 0;
    if (mode == "holdoff") longest = holdoff_cycles;
    foreach (triggers[i]) if (triggers[i].cycles > longest) longest = triggers[i].cycles;
    return longest;
  endfunction

  // Report every trigger that never started its hold-off or whose drain failed, return the count
  function int trigger_failures();
    int missed = 0;
    if (draining != null) end_drain();
    foreach (triggers[i]) begin
      if (triggers[i].fired_cycle >= 0) continue;
      $display("%s: ERROR trigger %s never matched a presented beat", name, triggers[i].text);
      missed++;
    end
    return missed + drain_errors;
  endfunction

  // Count the beats taken back to back after a trigger's hold-off, until two idle cycles
  local function void follow_drain();
    if (vif.tvalid === 1'b1) begin
      drain_idle = 0;
      return;
    end
    drain_idle++;
    if (drain_idle == 2) end_drain();
  endfunction

  // A held backlog packet must have had live beats waiting behind it
  local function void end_drain();
    $display("%s: %0d beats, %0d of them live, taken back to back after the hold-off of trigger %s",
             name, drain_beats, drain_live, draining.text);
    if (draining.backlog && drain_live == 0) begin
      $display("%s: ERROR no live beat waited behind the held backlog packet of trigger %s", name,
               draining.text);
      drain_errors++;
    end
    draining = null;
  endfunction

  // Start a trigger's hold-off in the cycle of its beat, or count down its delay
  local function void watch_triggers();
    if (hold_left > 0) return;
    if (armed != null) begin
      delay_left--;
      if (delay_left == 0) start_trigger(armed);
      return;
    end
    if (vif.tvalid !== 1'b1) return;
    foreach (triggers[i]) begin
      if (triggers[i].fired_cycle >= 0 || !triggers[i].selects(vif.tuser)) continue;
      triggers[i].fired_cycle = longint'(sys.cycle);
      if (triggers[i].delay == 0) begin
        start_trigger(triggers[i]);
      end else begin
        $display("%s: trigger %s matches TUSER %010h in cycle %0d", name, triggers[i].text,
                 vif.tuser, sys.cycle);
        armed = triggers[i];
        delay_left = triggers[i].delay;
      end
      return;
    end
  endfunction

  local function void start_trigger(esm_holdoff_trigger trigger);
    armed = null;
    running = trigger;
    hold_left = trigger.cycles;
    $display("%s: hold-off of %0d cycles starts in cycle %0d, trigger %s, TVALID %b TUSER %010h",
             name, trigger.cycles, sys.cycle, trigger.text, vif.tvalid, vif.tuser);
  endfunction

  // Ready for this cycle from the backpressure mode and the test controls
  function bit next_ready();
    bit ready;
    holding = 0;
    if (draining != null) follow_drain();
    if (mode == "trigger") watch_triggers();
    if (!hold_done && mode == "holdoff" && accepted >= holdoff_beat) begin
      if (hold_left == 0) begin
        hold_left = holdoff_cycles;
        $display("%s: hold-off starts in cycle %0d after %0d beats", name, sys.cycle, accepted);
      end
    end
    if (force_stall) begin
      ready   = 0;
      holding = 1;
    end else if (hold_left > 0) begin
      ready   = 0;
      holding = 1;
      hold_left--;
      if (hold_left == 0 && running != null) begin
        $display("%s: hold-off ends in cycle %0d, trigger %s", name, sys.cycle, running.text);
        draining = running;
        drain_beats = 0;
        drain_live = 0;
        drain_idle = 0;
        running = null;
      end else if (hold_left == 0) begin
        hold_done = 1;
        $display("%s: hold-off ends in cycle %0d", name, sys.cycle);
      end
    end else if (mode == "random") begin
      ready = rng.percent(ready_percent);
    end else begin
      ready = 1;
    end
    if (holding) held_cycles++;
    return ready;
  endfunction

  // Record an accepted beat
  task record(esm_beat beat);
    beat.cycle = longint'(sys.cycle);
    if (accepted == 0) first_cycle = beat.cycle;
    beats.put(beat);
    if (draining != null) begin
      drain_beats++;
      if (!beat.tuser[LTU_BACKLOG_BIT]) drain_live++;
    end
    accepted++;
    last_cycle = beat.cycle;
  endtask

  task run();
    vif.tready = 1'b0;
    forever begin
      bit ready;
      @(negedge sys.clk);
      ready = next_ready();
      vif.tready = ready;
      #SETTLE;
      if (ready && vif.tvalid === 1'b1) begin
        esm_beat beat = new();
        beat.tdata = vif.tdata;
        beat.tkeep = vif.tkeep;
        beat.tuser = vif.tuser;
        beat.tlast = vif.tlast;
        record(beat);
      end
    end
  endtask
endclass

// SINR stream sink, with the backpressure modes of the layer sink
class esm_sinr_sink extends esm_layer_sink;
  virtual esm_sinr_if sinr_vif;

  function new(virtual esm_sinr_if vif, virtual esm_sys_if sys, esm_rng rng,
               mailbox#(esm_beat) beats);
    super.new(null, sys, rng, beats);
    sinr_vif = vif;
    name = "sinr_sink";
  endfunction

  task run();
    sinr_vif.tready = 1'b0;
    forever begin
      bit ready;
      @(negedge sys.clk);
      ready = next_ready();
      sinr_vif.tready = ready;
      #SETTLE;
      if (ready && sinr_vif.tvalid === 1'b1) begin
        esm_beat beat = new();
        beat.tdata = 512'(sinr_vif.tdata);
        beat.tkeep = 64'(sinr_vif.tkeep);
        beat.tuser = 40'(sinr_vif.tuser);
        beat.tlast = sinr_vif.tlast;
        record(beat);
      end
    end
  endtask
endclass
