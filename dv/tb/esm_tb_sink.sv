// Demapper sink with programmable backpressure

class esm_layer_sink;
  virtual esm_layer_if vif;
  virtual esm_sys_if sys;
  esm_rng rng;
  mailbox #(esm_beat) beats;

  // Backpressure: none, random (percent of cycles ready) or a hold-off of
  // holdoff_cycles starting after holdoff_beat beats were taken
  string mode = "none";
  int ready_percent = 100;
  longint holdoff_cycles;
  longint holdoff_beat;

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

  function new(virtual esm_layer_if vif, virtual esm_sys_if sys, esm_rng rng,
               mailbox#(esm_beat) beats);
    this.vif   = vif;
    this.sys   = sys;
    this.rng   = rng;
    this.beats = beats;
  endfunction

  // Parse none, random:P or holdoff:N:B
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
    return 0;
  endfunction

  // Ready for this cycle from the backpressure mode and the test controls
  function bit next_ready();
    bit ready;
    holding = 0;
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
      if (hold_left == 0) begin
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
