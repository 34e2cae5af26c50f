// Register checks of the build options

class esm_option_checks;
  virtual esm_sys_if sys;
  esm_axil_host host;
  int errors;

  function new(virtual esm_sys_if sys, esm_axil_host host);
    this.sys  = sys;
    this.host = host;
  endfunction

  function void error(string text);
    $display("options: ERROR cycle %0d: %s", sys.cycle, text);
    errors++;
  endfunction

  // Do every read of expected_reads.txt and compare it with the model. STATUS bits under
  // status_mask are left out, because the testbench predicts their counters itself.
  task check_reads(string path, bit [31:0] status_mask);
    int fd = $fopen(path, "r");
    string line;
    int number = 0;
    int compared = 0;
    if (fd == 0) begin
      error($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      bit    [31:0] address;
      bit    [31:0] expected;
      string        name;
      logic  [31:0] data;
      logic  [ 1:0] resp;
      number++;
      if ($sscanf(line, "%h %h %s", address, expected, name) != 3) begin
        error($sformatf("%s:%0d: unparsed line", path, number));
        continue;
      end
      host.read(address[19:0], data, resp);
      compared++;
      if (resp !== 2'b00) begin
        error($sformatf("read of %s at %05h returned %b", name, address[19:0], resp));
      end else if (name == "STATUS" ? (data & ~status_mask) !== (expected & ~status_mask) :
                   data !== expected) begin
        error($sformatf("%s at %05h reads %08h, expected %08h", name, address[19:0], data, expected
              ));
      end
    end
    $fclose(fd);
    if (compared == 0) error($sformatf("%s holds no read", path));
    $display("options: %0d reads of %s compared", compared, path);
  endtask

  // Read a counter that the testbench predicts itself, and add it to its STATUS bit
  task check_counter(esm_scoreboard board, string name, bit [19:0] address, int status_bit,
                     longint expected);
    logic [31:0] value;
    host.read_ok(address, value);
    if (!board.counter_read.exists(name)) board.status_count[status_bit] += longint'(value);
    if (longint'(value) != expected) begin
      error($sformatf("counter %s reads %0d, expected %0d", name, value, expected));
    end else begin
      $display("options: counter %s = %0d as expected", name, value);
    end
  endtask

  // Read a register that must read as zero
  task expect_zero(bit [19:0] address, string name);
    logic [31:0] data;
    logic [ 1:0] resp;
    host.read(address, data, resp);
    if (resp !== 2'b00 || data !== 32'h0) begin
      error($sformatf(
            "%s at %05h reads %08h with response %b, expected zero and OKAY",
            name,
            address,
            data,
            resp
            ));
    end
  endtask

  // Base build: option registers take writes with OKAY and no effect and read as zero. The
  // registers of the interface document's control table are always checked, and with every
  // set also the export geometry, the calibration window and the option counters.
  task check_base_registers(bit every);
    bit [19:0] writable[$] = '{
        esm_tb_map_pkg::REG_CAL_CTRL,
        esm_tb_map_pkg::REG_CAL_EVENTS,
        esm_tb_map_pkg::REG_EXPORT_CTRL,
        esm_tb_map_pkg::REG_EXPORT_BASE
    };
    string writable_names[$] = '{"CAL_CTRL", "CAL_EVENTS", "EXPORT_CTRL", "EXPORT_BASE"};
    bit [19:0] readable[$];
    string readable_names[$];
    if (every) begin
      writable.push_back(esm_tb_map_pkg::REG_EXPORT_SIZE);
      writable_names.push_back("EXPORT_SIZE");
      writable.push_back(esm_tb_map_pkg::REG_EXPORT_EXP_BASE);
      writable_names.push_back("EXPORT_EXP_BASE");
      readable = '{
          esm_tb_map_pkg::REG_EXPORT_POS,
          esm_tb_map_pkg::REG_CAL_STATUS,
          esm_tb_map_pkg::REG_CAL_FLAGGED0,
          esm_tb_map_pkg::REG_CAL_FLAGGED1,
          esm_tb_map_pkg::REG_CAL_SATURATED0,
          esm_tb_map_pkg::REG_CAL_SATURATED1,
          esm_tb_map_pkg::REG_CAL_COR_BASE,
          esm_tb_map_pkg::REG_CAL_COR_BASE + 20'h4,
          esm_tb_map_pkg::REG_CNT_SINR_DROP,
          esm_tb_map_pkg::REG_CNT_EXPORT_ABORT,
          esm_tb_map_pkg::REG_CNT_EXPORT_ERR,
          esm_tb_map_pkg::REG_CNT_CAL_DONE,
          esm_tb_map_pkg::REG_CNT_CAL_SKIP,
          esm_tb_map_pkg::REG_CNT_CAL_SAT
      };
      readable_names = '{
          "EXPORT_POS",
          "CAL_STATUS",
          "CAL_FLAGGED0",
          "CAL_FLAGGED1",
          "CAL_SATURATED0",
          "CAL_SATURATED1",
          "CAL_COR_I_0",
          "CAL_COR_Q_0",
          "CNT_SINR_DROP",
          "CNT_EXPORT_ABORT",
          "CNT_EXPORT_ERR",
          "CNT_CAL_DONE",
          "CNT_CAL_SKIP",
          "CNT_CAL_SAT"
      };
    end
    foreach (writable[i]) begin
      logic [1:0] resp;
      host.write(writable[i], 32'hFFFF_FFFF, resp);
      if (resp !== 2'b00) error($sformatf("write of %s returned %b", writable_names[i], resp));
      expect_zero(writable[i], writable_names[i]);
    end
    foreach (readable[i]) expect_zero(readable[i], readable_names[i]);
    $display("options: base build, %0d option registers written and %0d read as zero",
             writable.size(), writable.size() + readable.size());
  endtask
endclass

// CAL_STATUS polled back to back around the end of each calibration run
class esm_cal_poll;
  virtual esm_sys_if sys;
  esm_axil_host host;
  int errors;

  // Runs to follow and the last run symbol of the set-up CAL_CTRL
  int runs_wanted;
  int last_symbol = -1;

  // Answers must come this close while a run ends or its solve is due, because a wider spacing
  // could hide the 64-cycle readback of one subband
  longint gap_limit = 64;

  // Polling ends this many cycles after the last solve ended
  longint tail = 256;

  bit stop;
  bit finished;
  int reads;
  int runs_seen;
  int solves_seen;
  longint widest_gap;

  localparam int POSITION_LSB = esm_tb_map_pkg::REG_CAL_RUN_SYMBOL_LSB;
  localparam int POSITION_W = esm_tb_map_pkg::REG_CAL_RUN_SYMBOL_W;
  localparam int BUSY_BIT = esm_tb_map_pkg::REG_CAL_BUSY_BIT;

  // Reports of a solve, which change only when a solve ends
  localparam bit [31:0] REPORT_BITS =
      ((32'(1) << esm_tb_map_pkg::REG_CAL_EXCLUDED_W) - 1) << esm_tb_map_pkg::REG_CAL_EXCLUDED_LSB |
      32'(1) << esm_tb_map_pkg::REG_CAL_BUFFER_BIT |
      32'(1) << esm_tb_map_pkg::REG_CAL_SOLVED_ANY_BIT |
      32'(1) << esm_tb_map_pkg::REG_CAL_NO_ANCHOR_BIT |
      32'(1) << esm_tb_map_pkg::REG_CAL_SILENT_REF_BIT;

  function new(virtual esm_sys_if sys, esm_axil_host host, int runs_wanted);
    this.sys = sys;
    this.host = host;
    this.runs_wanted = runs_wanted;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("options: ERROR cycle %0d: %s", sys.cycle, text);
  endfunction

  // Take GROUPS from the set-up write of CAL_CTRL in regs.txt. A case with cal_ctrl.txt is
  // refused, because its writes can change the last run symbol under the poll.
  function bit load(string case_dir);
    int fd;
    string line;
    bit [31:0] address;
    bit [31:0] value;
    int groups = -1;
    fd = $fopen({case_dir, "/cal_ctrl.txt"}, "r");
    if (fd != 0) begin
      $fclose(fd);
      $display("options: the CAL_STATUS poll takes no case with cal_ctrl.txt");
      return 0;
    end
    fd = $fopen({case_dir, "/regs.txt"}, "r");
    if (fd == 0) return 0;
    while ($fgets(line, fd) > 0) begin
      if ($sscanf(line, "%h %h", address, value) != 2) continue;
      if (address[19:0] == esm_tb_map_pkg::REG_CAL_CTRL &&
          value[esm_tb_map_pkg::REG_CAL_ENABLE_BIT]) begin
        groups = int'(value[esm_tb_map_pkg::REG_CAL_GROUPS_LSB+:esm_tb_map_pkg::REG_CAL_GROUPS_W]);
      end
    end
    $fclose(fd);
    if (groups < 0) begin
      $display("options: regs.txt enables no calibration, nothing to poll");
      return 0;
    end
    if (groups == 0 || groups > 16) groups = 16;
    last_symbol = 4 * groups - 1;
    $display("options: CAL_STATUS polled for %0d runs of %0d groups, last run symbol %0d",
             runs_wanted, groups, last_symbol);
    return 1;
  endfunction

  // BUSY must be low until RUN_SYMBOL leaves the last run symbol, high from that read until a
  // read shows the solve's reports changed, and low again from that read on. Every read is one
  // snapshot of the register, so BUSY is always judged against the position and the reports of
  // its own cycle.
  task run();
    logic [31:0] data;
    logic [1:0] resp;
    bit [31:0] report;
    bit [31:0] report_before = 0;
    bit [31:0] report_at_end = 0;
    int position;
    int position_before = -1;
    bit busy;
    bit pending = 0;
    longint answered;
    longint answered_before = -1;
    longint gap;
    longint end_by;
    longint high_first;
    longint high_last;
    int high_reads;
    longint low_first;
    longint low_last;
    int low_reads;
    longint quiet_from = -1;

    while (!stop) begin
      // Let a waiting read of another thread go first
      if (host.reads_waiting > 0) @(negedge sys.clk);
      host.read_now(esm_tb_map_pkg::REG_CAL_STATUS, data, resp);
      answered = longint'(sys.cycle);
      reads++;
      if (resp !== 2'b00) begin
        error($sformatf("CAL_STATUS read answered %b", resp));
        continue;
      end
      position = int'(data[POSITION_LSB+:POSITION_W]);
      busy = data[BUSY_BIT];
      report = data & REPORT_BITS;
      if (reads == 1) begin
        report_before = report;
        $display("options: first CAL_STATUS poll answered in cycle %0d, %08h", answered, data);
      end

      // Spacing of the answers around a run end
      gap = answered - answered_before;
      if ((pending || position_before == last_symbol) && answered_before >= 0) begin
        if (gap > widest_gap) widest_gap = gap;
        if (gap > gap_limit) begin
          error($sformatf("CAL_STATUS answers in cycles %0d and %0d, more than %0d apart",
                          answered_before, answered, gap_limit));
        end
      end

      // Idle: no completed run and no solve
      if (!pending && position_before == last_symbol && position != last_symbol) begin
        runs_seen++;
        pending = 1;
        report_at_end = report_before;
        end_by = answered;
        high_reads = 0;
        low_reads = 0;
        $display("options: run %0d ended between cycles %0d and %0d, RUN_SYMBOL %0d to %0d",
                 runs_seen, answered_before, answered, position_before, position);
        if (position != 0) begin
          error($sformatf("RUN_SYMBOL went from %0d to %0d", position_before, position));
        end
      end else if (!pending) begin
        if (busy) error($sformatf("BUSY high with no completed run, CAL_STATUS %08h", data));
        if (report != report_before) begin
          error($sformatf("solve reports changed from %08h to %08h with no completed run",
                          report_before, report));
        end
      end

      // Completed run waiting, or its solve running
      if (pending && report == report_at_end) begin
        if (busy) begin
          if (high_reads == 0) high_first = answered;
          high_last = answered;
          high_reads++;
        end else begin
          if (low_reads == 0) low_first = answered;
          low_last = answered;
          low_reads++;
          error($sformatf("BUSY low %0d cycles after the run end, before the solve end, %08h",
                          answered - end_by, data));
        end
      end else if (pending) begin
        solves_seen++;
        pending = 0;
        $display("options: solve %0d ended between cycles %0d and %0d, reports %08h to %08h",
                 solves_seen, answered_before, answered, report_at_end, report);
        if (high_reads == 0) begin
          error($sformatf("BUSY never high from the run end in cycle %0d to the solve end",
                          end_by));
        end else begin
          $display("options: BUSY high in %0d reads from cycle %0d to %0d, BUSY %0d in cycle %0d",
                   high_reads, high_first, high_last, busy, answered);
        end
        if (low_reads > 0) begin
          $display("options: BUSY low in %0d reads from cycle %0d to %0d before the solve end",
                   low_reads, low_first, low_last);
        end
        if (busy) error($sformatf("BUSY high in the read that shows the solve ended, %08h", data));
        if (solves_seen == runs_wanted) quiet_from = answered;
      end

      report_before = report;
      position_before = position;
      answered_before = answered;
      if (quiet_from >= 0 && answered - quiet_from >= tail) break;
    end
    $display("options: CAL_STATUS poll ended in cycle %0d, %0d reads, %0d run ends, %0d solve ends",
             sys.cycle, reads, runs_seen, solves_seen);
    if (errors > MAX_REPORTS) $display("options: %0d poll errors, %0d shown", errors, MAX_REPORTS);
    finished = 1;
  endtask
endclass
