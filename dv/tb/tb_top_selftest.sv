// Self-test of the option checks of the top testbench

module tb_top_selftest;

  import esm_tb_pkg::*;

  logic clk = 1'b0;
  always #1.017ns clk = ~clk;

  esm_sys_if sys (.clk(clk));
  esm_axi_if axi (.clk(clk));

  string out_dir = "build/test/tb_top_selftest";
  esm_rng rng;
  esm_case cfg;
  int failures;

  // Expected SINR beats: two slots of two occasions, occasion sizes 4, 3, 4 and 2 PRBs
  logic [36:0] beat_tuser[$];
  logic [31:0] beat_tkeep[$];
  logic beat_tlast[$];
  logic [255:0] beat_tdata[$];

  function automatic void verdict(string scenario, bit passed);
    if (passed) begin
      $display("selftest: %s as expected", scenario);
    end else begin
      $display("selftest: ERROR %s", scenario);
      failures++;
    end
  endfunction

  // Write the SINR beats, and keep them for the scenarios
  function automatic void make_sinr(string path);
    int fd = $fopen(path, "w");
    int sizes[4] = '{4, 3, 4, 2};
    for (int o = 0; o < 4; o++) begin
      for (int b = 0; b < sizes[o]; b++) begin
        logic [ 36:0] tuser = '0;
        logic [255:0] tdata;
        tuser[STU_SLOT_LSB+:10] = 10'(o < 2 ? 3 : 4);
        tuser[STU_OCCASION_BIT] = 1'(o % 2);
        tuser[STU_PRB_LSB+:9] = 9'(2 * b + o);
        tuser[STU_FLOORED_LSB+:16] = 16'(rng.next());
        for (int w = 0; w < 8; w++) tdata[32*w+:32] = rng.next();
        beat_tuser.push_back(tuser);
        beat_tkeep.push_back(32'h0000_FFFF);
        beat_tlast.push_back(b == sizes[o] - 1);
        beat_tdata.push_back(tdata);
        $fwrite(fd, "%010h %08h %0d %064h\n", tuser, 32'h0000_FFFF, b == sizes[o] - 1, tdata);
      end
    end
    $fclose(fd);
  endfunction

  function automatic esm_beat sinr_beat(int index);
    esm_beat beat = new();
    beat.tuser = 40'(beat_tuser[index]);
    beat.tkeep = 64'(beat_tkeep[index]);
    beat.tlast = beat_tlast[index];
    beat.tdata = 512'(beat_tdata[index]);
    beat.cycle = longint'(sys.cycle);
    return beat;
  endfunction

  // Play beats through a new SINR board and return its error count
  task automatic play_sinr(string scenario, int order[$], bit drops, bit expect_drop, bit flush,
                           int flip, output int errors, output longint dropped);
    mailbox #(esm_beat) beats = new();
    esm_sinr_board board = new(cfg, sys, beats);
    $display("selftest: SINR scenario: %s", scenario);
    if (!board.load({out_dir, "/expected_sinr.txt"}))
      $fatal(1, "selftest: cannot load the SINR file");
    board.drops_allowed = drops;
    board.expect_drop   = expect_drop;
    board.flush_allowed = flush;
    fork
      board.run();
    join_none
    foreach (order[i]) begin
      esm_beat beat;
      if (order[i] == -1) begin
        // Flush null beat of the open occasion
        beat = sinr_beat(order[i-1]);
        beat.tkeep = '0;
        beat.tdata = '0;
        beat.tlast = 1'b1;
        beat.tuser[STU_FLUSH_BIT] = 1'b1;
      end else if (order[i] == -2) begin
        beat = new();
        beat.marker = 1;
        beat.keep_from_slot = 1;
      end else begin
        beat = sinr_beat(order[i]);
        if (i == flip) beat.tdata[5] = ~beat.tdata[5];
      end
      beats.put(beat);
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
    errors  = board.finish();
    dropped = board.dropped_beats;
    disable fork;
  endtask

  task automatic sinr_scenarios();
    int errors;
    longint dropped;
    int all[$];
    int cut[$];
    int flushed[$];
    for (int i = 0; i < beat_tuser.size(); i++) all.push_back(i);

    play_sinr("every beat in order", all, 0, 0, 0, -1, errors, dropped);
    verdict("every beat in order passes", errors == 0);

    play_sinr("one TDATA bit flipped", all, 0, 0, 0, 5, errors, dropped);
    verdict("a flipped TDATA bit fails", errors > 0);

    all.delete(12);
    play_sinr("last beat missing", all, 0, 0, 0, -1, errors, dropped);
    verdict("a missing beat fails", errors > 0);

    // First occasion cut after one beat, the rest whole
    cut = '{0, 4, 5, 6, 7, 8, 9, 10, 11, 12};
    play_sinr("first occasion cut, drops allowed", cut, 1, 1, 0, -1, errors, dropped);
    verdict("a cut occasion followed by whole ones passes with three beats dropped",
            errors == 0 && dropped == 3);
    play_sinr("first occasion cut, drops not allowed", cut, 0, 0, 0, -1, errors, dropped);
    verdict("a cut occasion fails without drops allowed", errors > 0);

    // Last occasion cut: no recovery
    cut = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11};
    play_sinr("last occasion cut", cut, 1, 1, 0, -1, errors, dropped);
    verdict("a drop without a later whole occasion fails", errors > 0);

    all = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12};
    play_sinr("drop expected, none came", all, 1, 1, 0, -1, errors, dropped);
    verdict("an expected drop that does not come fails", errors > 0);

    // Datapath reset: two beats, flush null beat, slot 4 whole
    flushed = '{0, 1, -1, -2, 7, 8, 9, 10, 11, 12};
    play_sinr("flush null beat and reset", flushed, 0, 0, 1, -1, errors, dropped);
    verdict("a flush null beat and a reset marker pass", errors == 0);
    play_sinr("flush null beat outside a reset test", flushed, 0, 0, 0, -1, errors, dropped);
    verdict("a flush null beat fails outside a reset test", errors > 0);
  endtask

  // AXI4 master: one burst, data after the address
  task automatic write_burst(longint address, int length, bit [255:0] data[$],
                             output bit [1:0] resp);
    axi.awaddr  = 32'(address);
    axi.awlen   = 8'(length - 1);
    axi.awsize  = 3'd5;
    axi.awburst = 2'b01;
    axi.awvalid = 1'b1;
    do @(posedge clk); while (!axi.awready);
    @(negedge clk);
    axi.awvalid = 1'b0;
    for (int b = 0; b < length; b++) begin
      axi.wdata  = data[b];
      axi.wstrb  = '1;
      axi.wlast  = b == length - 1;
      axi.wvalid = 1'b1;
      do @(posedge clk); while (!axi.wready);
      @(negedge clk);
    end
    axi.wvalid = 1'b0;
    axi.bready = 1'b1;
    do @(posedge clk); while (!axi.bvalid);
    resp = axi.bresp;
    @(negedge clk);
    axi.bready = 1'b0;
  endtask

  // Export of one occasion (2 PRBs) into a region, the same layout as the export unit
  task automatic export_occasion(longint region, int slot, int occasion, int seed,
                                 ref int error_responses);
    for (int p = 0; p < 2; p++) begin
      bit [255:0] entry = '0;
      bit [255:0] record[$];
      bit [1:0] resp;
      esm_rng values = new(seed + p);
      for (int i = 0; i < 128; i++) record.push_back({8{values.next()}});
      for (int burst = 0; burst < 8; burst++) begin
        bit [255:0] data[$];
        for (int b = 0; b < 16; b++) data.push_back(record[16*burst+b]);
        write_burst(64'h0010_0000 + 4096 * (2 * region + longint'(p)) + 512 * longint'(burst), 16,
                    data, resp);
        if (resp != 2'b00) error_responses++;
      end
      entry[127:0] = {4{values.next()}};
      entry[137:128] = 10'(slot);
      entry[144] = 1'(occasion);
      entry[191:160] = 32'(seed);
      write_burst(64'h0020_0000 + 32 * (2 * region + longint'(p)), 1, '{entry}, resp);
      if (resp != 2'b00) error_responses++;
    end
  endtask

  // Expected image of the memory, optionally with one bit flipped
  function automatic void write_image(esm_axi_mem memory, string path, longint flip_at);
    int fd = $fopen(path, "w");
    foreach (memory.written_beat[address]) begin
      bit [255:0] data;
      void'(esm_export_check::read_beat(memory, address, data));
      if (address == flip_at) data[0] = ~data[0];
      $fwrite(fd, "%08h %064h\n", address, data);
    end
    $fclose(fd);
  endfunction

  task automatic export_scenarios();
    esm_axi_mem memory = new(axi, sys, rng);
    esm_axi_mem moved = new(axi, sys, rng);
    esm_export_check check;
    int error_responses = 0;
    int fd;

    // Register list of the ring: base, 2 records per region, entries, 2 regions
    fd = $fopen({out_dir, "/regs.txt"}, "w");
    $fwrite(fd, "00038 00100000\n0003c 00000002\n00040 00200000\n00034 00000201\n");
    $fclose(fd);

    axi.awvalid = 1'b0;
    axi.wvalid = 1'b0;
    axi.bready = 1'b0;
    memory.aw_ready_percent = 40;
    memory.w_ready_percent = 50;
    memory.max_response_delay = 20;
    memory.slverr_percent = 30;
    fork
      memory.run();
    join_none
    export_occasion(0, 3, 0, 100, error_responses);
    export_occasion(1, 3, 1, 200, error_responses);
    repeat (30) @(negedge clk);
    disable fork;
    memory.finish();
    verdict($sformatf(
            "%0d SLVERR responses counted by the memory and by the master", memory.error_responses),
            memory.error_responses == longint'(error_responses) && error_responses > 0 &&
                memory.quiet());

    write_image(memory, {out_dir, "/expected_export.txt"}, -1);
    check = new(out_dir, sys);
    void'(check.load({out_dir, "/expected_export.txt"}));
    check.compare_exact(memory);
    verdict("the written image passes the exact compare", check.errors == 0);
    check.compare_relocated(memory, cfg, 0);
    verdict("the written image passes the relocated compare", check.errors == 0);

    write_image(memory, {out_dir, "/expected_export.txt"}, 64'h0010_1000 + 32 * 7);
    check = new(out_dir, sys);
    void'(check.load({out_dir, "/expected_export.txt"}));
    check.compare_exact(memory);
    verdict("a flipped record bit fails the exact compare", check.errors > 0);
    check.errors = 0;
    check.compare_relocated(memory, cfg, 0);
    verdict("a flipped record bit fails the relocated compare", check.errors > 0);

    // The same occasions with the regions swapped, as after a reset
    write_image(memory, {out_dir, "/expected_export.txt"}, -1);
    moved.max_response_delay = 3;
    fork
      moved.run();
    join_none
    export_occasion(1, 3, 0, 100, error_responses);
    export_occasion(0, 3, 1, 200, error_responses);
    repeat (30) @(negedge clk);
    disable fork;
    check = new(out_dir, sys);
    void'(check.load({out_dir, "/expected_export.txt"}));
    check.compare_relocated(moved, cfg, 0);
    verdict("swapped regions pass the relocated compare", check.errors == 0);
    check.errors = 0;
    check.compare_exact(moved);
    verdict("swapped regions fail the exact compare", check.errors > 0);

    // An occasion missing after the reset
    moved.erase();
    check.errors = 0;
    check.compare_relocated(moved, cfg, 0);
    verdict("an empty image fails the relocated compare", check.errors > 0);
  endtask

  initial begin
    int fd;
    void'($value$plusargs("out=%s", out_dir));
    rng = new(1);
    sys.rst_n = 1'b0;
    cfg = new();
    cfg.dir = out_dir;
    cfg.slot_number = '{3, 4};
    make_sinr({out_dir, "/expected_sinr.txt"});
    repeat (4) @(negedge clk);
    sys.rst_n = 1'b1;

    sinr_scenarios();
    export_scenarios();

    if (failures != 0) $fatal(1, "selftest: FAIL, %0d scenarios", failures);
    $display("selftest: PASS");
    $finish;
  end

endmodule
