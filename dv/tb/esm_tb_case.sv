// Case layout written by the model

class esm_case;
  string dir;
  int fft_size;
  longint cadence;
  longint slot_start_delay;
  longint lines_per_port;
  longint readout_offset;
  int slot_number[$];
  longint first_line[$];
  longint strobe_cycle[$];
  // Per slot: FFT size and cadence played, a register list for the slot, commit outcome
  int slot_fft_size[$];
  longint slot_cadence[$];
  bit slot_regs[$];
  longint commit_code[$];
  longint commit_fails[$];
  longint port_skew[NUM_SLICES];
  // Strobes that the design must ignore, in cycles after the first strobe
  longint early_strobe[$];
  // Indexed by slot * SYM_PER_SLOT + symbol, from the nominal first sample of slot 0
  longint last_sample[$];
  bit order_exact;

  // Read stimulus.json and summary.json of the case folder
  function bit load(string folder);
    string text;
    string summary;
    longint value;
    longint values[$];
    int pos;
    int stop;

    dir = folder;
    if (!read_text({dir, "/stimulus.json"}, text)) begin
      $display("case: cannot read %s/stimulus.json", dir);
      return 0;
    end
    if (!json_int(text, "fft_size", value)) return bad_field("fft_size");
    fft_size = int'(value);
    if (!json_int(text, "cadence", value)) return bad_field("cadence");
    cadence = value;
    if (!json_int(text, "slot_start_delay", value)) return bad_field("slot_start_delay");
    slot_start_delay = value;
    if (!json_int(text, "lines_per_port", value)) return bad_field("lines_per_port");
    lines_per_port = value;

    // Slots, one object each
    pos = find(text, "\"slots\"");
    if (pos < 0) return bad_field("slots");
    pos  = find(text, "[", pos);
    stop = closing(text, pos);
    slot_number.delete();
    first_line.delete();
    strobe_cycle.delete();
    slot_fft_size.delete();
    slot_cadence.delete();
    slot_regs.delete();
    commit_code.delete();
    commit_fails.delete();
    forever begin
      int object = find(text, "{", pos);
      int object_end;
      string item;
      if (object < 0 || object > stop) break;
      object_end = closing(text, object);
      item = text.substr(object, object_end);
      if (!json_int(item, "number", value)) return bad_field("slots.number");
      slot_number.push_back(int'(value));
      if (!json_int(item, "first_line", value)) return bad_field("slots.first_line");
      first_line.push_back(value);
      if (!json_int(item, "strobe_cycle", value)) return bad_field("slots.strobe_cycle");
      strobe_cycle.push_back(value);

      // Slots of one descriptor leave these out
      slot_fft_size.push_back(json_int(item, "fft_size", value) ? int'(value) : fft_size);
      slot_cadence.push_back(json_int(item, "cadence", value) ? value : cadence);
      slot_regs.push_back(json_int(item, "regs", value) ? value != 0 : 1'b0);
      commit_code.push_back(json_int(item, "commit_code", value) ? value : 0);
      commit_fails.push_back(json_int(item, "commit_fails", value) ? value : 0);
      pos = object_end + 1;
    end
    if (slot_number.size() == 0) return bad_field("slots");

    // Port skew as key and value pairs
    foreach (port_skew[p]) port_skew[p] = 0;
    if (!json_ints(text, "port_skew", values)) return bad_field("port_skew");
    for (int i = 0; i + 1 < values.size(); i += 2) begin
      if (values[i] < 0 || values[i] >= longint'(NUM_SLICES)) return bad_field("port_skew");
      port_skew[int'(values[i])] = values[i+1];
    end

    // Early strobes are optional
    void'(json_ints(text, "early_strobes", early_strobe));

    if (!json_ints(text, "symbol_last_sample_cycle", last_sample)) begin
      return bad_field("symbol_last_sample_cycle");
    end
    if (last_sample.size() != SYM_PER_SLOT * slot_number.size()) begin
      return bad_field("symbol_last_sample_cycle");
    end

    // Longest readout offset of the slots
    readout_offset = 0;
    foreach (slot_fft_size[i]) begin
      longint offset;
      case (slot_fft_size[i])
        1024: offset = longint'(READOUT_OFFSET_1024);
        2048: offset = longint'(READOUT_OFFSET_2048);
        4096: offset = longint'(READOUT_OFFSET_4096);
        default: return bad_field("fft_size");
      endcase
      if (offset > readout_offset) readout_offset = offset;
    end

    // Interleaving of live and backlog packets
    order_exact = 0;
    if (read_text({dir, "/summary.json"}, summary)) begin
      pos = find(summary, "\"order_exact\"");
      order_exact = pos >= 0 && find(summary, "true", pos) == find(summary, ":", pos) + 2;
    end

    $display("case: %s, %0d points, cadence %0d, %0d slot(s), %0d lines per port", dir, fft_size,
             cadence, slot_number.size(), lines_per_port);
    foreach (port_skew[p]) begin
      if (port_skew[p] != 0) $display("case: port %0d skew %0d cycles", p, port_skew[p]);
    end
    foreach (early_strobe[i]) begin
      $display("case: early strobe %0d cycles after the first strobe", early_strobe[i]);
    end
    foreach (slot_number[i]) begin
      if (slot_fft_size[i] != fft_size || slot_cadence[i] != cadence || slot_regs[i]) begin
        $display("case: slot %0d plays %0d points at cadence %0d%s", slot_number[i],
                 slot_fft_size[i], slot_cadence[i], slot_regs[i] ? $sformatf(
                 ", its descriptor committed in the slot before, expected code %0d",
                 commit_code[i]) : "");
      end
    end
    return 1;
  endfunction

  // Slots after the first that bring their own register list
  function bit later_descriptors();
    foreach (slot_regs[i]) if (slot_regs[i]) return 1;
    return 0;
  endfunction

  // Bank swaps expected by the end: the first commit and every later accepted one
  function int expected_swaps();
    int swaps = 1;
    foreach (slot_regs[i]) if (slot_regs[i] && commit_code[i] == 0) swaps++;
    return swaps;
  endfunction

  function bit bad_field(string name);
    $display("case: %s/stimulus.json has no usable field %s", dir, name);
    return 0;
  endfunction

  // Slot index of a slot number, or -1
  function int slot_index(int number);
    foreach (slot_number[i]) if (slot_number[i] == number) return i;
    return -1;
  endfunction

  // Cycles of the longest symbol
  function longint symbol_cycles();
    longint longest = 0;
    for (int s = 0; s < last_sample.size(); s++) begin
      longint start = (s == 0) ? -cadence : last_sample[s-1];
      if (last_sample[s] - start > longest) longest = last_sample[s] - start;
    end
    return longest;
  endfunction
endclass
