// SINR stream, export master and option registers of the top testbench

class esm_option_env;
  virtual esm_sys_if sys;
  virtual esm_axi_if axi;
  virtual esm_sinr_if sinr;
  esm_case cfg;
  esm_scoreboard board;
  esm_radio radio;
  esm_axil_host host;
  esm_axi_mem memory;
  esm_sinr_sink sinr_sink;
  esm_sinr_board sinr_board;
  esm_export_check export_check;
  esm_option_checks checks;
  esm_cal_poll cal_poll;
  mailbox #(esm_beat) sinr_beats;

  // Options of the build
  bit opt_sinr;
  bit opt_cal;
  bit opt_export;

  // Settings from plusargs
  string case_dir;
  string test;
  string expect_list;
  string reset_at = "layer";
  longint sinr_reset_beat = -1;
  longint option_wait = 30000;

  // What this run compares
  bit check_sinr;
  bit check_export;
  bit check_reads;
  int errors;

  // Export master at the datapath reset request
  local longint bursts_at_request;
  local int open_at_request;
  local longint empty_at_request;

  function new(virtual esm_sys_if sys, virtual esm_axi_if axi, virtual esm_sinr_if sinr,
               bit opt_sinr, bit opt_cal, bit opt_export);
    this.sys = sys;
    this.axi = axi;
    this.sinr = sinr;
    this.opt_sinr = opt_sinr;
    this.opt_cal = opt_cal;
    this.opt_export = opt_export;
    sinr_beats = new();
  endfunction

  function void fail(string text);
    $display("options: ERROR cycle %0d: %s", sys.cycle, text);
    errors++;
  endfunction

  // SINR sink with its own random sequence and the backpressure of +sinr_backpressure
  function bit make_sink(int unsigned seed);
    esm_rng sinr_rng = new(seed + 7919);
    string  setting = "none";
    void'($value$plusargs("sinr_backpressure=%s", setting));
    sinr_sink = new(sinr, sys, sinr_rng, sinr_beats);
    if (!sinr_sink.configure(setting)) begin
      $display("options: unknown +sinr_backpressure=%s", setting);
      return 0;
    end
    return 1;
  endfunction

  static function bit file_exists(string path);
    int fd = $fopen(path, "r");
    if (fd == 0) return 0;
    $fclose(fd);
    return 1;
  endfunction

  function bit expected(string item);
    return find({",", expect_list, ","}, {",", item, ","}) >= 0;
  endfunction

  // Read the plusargs and the expected files. A file is compared when it is present, and a
  // file that +expect names must be present.
  function void setup(string case_dir, string test, esm_case cfg, esm_scoreboard board,
                      esm_radio radio, esm_axil_host host, esm_axi_mem memory);
    string sinr_path = {case_dir, "/expected_sinr.txt"};
    string export_path = {case_dir, "/expected_export.txt"};
    string reads_path = {case_dir, "/expected_reads.txt"};
    bit sinr_file = file_exists(sinr_path);
    bit export_file = file_exists(export_path);
    bit reads_file = file_exists(reads_path);
    bit every_option = opt_sinr && opt_cal && opt_export;
    longint value;
    this.case_dir = case_dir;
    this.test = test;
    this.cfg = cfg;
    this.board = board;
    this.radio = radio;
    this.host = host;
    this.memory = memory;
    checks = new(sys, host);

    void'($value$plusargs("expect=%s", expect_list));
    void'($value$plusargs("reset_at=%s", reset_at));
    if ($value$plusargs("sinr_reset_beat=%d", value)) sinr_reset_beat = value;
    if ($value$plusargs("option_wait=%d", value)) option_wait = value;
    if (!(reset_at inside {"layer", "sinr", "export"}))
      $fatal(1, "options: unknown +reset_at=%s", reset_at);
    for (int i = 0; i < expect_list.len(); i++) begin
      if (!(expect_list[i] inside {["a" : "z"], ","}))
        $fatal(1, "options: bad +expect=%s", expect_list);
    end
    if (expect_list != "" && !every_option) begin
      $fatal(1, "options: FAIL, +expect=%s in a build without every option", expect_list);
    end
    if ((expected(
            "sinr"
        ) && !sinr_file) || (expected(
            "export"
        ) && !export_file) || (expected(
            "reads"
        ) && !reads_file)) begin
      $fatal(1, "options: FAIL, +expect=%s and %s%s%sis missing", expect_list, expected("sinr"
             ) && !sinr_file ? "expected_sinr.txt " : "", expected("export"
             ) && !export_file ? "expected_export.txt " : "", expected("reads"
             ) && !reads_file ? "expected_reads.txt " : "");
    end
    if (!memory.configure()) $fatal(1, "options: FAIL, bad memory settings");

    // CAL_STATUS poll
    if ($value$plusargs("cal_busy_poll=%d", value)) begin
      if (!opt_cal || test != "normal" || value < 1)
        $fatal(1, "options: FAIL, +cal_busy_poll needs the calibration unit and a normal test");
      cal_poll = new(sys, host, int'(value));
      if (!cal_poll.load(case_dir)) $fatal(1, "options: FAIL, the CAL_STATUS poll cannot start");
    end

    // SINR stream
    check_sinr = opt_sinr && sinr_file;
    sinr_board = new(cfg, sys, sinr_beats);
    if (check_sinr) begin
      if (!sinr_board.load(sinr_path))
        $fatal(1, "options: FAIL, the expected SINR beats cannot be read");
      sinr_board.expect_drop = $test$plusargs("sinr_expect_drop");
      sinr_board.drops_allowed = sinr_board.expect_drop || $test$plusargs("sinr_allow_drops");
      sinr_board.flush_allowed = test == "soft_reset";
      board.own_counter["SINR_DROP"] = 1;
    end else if (sinr_file) begin
      $display("options: expected_sinr.txt not used, the build has no SINR unit");
    end

    // Export image
    check_export = opt_export && export_file;
    export_check = new(case_dir, sys);
    if (check_export) begin
      if (!export_check.load(export_path))
        $fatal(1, "options: FAIL, the expected image cannot be read");
      export_check.extra_ok = $test$plusargs("export_extra_ok");
    end else if (export_file) begin
      $display("options: expected_export.txt not used, the build has no export unit");
    end
    if (opt_export) board.own_counter["EXPORT_ERR"] = 1;

    // Register reads after the run
    check_reads = every_option && reads_file;
    if (reads_file && !check_reads) $display("options: expected_reads.txt not used in this build");
    $display(
        "options: compared: SINR stream %0d, export image %0d, register reads %0d, reset at %s",
        check_sinr, check_export, check_reads, reset_at);
  endfunction

  task run();
    if (cal_poll != null) begin
      fork
        begin
          while (!radio.started && !cal_poll.stop) @(negedge sys.clk);
          cal_poll.run();
        end
      join_none
    end
    if (check_sinr) sinr_board.run();
  endtask

  task wait_cycles(longint count);
    for (longint i = 0; i < count; i++) @(negedge sys.clk);
  endtask

  // Stall before a reset test's reset: the SINR sink in mid-occasion, or wait for an export
  // burst in flight. Returns 0 when the layer sink is to be stalled instead.
  task stall(output bit done);
    done = 1;
    if (reset_at == "sinr") begin
      if (sinr_reset_beat < 0)
        sinr_reset_beat = (longint'(sinr_board.first_occasion_beats()) + 1) / 2;
      if (sinr_reset_beat < 1) sinr_reset_beat = 1;
      $display("options: waiting for SINR beat %0d to stall the SINR sink", sinr_reset_beat);
      while (sinr_sink.accepted < sinr_reset_beat) begin
        if (radio.done) $fatal(1, "options: FAIL, no SINR beat to reset under");
        @(negedge sys.clk);
      end
      sinr_sink.force_stall = 1;
      wait_cycles(20);
      $display("options: SINR sink stalled in cycle %0d, TVALID %b", sys.cycle, sinr.tvalid);
    end else if (reset_at == "export") begin
      $display("options: waiting for an export burst in flight");
      while (!memory.burst_in_flight()) begin
        if (radio.done) $fatal(1, "options: FAIL, no export burst to reset under");
        @(negedge sys.clk);
      end
      $display("options: export burst in flight in cycle %0d, AWVALID %b WVALID %b", sys.cycle,
               axi.awvalid, axi.wvalid);
    end else begin
      done = 0;
    end
  endtask

  function void release_sink();
    sinr_sink.force_stall = 0;
  endfunction

  // A reset marker for the SINR scoreboard
  task reset_marker(esm_beat marker);
    sinr_beats.put(marker);
  endtask

  // Datapath reset requested: note the export master's state
  function void reset_requested();
    bursts_at_request = memory.bursts;
    open_at_request   = memory.open_bursts() + int'(axi.awvalid === 1'b1);
    empty_at_request  = memory.empty_beats;
  endfunction

  // First cycle of the datapath clear: bursts finished, responses taken, nothing new started,
  // and the burst cut by a reset at an export ended with WSTRB zero
  function void clear_started();
    if (!opt_export) return;
    if (!memory.quiet()) begin
      fail($sformatf(
           "datapath clear with %0d export bursts and %0d responses open",
           memory.open_bursts(),
           memory.open_responses()
           ));
    end
    if (memory.bursts - bursts_at_request > longint'(open_at_request)) begin
      fail($sformatf(
           "%0d export bursts started after the datapath reset request, %0d were open",
           memory.bursts - bursts_at_request,
           open_at_request
           ));
    end
    if (reset_at == "export") begin
      if (memory.empty_beats == empty_at_request) begin
        fail("the export burst cut by the datapath reset has no beat with WSTRB zero");
      end else begin
        $display("options: %0d export beats with WSTRB zero after the request",
                 memory.empty_beats - empty_at_request);
      end
    end
  endfunction

  // Hard reset: the memory is reset with rst_n, and its image starts afresh
  function void hard_reset();
    if (!check_export) return;
    $display("options: memory image erased with the hard reset, %0d bursts before it",
             memory.bursts);
    memory.erase();
  endfunction

  // Wait for the SINR stream and the export to finish, or to stop moving, and for the last
  // calibration solve
  task wait_done();
    if (check_sinr || check_export) wait_streams();
    if (opt_cal && test == "normal") wait_calibration();
    if (cal_poll != null) wait_poll();
  endtask

  // Wait for the CAL_STATUS poll to follow every run to its solve's end
  task wait_poll();
    longint started = longint'(sys.cycle);
    while (!cal_poll.finished && longint'(sys.cycle) - started < option_wait) @(negedge sys.clk);
    if (!cal_poll.finished) begin
      cal_poll.stop = 1;
      while (!cal_poll.finished) @(negedge sys.clk);
    end
    if (cal_poll.runs_seen != cal_poll.runs_wanted ||
        cal_poll.solves_seen != cal_poll.runs_wanted) begin
      fail($sformatf("the CAL_STATUS poll saw %0d run ends and %0d solve ends of %0d runs",
                     cal_poll.runs_seen, cal_poll.solves_seen, cal_poll.runs_wanted));
    end
    $display("options: CAL_STATUS answers at most %0d cycles apart around the run ends and solves",
             cal_poll.widest_gap);
  endtask

  task wait_streams();
    longint idle = 0;
    longint progress = -1;
    bit sinr_done;
    bit export_done;
    forever begin
      longint now = sinr_sink.accepted + memory.beats + memory.responses;
      if (now != progress) begin
        progress = now;
        idle = 0;
      end
      sinr_done = !check_sinr || sinr_board.complete();
      if (!check_export) export_done = 1;
      else if (!memory.quiet()) export_done = 0;
      else if (test == "normal") export_done = export_check.done(memory);
      else export_done = idle >= 5000;
      if (sinr_done && export_done) break;
      if (idle >= option_wait) begin
        $display("options: SINR stream %s, export %s, nothing moved for %0d cycles",
                 sinr_done ? "done" : "not done", export_done ? "done" : "not done", idle);
        break;
      end
      wait_cycles(100);
      idle += 100;
    end
    $display("options: streams settled in cycle %0d", sys.cycle);
  endtask

  // Wait until CAL_DONE reaches the model's count, so that the last solve has been written
  task wait_calibration();
    int fd = $fopen({case_dir, "/expected_counters.txt"}, "r");
    string line;
    longint expected = 0;
    logic [31:0] count;
    logic [1:0] resp;
    longint started = longint'(sys.cycle);
    if (fd == 0) return;
    while ($fgets(
        line, fd
    ) > 0) begin
      bit [31:0] address;
      bit [31:0] value;
      string name;
      if ($sscanf(line, "%h %h %s", address, value, name) == 3 && name == "CAL_DONE") begin
        expected = longint'(value);
      end
    end
    $fclose(fd);
    if (expected == 0) return;
    forever begin
      host.read(esm_tb_map_pkg::REG_CNT_CAL_DONE, count, resp);
      if (resp !== 2'b00 || longint'(count) >= expected) break;
      if (longint'(sys.cycle) - started > option_wait) begin
        fail($sformatf(
             "CAL_DONE reads %0d after %0d more cycles, the model counts %0d",
             count,
             option_wait,
             expected
             ));
        break;
      end
      wait_cycles(200);
    end
    $display("options: CAL_DONE at %0d in cycle %0d", count, sys.cycle);
  endtask

  // Compare the SINR stream, the image, the reads and the counters that the testbench
  // predicts itself. Runs after the layer counters and before the STATUS check.
  task finish(int keep_slot);
    if (check_sinr) begin
      void'(sinr_board.finish());
      checks.check_counter(board, "SINR_DROP", esm_tb_map_pkg::REG_CNT_SINR_DROP,
                           esm_tb_map_pkg::REG_STATUS_SINR_DROP_BIT,
                           longint'(sinr_board.cut_occasions));
    end else if (sinr_sink.accepted > 0 && !opt_sinr) begin
      fail($sformatf(
           "%0d SINR beats from cycle %0d in a build without the SINR unit",
           sinr_sink.accepted,
           sinr_sink.first_cycle
           ));
    end else if (sinr_sink.accepted > 0) begin
      // The SINR unit has no enable, and the model writes SINR beats only for SINR cases
      $display(
          "options: %0d SINR beats from cycle %0d not compared, the case has no expected_sinr.txt",
          sinr_sink.accepted, sinr_sink.first_cycle);
    end

    memory.finish();
    if (opt_export) begin
      checks.check_counter(board, "EXPORT_ERR", esm_tb_map_pkg::REG_CNT_EXPORT_ERR,
                           esm_tb_map_pkg::REG_STATUS_EXPORT_ERR_BIT, memory.error_responses);
    end
    if (check_export) begin
      if (test == "normal") export_check.compare_exact(memory);
      else export_check.compare_relocated(memory, cfg, keep_slot);
    end else if (memory.bursts > 0) begin
      fail("export writes, and the case does not enable export");
    end

    if (check_reads && test == "normal") begin
      checks.check_reads({case_dir, "/expected_reads.txt"},
                         (32'(1) << esm_tb_map_pkg::REG_STATUS_SINR_DROP_BIT) |
                         (32'(1) << esm_tb_map_pkg::REG_STATUS_EXPORT_ERR_BIT));
    end else if (check_reads) begin
      $display("options: expected_reads.txt not compared, the model runs without the reset");
    end
  endtask

  // Base build checks after the STATUS check, and the error count of every part
  task base_checks();
    if (!opt_sinr && !opt_cal && !opt_export)
      checks.check_base_registers($test$plusargs("base_registers_all"));
  endtask

  function int error_count();
    return errors + memory.errors + sinr_board.errors + export_check.errors + checks.errors +
        (cal_poll != null ? cal_poll.errors : 0);
  endfunction
endclass
