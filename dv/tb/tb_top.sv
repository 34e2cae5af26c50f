// Top-level testbench

module tb_top;

  import esm_tb_pkg::*;
  import esm_regs_pkg::*;

  `include "esm_build.vh"

  // Clock at 491.52 MHz
  logic clk = 1'b0;
  always #1.017ns clk = ~clk;

  esm_sys_if sys (.clk(clk));
  esm_radio_if radio (.clk(clk));
  esm_layer_if layer (.clk(clk));
  esm_sinr_if sinr (.clk(clk));
  esm_axil_if axil (.clk(clk));
  esm_axi_if axi (.clk(clk));

  logic irq;

  esm_top dut (
      .clk(clk),
      .rst_n(sys.rst_n),
      .slot_strobe(radio.slot_strobe),
      .slot_number(radio.slot_number),
      .s_ant0_tdata(radio.tdata[0]),
      .s_ant0_tuser(radio.tuser[0]),
      .s_ant0_tvalid(radio.tvalid[0]),
      .s_ant1_tdata(radio.tdata[1]),
      .s_ant1_tuser(radio.tuser[1]),
      .s_ant1_tvalid(radio.tvalid[1]),
      .s_ant2_tdata(radio.tdata[2]),
      .s_ant2_tuser(radio.tuser[2]),
      .s_ant2_tvalid(radio.tvalid[2]),
      .s_ant3_tdata(radio.tdata[3]),
      .s_ant3_tuser(radio.tuser[3]),
      .s_ant3_tvalid(radio.tvalid[3]),
      .s_ant4_tdata(radio.tdata[4]),
      .s_ant4_tuser(radio.tuser[4]),
      .s_ant4_tvalid(radio.tvalid[4]),
      .s_ant5_tdata(radio.tdata[5]),
      .s_ant5_tuser(radio.tuser[5]),
      .s_ant5_tvalid(radio.tvalid[5]),
      .s_ant6_tdata(radio.tdata[6]),
      .s_ant6_tuser(radio.tuser[6]),
      .s_ant6_tvalid(radio.tvalid[6]),
      .s_ant7_tdata(radio.tdata[7]),
      .s_ant7_tuser(radio.tuser[7]),
      .s_ant7_tvalid(radio.tvalid[7]),
      .s_ant8_tdata(radio.tdata[8]),
      .s_ant8_tuser(radio.tuser[8]),
      .s_ant8_tvalid(radio.tvalid[8]),
      .s_ant9_tdata(radio.tdata[9]),
      .s_ant9_tuser(radio.tuser[9]),
      .s_ant9_tvalid(radio.tvalid[9]),
      .s_ant10_tdata(radio.tdata[10]),
      .s_ant10_tuser(radio.tuser[10]),
      .s_ant10_tvalid(radio.tvalid[10]),
      .s_ant11_tdata(radio.tdata[11]),
      .s_ant11_tuser(radio.tuser[11]),
      .s_ant11_tvalid(radio.tvalid[11]),
      .s_ant12_tdata(radio.tdata[12]),
      .s_ant12_tuser(radio.tuser[12]),
      .s_ant12_tvalid(radio.tvalid[12]),
      .s_ant13_tdata(radio.tdata[13]),
      .s_ant13_tuser(radio.tuser[13]),
      .s_ant13_tvalid(radio.tvalid[13]),
      .s_ant14_tdata(radio.tdata[14]),
      .s_ant14_tuser(radio.tuser[14]),
      .s_ant14_tvalid(radio.tvalid[14]),
      .s_ant15_tdata(radio.tdata[15]),
      .s_ant15_tuser(radio.tuser[15]),
      .s_ant15_tvalid(radio.tvalid[15]),
      .m_layer_tdata(layer.tdata),
      .m_layer_tkeep(layer.tkeep),
      .m_layer_tuser(layer.tuser),
      .m_layer_tlast(layer.tlast),
      .m_layer_tvalid(layer.tvalid),
      .m_layer_tready(layer.tready),
      .m_sinr_tdata(sinr.tdata),
      .m_sinr_tkeep(sinr.tkeep),
      .m_sinr_tuser(sinr.tuser),
      .m_sinr_tlast(sinr.tlast),
      .m_sinr_tvalid(sinr.tvalid),
      .m_sinr_tready(sinr.tready),
      .s_axil_awaddr(axil.awaddr),
      .s_axil_awprot(axil.awprot),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata(axil.wdata),
      .s_axil_wstrb(axil.wstrb),
      .s_axil_wvalid(axil.wvalid),
      .s_axil_wready(axil.wready),
      .s_axil_bresp(axil.bresp),
      .s_axil_bvalid(axil.bvalid),
      .s_axil_bready(axil.bready),
      .s_axil_araddr(axil.araddr),
      .s_axil_arprot(axil.arprot),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata(axil.rdata),
      .s_axil_rresp(axil.rresp),
      .s_axil_rvalid(axil.rvalid),
      .s_axil_rready(axil.rready),
      .m_axi_awaddr(axi.awaddr),
      .m_axi_awlen(axi.awlen),
      .m_axi_awsize(axi.awsize),
      .m_axi_awburst(axi.awburst),
      .m_axi_awcache(axi.awcache),
      .m_axi_awprot(axi.awprot),
      .m_axi_awvalid(axi.awvalid),
      .m_axi_awready(axi.awready),
      .m_axi_wdata(axi.wdata),
      .m_axi_wstrb(axi.wstrb),
      .m_axi_wlast(axi.wlast),
      .m_axi_wvalid(axi.wvalid),
      .m_axi_wready(axi.wready),
      .m_axi_bresp(axi.bresp),
      .m_axi_bvalid(axi.bvalid),
      .m_axi_bready(axi.bready),
      .irq(irq)
  );

  // Datapath clear inside the top, for the first access after a datapath reset
  wire dp_clear = dut.reg_dp_clear;

  // Settings from plusargs
  string case_dir;
  string test = "normal";
  string backpressure = "none";
  int unsigned seed = 1;
  longint watchdog_limit;
  longint reset_beat = -1;
  longint reset_hold = 300;
  longint latency_limit;
  longint spread_limit;

  esm_case cfg;
  esm_rng rng;
  esm_radio radio_model;
  esm_layer_sink sink;
  esm_sinr_sink sinr_sink;
  esm_axil_host host;
  esm_axi_mem memory;
  esm_scoreboard board;
  mailbox #(esm_beat) layer_beats;

  // Build options: SINR stream, export image and register reads
  string sinr_backpressure = "none";
  string expect_list = "";
  string reset_at = "layer";
  longint sinr_reset_beat = -1;
  longint option_wait = 30000;
  bit check_sinr;
  bit check_export;
  bit check_reads;
  esm_rng sinr_rng;
  esm_sinr_board sinr_board;
  esm_export_check export_check;
  esm_option_checks options;
  mailbox #(esm_beat) sinr_beats;

  int errors;
  longint strobe0;
  longint watch_from;
  int keep_slot;

  function automatic void fail(string text);
    $display("tb_top: ERROR cycle %0d: %s", sys.cycle, text);
    errors++;
  endfunction

  // Wait for the falling edge of a cycle count
  task automatic wait_cycles(longint count);
    for (longint i = 0; i < count; i++) @(negedge clk);
  endtask

  // Register access helpers
  task automatic read_expect(bit [19:0] address, logic [31:0] mask, logic [31:0] value,
                             string what);
    logic [31:0] data;
    host.read_ok(address, data);
    if ((data & mask) !== (value & mask)) begin
      fail($sformatf(
           "%s: register %05h reads %08h, expected %08h under mask %08h",
           what,
           address,
           data,
           value,
           mask
           ));
    end
  endtask

  // ID register: block, version and the options of this build
  task automatic check_id(logic [31:0] data, string when);
    logic [31:0] expected = '0;
    logic [31:0] mask = '0;
    expected[REG_ID_BLOCK_LSB+:REG_ID_BLOCK_W] = REG_ID_BLOCK_VALUE;
    expected[REG_ID_VERSION_LSB+:REG_ID_VERSION_W] = REG_ID_VERSION_VALUE;
    expected[REG_ID_OPT_SINR_BIT] = OPT_SINR != 0;
    expected[REG_ID_OPT_CAL_BIT] = OPT_CAL != 0;
    expected[REG_ID_OPT_EXPORT_BIT] = OPT_EXPORT != 0;
    mask[REG_ID_BLOCK_LSB+:REG_ID_BLOCK_W] = '1;
    mask[REG_ID_VERSION_LSB+:REG_ID_VERSION_W] = '1;
    mask[REG_ID_OPT_SINR_BIT] = 1'b1;
    mask[REG_ID_OPT_CAL_BIT] = 1'b1;
    mask[REG_ID_OPT_EXPORT_BIT] = 1'b1;
    if ((data & mask) !== expected) begin
      fail($sformatf("%s: ID reads %08h, expected %08h under mask %08h", when, data, expected, mask
           ));
    end else begin
      $display("tb_top: %s: ID %08h", when, data);
    end
  endtask

  // Program the shadow bank from the case and check the commit
  task automatic program_case();
    int count;
    logic [31:0] status;
    host.play({case_dir, "/regs.txt"}, count);
    $display("tb_top: %0d register writes played by cycle %0d", count, sys.cycle);
    host.read_ok(REG_COMMIT_STATUS, status);
    if (status[REG_COMMIT_CODE_LSB+:REG_COMMIT_CODE_W] != REG_COMMIT_OK) begin
      fail($sformatf("commit status code %0d", status[REG_COMMIT_CODE_LSB+:REG_COMMIT_CODE_W]));
    end
    host.read_ok(REG_BANK_STATUS, status);
    if (status[REG_BANK_SHADOW_STATE_LSB+:REG_BANK_SHADOW_STATE_W] != REG_BANK_COMMITTED) begin
      fail($sformatf("shadow bank not committed, BANK_STATUS %08h", status));
    end
  endtask

  // Program the descriptor of each later slot while the slot before it runs: wait for the
  // shadow to be writable after the strobe, play the list, check the commit outcome
  task automatic program_slots();
    for (int i = 1; i < cfg.slot_number.size(); i++) begin
      logic [31:0] status;
      logic [31:0] fails;
      logic [31:0] bank;
      logic [1:0] commit_resp;
      longint polls = 0;
      longint started;
      int count;
      if (!cfg.slot_regs[i]) continue;
      while (longint'(sys.cycle) <= radio_model.strobe_at[i-1] + 4) @(negedge clk);

      // Shadow bank writable again
      forever begin
        host.read_ok(REG_BANK_STATUS, bank);
        polls++;
        if (bank[REG_BANK_SHADOW_STATE_LSB+:REG_BANK_SHADOW_STATE_W] == REG_BANK_WRITABLE) break;
        if (longint'(sys.cycle) >= radio_model.strobe_at[i]) break;
        wait_cycles(64);
      end
      if (bank[REG_BANK_SHADOW_STATE_LSB+:REG_BANK_SHADOW_STATE_W] != REG_BANK_WRITABLE) begin
        fail($sformatf("shadow bank not writable before the strobe of slot %0d, BANK_STATUS %08h",
                       cfg.slot_number[i], bank));
        continue;
      end
      started = longint'(sys.cycle);
      $display("tb_top: shadow writable in cycle %0d after %0d polls, BANK_STATUS %08h", started,
               polls, bank);

      commit_resp = cfg.commit_code[i] == 0 ? 2'b00 : 2'b10;
      host.play($sformatf("%s/regs_slot%0d.txt", case_dir, i), count, commit_resp);
      $display("tb_top: %0d register writes for slot %0d played in cycles %0d to %0d", count,
               cfg.slot_number[i], started, sys.cycle);
      if (longint'(sys.cycle) >= radio_model.strobe_at[i]) begin
        fail($sformatf("descriptor of slot %0d committed after its strobe", cfg.slot_number[i]));
      end

      // Commit outcome and bank state
      host.read_ok(REG_COMMIT_STATUS, status);
      host.read_ok(REG_COMMIT_FAILS, fails);
      host.read_ok(REG_BANK_STATUS, bank);
      if (longint'(status[REG_COMMIT_CODE_LSB+:REG_COMMIT_CODE_W]) != cfg.commit_code[i] ||
          longint'(fails) != cfg.commit_fails[i]) begin
        fail($sformatf(
             "slot %0d commit: COMMIT_STATUS %0d COMMIT_FAILS %05h, expected %0d and %05h",
             cfg.slot_number[i],
             status[REG_COMMIT_CODE_LSB+:REG_COMMIT_CODE_W],
             fails,
             cfg.commit_code[i],
             cfg.commit_fails[i]
             ));
      end else begin
        $display("tb_top: slot %0d commit code %0d, COMMIT_FAILS %05h as expected",
                 cfg.slot_number[i], cfg.commit_code[i], fails);
      end
      if (bank[REG_BANK_SHADOW_STATE_LSB+:REG_BANK_SHADOW_STATE_W] !=
          (cfg.commit_code[i] == 0 ? REG_BANK_COMMITTED : REG_BANK_WRITABLE)) begin
        fail($sformatf("slot %0d commit: BANK_STATUS %08h", cfg.slot_number[i], bank));
      end

      // Swap or carry on at the strobe
      while (longint'(sys.cycle) <= radio_model.strobe_at[i] + 4) @(negedge clk);
      host.read_ok(REG_BANK_STATUS, status);
      if (status[REG_BANK_ACTIVE_BIT] != (cfg.commit_code[i] == 0 ? !bank[REG_BANK_ACTIVE_BIT] :
                                          bank[REG_BANK_ACTIVE_BIT])) begin
        fail($sformatf("after the strobe of slot %0d BANK_STATUS reads %08h, before %08h",
                       cfg.slot_number[i], status, bank));
      end else begin
        $display("tb_top: slot %0d runs on bank %0d, BANK_STATUS %08h", cfg.slot_number[i],
                 status[REG_BANK_ACTIVE_BIT], status);
      end
    end
  endtask

  // Hard reset at a falling edge for a number of cycles
  task automatic hard_reset(longint cycles);
    @(negedge clk);
    sys.rst_n = 1'b0;
    host.idle();
    wait_cycles(cycles);
  endtask

  // Lines of a text file
  function automatic int count_lines(string path);
    int fd = $fopen(path, "r");
    int count = 0;
    string line;
    if (fd == 0) return 0;
    while ($fgets(line, fd) > 0) count++;
    $fclose(fd);
    return count;
  endfunction

  // First slot whose strobe comes after a cycle
  function automatic int slot_after(longint cycle);
    foreach (radio_model.strobe_at[i]) if (radio_model.strobe_at[i] > cycle) return i;
    return -1;
  endfunction

  // Give up the expected beats of the slots before keep
  task automatic reset_marker(int keep);
    esm_beat marker = new();
    marker.marker = 1;
    marker.keep_from_slot = keep;
    marker.cycle = longint'(sys.cycle);
    layer_beats.put(marker);
    sinr_beats.put(marker);
  endtask

  // Stall before a reset: the layer sink, the SINR sink in mid-occasion, or an export burst
  // in flight
  task automatic stall_sink();
    if (reset_at == "sinr") begin
      stall_sinr();
      return;
    end
    if (reset_at == "export") begin
      $display("tb_top: waiting for an export burst in flight");
      while (!memory.burst_in_flight()) begin
        if (radio_model.done) $fatal(1, "tb_top: FAIL, no export burst to reset under");
        @(negedge clk);
      end
      $display("tb_top: export burst in flight in cycle %0d, AWVALID %b WVALID %b", sys.cycle,
               axi.awvalid, axi.wvalid);
      return;
    end
    stall_layer();
  endtask

  task automatic stall_sinr();
    if (sinr_reset_beat < 0) sinr_reset_beat = (sinr_board.first_occasion_beats() + 1) / 2;
    if (sinr_reset_beat < 1) sinr_reset_beat = 1;
    $display("tb_top: waiting for SINR beat %0d to stall the SINR sink", sinr_reset_beat);
    while (sinr_sink.accepted < sinr_reset_beat) begin
      if (radio_model.done) $fatal(1, "tb_top: FAIL, no SINR beat to reset under");
      @(negedge clk);
    end
    sinr_sink.force_stall = 1;
    wait_cycles(20);
    $display("tb_top: SINR sink stalled in cycle %0d, TVALID %b", sys.cycle, sinr.tvalid);
  endtask

  function automatic void release_sinks();
    sink.force_stall = 0;
    sinr_sink.force_stall = 0;
  endfunction

  // Stall the layer sink in mid-traffic
  task automatic stall_layer();
    if (reset_beat < 0) reset_beat = longint'(board.slot_beats(0)) / 24 * 12 + 5;
    if (reset_beat < 1) begin
      fail("the first slot has no beat to reset under");
      reset_beat = 1;
    end
    $display("tb_top: waiting for beat %0d to stall the sink", reset_beat);
    while (sink.accepted < reset_beat) @(negedge clk);
    sink.force_stall = 1;
    wait_cycles(20);
    $display("tb_top: sink stalled in cycle %0d, TVALID %b", sys.cycle, layer.tvalid);
  endtask

  // Datapath reset with the sink stalled, then an access in the first cycle after it
  task automatic soft_reset_test();
    longint played_start[NUM_SLICES];
    longint after_write[NUM_SLICES];
    longint at_end[NUM_SLICES];
    longint after_end[NUM_SLICES];
    logic [1:0] read_resp;
    logic [1:0] write_resp;
    logic [31:0] data;
    longint high = 0;
    longint rise = -1;
    longint waited = 0;
    bit released = 0;
    longint bursts_at_request;
    int open_at_request;
    longint empty_at_request;

    stall_sink();
    played_start = radio_model.played;
    host.write_ok(REG_DP_CTRL, 32'(1) << REG_DP_REQUEST_BIT);
    after_write = radio_model.played;
    $display("tb_top: datapath reset requested, response by cycle %0d", sys.cycle);
    bursts_at_request = memory.bursts;
    open_at_request = memory.open_bursts() + int'(axi.awvalid === 1'b1);
    empty_at_request = memory.empty_beats;

    // Release the sink after the hold, and follow the clear of 16 cycles
    forever begin
      if (dp_clear === 1'b1) begin
        if (high == 0) begin
          rise = longint'(sys.cycle);
          $display("tb_top: datapath clear from cycle %0d, sink %s", rise,
                   released ? "released" : "still stalled");
          check_export_quiet(bursts_at_request, open_at_request, empty_at_request);
        end
        high++;
      end else if (high > 0) begin
        break;
      end
      if (waited == reset_hold) begin
        release_sinks();
        released = 1;
        $display("tb_top: sink released in cycle %0d", sys.cycle);
      end
      if (waited > reset_hold + 5000) begin
        fail("no datapath clear within 5000 cycles of the sink release");
        release_sinks();
        return;
      end
      waited++;
      @(negedge clk);
    end
    at_end = radio_model.played;
    if (high != 16) fail($sformatf("datapath clear lasted %0d cycles, expected 16", high));

    // Read and write in the first cycle after the clear
    $display("tb_top: datapath reset ends, access in cycle %0d", sys.cycle);
    fork
      host.read_now(REG_DP_CTRL, data, read_resp);
      host.write_now(REG_IRQ_MASK, 32'h0000_8000, write_resp);
    join
    if (read_resp !== 2'b00 || write_resp !== 2'b00) begin
      fail($sformatf("access after the datapath reset returned %b and %b", read_resp, write_resp));
    end
    if (data[REG_DP_DONE_BIT] !== 1'b1) fail($sformatf("DP_CTRL reads %08h without DONE", data));
    read_expect(REG_IRQ_MASK, 32'hFFFF_FFFF, 32'h0000_8000, "IRQ_MASK after the datapath reset");
    read_expect(REG_STATUS, 32'(1) << REG_STATUS_DP_DONE_BIT, 32'(1) << REG_STATUS_DP_DONE_BIT,
                "DP_DONE status");
    after_end = radio_model.played;
    if (!released) begin
      while (waited < reset_hold) begin
        @(negedge clk);
        waited++;
      end
      release_sinks();
      $display("tb_top: sink released in cycle %0d", sys.cycle);
    end

    // Every sample from the request to the end of the clear is discarded and counted
    for (int p = 0; p < NUM_SLICES; p++) begin
      logic [31:0] count;
      longint low = at_end[p] - after_write[p] - 2;
      longint top = after_end[p] - played_start[p];
      if (low < 0) low = 0;
      host.read_ok(REG_CNT_RESET_DISCARD_BASE + 20'(4 * p), count);
      if (longint'(count) < low || longint'(count) > top) begin
        fail($sformatf(
             "RESET_DISCARD of port %0d reads %0d, expected %0d to %0d", p, count, low, top));
      end
    end

    keep_slot = slot_after(longint'(sys.cycle));
    if (keep_slot < 0) begin
      fail("no slot starts after the datapath reset, nothing left to check");
      keep_slot = cfg.slot_number.size();
    end else begin
      watch_from = radio_model.strobe_at[keep_slot];
    end
    reset_marker(keep_slot);
  endtask

  // Hard reset with the sink stalled, then an access in the first cycle after it
  task automatic hard_reset_test();
    logic [ 1:0] read_resp;
    logic [ 1:0] write_resp;
    logic [31:0] data;

    stall_sink();
    hard_reset(8);
    if (check_export) begin
      $display("tb_top: memory image erased with the hard reset, %0d bursts before it",
               memory.bursts);
      memory.erase();
    end
    sys.rst_n = 1'b1;
    $display("tb_top: hard reset released, access in cycle %0d", sys.cycle);
    fork
      host.read_now(REG_ID, data, read_resp);
      host.write_now(REG_IRQ_MASK, 32'h0000_8000, write_resp);
    join
    if (read_resp !== 2'b00 || write_resp !== 2'b00) begin
      fail($sformatf("access after the hard reset returned %b and %b", read_resp, write_resp));
    end
    check_id(data, "after the hard reset");
    read_expect(REG_IRQ_MASK, 32'hFFFF_FFFF, 32'h0000_8000, "IRQ_MASK after the hard reset");
    read_expect(REG_BANK_STATUS, 32'hFFFF_FFFF, 32'h0, "BANK_STATUS after the hard reset");
    read_expect(REG_STATUS, 32'hFFFF_FFFF, 32'h0, "STATUS after the hard reset");
    read_expect(REG_CNT_TAG_ERR, 32'hFFFF_FFFF, 32'h0, "TAG_ERR after the hard reset");
    read_expect(REG_CNT_MISALIGN_BASE, 32'hFFFF_FFFF, 32'h0, "MISALIGN_0 after the hard reset");

    // Reprogram before the next strobe
    keep_slot =
        slot_after(longint'(sys.cycle) + 12 * longint'(count_lines({case_dir, "/regs.txt"})) + 500);
    if (keep_slot < 0) begin
      fail("no slot starts after the hard reset, nothing left to check");
      keep_slot = cfg.slot_number.size();
    end else begin
      watch_from = radio_model.strobe_at[keep_slot];
    end
    reset_marker(keep_slot);
    release_sinks();
    program_case();
    if (keep_slot < cfg.slot_number.size() && sys.cycle >= radio_model.strobe_at[keep_slot]) begin
      fail("reprogramming ended after the strobe of the next slot");
    end
  endtask

  // Export master at the start of the datapath clear: bursts finished, responses taken,
  // nothing new started, the cut burst ended with WSTRB zero
  function automatic void check_export_quiet(longint bursts_at_request, int open_at_request,
                                             longint empty_at_request);
    if (OPT_EXPORT == 0) return;
    if (!memory.quiet()) begin
      fail($sformatf("datapath clear with %0d export bursts and %0d responses open",
                     memory.open_bursts(), memory.open_responses()));
    end
    if (memory.bursts - bursts_at_request > longint'(open_at_request)) begin
      fail($sformatf("%0d export bursts started after the datapath reset request, %0d were open",
                     memory.bursts - bursts_at_request, open_at_request));
    end
    if (reset_at == "export") begin
      if (memory.empty_beats == empty_at_request) begin
        fail("the export burst cut by the datapath reset has no beat with WSTRB zero");
      end else begin
        $display("tb_top: %0d export beats with WSTRB zero after the request",
                 memory.empty_beats - empty_at_request);
      end
    end
  endfunction

  // Wait for the SINR stream and the export to finish, or to stop moving
  task automatic wait_options();
    longint idle = 0;
    longint progress = -1;
    bit sinr_done;
    bit export_done;
    if (!check_sinr && !check_export) return;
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
        $display("tb_top: SINR stream %s, export %s, nothing moved for %0d cycles",
                 sinr_done ? "done" : "not done", export_done ? "done" : "not done", idle);
        break;
      end
      wait_cycles(100);
      idle += 100;
    end
    $display("tb_top: options settled in cycle %0d", sys.cycle);
  endtask

  // Watchdog on the layer stream while beats are due
  task automatic watchdog();
    longint idle = 0;
    longint seen = 0;
    longint due = board.last_live_due();
    forever begin
      @(negedge clk);
      if (sink.accepted != seen) begin
        seen = sink.accepted;
        idle = 0;
        continue;
      end
      if (sink.holding || !radio_model.started || board.open_packets == 0) continue;
      if (sys.rst_n !== 1'b1 || longint'(sys.cycle) < watch_from) continue;
      if (board.drops_allowed && longint'(sys.cycle) > due) continue;
      idle++;
      if (idle > watchdog_limit) begin
        $display("tb_top: ERROR watchdog: no beat for %0d cycles with %0d packets due", idle,
                 board.open_packets);
        void'(board.finish());
        $fatal(1, "tb_top: FAIL, watchdog expired in cycle %0d", sys.cycle);
      end
    end
  endtask

  // Wait until every expected beat has come, then a little longer for strays
  task automatic wait_end();
    longint due = board.last_live_due();
    forever begin
      @(negedge clk);
      if (radio_model.done && board.open_packets == 0) break;
      if (radio_model.done && board.drops_allowed && longint'(sys.cycle) > due &&
          longint'(sys.cycle) - sink.last_cycle > 2000) begin
        break;
      end
    end
    wait_cycles(1000);
  endtask

  // STATUS against the counters, and irq against STATUS and the mask
  task automatic check_status();
    logic [31:0] status;
    logic [31:0] bank;
    host.read_ok(REG_STATUS, status);
    for (int i = 0; i < REG_STATUS_DP_DONE_BIT; i++) begin
      if (status[i] !== (board.status_count[i] != 0)) begin
        fail($sformatf(
             "STATUS bit %0d is %b, its counters sum to %0d", i, status[i], board.status_count[i]));
      end
    end
    if (status[REG_STATUS_DP_DONE_BIT] !== (test == "soft_reset")) begin
      fail($sformatf("STATUS DP_DONE is %b", status[REG_STATUS_DP_DONE_BIT]));
    end
    host.write_ok(REG_IRQ_MASK, 32'h0000_FFFF);
    wait_cycles(6);
    if (irq !== (status[15:0] != 0))
      fail($sformatf("irq %b with STATUS %04h unmasked", irq, status[15:0]));
    host.write_ok(REG_IRQ_MASK, 32'h0);
    wait_cycles(6);
    if (irq !== 1'b0) fail("irq high with every status bit masked");

    // One swap per accepted commit, the last committed bank active
    host.read_ok(REG_BANK_STATUS, bank);
    if (bank[REG_BANK_SWAP_COUNT_LSB+:REG_BANK_SWAP_COUNT_W] != cfg.expected_swaps() ||
        bank[REG_BANK_ACTIVE_BIT] != cfg.expected_swaps() % 2) begin
      fail($sformatf("BANK_STATUS %08h, expected bank %0d active after %0d swaps", bank,
                     cfg.expected_swaps() % 2, cfg.expected_swaps()));
    end
    $display("tb_top: STATUS %04h, BANK_STATUS %08h", status[15:0], bank);
  endtask

  // Expected files of the options: compared when present or named by +expect, and a named
  // file that is missing fails the test
  function automatic bit file_exists(string path);
    int fd = $fopen(path, "r");
    if (fd == 0) return 0;
    $fclose(fd);
    return 1;
  endfunction

  function automatic bit expected(string item);
    return find({",", expect_list, ","}, {",", item, ","}) >= 0;
  endfunction

  function automatic void setup_options();
    string sinr_path = {case_dir, "/expected_sinr.txt"};
    string export_path = {case_dir, "/expected_export.txt"};
    string reads_path = {case_dir, "/expected_reads.txt"};
    bit sinr_file = file_exists(sinr_path);
    bit export_file = file_exists(export_path);
    bit reads_file = file_exists(reads_path);
    if (expect_list != "" && (OPT_SINR == 0 || OPT_CAL == 0 || OPT_EXPORT == 0)) begin
      $fatal(1, "tb_top: FAIL, +expect=%s in a build without every option", expect_list);
    end
    for (int i = 0; i < expect_list.len(); i++) begin
      if (!(expect_list[i] inside {["a" : "z"], ","})) begin
        $fatal(1, "tb_top: bad +expect=%s", expect_list);
      end
    end
    if ((expected("sinr") && !sinr_file) || (expected("export") && !export_file) ||
        (expected("reads") && !reads_file)) begin
      $fatal(1, "tb_top: FAIL, +expect=%s and %s%s%sis missing", expect_list,
             expected("sinr") && !sinr_file ? "expected_sinr.txt " : "",
             expected("export") && !export_file ? "expected_export.txt " : "",
             expected("reads") && !reads_file ? "expected_reads.txt " : "");
    end

    // SINR stream
    check_sinr = OPT_SINR != 0 && sinr_file;
    sinr_board = new(cfg, sys, sinr_beats);
    if (check_sinr) begin
      if (!sinr_board.load(sinr_path)) begin
        $fatal(1, "tb_top: FAIL, the expected SINR beats cannot be read");
      end
      sinr_board.expect_drop = $test$plusargs("sinr_expect_drop");
      sinr_board.drops_allowed = sinr_board.expect_drop || $test$plusargs("sinr_allow_drops");
      sinr_board.flush_allowed = test == "soft_reset";
      board.own_counter["SINR_DROP"] = 1;
    end else if (sinr_file) begin
      $display("tb_top: expected_sinr.txt not used, the build has no SINR unit");
    end

    // Export image
    check_export = OPT_EXPORT != 0 && export_file;
    export_check = new(case_dir, sys);
    if (check_export) begin
      if (!export_check.load(export_path)) begin
        $fatal(1, "tb_top: FAIL, the expected image cannot be read");
      end
      export_check.extra_ok = $test$plusargs("export_extra_ok");
    end else if (export_file) begin
      $display("tb_top: expected_export.txt not used, the build has no export unit");
    end
    if (OPT_EXPORT != 0) board.own_counter["EXPORT_ERR"] = 1;

    // Register reads after the run
    check_reads = OPT_SINR != 0 && OPT_CAL != 0 && OPT_EXPORT != 0 && reads_file;
    if (reads_file && !check_reads) $display("tb_top: expected_reads.txt not used in this build");
    $display("tb_top: options checked: SINR stream %0d, export image %0d, register reads %0d",
             check_sinr, check_export, check_reads);
  endfunction

  initial begin
    logic [31:0] data;
    longint value;
    string text;

    // Enter reset through an edge, and check nothing before the first clock edge in reset:
    // a state started at random may have seen no reset edge yet, although in silicon the
    // asynchronous reset acts on its level
    $assertoff;
    sys.rst_n = 1'b1;
    #1;
    sys.rst_n = 1'b0;
    fork
      begin
        @(posedge clk);
        @(negedge clk);
        $asserton;
      end
    join_none
    radio.slot_strobe = 1'b0;
    radio.slot_number = '0;
    radio.tvalid = '0;
    radio.tdata = '0;
    radio.tuser = '0;
    layer.tready = 1'b0;
    sinr.tready = 1'b0;

    // Plusargs
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "tb_top: give +case=DIR");
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("backpressure=%s", backpressure));
    void'($value$plusargs("sinr_backpressure=%s", sinr_backpressure));
    void'($value$plusargs("expect=%s", expect_list));
    void'($value$plusargs("reset_at=%s", reset_at));
    if ($value$plusargs("sinr_reset_beat=%d", value)) sinr_reset_beat = value;
    if ($value$plusargs("option_wait=%d", value)) option_wait = value;
    void'($value$plusargs("seed=%d", seed));
    if ($value$plusargs("watchdog=%d", value)) watchdog_limit = value;
    if ($value$plusargs("reset_beat=%d", value)) reset_beat = value;
    if ($value$plusargs("reset_hold=%d", value)) reset_hold = value;
    if ($value$plusargs("latency_limit=%d", value)) latency_limit = value;
    if ($value$plusargs("spread_limit=%d", value)) spread_limit = value;
    if (!(test inside {"normal", "soft_reset", "hard_reset"}))
      $fatal(1, "tb_top: unknown +test=%s", test);
    if (!(reset_at inside {"layer", "sinr", "export"})) begin
      $fatal(1, "tb_top: unknown +reset_at=%s", reset_at);
    end
    $display(
        "tb_top: test %s, case %s, seed %0d, backpressure %s, build SINR %0d CAL %0d EXPORT %0d",
        test, case_dir, seed, backpressure, OPT_SINR, OPT_CAL, OPT_EXPORT);

    // Case files
    rng = new(seed);
    cfg = new();
    if (!cfg.load(case_dir)) $fatal(1, "tb_top: FAIL, the case layout cannot be read");
    if (cfg.later_descriptors() && test != "normal") begin
      $fatal(1, "tb_top: FAIL, +test=%s does not take a case with descriptors per slot", test);
    end
    if (cfg.slot_start_delay != longint'(SLOT_START_DELAY)) begin
      $fatal(1, "tb_top: FAIL, the case uses a slot start delay of %0d", cfg.slot_start_delay);
    end
    radio_model = new(radio, sys, cfg, rng);
    if (!radio_model.load()) $fatal(1, "tb_top: FAIL, the port files cannot be read");
    layer_beats = new();
    board = new(cfg, sys, layer_beats);
    if (!board.load()) $fatal(1, "tb_top: FAIL, the expected beats cannot be read");
    sink = new(layer, sys, rng, layer_beats);
    if (!sink.configure(backpressure)) $fatal(1, "tb_top: unknown +backpressure=%s", backpressure);
    sinr_rng = new(seed + 7919);
    sinr_beats = new();
    sinr_sink = new(sinr, sys, sinr_rng, sinr_beats);
    if (!sinr_sink.configure(sinr_backpressure)) begin
      $fatal(1, "tb_top: unknown +sinr_backpressure=%s", sinr_backpressure);
    end
    host = new(axil, sys, rng);
    host.idle();
    memory = new(axi, sys, rng);
    if (!memory.configure()) $fatal(1, "tb_top: FAIL, bad memory settings");
    options = new(sys, host);
    setup_options();

    // Rules of the scoreboard
    board.strict_order = cfg.order_exact && sink.mode == "none" && test == "normal";
    board.drops_allowed = $test$plusargs("allow_drops") ||
        (sink.mode == "holdoff" && sink.holdoff_cycles >= 232);
    board.flush_allowed = test == "soft_reset";
    board.latency_limit = latency_limit;
    board.spread_limit = spread_limit;
    if (board.strict_order) $display("tb_top: live and backlog packets in the model's order");
    else $display("tb_top: live and backlog packets each in order, interleaving free");
    if (board.drops_allowed) $display("tb_top: live drops allowed, counted from the stream");

    fork
      sink.run();
      sinr_sink.run();
      memory.run();
      board.run();
    join_none
    if (check_sinr) begin
      fork
        sinr_board.run();
      join_none
    end

    // Reset and programming
    wait_cycles(10);
    sys.rst_n = 1'b1;
    wait_cycles(4);
    host.read_ok(REG_ID, data);
    check_id(data, "after reset");
    read_expect(REG_BANK_STATUS, 32'hFFFF_FFFF, 32'h0, "BANK_STATUS after reset");
    program_case();

    // Slots
    strobe0  = longint'(sys.cycle) + 64;
    board.t0 = strobe0 + cfg.slot_start_delay;
    if (watchdog_limit == 0) watchdog_limit = board.default_watchdog();
    $display("tb_top: watchdog at %0d cycles without a beat", watchdog_limit);
    fork
      radio_model.run(strobe0);
      watchdog();
    join_none
    while (!radio_model.started) @(negedge clk);
    if (cfg.later_descriptors()) begin
      fork
        program_slots();
      join_none
    end

    case (test)
      "soft_reset": soft_reset_test();
      "hard_reset": hard_reset_test();
      default: ;
    endcase
    wait_end();
    wait_options();

    // Final checks
    void'(board.finish());
    board.check_counters(host, test == "normal");
    if (check_sinr) begin
      void'(sinr_board.finish());
      options.check_counter(board, "SINR_DROP", REG_CNT_SINR_DROP, REG_STATUS_SINR_DROP_BIT,
                            sinr_board.dropped_beats);
    end else if (sinr_sink.accepted > 0 && OPT_SINR == 0) begin
      fail($sformatf("%0d SINR beats from cycle %0d in a build without the SINR unit",
                     sinr_sink.accepted, sinr_sink.first_cycle));
    end else if (sinr_sink.accepted > 0) begin
      // The SINR unit has no enable, and the model writes SINR beats only for SINR cases
      $display("tb_top: %0d SINR beats from cycle %0d not compared, the case has no expected_sinr.txt",
               sinr_sink.accepted, sinr_sink.first_cycle);
    end
    memory.finish();
    if (OPT_EXPORT != 0) begin
      options.check_counter(board, "EXPORT_ERR", REG_CNT_EXPORT_ERR, REG_STATUS_EXPORT_ERR_BIT,
                            memory.error_responses);
    end
    if (check_export) begin
      if (test == "normal") export_check.compare_exact(memory);
      else export_check.compare_relocated(memory, cfg, keep_slot);
    end else if (memory.bursts > 0) begin
      fail("export writes, and the case does not enable export");
    end
    if (check_reads && test == "normal") begin
      options.check_reads({case_dir, "/expected_reads.txt"},
                          (32'(1) << REG_STATUS_SINR_DROP_BIT) | (32'(1) << REG_STATUS_EXPORT_ERR_BIT));
    end else if (check_reads) begin
      $display("tb_top: expected_reads.txt not compared, the model runs without the reset");
    end
    check_status();
    if (OPT_SINR == 0 && OPT_CAL == 0 && OPT_EXPORT == 0) begin
      options.check_base_registers($test$plusargs("base_registers_all"));
    end
    errors += board.errors + host.errors + memory.errors + sinr_board.errors +
        export_check.errors + options.errors;
    $display("tb_top: %0d beats, %0d errors, sink held %0d cycles, ended in cycle %0d",
             board.beats_seen, errors, sink.held_cycles, sys.cycle);
    if (errors != 0) $fatal(1, "tb_top: FAIL with %0d errors", errors);
    $display("tb_top: PASS");
    $finish;
  end

endmodule
