// Export image check

class esm_export_check;
  string dir;
  virtual esm_sys_if sys;

  // Expected image, one 32-byte beat per address
  bit [255:0] exp_data[longint];

  // Export registers of the case's register list
  bit have_regs;
  longint base;
  longint size;
  longint exp_base;
  longint regions = 1;

  // Rules of this run
  bit extra_ok;
  int errors;
  int reports;

  function new(string dir, virtual esm_sys_if sys);
    this.dir = dir;
    this.sys = sys;
  endfunction

  function void error(string text);
    errors++;
    if (reports < 4 * MAX_REPORTS) begin
      $display("export: ERROR cycle %0d: %s", sys.cycle, text);
      reports++;
    end
  endfunction

  // Read expected_export.txt and the export registers of regs.txt
  function bit load(string path);
    int fd = $fopen(path, "r");
    string line;
    int number = 0;
    int seen = 0;
    if (fd == 0) begin
      $display("export: cannot open %s", path);
      return 0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      bit [ 31:0] address;
      bit [255:0] data;
      number++;
      if ($sscanf(line, "%h %h", address, data) != 2 || address[4:0] != 0) begin
        $display("export: %s:%0d: unparsed line", path, number);
        $fclose(fd);
        return 0;
      end
      exp_data[longint'(address)] = data;
    end
    $fclose(fd);

    fd = $fopen({dir, "/regs.txt"}, "r");
    if (fd == 0) begin
      $display("export: cannot open %s/regs.txt", dir);
      return 0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      bit [31:0] address;
      bit [31:0] data;
      if ($sscanf(line, "%h %h", address, data) != 2) continue;
      case (address[19:0])
        esm_tb_map_pkg::REG_EXPORT_BASE: begin
          base = longint'(32'(data & esm_tb_map_pkg::REG_EXPORT_BASE_MASK));
          seen++;
        end
        esm_tb_map_pkg::REG_EXPORT_SIZE: begin
          size = longint'(32'(data & esm_tb_map_pkg::REG_EXPORT_SIZE_MASK));
          seen++;
        end
        esm_tb_map_pkg::REG_EXPORT_EXP_BASE: begin
          exp_base = longint'(32'(data & esm_tb_map_pkg::REG_EXPORT_EXP_BASE_MASK));
          seen++;
        end
        esm_tb_map_pkg::REG_EXPORT_CTRL: begin
          regions = longint'(data[esm_tb_map_pkg::REG_EXPORT_REGIONS_LSB+:
                                  esm_tb_map_pkg::REG_EXPORT_REGIONS_W]);
          if (regions == 0) regions = 1;
        end
        default: ;
      endcase
    end
    $fclose(fd);
    have_regs = seen == 3 && size > 0;
    $display(
        "export: %0d expected beats; ring at %08h, %0d regions of %0d records, entries at %08h%s",
        exp_data.num(), base, regions, size, exp_base,
        have_regs ? "" : " (incomplete in regs.txt)");
    return 1;
  endfunction

  // One beat of the memory: data and whether all 32 bytes were written
  static function bit read_beat(esm_axi_mem memory, longint address, output bit [255:0] data);
    data = '0;
    for (int b = 0; b < 32; b++) begin
      if (!memory.memory.exists(address + longint'(b))) return 0;
      data[8*b+:8] = memory.memory[address+longint'(b)];
    end
    return 1;
  endfunction

  // Every expected beat written
  function bit done(esm_axi_mem memory);
    if (memory.written_beat.num() < exp_data.num()) return 0;
    foreach (exp_data[address]) if (!memory.written_beat.exists(address)) return 0;
    return 1;
  endfunction

  static function string first_difference(bit [255:0] seen, bit [255:0] wanted);
    for (int w = 0; w < 8; w++) begin
      if (seen[32*w+:32] != wanted[32*w+:32]) begin
        return $sformatf("word %0d %08h expected %08h", w, seen[32*w+:32], wanted[32*w+:32]);
      end
    end
    return "no difference";
  endfunction

  // The whole image against the model: every expected beat equal, nothing else written
  function void compare_exact(esm_axi_mem memory);
    int missing = 0;
    int differing = 0;
    int extra = 0;
    foreach (exp_data[address]) begin
      bit [255:0] data;
      if (!read_beat(memory, address, data)) begin
        missing++;
        if (missing <= MAX_REPORTS) error($sformatf("beat at %08h not written whole", address));
      end else if (data != exp_data[address]) begin
        differing++;
        if (differing <= MAX_REPORTS) begin
          error($sformatf(
                "beat at %08h differs: %s", address, first_difference(data, exp_data[address])));
        end
      end
    end
    foreach (memory.written_beat[address]) begin
      if (exp_data.exists(address)) continue;
      extra++;
      if (!extra_ok && extra <= MAX_REPORTS) begin
        error($sformatf("beat at %08h written, and the model writes nothing there", address));
      end
    end
    if (missing > 0) error($sformatf("%0d expected beats not written", missing));
    if (differing > 0) error($sformatf("%0d beats differ from the model", differing));
    if (extra > 0 && !extra_ok)
      error($sformatf("%0d beats written outside the model's image", extra));
    $display("export: image compared, %0d expected beats, %0d missing, %0d differ, %0d outside%s",
             exp_data.num(), missing, differing, extra, extra_ok ? " (allowed)" : "");
  endfunction

  // Region, PRB, slot and occasion of an exponent entry address, -1 outside the entries
  function longint entry_index(longint address);
    if (address < exp_base || address >= exp_base + 32 * size * regions) return -1;
    return (address - exp_base) / 32;
  endfunction

  static function int occasion_key(bit [255:0] entry, longint prb);
    return int'({
      entry[esm_tb_map_pkg::EXP_ENTRY_SLOT_LSB+:10],
      entry[esm_tb_map_pkg::EXP_ENTRY_OCC_LSB],
      9'(prb)
    });
  endfunction

  // After a reset the ring may start again elsewhere: each exponent entry written names its
  // occasion and PRB, and the entry and its record must equal the model's entry and record of
  // that occasion and PRB. Every occasion of the slots from keep_slot on must be written.
  function void compare_relocated(esm_axi_mem memory, esm_case cfg, int keep_slot);
    longint expected_region[int];
    bit [255:0] expected_entry[int];
    bit found[int];
    int entries = 0;
    int records = 0;
    int stray = 0;
    if (!have_regs) begin
      error("the register list does not set EXPORT_BASE, EXPORT_SIZE and EXPORT_EXP_BASE");
      return;
    end

    // Model entries by occasion and PRB
    foreach (exp_data[address]) begin
      longint index = entry_index(address);
      int key;
      if (index < 0) continue;
      key = occasion_key(exp_data[address], index % size);
      expected_region[key] = index / size;
      expected_entry[key] = exp_data[address];
    end

    foreach (memory.written_beat[address]) begin
      longint index = entry_index(address);
      bit [255:0] entry;
      bit [255:0] mask = '0;
      int key;
      longint region;
      longint prb;
      if (index < 0) begin
        if (address < base || address >= base + 4096 * size * regions) begin
          stray++;
          if (!extra_ok && stray <= MAX_REPORTS)
            error($sformatf("beat at %08h outside the ring", address));
        end
        continue;
      end
      entries++;
      region = index / size;
      prb = index % size;
      if (!read_beat(memory, address, entry)) begin
        error($sformatf("exponent entry at %08h not written whole", address));
        continue;
      end
      key = occasion_key(entry, prb);
      if (!expected_region.exists(key)) begin
        error($sformatf(
              "exponent entry at %08h names slot %0d occasion %0d PRB %0d, not in the model",
              address,
              entry[esm_tb_map_pkg::EXP_ENTRY_SLOT_LSB+:10],
              entry[esm_tb_map_pkg::EXP_ENTRY_OCC_LSB],
              prb
              ));
        continue;
      end
      found[key] = 1;

      // Exponents, slot, occasion and calibration flag; the bank and the sequence number follow
      // the resets
      mask[127:0] = '1;
      mask[esm_tb_map_pkg::EXP_ENTRY_SLOT_LSB+:10] = '1;
      mask[esm_tb_map_pkg::EXP_ENTRY_OCC_LSB] = 1'b1;
      mask[esm_tb_map_pkg::EXP_ENTRY_CAL_BIT] = 1'b1;
      if ((entry & mask) != (expected_entry[key] & mask)) begin
        error($sformatf(
              "exponent entry at %08h differs from the model's: %s",
              address,
              first_difference(
                  entry & mask, expected_entry[key] & mask
              )
              ));
      end

      // Record of the PRB against the model's record of the same occasion
      for (int i = 0; i < esm_tb_map_pkg::EXP_PRB_BEATS; i++) begin
        longint seen_at = base + 4096 * (size * region + prb) + 32 * i;
        longint model_at = base + 4096 * (size * expected_region[key] + prb) + 32 * i;
        bit [255:0] data;
        if (!exp_data.exists(model_at)) begin
          error($sformatf("the model has no beat at %08h", model_at));
          break;
        end
        if (!read_beat(memory, seen_at, data) || data != exp_data[model_at]) begin
          error($sformatf("record beat at %08h differs from the model's at %08h", seen_at, model_at
                ));
          break;
        end
      end
      records++;
    end

    // Occasions of the slots after the reset
    foreach (expected_region[key]) begin
      int slot = cfg.slot_index(key >> 10);
      if (slot < keep_slot || found.exists(key)) continue;
      error($sformatf(
            "slot %0d occasion %0d PRB %0d not exported after the reset",
            key >> 10,
            (key >> 9) & 1,
            key & 511
            ));
    end
    $display("export: %0d exponent entries and %0d records compared, %0d beats outside the ring",
             entries, records, stray);
  endfunction
endclass
