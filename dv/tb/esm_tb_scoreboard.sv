// Layer stream scoreboard

class esm_scoreboard;
  esm_case cfg;
  virtual esm_sys_if sys;
  mailbox #(esm_beat) beats;

  // Expected beats in model order
  logic [LAYER_TUSER_W-1:0] exp_tuser[$];
  logic [LAYER_TKEEP_W-1:0] exp_tkeep[$];
  logic exp_tlast[$];
  logic [LAYER_TDATA_W-1:0] exp_tdata[$];

  // Expected packets
  int packet_first[$];
  int packet_beats[$];
  bit packet_backlog[$];
  int packet_symbol[$];
  int packet_slot[$];
  bit packet_done[$];
  int live_order[$];
  int backlog_order[$];
  int merged_order[$];
  int open_packets;
  int max_prb;

  // Rules of this run
  bit strict_order;
  bit drops_allowed;
  bit flush_allowed;
  longint t0;
  longint latency_limit;
  longint spread_limit;

  // Results
  int errors;
  int reports;
  longint beats_seen;
  longint packets_seen;
  longint null_beats;
  longint last_beat_cycle;
  longint reset_discarded;
  longint beats_differing;
  longint tuser_differing;
  int largest_difference;
  bit live_cut[int];
  bit backlog_cut[int];
  local esm_beat current[$];

  // Latency of live beats against T_s of their symbol
  bit latency_seen;
  longint latency_max;
  longint latency_min;
  longint offset_max;
  longint offset_min;
  longint symbol_latency[int];

  // Latency window of every live symbol from the model, by symbol key: L_N and the deviation
  // from T_s + L_N + 2k allowed to a beat. Held only without hold-off or drops, and in a reset
  // test only before the reset and in the slots kept after it.
  localparam longint LATENCY_WINDOW_MAX = 32;
  bit latency_held;
  longint reset_cycle = -1;
  int kept_slot = -1;
  longint size_low[longint];
  longint size_high[longint];
  int size_held[longint];
  int size_reported[longint];
  bit backlog_symbol[int];
  longint backlog_min;
  longint backlog_max;
  longint window_latency[int];
  longint window_low[int];
  longint window_high[int];
  longint deviation_min[int];
  longint deviation_max[int];
  longint window_outside;
  longint window_beats;

  function new(esm_case cfg, virtual esm_sys_if sys, mailbox#(esm_beat) beats);
    this.cfg   = cfg;
    this.sys   = sys;
    this.beats = beats;
  endfunction

  function void error(string text);
    errors++;
    if (reports < 4 * MAX_REPORTS) begin
      $display("scoreboard: ERROR cycle %0d: %s", sys.cycle, text);
      reports++;
    end
  endfunction

  // Symbol identity: slot number, symbol, backlog flag
  static function int symbol_key(logic [LAYER_TUSER_W-1:0] tuser);
    return int'({tuser[LTU_SLOT_LSB+:SLOT_W], tuser[LTU_SYM_LSB+:SYM_W], tuser[LTU_BACKLOG_BIT]});
  endfunction

  // Packet identity: slot number, symbol, PRB, backlog flag
  static function int packet_key(logic [LAYER_TUSER_W-1:0] tuser);
    return int'({
      tuser[LTU_SLOT_LSB+:SLOT_W],
      tuser[LTU_SYM_LSB+:SYM_W],
      tuser[LTU_PRB_LSB+:PRB_W],
      tuser[LTU_BACKLOG_BIT]
    });
  endfunction

  static function string describe(logic [LAYER_TUSER_W-1:0] tuser);
    return $sformatf(
        "slot %0d symbol %0d PRB %0d subcarrier %0d%s",
        tuser[LTU_SLOT_LSB+:SLOT_W],
        tuser[LTU_SYM_LSB+:SYM_W],
        tuser[LTU_PRB_LSB+:PRB_W],
        tuser[LTU_SC_LSB+:SC_IN_PRB_W],
        tuser[LTU_BACKLOG_BIT] ? " backlog" : ""
    );
  endfunction

  static function string describe_symbol(int key);
    return $sformatf("slot %0d symbol %0d%s", key >> 5, (key >> 1) & 15, key[0] ? " backlog" : "");
  endfunction

  // Cycle T_s of the last sample of a beat's symbol
  function longint symbol_end(logic [LAYER_TUSER_W-1:0] tuser);
    int slot = cfg.slot_index(int'(tuser[LTU_SLOT_LSB+:SLOT_W]));
    int index;
    if (slot < 0) return -1;
    index = slot * SYM_PER_SLOT + int'(tuser[LTU_SYM_LSB+:SYM_W]);
    return t0 + cfg.last_sample[index];
  endfunction

  // Read expected_beats.txt and group it into packets
  function bit load();
    string path = {cfg.dir, "/expected_beats.txt"};
    esm_beat_file #(LAYER_TUSER_W, LAYER_TKEEP_W, LAYER_TDATA_W) expected = new();
    if (!expected.read(path, "scoreboard")) return 0;
    exp_tuser = expected.tuser;
    exp_tkeep = expected.tkeep;
    exp_tlast = expected.tlast;
    exp_tdata = expected.tdata;

    // Packets end with TLAST
    for (int i = 0; i < exp_tuser.size(); i++) begin
      int id;
      int slot;
      if (i == 0 || exp_tlast[i-1]) begin
        id   = packet_first.size();
        slot = cfg.slot_index(int'(exp_tuser[i][LTU_SLOT_LSB+:SLOT_W]));
        if (slot < 0) begin
          $display("scoreboard: %s:%0d: slot %0d is not in the case", path, i + 1,
                   exp_tuser[i][LTU_SLOT_LSB+:SLOT_W]);
          return 0;
        end
        packet_first.push_back(i);
        packet_beats.push_back(0);
        packet_backlog.push_back(exp_tuser[i][LTU_BACKLOG_BIT]);
        packet_symbol.push_back(symbol_key(exp_tuser[i]));
        packet_slot.push_back(slot);
        packet_done.push_back(0);
        merged_order.push_back(id);
        if (exp_tuser[i][LTU_BACKLOG_BIT]) backlog_order.push_back(id);
        else live_order.push_back(id);
        if (int'(exp_tuser[i][LTU_PRB_LSB+:PRB_W]) > max_prb) begin
          max_prb = int'(exp_tuser[i][LTU_PRB_LSB+:PRB_W]);
        end
      end
      packet_beats[packet_first.size()-1]++;
    end
    if (exp_tuser.size() > 0 && !exp_tlast[exp_tuser.size()-1]) begin
      $display("scoreboard: %s ends inside a packet", path);
      return 0;
    end
    open_packets = packet_first.size();
    $display("scoreboard: expecting %0d beats in %0d packets (%0d live, %0d backlog)",
             exp_tuser.size(), open_packets, live_order.size(), backlog_order.size());
    return 1;
  endfunction

  // Read expected_latency.txt: slot number, symbol, L_N and the lowest and highest deviation
  function bit load_window();
    string path = {cfg.dir, "/expected_latency.txt"};
    int fd = $fopen(path, "r");
    string line;
    int number = 0;
    if (fd == 0) begin
      $display("scoreboard: cannot open %s", path);
      return 0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      int slot;
      int symbol;
      longint latency;
      longint low;
      longint high;
      logic [LAYER_TUSER_W-1:0] tuser;
      int key;
      number++;
      if ($sscanf(line, "%d %d %d %d %d", slot, symbol, latency, low, high) != 5) begin
        $display("scoreboard: %s:%0d: unparsed line", path, number);
        $fclose(fd);
        return 0;
      end

      // The spread target bounds the window
      if (low > high || high - low + 1 > LATENCY_WINDOW_MAX) begin
        $display("scoreboard: %s:%0d: window %0d to %0d is wider than %0d cycles", path, number,
                 low, high, LATENCY_WINDOW_MAX);
        $fclose(fd);
        return 0;
      end
      tuser = '0;
      tuser[LTU_SLOT_LSB+:SLOT_W] = SLOT_W'(slot);
      tuser[LTU_SYM_LSB+:SYM_W] = SYM_W'(symbol);
      key = symbol_key(tuser);
      window_latency[key] = latency;
      window_low[key] = low;
      window_high[key] = high;
    end
    $fclose(fd);
    $display("scoreboard: latency windows of %0d live symbols, %s", window_latency.num(),
             latency_held ? "every live beat held to its window" : "reported only");
    return 1;
  endfunction

  // Beats expected of one slot
  function int slot_beats(int slot);
    int count = 0;
    foreach (packet_first[id]) if (packet_slot[id] == slot) count += packet_beats[id];
    return count;
  endfunction

  // Longest expected quiet time: the widest gap between live symbols plus the readout
  function longint default_watchdog();
    longint ends[$];
    longint widest = 0;
    longint previous = 0;
    foreach (live_order[i]) ends.push_back(symbol_end(exp_tuser[packet_first[live_order[i]]]) - t0);
    ends.sort();
    foreach (ends[i]) begin
      if (ends[i] - previous > widest) widest = ends[i] - previous;
      previous = ends[i];
    end
    if (ends.size() == 0) widest = 3 * cfg.symbol_cycles();
    return widest + cfg.readout_offset + longint'(PRB_PERIOD) * (longint'(max_prb) + 1) + 3000;
  endfunction

  // Cycle after which every live beat should have left
  function longint last_live_due();
    longint due = t0;
    foreach (live_order[i]) begin
      longint end_cycle = symbol_end(exp_tuser[packet_first[live_order[i]]]);
      if (end_cycle > due) due = end_cycle;
    end
    return due + cfg.readout_offset + longint'(PRB_PERIOD) * (longint'(max_prb) + 1) + 3000;
  endfunction

  function void close(int id);
    if (!packet_done[id]) begin
      packet_done[id] = 1;
      open_packets--;
    end
  endfunction

  // Close the rest of a symbol cut by a drop or a discard
  function void cut_symbol(int key, bit backlog);
    int count = 0;
    foreach (packet_first[id]) begin
      if (!packet_done[id] && packet_symbol[id] == key) begin
        close(id);
        count++;
      end
    end
    if (backlog) backlog_cut[key] = 1;
    else live_cut[key] = 1;
    $display("scoreboard: %s cut, %0d packets not sent", describe_symbol(key), count);
  endfunction

  // Oldest open packet of a queue
  function int head(ref int order[$]);
    while (order.size() > 0 && packet_done[order[0]]) void'(order.pop_front());
    return order.size() > 0 ? order[0] : -1;
  endfunction

  // Expected packet that an arriving packet must be, skipping cut symbols where drops are allowed
  function int match(logic [LAYER_TUSER_W-1:0] tuser);
    int key = packet_key(tuser);
    int id;
    if (strict_order) return skip_to(merged_order, key);
    if (!drops_allowed && tuser[LTU_BACKLOG_BIT]) return skip_to(backlog_order, key);
    if (!drops_allowed) return skip_to(live_order, key);
    forever begin
      id = tuser[LTU_BACKLOG_BIT] ? head(backlog_order) : head(live_order);
      if (id < 0) return -1;
      if (packet_key(exp_tuser[packet_first[id]]) == key) return id;
      cut_symbol(packet_symbol[id], packet_backlog[id]);
    end
  endfunction

  // Find a packet further down a queue, reporting every open packet passed over as missing
  function int skip_to(ref int order[$], input int key);
    int position = -1;
    for (int i = 0; i < order.size(); i++) begin
      if (!packet_done[order[i]] && packet_key(exp_tuser[packet_first[order[i]]]) == key) begin
        position = i;
        break;
      end
    end
    if (position < 0) return -1;
    for (int i = 0; i < position; i++) begin
      if (!packet_done[order[i]]) begin
        error($sformatf(
              "packet missing or out of order: %s", describe(exp_tuser[packet_first[order[i]]])));
        close(order[i]);
      end
    end
    return order[position];
  endfunction

  // Compare the data beats of a packet with the expected packet
  function void compare(int id, int count);
    for (int i = 0; i < count; i++) begin
      int e = packet_first[id] + i;
      esm_beat beat = current[i];
      if (i >= packet_beats[id]) begin
        error($sformatf("beat %0d of a packet of %0d: %s", i, packet_beats[id], describe(beat.tuser)
              ));
        continue;
      end
      if (beat.tuser !== exp_tuser[e] || beat.tkeep !== exp_tkeep[e] ||
          beat.tlast !== exp_tlast[e] || beat.tdata !== exp_tdata[e]) begin
        string text = $sformatf("beat of %s differs:", describe(exp_tuser[e]));
        if (beat.tuser !== exp_tuser[e]) begin
          text = {text, $sformatf(" TUSER %010h expected %010h", beat.tuser, exp_tuser[e])};
        end
        if (beat.tkeep !== exp_tkeep[e]) begin
          text = {text, $sformatf(" TKEEP %016h expected %016h", beat.tkeep, exp_tkeep[e])};
        end
        if (beat.tlast !== exp_tlast[e]) begin
          text = {text, $sformatf(" TLAST %b expected %b", beat.tlast, exp_tlast[e])};
        end
        for (int l = 0; l < NUM_LAYERS; l++) begin
          if (beat.tdata[32*l+:32] !== exp_tdata[e][32*l+:32]) begin
            text = {
              text,
              $sformatf(
                  " layer %0d %08h expected %08h", l, beat.tdata[32*l+:32], exp_tdata[e][32*l+:32]
              )
            };
            break;
          end
        end
        error(text);

        // Size of the difference in output LSBs where the exponent agrees
        beats_differing++;
        if (beat.tuser !== exp_tuser[e]) tuser_differing++;
        if (beat.tuser[LTU_EXP_LSB+:8] === exp_tuser[e][LTU_EXP_LSB+:8]) begin
          for (int c = 0; c < 2 * NUM_LAYERS; c++) begin
            int seen = int'($signed(beat.tdata[16*c+:16]));
            int wanted = int'($signed(exp_tdata[e][16*c+:16]));
            int difference = seen > wanted ? seen - wanted : wanted - seen;
            if (difference > largest_difference) largest_difference = difference;
          end
        end
      end
    end
  endfunction

  // Latency of the live beats of a packet
  function void measure(int count);
    for (int i = 0; i < count; i++) begin
      esm_beat beat = current[i];
      longint end_cycle = symbol_end(beat.tuser);
      longint latency;
      longint offset;
      int k;
      if (end_cycle < 0) continue;
      latency = beat.cycle - end_cycle;

      // Report backlog beats only
      if (beat.tuser[LTU_BACKLOG_BIT]) begin
        if (backlog_symbol.num() == 0 || latency < backlog_min) backlog_min = latency;
        if (backlog_symbol.num() == 0 || latency > backlog_max) backlog_max = latency;
        backlog_symbol[symbol_key(beat.tuser)] = 1;
        continue;
      end
      k = SC_PER_PRB * int'(beat.tuser[LTU_PRB_LSB+:PRB_W]) +
          int'(beat.tuser[LTU_SC_LSB+:SC_IN_PRB_W]);
      offset = latency - RE_PERIOD * k;
      if (!latency_seen || latency > latency_max) latency_max = latency;
      if (!latency_seen || latency < latency_min) latency_min = latency;
      if (!latency_seen || offset > offset_max) offset_max = offset;
      if (!latency_seen || offset < offset_min) offset_min = offset;
      latency_seen = 1;
      symbol_latency[symbol_key(beat.tuser)] = latency;
      check_window(beat, offset);
    end
  endfunction

  // Deviation of a live beat from T_s + L_N + 2k against the model's window
  function void check_window(esm_beat beat, longint offset);
    int key = symbol_key(beat.tuser);
    int slot = cfg.slot_index(int'(beat.tuser[LTU_SLOT_LSB+:SLOT_W]));
    bit held = latency_held &&
        (reset_cycle < 0 || beat.cycle < reset_cycle || (kept_slot >= 0 && slot >= kept_slot));
    longint deviation;
    if (!window_latency.exists(key)) begin
      if (held) begin
        error($sformatf("live beat of %s without a latency window", describe(beat.tuser)));
      end
      return;
    end
    deviation = offset - window_latency[key];
    window_beats++;

    // Deviation by FFT size, through its L_N, of the beats held
    if (!size_held.exists(window_latency[key])) begin
      size_held[window_latency[key]] = 0;
      size_reported[window_latency[key]] = 0;
    end
    if (!held) begin
      size_reported[window_latency[key]]++;
    end else begin
      if (size_held[window_latency[key]] == 0 || deviation < size_low[window_latency[key]])
        size_low[window_latency[key]] = deviation;
      if (size_held[window_latency[key]] == 0 || deviation > size_high[window_latency[key]])
        size_high[window_latency[key]] = deviation;
      size_held[window_latency[key]]++;
    end
    if (!deviation_min.exists(key) || deviation < deviation_min[key]) deviation_min[key] = deviation;
    if (!deviation_max.exists(key) || deviation > deviation_max[key]) deviation_max[key] = deviation;
    if (deviation >= window_low[key] && deviation <= window_high[key]) return;
    window_outside++;
    if (held) begin
      error($sformatf(
            "beat of %s leaves %0d cycles from T_s + L_N + 2k (L_N %0d), outside %0d to %0d",
            describe(beat.tuser),
            deviation,
            window_latency[key],
            window_low[key],
            window_high[key]
            ));
    end
  endfunction

  // A packet ended with TLAST
  function void packet_end();
    esm_beat last = current[$];
    bit null_beat = last.tkeep === '0 &&
        (last.tuser[LTU_FLUSH_BIT] === 1'b1 || last.tuser[LTU_DROPPED_BIT] === 1'b1);
    int count = current.size() - int'(null_beat);
    esm_beat first = current[0];
    int id;
    packets_seen++;
    if (count == 0) begin
      error($sformatf("null beat outside a packet: %s", describe(last.tuser)));
      return;
    end
    id = match(first.tuser);
    if (id < 0) begin
      error($sformatf("unexpected packet of %0d beats: %s", current.size(), describe(first.tuser)));
      return;
    end
    compare(id, count);
    measure(count);
    if (null_beat) begin
      null_beats++;
      if (last.tdata !== '0) error("null beat with TDATA not zero");
      if (last.tuser[LTU_FLUSH_BIT] && last.tuser[LTU_DROPPED_BIT]) begin
        error("null beat with both the flush and the dropped flag");
      end
      if (packet_key(last.tuser) != packet_key(first.tuser)) begin
        error($sformatf(
              "null beat of %s closes a packet of %s", describe(last.tuser), describe(first.tuser)
              ));
      end
      if (count >= packet_beats[id]) error("null beat after a whole packet");
      if (last.tuser[LTU_DROPPED_BIT]) begin
        if (first.tuser[LTU_BACKLOG_BIT]) error("dropped null beat on a backlog packet");
        if (!drops_allowed) begin
          error($sformatf("live drop within the budget at %s", describe(last.tuser)));
        end
        $display("scoreboard: dropped null beat after %0d beats of %s", count, describe(first.tuser
                 ));
        close(id);
        cut_symbol(packet_symbol[id], 0);
      end else begin
        if (!flush_allowed) error($sformatf("flush null beat at %s", describe(last.tuser)));
        $display("scoreboard: flush null beat after %0d beats of %s", count, describe(first.tuser));
        close(id);
      end
    end else begin
      close(id);
    end
  endfunction

  // Start of a reset sequence, after which beats of earlier slots are not held to their window
  function void reset_started(longint cycle);
    if (reset_cycle >= 0) return;
    reset_cycle = cycle;
    if (latency_held) begin
      $display("scoreboard: reset from cycle %0d, later beats held only in the slots kept", cycle);
    end
  endfunction

  // Datapath or hard reset: end the open packet and forget the slots before keep_from_slot
  function void reset_marker(esm_beat marker);
    int discarded = 0;
    reset_started(marker.cycle);
    kept_slot = marker.keep_from_slot;
    if (current.size() > 0) begin
      int id = match(current[0].tuser);
      if (id < 0) begin
        error($sformatf("unexpected packet cut by the reset: %s", describe(current[0].tuser)));
      end else begin
        compare(id, current.size());
        close(id);
      end
      $display("scoreboard: packet cut by the reset after %0d beats", current.size());
      current.delete();
    end
    foreach (packet_first[id]) begin
      if (!packet_done[id] && packet_slot[id] < marker.keep_from_slot) begin
        close(id);
        discarded += packet_beats[id];
      end
    end
    reset_discarded += longint'(discarded);
    $display("scoreboard: reset in cycle %0d, %0d expected beats of earlier slots given up",
             marker.cycle, discarded);
  endfunction

  task run();
    forever begin
      esm_beat beat;
      beats.get(beat);
      if (beat.marker) begin
        reset_marker(beat);
        continue;
      end
      beats_seen++;
      last_beat_cycle = beat.cycle;
      if ($isunknown({beat.tdata, beat.tkeep, beat.tuser, beat.tlast})) begin
        error($sformatf("beat with unknown bits, TUSER %010h", beat.tuser));
      end
      current.push_back(beat);
      if (beat.tlast === 1'b1) begin
        packet_end();
        current.delete();
      end else if (current.size() > SC_PER_PRB) begin
        error($sformatf("no TLAST after %0d beats: %s", current.size(), describe(beat.tuser)));
        current.delete();
      end
    end
  endtask

  // Final account, returns the error count
  function int finish();
    int missing = 0;
    if (current.size() > 0)
      error($sformatf("packet without TLAST: %s", describe(current[0].tuser)));
    foreach (packet_first[id]) begin
      if (packet_done[id]) continue;
      if (drops_allowed) begin
        cut_symbol(packet_symbol[id], packet_backlog[id]);
      end else begin
        missing++;
        if (missing <= MAX_REPORTS) begin
          error($sformatf("packet never sent: %s", describe(exp_tuser[packet_first[id]])));
        end
      end
    end
    if (missing > 0) error($sformatf("%0d expected packets never sent", missing));
    if (beats_differing > 0) begin
      $display("scoreboard: %0d beats differ, %0d of them in TUSER", beats_differing,
               tuser_differing);
      $display("scoreboard: largest difference %0d LSB where the exponent agrees",
               largest_difference);
    end

    $display("scoreboard: %0d beats in %0d packets, %0d null beats", beats_seen, packets_seen,
             null_beats);
    $display("scoreboard: %0d live and %0d backlog symbols cut", live_cut.num(), backlog_cut.num());
    if (latency_seen) begin
      longint symbol_max = latency_min;
      longint symbol_min = latency_max;
      foreach (symbol_latency[key]) begin
        if (symbol_latency[key] > symbol_max) symbol_max = symbol_latency[key];
        if (symbol_latency[key] < symbol_min) symbol_min = symbol_latency[key];
      end
      $display("scoreboard: live RE latency from T_s: min %0d, max %0d cycles", latency_min,
               latency_max);
      $display(
          "scoreboard: last beat of %0d live symbols from T_s: min %0d, max %0d, spread %0d cycles",
          symbol_latency.num(), symbol_min, symbol_max, symbol_max - symbol_min);
      $display(
          "scoreboard: RE latency less its readout slot (2k): min %0d, max %0d, spread %0d cycles",
          offset_min, offset_max, offset_max - offset_min);
      if (latency_limit > 0 && latency_max > latency_limit) begin
        error($sformatf("latency %0d exceeds %0d cycles", latency_max, latency_limit));
      end
      if (spread_limit > 0 && offset_max - offset_min > spread_limit) begin
        error($sformatf(
              "latency spread %0d exceeds %0d cycles", offset_max - offset_min, spread_limit));
      end
    end else if (latency_limit > 0 || spread_limit > 0) begin
      error("no live beat to measure the latency on");
    end
    report_window();
    return errors;
  endfunction

  // Deviation from the latency windows over every live symbol
  function void report_window();
    longint low = 0;
    longint high = 0;
    longint window_from = 0;
    longint window_to = 0;
    bit first = 1;
    foreach (deviation_min[key]) begin
      if (first || deviation_min[key] < low) low = deviation_min[key];
      if (first || deviation_max[key] > high) high = deviation_max[key];
      if (first || window_low[key] < window_from) window_from = window_low[key];
      if (first || window_high[key] > window_to) window_to = window_high[key];
      first = 0;
    end
    if (backlog_symbol.num() > 0) begin
      $display("scoreboard: backlog RE latency from T_s over %0d backlog symbols: min %0d, max %0d cycles, not held",
               backlog_symbol.num(), backlog_min, backlog_max);
    end
    if (first) begin
      $display("scoreboard: no live beat measured against a latency window");
      return;
    end

    // Deviation by FFT size
    foreach (size_held[latency]) begin
      if (size_held[latency] > 0) begin
        $display("scoreboard: L_N %0d, %0d live beats held: deviation min %0d, max %0d cycles, %0d reported only",
                 latency, size_held[latency], size_low[latency], size_high[latency],
                 size_reported[latency]);
      end else begin
        $display("scoreboard: L_N %0d, no live beat held, %0d reported only", latency,
                 size_reported[latency]);
      end
    end
    $display(
        "scoreboard: RE latency less T_s + L_N + 2k over %0d live symbols: min %0d, max %0d cycles, window %0d to %0d",
        deviation_min.num(), low, high, window_from, window_to);
    $display("scoreboard: %0d of %0d live beats outside the window, %s", window_outside,
             window_beats,
             !latency_held ? "not held to it" :
             reset_cycle >= 0 ? "checked before the reset and in the slots kept" : "checked");
  endfunction

  // STATUS bit of a counter name
  static function int status_bit(string name);
    if (name.len() > 9 && name.substr(0, 8) == "MISALIGN_") return 0;
    if (name.len() > 4 && name.substr(0, 3) == "SAT_") return 1;
    if (name.len() > 14 && name.substr(0, 13) == "RESET_DISCARD_") return 2;
    case (name)
      "STROBE_ERR": return 3;
      "TAG_ERR": return 4;
      "INCOMPLETE": return 5;
      "FLOOR": return 6;
      "LIVE_DROP": return 7;
      "NO_FACTOR": return 8;
      "BACKLOG_DISCARD": return 9;
      "OUT_SAT": return 10;
      "SINR_DROP": return 11;
      "EXPORT_ABORT": return 12;
      "EXPORT_ERR": return 13;
      "CAL_DONE": return 14;
      default: return -1;
    endcase
  endfunction

  // Sum of the counters read, per STATUS bit
  longint status_count[16];
  // Counter values read, by name
  longint counter_read[string];
  // Counters that the testbench predicts itself
  bit own_counter[string];
  // Counters that a reset test still compares exactly, because the model predicts them in full
  bit exact_counter[string];

  // Read every counter of expected_counters.txt and compare it with the model. After a
  // reset in mid-traffic (exact clear) the model's value is an upper bound, and the
  // MISALIGN and RESET_DISCARD counters are left to the reset test.
  task check_counters(esm_axil_host host, bit exact);
    string path = {cfg.dir, "/expected_counters.txt"};
    int fd = $fopen(path, "r");
    string line;
    int number = 0;
    int compared = 0;
    foreach (status_count[i]) status_count[i] = 0;
    if (fd == 0) begin
      error($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      bit [31:0] address;
      bit [31:0] expected;
      string name;
      logic [31:0] value;
      longint low;
      longint high;
      int bit_index;
      number++;
      if ($sscanf(line, "%h %h %s", address, expected, name) != 3) begin
        error($sformatf("%s:%0d: unparsed line", path, number));
        continue;
      end
      bit_index = status_bit(name);
      if (bit_index < 0) begin
        error($sformatf("%s:%0d: unknown counter %s", path, number, name));
        continue;
      end
      host.read_ok(address[19:0], value);
      counter_read[name] = longint'(value);
      status_count[bit_index] += longint'(value);
      if (own_counter.exists(name)) continue;
      if (!exact && !exact_counter.exists(name)) begin
        if (bit_index inside {0, 2}) continue;
        compared++;
        if (longint'(value) > longint'(expected)) begin
          error($sformatf(
                "counter %s reads %0d, more than the %0d of a run without the reset",
                name,
                value,
                expected
                ));
        end
        continue;
      end

      // Drops under a long hold-off are counted from what the stream showed
      low  = longint'(expected);
      high = longint'(expected);
      if (drops_allowed && name == "LIVE_DROP") begin
        low  = longint'(live_cut.num());
        high = longint'(live_cut.num());
      end
      if (drops_allowed && name == "BACKLOG_DISCARD")
        high = longint'(expected) + longint'(backlog_cut.num());
      compared++;
      if (longint'(value) < low || longint'(value) > high) begin
        if (low == high) error($sformatf("counter %s reads %0d, expected %0d", name, value, low));
        else error($sformatf("counter %s reads %0d, expected %0d to %0d", name, value, low, high));
      end else if (value != 0) begin
        $display("scoreboard: counter %s = %0d as expected", name, value);
      end
    end
    $fclose(fd);
    foreach (exact_counter[name]) begin
      if (!counter_read.exists(name)) error($sformatf("no counter %s to compare exactly", name));
    end
    if (exact) $display("scoreboard: %0d counters compared", compared);
    else $display("scoreboard: %0d counters read, %0d bounded by the model", number, compared);
  endtask
endclass
