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

  // Test controls and results
  bit force_stall;
  bit holding;
  longint accepted;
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
      $display("sink: ready in %0d%% of cycles", ready_percent);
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
      $display("sink: hold-off of %0d cycles after beat %0d", holdoff_cycles, holdoff_beat);
      return 1;
    end
    return 0;
  endfunction

  task run();
    vif.tready = 1'b0;
    forever begin
      bit ready;
      @(negedge sys.clk);
      holding = 0;
      if (!hold_done && mode == "holdoff" && accepted >= holdoff_beat) begin
        if (hold_left == 0) begin
          hold_left = holdoff_cycles;
          $display("sink: hold-off starts in cycle %0d after %0d beats", sys.cycle, accepted);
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
          $display("sink: hold-off ends in cycle %0d", sys.cycle);
        end
      end else if (mode == "random") begin
        ready = rng.percent(ready_percent);
      end else begin
        ready = 1;
      end
      vif.tready = ready;
      if (holding) held_cycles++;

      // Record an accepted beat
      #SETTLE;
      if (ready && vif.tvalid === 1'b1) begin
        esm_beat beat = new();
        beat.tdata = vif.tdata;
        beat.tkeep = vif.tkeep;
        beat.tuser = vif.tuser;
        beat.tlast = vif.tlast;
        beat.cycle = longint'(sys.cycle);
        beats.put(beat);
        accepted++;
        last_cycle = beat.cycle;
      end
    end
  endtask
endclass

// SINR stream sink, always ready, recording every beat
class esm_sinr_sink;
  virtual esm_sinr_if vif;
  virtual esm_sys_if sys;
  longint accepted;
  longint first_cycle;

  function new(virtual esm_sinr_if vif, virtual esm_sys_if sys);
    this.vif = vif;
    this.sys = sys;
  endfunction

  task run();
    vif.tready = 1'b0;
    forever begin
      @(negedge sys.clk);
      vif.tready = 1'b1;
      #SETTLE;
      if (vif.tvalid === 1'b1) begin
        if (accepted == 0) first_cycle = longint'(sys.cycle);
        accepted++;
      end
    end
  endtask
endclass
