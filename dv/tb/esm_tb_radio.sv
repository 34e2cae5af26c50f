// Radio model playing the port files

class esm_radio;
  virtual esm_radio_if vif;
  virtual esm_sys_if sys;
  esm_case cfg;
  esm_rng rng;

  // Per port line: bit 37 sample present, 36:32 TUSER, 31:0 TDATA
  bit [37:0] lines[NUM_SLICES][$];
  longint strobe_at[$];
  longint t0;
  longint first_cycle;
  longint last_cycle;
  bit started;
  bit done;
  // Samples played per port so far
  longint played[NUM_SLICES];

  function new(virtual esm_radio_if vif, virtual esm_sys_if sys, esm_case cfg, esm_rng rng);
    this.vif = vif;
    this.sys = sys;
    this.cfg = cfg;
    this.rng = rng;
  endfunction

  // Parse the sixteen port files
  function bit load();
    for (int p = 0; p < NUM_SLICES; p++) begin
      string path = $sformatf("%s/port%02d.hex", cfg.dir, p);
      string line;
      int fd = $fopen(path, "r");
      int number = 0;
      if (fd == 0) begin
        $display("radio: cannot open %s", path);
        return 0;
      end
      lines[p].delete();
      while ($fgets(
          line, fd
      ) > 0) begin
        bit [37:0] item;
        number++;
        if (line.len() < 11 || line[2] != " ") begin
          $display("radio: %s:%0d: unparsed line", path, number);
          $fclose(fd);
          return 0;
        end
        if (line[0] == "x") begin
          item = '0;
        end else begin
          item[37] = 1'b1;
          item[36:32] = 5'(line.substr(0, 1).atohex());
          item[31:0] = 32'(line.substr(3, 10).atohex());
        end
        lines[p].push_back(item);
      end
      $fclose(fd);
      if (longint'(lines[p].size()) != cfg.lines_per_port) begin
        $display("radio: %s has %0d lines, stimulus.json says %0d", path, lines[p].size(),
                 cfg.lines_per_port);
        return 0;
      end
    end
    $display("radio: loaded 16 ports of %0d lines", cfg.lines_per_port);
    return 1;
  endfunction

  // Idle port values, with junk data under a low TVALID
  function void idle();
    vif.slot_strobe = 1'b0;
    for (int p = 0; p < NUM_SLICES; p++) begin
      vif.tvalid[p] = 1'b0;
      vif.tdata[p]  = rng.next();
      vif.tuser[p]  = 5'(rng.next());
    end
  endfunction

  // Cycle in which a line is due on a port: each slot from its own first sample and cadence
  function longint line_due(int p, longint index);
    int slot = 0;
    while (slot + 1 < cfg.first_line.size() && cfg.first_line[slot+1] <= index) slot++;
    return strobe_at[slot] + cfg.slot_start_delay + cfg.port_skew[p] +
        cfg.slot_cadence[slot] * (index - cfg.first_line[slot]);
  endfunction

  // Play every slot, the first strobe in cycle strobe0
  task run(longint strobe0);
    longint next_line[NUM_SLICES];
    longint next_due[NUM_SLICES];
    t0 = strobe0 + cfg.slot_start_delay;
    strobe_at.delete();
    foreach (cfg.strobe_cycle[i]) strobe_at.push_back(strobe0 + cfg.strobe_cycle[i]);
    first_cycle = strobe0;
    last_cycle  = strobe_at[$];
    for (int p = 0; p < NUM_SLICES; p++) begin
      longint first = line_due(p, 0);
      longint last = line_due(p, cfg.lines_per_port - 1);
      if (first < first_cycle) first_cycle = first;
      if (last > last_cycle) last_cycle = last;
      played[p] = 0;
      next_line[p] = 0;
      next_due[p] = first;
    end
    if (first_cycle <= longint'(sys.cycle)) begin
      $display("radio: ERROR first cycle %0d is already past", first_cycle);
      done = 1;
      return;
    end
    $display("radio: strobe of slot %0d in cycle %0d, first sample due in cycle %0d",
             cfg.slot_number[0], strobe0, t0);
    started = 1;

    forever begin
      longint now;
      @(negedge sys.clk);
      now = longint'(sys.cycle);
      idle();
      if (now < first_cycle) continue;

      // Strobe and slot number
      foreach (strobe_at[i]) begin
        if (now == strobe_at[i]) begin
          vif.slot_strobe = 1'b1;
          vif.slot_number = 10'(cfg.slot_number[i]);
          $display("radio: slot_strobe for slot %0d in cycle %0d", cfg.slot_number[i], now);
        end
      end

      // Early strobes carry the number of the slot after the running one
      foreach (cfg.early_strobe[i]) begin
        if (now == strobe0 + cfg.early_strobe[i]) begin
          int running = 0;
          while (running + 1 < strobe_at.size() && strobe_at[running+1] <= now) running++;
          vif.slot_strobe = 1'b1;
          vif.slot_number = 10'(cfg.slot_number[running] + 1);
          $display("radio: early slot_strobe in cycle %0d, inside slot %0d", now,
                   cfg.slot_number[running]);
        end
      end

      // One line per port every c cycles of its slot, shifted by the port skew
      for (int p = 0; p < NUM_SLICES; p++) begin
        longint index = next_line[p];
        if (index >= cfg.lines_per_port || now != next_due[p]) continue;
        if (lines[p][index][37]) begin
          vif.tvalid[p] = 1'b1;
          vif.tuser[p]  = lines[p][index][36:32];
          vif.tdata[p]  = lines[p][index][31:0];
          played[p]++;
        end
        next_line[p]++;
        if (next_line[p] < cfg.lines_per_port) next_due[p] = line_due(p, next_line[p]);
      end

      if (now >= last_cycle) break;
    end
    @(negedge sys.clk);
    idle();
    done = 1;
    $display("radio: last sample played in cycle %0d", last_cycle);
  endtask
endclass
