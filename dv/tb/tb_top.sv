// Top-level testbench

module tb_top;

  import esm_tb_pkg::*;
  import esm_regs_pkg::*;

  `include "esm_build.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"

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
  longint reset_slot = -1;
  longint reset_offset;
  longint latency_limit;
  longint spread_limit;
  longint bank_poll = 64;
  longint progress_every = 20000;
  bit bank_probe;
  bit recommit;
  string exact_list;

  // Tag fault on one slice's link into the combining network
  bit fault_on;
  int fault_slice;
  int fault_symbol;
  int fault_re;
  int fault_count = 1;
  logic [TAG_W-1:0] fault_tag;
  bit fault_forcing;
  bit fault_modelled;
  longint fault_cycles;
  longint fault_issues;

  esm_case cfg;
  esm_cover cover_hits;
  longint dropped_nulls;
  esm_rng rng;
  esm_radio radio_model;
  esm_layer_sink sink;
  esm_sinr_sink sinr_sink;
  esm_axil_host host;
  esm_axi_mem memory;
  esm_scoreboard board;
  mailbox #(esm_beat) layer_beats;
  esm_option_env option_env;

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
    cover_hits.hit($sformatf("commit_code_%0d", status[REG_COMMIT_CODE_LSB+:REG_COMMIT_CODE_W]));
    if (status[REG_COMMIT_CODE_LSB+:REG_COMMIT_CODE_W] != REG_COMMIT_OK) begin
      fail($sformatf("commit status code %0d", status[REG_COMMIT_CODE_LSB+:REG_COMMIT_CODE_W]));
    end
    host.read_ok(REG_BANK_STATUS, status);
    if (status[REG_BANK_SHADOW_STATE_LSB+:REG_BANK_SHADOW_STATE_W] != REG_BANK_COMMITTED) begin
      fail($sformatf("shadow bank not committed, BANK_STATUS %08h", status));
    end
  endtask

  // Write a retiring shadow bank: a write that reaches it must get SLVERR and change nothing.
  // The value written is the one read, so a write let through alters no descriptor.
  task automatic probe_retiring(int number);
    logic [31:0] original;
    logic [31:0] read_back;
    logic [31:0] bank;
    logic [ 1:0] resp;
    bit   [19:0] address = REG_DESC_SHADOW_BASE + 20'(REG_D_FLOOR);
    host.read_ok(address, original);
    host.write(address, original, resp);
    host.read_ok(REG_BANK_STATUS, bank);
    host.read_ok(address, read_back);
    if (read_back !== original) begin
      fail($sformatf("retiring bank's D_FLOOR changed from %08h to %08h", original, read_back));
    end
    if (resp === 2'b10) begin
      $display("tb_top: write to the retiring bank before slot %0d refused in cycle %0d", number,
               sys.cycle);
    end else if (resp === 2'b00 &&
                 bank[REG_BANK_SHADOW_STATE_LSB+:REG_BANK_SHADOW_STATE_W] == REG_BANK_WRITABLE) begin
      // The release came between the poll and the write
      $display("tb_top: bank released before the probe write of slot %0d", number);
    end else begin
      fail($sformatf("write to the retiring bank before slot %0d returned %b, BANK_STATUS %08h",
                     number, resp, bank));
    end
  endtask

  // Commit a committed shadow again: SLVERR, BANK_BUSY with its fail bit alone, nothing changes
  task automatic commit_again(int number);
    logic [ 1:0] resp;
    logic [31:0] status;
    logic [31:0] fails;
    logic [31:0] bank;
    host.write(REG_BANK_CMD, 32'(1) << REG_BANK_CMD_COMMIT_BIT, resp);
    host.read_ok(REG_COMMIT_STATUS, status);
    cover_hits.hit($sformatf("commit_code_%0d", status[REG_COMMIT_CODE_LSB+:REG_COMMIT_CODE_W]));
    host.read_ok(REG_COMMIT_FAILS, fails);
    host.read_ok(REG_BANK_STATUS, bank);
    if (resp !== 2'b10 || status[REG_COMMIT_CODE_LSB+:REG_COMMIT_CODE_W] != REG_COMMIT_BANK_BUSY ||
        fails !== 32'(1) << REG_COMMIT_BANK_BUSY ||
        bank[REG_BANK_SHADOW_STATE_LSB+:REG_BANK_SHADOW_STATE_W] != REG_BANK_COMMITTED) begin
      fail($sformatf(
           "second commit before slot %0d: response %b, COMMIT_STATUS %0d, COMMIT_FAILS %05h, BANK_STATUS %08h",
           number,
           resp,
           status[REG_COMMIT_CODE_LSB+:REG_COMMIT_CODE_W],
           fails,
           bank
           ));
    end else begin
      $display("tb_top: second commit before slot %0d refused with BANK_BUSY, shadow still committed",
               number);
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
      bit probed = 0;
      if (!cfg.slot_regs[i]) continue;
      while (longint'(sys.cycle) <= radio_model.strobe_at[i-1] + 4) @(negedge clk);

      // Shadow bank writable again
      forever begin
        host.read_ok(REG_BANK_STATUS, bank);
        polls++;
        if (bank[REG_BANK_SHADOW_STATE_LSB+:REG_BANK_SHADOW_STATE_W] == REG_BANK_WRITABLE) break;
        if (longint'(sys.cycle) >= radio_model.strobe_at[i]) break;
        if (bank_probe && !probed &&
            bank[REG_BANK_SHADOW_STATE_LSB+:REG_BANK_SHADOW_STATE_W] == REG_BANK_RETIRING) begin
          probe_retiring(cfg.slot_number[i]);
          probed = 1;
        end
        wait_cycles(bank_poll);
      end
      if (bank[REG_BANK_SHADOW_STATE_LSB+:REG_BANK_SHADOW_STATE_W] != REG_BANK_WRITABLE) begin
        fail($sformatf("shadow bank not writable before the strobe of slot %0d, BANK_STATUS %08h",
                       cfg.slot_number[i], bank));
        continue;
      end
      // The bank of the slot before last is read until its last symbol's readout, which ends
      // after this strobe, so a probe must have found it retiring
      if (bank_probe && !probed && i >= 2 && cfg.commit_code[i-1] == 0) begin
        fail($sformatf("shadow bank writable at the first poll after the strobe of slot %0d",
                       cfg.slot_number[i-1]));
      end
      started = longint'(sys.cycle);
      $display("tb_top: shadow writable in cycle %0d after %0d polls, BANK_STATUS %08h", started,
               polls, bank);
      $display("tb_top: that is %0d cycles after the strobe of slot %0d",
               started - radio_model.strobe_at[i-1], cfg.slot_number[i-1]);

      commit_resp = cfg.commit_code[i] == 0 ? 2'b00 : 2'b10;
      host.play($sformatf("%s/regs_slot%0d.txt", case_dir, i), count, commit_resp);
      $display("tb_top: %0d register writes for slot %0d played in cycles %0d to %0d", count,
               cfg.slot_number[i], started, sys.cycle);
      if (longint'(sys.cycle) >= radio_model.strobe_at[i]) begin
        fail($sformatf("descriptor of slot %0d committed after its strobe", cfg.slot_number[i]));
      end

      // Commit outcome and bank state
      host.read_ok(REG_COMMIT_STATUS, status);
      cover_hits.hit($sformatf("commit_code_%0d", status[REG_COMMIT_CODE_LSB+:REG_COMMIT_CODE_W]));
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
      if (recommit && cfg.commit_code[i] == 0) commit_again(cfg.slot_number[i]);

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
    option_env.reset_marker(marker);
  endtask

  function automatic void release_sinks();
    sink.force_stall = 0;
    option_env.release_sink();
  endfunction

  // Stall the sink in mid-traffic, or the SINR sink, or wait for an export burst
  task automatic stall_sink();
    bit stalled;
    option_env.stall(stalled);
    if (stalled) return;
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

    // Request at a given point of a slot, or with the sink stalled
    if (reset_slot >= 0) begin
      while (longint'(sys.cycle) < radio_model.strobe_at[reset_slot] + reset_offset) @(negedge clk);
      $display("tb_top: datapath reset %0d cycles after the strobe of slot %0d", reset_offset,
               cfg.slot_number[reset_slot]);
    end else begin
      stall_sink();
    end
    if (sink.force_stall && layer.tvalid === 1'b1) cover_hits.hit("dp_reset_sink_stalled");
    played_start = radio_model.played;
    board.reset_started(longint'(sys.cycle));
    host.write_ok(REG_DP_CTRL, 32'(1) << REG_DP_REQUEST_BIT);
    after_write = radio_model.played;
    $display("tb_top: datapath reset requested, response by cycle %0d", sys.cycle);
    option_env.reset_requested();

    // Release the sink after the hold, and follow the clear of 16 cycles
    forever begin
      if (dp_clear === 1'b1) begin
        if (high == 0) begin
          rise = longint'(sys.cycle);
          $display("tb_top: datapath clear from cycle %0d, sink %s", rise,
                   sink.force_stall ? "still stalled" : "not stalled");
          option_env.clear_started();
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
    // The model clears the factors for the slot after the reset's own
    if (reset_slot >= 0 && keep_slot != reset_slot + 1) begin
      fail($sformatf("the datapath reset ended in slot index %0d, after the model's slot %0d",
                     keep_slot - 1, reset_slot));
    end
    reset_marker(keep_slot);
  endtask

  // Hard reset with the sink stalled, then an access in the first cycle after it
  task automatic hard_reset_test();
    logic [ 1:0] read_resp;
    logic [ 1:0] write_resp;
    logic [31:0] data;

    stall_sink();
    board.reset_started(longint'(sys.cycle));
    hard_reset(8);
    option_env.hard_reset();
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
      // Count only from the first slot that is checked after a reset
      if (sys.rst_n !== 1'b1 || longint'(sys.cycle) < watch_from) begin
        idle = 0;
        continue;
      end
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

  // Tag of a faulted RE of the first slot, live or backlog
  function automatic bit fault_target(logic [TAG_W-1:0] tag);
    int re = SC_PER_PRB * int'(tag[TAG_PRB_LSB+:PRB_W]) + int'(tag[TAG_SC_LSB+:SC_IN_PRB_W]);
    if (!(tag[TAG_KIND_LSB+:KIND_W] inside {KIND_LIVE, KIND_BACKLOG})) return 0;
    if (int'(tag[TAG_SLOT_LSB+:SLOT_W]) != cfg.slot_number[0]) return 0;
    if (int'(tag[TAG_SYM_LSB+:SYM_W]) != fault_symbol) return 0;
    return re >= fault_re && re < fault_re + fault_count;
  endfunction

  // Force the chosen slice's tag while the scheduler expects a faulted RE. The force is
  // placed and lifted at the falling edge, so the combining network samples it in the
  // cycles of the faulted link words only.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_tag_fault
    always @(negedge clk) begin
      if (fault_on && fault_slice == slice && sys.rst_n === 1'b1) begin
        if (dut.sch_cmb_valid === 1'b1 && fault_target(dut.sch_cmb_tag)) begin
          fault_tag = ~dut.sch_cmb_tag;
          fault_cycles++;
          if (dut.sch_cmb_part == '0) fault_issues++;
          force dut.mf_link_all[slice*LINK_W+LINK_TAG_LSB+:TAG_W] = fault_tag;
          fault_forcing = 1'b1;
        end else if (fault_forcing) begin
          release dut.mf_link_all[slice*LINK_W+LINK_TAG_LSB+:TAG_W];
          fault_forcing = 1'b0;
        end
      end
    end
  end

  // Tag fault that the model predicts, from the case folder: slice, symbol, first RE and count
  function automatic bit read_fault(string path);
    int fd = $fopen(path, "r");
    string line;
    int slice;
    int symbol;
    int re;
    int count;
    if (fd == 0) return 0;
    if ($fgets(line, fd) <= 0 || $sscanf(line, "%d %d %d %d", slice, symbol, re, count) != 4) begin
      $fatal(1, "tb_top: FAIL, %s cannot be read", path);
    end
    $fclose(fd);
    fault_slice = slice;
    fault_symbol = symbol;
    fault_re = re;
    fault_count = count;
    return 1;
  endfunction

  // Expect the incomplete flag on the faulted REs. Without a modelled fault the data are the
  // model's for a slice that contributes zero, and the flag is set here.
  function automatic void fault_expect();
    int changed = 0;
    foreach (board.exp_tuser[i]) begin
      logic [LAYER_TUSER_W-1:0] tuser = board.exp_tuser[i];
      int re = SC_PER_PRB * int'(tuser[LTU_PRB_LSB+:PRB_W]) + int'(tuser[LTU_SC_LSB+:SC_IN_PRB_W]);
      if (board.exp_tkeep[i] === '0) continue;
      if (int'(tuser[LTU_SLOT_LSB+:SLOT_W]) != cfg.slot_number[0]) continue;
      if (int'(tuser[LTU_SYM_LSB+:SYM_W]) != fault_symbol) continue;
      if (re < fault_re || re >= fault_re + fault_count) continue;
      if (fault_modelled) begin
        if (tuser[LTU_INCOMPLETE_BIT] !== 1'b1) fail($sformatf("model RE %0d not incomplete", re));
      end else begin
        if (tuser[LTU_INCOMPLETE_BIT] !== 1'b0) fail($sformatf("model RE %0d already incomplete", re));
        board.exp_tuser[i][LTU_INCOMPLETE_BIT] = 1'b1;
      end
      changed++;
    end
    $display("tb_top: tag fault on slice %0d, slot %0d symbol %0d, REs %0d to %0d, %0d beats flagged%s",
             fault_slice, cfg.slot_number[0], fault_symbol, fault_re, fault_re + fault_count - 1,
             changed, fault_modelled ? " with data and TAG_ERR from the model" : "");
    if (changed != fault_count) begin
      fail($sformatf("%0d expected beats carry the faulted REs, expected %0d", changed,
                     fault_count));
    end
    if (!fault_modelled) board.own_counter["TAG_ERR"] = 1;
  endfunction

  // TAG_ERR counts each faulted link cycle, and its status bit drives irq through its mask
  task automatic fault_check();
    logic [31:0] status;
    logic [31:0] count;
    longint wanted = 2 * longint'(fault_count);
    host.read_ok(REG_CNT_TAG_ERR, count);
    $display("tb_top: tag fault forced in %0d cycles on %0d RE issues, TAG_ERR %0d", fault_cycles,
             fault_issues, count);
    if (fault_issues != fault_count || fault_cycles != wanted) begin
      fail($sformatf("fault placed on %0d RE issues in %0d cycles, expected %0d in %0d",
                     fault_issues, fault_cycles, fault_count, wanted));
    end
    if (longint'(count) != wanted) begin
      fail($sformatf("TAG_ERR reads %0d, expected %0d", count, wanted));
    end

    // Status bit and irq under the mask
    host.read_ok(REG_STATUS, status);
    if (status[REG_STATUS_TAG_ERR_BIT] !== 1'b1) fail($sformatf("STATUS %08h without TAG_ERR", status));
    host.write_ok(REG_IRQ_MASK, 32'(1) << REG_STATUS_TAG_ERR_BIT);
    wait_cycles(6);
    if (irq !== 1'b1) fail("irq low with the TAG_ERR status bit unmasked");
    host.write_ok(REG_IRQ_MASK, 32'h0000_FFFF & ~(32'(1) << REG_STATUS_TAG_ERR_BIT));
    wait_cycles(6);
    if (irq !== ((status[15:0] & ~(16'(1) << REG_STATUS_TAG_ERR_BIT)) != 0)) begin
      fail($sformatf("irq %b with STATUS %04h and TAG_ERR masked", irq, status[15:0]));
    end

    // Clear the bit, it stays clear and irq drops
    host.write_ok(REG_STATUS, 32'(1) << REG_STATUS_TAG_ERR_BIT);
    host.write_ok(REG_IRQ_MASK, 32'(1) << REG_STATUS_TAG_ERR_BIT);
    wait_cycles(6);
    read_expect(REG_STATUS, 32'(1) << REG_STATUS_TAG_ERR_BIT, 32'h0, "TAG_ERR status after clear");
    if (irq !== 1'b0) fail("irq high after the TAG_ERR status bit was cleared");
    host.write_ok(REG_IRQ_MASK, 32'h0);
  endtask

  // Host writes of CAL_CTRL and CAL_EVENTS during the run, from cal_ctrl.txt of the case: each
  // write at its cycle after the first strobe, then the reads and the irq that the model expects
  // right after it
  bit cal_writes_done = 1'b1;

  task automatic cal_ctrl_writes();
    int fd = $fopen({case_dir, "/cal_ctrl.txt"}, "r");
    string line;
    string kind;
    int number = 0;
    longint at;
    bit [31:0] value;
    bit [31:0] address;
    bit [31:0] expected;
    bit [31:0] mask;
    string name;
    string written = "CAL_CTRL";
    string effect;
    logic [31:0] data;
    logic [1:0] resp;
    if (fd == 0) return;
    if (test != "normal") begin
      fail($sformatf("cal_ctrl.txt is not played in a %s test", test));
      $fclose(fd);
      return;
    end
    while ($fgets(line, fd) > 0) begin
      number++;
      if ($sscanf(line, "%s", kind) != 1) continue;
      if (kind == "write") begin
        if ($sscanf(line, "write %d %h %h %s %s", at, address, value, written, effect) != 5) begin
          fail($sformatf("cal_ctrl.txt:%0d: unparsed line", number));
          break;
        end
        if (longint'(sys.cycle) > strobe0 + at) begin
          fail($sformatf("%s write due in cycle %0d comes late", written, strobe0 + at));
        end
        while (longint'(sys.cycle) < strobe0 + at) @(negedge clk);
        host.write(address[19:0], value, resp);
        $display("tb_top: %s written with %08h in cycle %0d, response %b", written, value,
                 sys.cycle, resp);
        if (resp !== 2'b00) fail($sformatf("%s write answered %b", written, resp));
        if (cover_hits != null) begin
          if (effect == "events") cover_hits.hit("cal_events_write");
          else if (effect == "keeps") cover_hits.hit("cal_ctrl_write_keeps");
          else cover_hits.hit("cal_ctrl_write_changes");
        end
      end else if (kind == "read") begin
        if ($sscanf(line, "read %h %h %h %s", address, expected, mask, name) != 4) begin
          fail($sformatf("cal_ctrl.txt:%0d: unparsed line", number));
          break;
        end
        host.read_ok(address[19:0], data);
        if ((data & mask) !== (expected & mask)) begin
          fail($sformatf("after the %s write %s reads %08h, expected %08h under mask %08h",
                         written, name, data, expected, mask));
        end
      end else if (kind == "irq") begin
        if ($sscanf(line, "irq %h %h", mask, expected) != 2) begin
          fail($sformatf("cal_ctrl.txt:%0d: unparsed line", number));
          break;
        end
        host.write_ok(REG_IRQ_MASK, mask);
        wait_cycles(6);
        if (irq !== expected[0]) begin
          fail($sformatf("after the %s write irq is %b under mask %08h, expected %0d", written,
                         irq, mask, expected[0]));
        end
        host.write_ok(REG_IRQ_MASK, 32'h0);
        $display("tb_top: reads after the %s write done in cycle %0d", written, sys.cycle);
      end else begin
        fail($sformatf("cal_ctrl.txt:%0d: unknown line %s", number, kind));
        break;
      end
    end
    $fclose(fd);
  endtask

  // Print the cycle count every progress_every cycles and flush it at once, because the
  // simulator buffers its output to a pipe and a run that stops advancing must show in its log
  always @(negedge clk) begin
    if (progress_every > 0 && sys.cycle != 0 && longint'(sys.cycle) % progress_every == 0) begin
      $display("tb_top: cycle %0d", sys.cycle);
      $fflush();
    end
  end

  // Flags of the accepted layer beats
  always @(posedge clk) begin
    if (cover_hits != null && sys.rst_n === 1'b1 && layer.tvalid === 1'b1 && layer.tready === 1'b1) begin
      if (layer.tkeep !== '0) begin
        if (layer.tuser[LTU_FLOORED_BIT] === 1'b1) cover_hits.hit("floored_pivot");
        if (layer.tuser[LTU_INCOMPLETE_BIT] === 1'b1) cover_hits.hit("incomplete_re");
      end else if (layer.tlast === 1'b1 && layer.tuser[LTU_DROPPED_BIT] === 1'b1) begin
        cover_hits.hit("live_drop_null_beat");
        dropped_nulls++;
      end
    end
  end

  // Points of the played slots and of the drop and error counters
  task automatic count_cover();
    logic [31:0] live_drop;
    logic [31:0] discard;
    logic [31:0] tag_errors;
    foreach (radio_model.strobe_at[i]) begin
      if (radio_model.strobe_at[i] <= longint'(sys.cycle)) cover_hits.slot_played(i);
    end
    host.read_ok(REG_CNT_LIVE_DROP, live_drop);
    host.read_ok(REG_CNT_BACKLOG_DISCARD, discard);
    host.read_ok(REG_CNT_TAG_ERR, tag_errors);
    if (longint'(live_drop) > dropped_nulls) cover_hits.hit("live_drop_no_null_beat");
    if (discard != 0) cover_hits.hit("backlog_discard");
    if (tag_errors != 0) cover_hits.hit("tag_error");

    // Cause of the last failed solve, which the final reads compared with the model
    if (OPT_CAL != 0) begin
      logic [31:0] cal_status;
      host.read_ok(REG_CAL_STATUS, cal_status);
      if (cal_status[REG_CAL_NO_ANCHOR_BIT]) cover_hits.hit("cal_fail_no_anchor");
      if (cal_status[REG_CAL_SILENT_REF_BIT]) cover_hits.hit("cal_fail_silent_ref");
    end
  endtask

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
    void'($value$plusargs("seed=%d", seed));
    if ($value$plusargs("watchdog=%d", value)) watchdog_limit = value;
    if ($value$plusargs("reset_beat=%d", value)) reset_beat = value;
    if ($value$plusargs("reset_hold=%d", value)) reset_hold = value;
    if ($value$plusargs("latency_limit=%d", value)) latency_limit = value;
    if ($value$plusargs("spread_limit=%d", value)) spread_limit = value;
    if ($value$plusargs("bank_poll=%d", value)) bank_poll = value;
    if ($value$plusargs("progress=%d", value)) progress_every = value;
    if ($value$plusargs("reset_slot=%d", value)) reset_slot = value;
    if ($value$plusargs("reset_offset=%d", value)) reset_offset = value;
    bank_probe = $test$plusargs("bank_probe");
    if ($value$plusargs("tag_fault_slice=%d", value)) begin
      fault_on = 1;
      fault_slice = int'(value);
      if (!$value$plusargs("tag_fault_symbol=%d", value))
        $fatal(1, "tb_top: +tag_fault_slice needs +tag_fault_symbol");
      fault_symbol = int'(value);
      if (!$value$plusargs("tag_fault_re=%d", value))
        $fatal(1, "tb_top: +tag_fault_slice needs +tag_fault_re");
      fault_re = int'(value);
      if ($value$plusargs("tag_fault_count=%d", value)) fault_count = int'(value);
      if (fault_slice < 0 || fault_slice >= NUM_SLICES || fault_count < 1)
        $fatal(1, "tb_top: bad tag fault settings");
    end
    if (read_fault({case_dir, "/tag_fault.txt"})) begin
      if (fault_on) $fatal(1, "tb_top: the case brings its tag fault, give no +tag_fault_slice");
      fault_on = 1;
      fault_modelled = 1;
    end
    if (fault_on && (fault_slice < 0 || fault_slice >= NUM_SLICES || fault_count < 1))
      $fatal(1, "tb_top: bad tag fault settings");
    recommit = $test$plusargs("recommit");
    if ($value$plusargs("exact_counters=%s", text)) exact_list = text;
    if (!(test inside {"normal", "soft_reset", "hard_reset"}))
      $fatal(1, "tb_top: unknown +test=%s", test);
    $display(
        "tb_top: test %s, case %s, seed %0d, backpressure %s, build SINR %0d CAL %0d EXPORT %0d",
        test, case_dir, seed, backpressure, OPT_SINR, OPT_CAL, OPT_EXPORT);

    // Case files
    rng = new(seed);
    cfg = new();
    if (!cfg.load(case_dir)) $fatal(1, "tb_top: FAIL, the case layout cannot be read");
    cover_hits = new();
    if (!cover_hits.load(case_dir)) $fatal(1, "tb_top: FAIL, the cover point files cannot be opened");
    if (cfg.later_descriptors() && test != "normal" && !(test == "soft_reset" && reset_slot >= 0))
    begin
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
    if (fault_on) fault_expect();
    while (exact_list != "") begin
      int comma;
      comma = exact_list.len();
      for (int i = 0; i < exact_list.len(); i++) begin
        if (exact_list[i] == ",") begin
          comma = i;
          break;
        end
      end
      board.exact_counter[exact_list.substr(0, comma - 1)] = 1;
      $display("tb_top: counter %s compared exactly", exact_list.substr(0, comma - 1));
      exact_list = comma < exact_list.len() ? exact_list.substr(comma + 1, exact_list.len() - 1) : "";
    end
    sink = new(layer, sys, rng, layer_beats);
    if (!sink.configure(backpressure)) $fatal(1, "tb_top: unknown +backpressure=%s", backpressure);
    option_env = new(sys, axi, sinr, OPT_SINR != 0, OPT_CAL != 0, OPT_EXPORT != 0);
    if (!option_env.make_sink(seed)) $fatal(1, "tb_top: FAIL, bad SINR sink settings");
    sinr_sink = option_env.sinr_sink;
    host = new(axil, sys, rng);
    host.idle();
    memory = new(axi, sys, rng);
    option_env.setup(case_dir, test, cfg, board, radio_model, host, memory);

    // Rules of the scoreboard
    board.strict_order = cfg.order_exact && sink.mode == "none" && test == "normal";
    board.drops_allowed = $test$plusargs("allow_drops") ||
        sink.longest_holdoff() > SKID_BUDGET_CYCLES;
    board.flush_allowed = test == "soft_reset";
    board.latency_limit = latency_limit;
    board.spread_limit = spread_limit;
    board.latency_held = sink.mode == "none" && !board.drops_allowed;
    if (!board.load_window()) $fatal(1, "tb_top: FAIL, the latency windows cannot be read");
    if (board.strict_order) $display("tb_top: live and backlog packets in the model's order");
    else $display("tb_top: live and backlog packets each in order, interleaving free");
    if (board.drops_allowed) $display("tb_top: live drops allowed, counted from the stream");
    if (sink.longest_holdoff() > 0) begin
      $display("tb_top: longest sink hold-off %0d cycles, skid budget %0d cycles",
               sink.longest_holdoff(), SKID_BUDGET_CYCLES);
    end

    fork
      sink.run();
      sinr_sink.run();
      memory.run();
      board.run();
      option_env.run();
    join_none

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
    cal_writes_done = 1'b0;
    fork
      begin
        cal_ctrl_writes();
        cal_writes_done = 1'b1;
      end
    join_none

    case (test)
      "soft_reset": soft_reset_test();
      "hard_reset": hard_reset_test();
      default: ;
    endcase
    wait_end();
    while (!cal_writes_done) @(negedge clk);
    option_env.wait_done();

    // Final checks
    void'(board.finish());
    board.check_counters(host, test == "normal");
    option_env.finish(keep_slot);
    check_status();
    if (fault_on) fault_check();
    errors += sink.trigger_failures();
    option_env.base_checks();
    count_cover();
    errors += board.errors + host.errors + option_env.error_count();
    $display("tb_top: %0d beats, %0d errors, sink held %0d cycles, ended in cycle %0d",
             board.beats_seen, errors, sink.held_cycles, sys.cycle);
    if (errors != 0) $fatal(1, "tb_top: FAIL with %0d errors", errors);
    cover_hits.write();
    $display("tb_top: PASS");
    $finish;
  end

endmodule
