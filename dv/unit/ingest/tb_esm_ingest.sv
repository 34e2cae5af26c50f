// Ingest testbench

module tb_esm_ingest;

  `include "esm_params.vh"
  `include "esm_desc.vh"

  localparam int SLICE = 5;
  localparam int MAX_ERRORS = 20;

  typedef struct {
    int cycle;
    byte kind;
    logic [31:0] value;
    bit first;
    bit last;
    logic [15:0] meta;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_dp_clear = 1'b0;
  logic [CPLX_W-1:0] s_tdata = '0;
  logic [4:0] s_tuser = '0;
  logic s_tvalid = 1'b0;
  logic sch_sym_valid = 1'b0;
  logic [SYM_W-1:0] sch_sym_num = '0;
  logic [SLOT_W-1:0] sch_sym_slot = '0;
  logic [CP_W-1:0] sch_sym_cp = '0;
  logic [FFT_SIZE_W-1:0] sch_sym_size = '0;
  logic [CADENCE_W-1:0] sch_sym_cadence = 3'd1;
  logic sch_sym_dbank = 1'b0;
  logic [SYMT_W-1:0] sch_sym_type = '0;
  logic [DESC_W-1:0] reg_desc0;
  logic [DESC_W-1:0] reg_desc1;
  logic [ANT_PER_SLICE*GAIN_W-1:0] reg_slice_gain0;
  logic [ANT_PER_SLICE*GAIN_W-1:0] reg_slice_gain1;
  logic [ANT_PER_SLICE-1:0] reg_slice_mask0;
  logic [ANT_PER_SLICE-1:0] reg_slice_mask1;
  logic reg_intake_stop = 1'b0;
  logic ing_valid;
  logic [CPLX_W-1:0] ing_data;
  logic ing_first;
  logic ing_last;
  logic ing_abort;
  logic [FFT_SIZE_W-1:0] ing_size;
  logic [SYM_W-1:0] ing_sym;
  logic [SLOT_W-1:0] ing_slot;
  logic evt_misalign;
  logic [ANT_PER_SLICE-1:0] evt_sat;
  logic evt_reset_discard;

  // Select the fields of the slice under test, as esm_top does
  assign reg_slice_gain0 = reg_desc0[DESC_GAIN_LSB+SLICE*ANT_PER_SLICE*GAIN_W+:ANT_PER_SLICE*GAIN_W];
  assign reg_slice_gain1 = reg_desc1[DESC_GAIN_LSB+SLICE*ANT_PER_SLICE*GAIN_W+:ANT_PER_SLICE*GAIN_W];
  assign reg_slice_mask0 = reg_desc0[DESC_ANT_MASK_LSB+SLICE*ANT_PER_SLICE+:ANT_PER_SLICE];
  assign reg_slice_mask1 = reg_desc1[DESC_ANT_MASK_LSB+SLICE*ANT_PER_SLICE+:ANT_PER_SLICE];

  esm_ingest u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .s_tdata(s_tdata),
      .s_tuser(s_tuser),
      .s_tvalid(s_tvalid),
      .sch_sym_valid(sch_sym_valid),
      .sch_sym_num(sch_sym_num),
      .sch_sym_slot(sch_sym_slot),
      .sch_sym_cp(sch_sym_cp),
      .sch_sym_size(sch_sym_size),
      .sch_sym_cadence(sch_sym_cadence),
      .sch_sym_dbank(sch_sym_dbank),
      .sch_sym_type(sch_sym_type),
      .reg_slice_gain0(reg_slice_gain0),
      .reg_slice_gain1(reg_slice_gain1),
      .reg_slice_mask0(reg_slice_mask0),
      .reg_slice_mask1(reg_slice_mask1),
      .reg_intake_stop(reg_intake_stop),
      .ing_valid(ing_valid),
      .ing_data(ing_data),
      .ing_first(ing_first),
      .ing_last(ing_last),
      .ing_abort(ing_abort),
      .ing_size(ing_size),
      .ing_sym(ing_sym),
      .ing_slot(ing_slot),
      .evt_misalign(evt_misalign),
      .evt_sat(evt_sat),
      .evt_reset_discard(evt_reset_discard)
  );

  always #1 clk = ~clk;

  expect_t expected[$];
  int errors = 0;
  int samples = 0;
  int aborts = 0;
  int misaligns = 0;
  int discards = 0;
  int sats[ANT_PER_SLICE];
  string vectors;

  task automatic fail(string text);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR: %s", text);
  endtask

  // Load the expected events
  task automatic load_expect(string path);
    int fd;
    int code;
    expect_t item;
    string kind;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d %s %h %d %d %h\n", item.cycle, kind, item.value, item.first, item.last,
                     item.meta);
      if (code != 6) break;
      item.kind = kind[0];
      expected.push_back(item);
    end
    $fclose(fd);
    $display("tb_esm_ingest: %0d expected events from %s", expected.size(), path);
  endtask

  // Build both descriptor banks around the slice's gains and masks
  task automatic set_descriptors(logic [GAIN_W-1:0] gains[2][4], bit masks[2][4]);
    for (int i = 0; i < DESC_W; i += 32) begin
      reg_desc0[i+:32] = $urandom();
      reg_desc1[i+:32] = $urandom();
    end
    for (int a = 0; a < ANT_PER_SLICE; a++) begin
      reg_desc0[DESC_GAIN_LSB+(4*SLICE+a)*GAIN_W+:GAIN_W] = gains[0][a];
      reg_desc1[DESC_GAIN_LSB+(4*SLICE+a)*GAIN_W+:GAIN_W] = gains[1][a];
      reg_desc0[DESC_ANT_MASK_LSB+4*SLICE+a] = masks[0][a];
      reg_desc1[DESC_ANT_MASK_LSB+4*SLICE+a] = masks[1][a];
    end
  endtask

  // Compare one cycle of outputs with the expected events
  task automatic check_cycle(int cycle);
    bit want_sample = 0;
    bit want_abort = 0;
    bit want_misalign = 0;
    bit want_discard = 0;
    logic [3:0] want_sat = '0;
    expect_t sample;
    while (expected.size() > 0 && expected[0].cycle <= cycle) begin
      expect_t item = expected.pop_front();
      if (item.cycle < cycle) begin
        fail($sformatf("cycle %0d: expected event %c of cycle %0d was skipped", cycle, item.kind,
                       item.cycle));
        continue;
      end
      case (item.kind)
        "S": begin
          want_sample = 1;
          sample = item;
        end
        "A": want_abort = 1;
        "M": want_misalign = 1;
        "R": want_discard = 1;
        "T": want_sat |= item.value[3:0];
        default: fail($sformatf("unknown expected kind %c", item.kind));
      endcase
    end
    if (ing_valid !== want_sample) begin
      fail($sformatf("cycle %0d: ing_valid %b, expected %b", cycle, ing_valid, want_sample));
    end else if (want_sample) begin
      samples++;
      if (ing_data !== sample.value[31:0] || ing_first !== sample.first || ing_last !== sample.last)
        fail($sformatf(
            "cycle %0d: sample %h first %b last %b, expected %h %b %b",
            cycle,
            ing_data,
            ing_first,
            ing_last,
            sample.value,
            sample.first,
            sample.last
        ));
      if (sample.first && {ing_size, ing_sym, ing_slot} !== sample.meta)
        fail($sformatf(
            "cycle %0d: size/symbol/slot %h, expected %h", cycle, {ing_size, ing_sym, ing_slot},
            sample.meta
        ));
    end
    if (ing_abort !== want_abort)
      fail($sformatf("cycle %0d: ing_abort %b, expected %b", cycle, ing_abort, want_abort));
    if (evt_misalign !== want_misalign)
      fail($sformatf("cycle %0d: evt_misalign %b, expected %b", cycle, evt_misalign, want_misalign));
    if (evt_reset_discard !== want_discard)
      fail($sformatf(
          "cycle %0d: evt_reset_discard %b, expected %b", cycle, evt_reset_discard, want_discard
      ));
    if (evt_sat !== want_sat)
      fail($sformatf("cycle %0d: evt_sat %b, expected %b", cycle, evt_sat, want_sat));
    aborts += ing_abort;
    misaligns += evt_misalign;
    discards += evt_reset_discard;
    for (int a = 0; a < ANT_PER_SLICE; a++) sats[a] += evt_sat[a];
  endtask

  initial begin
    int fd;
    int code;
    int cycles;
    logic [GAIN_W-1:0] gains[2][4];
    bit masks[2][4];
    int tvalid, tuser, pulse, num, slot, cp, size, bank, stype, stop, clear, cadence;
    logic [31:0] tdata;

    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/test/ingest";
    load_expect({vectors, "/ingest_expect.txt"});
    fd = $fopen({vectors, "/ingest_stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open the stimulus in %s", vectors);
    code = $fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %d %d %d %d %d %d %d %d %d\n",
        gains[0][0],
        gains[0][1],
        gains[0][2],
        gains[0][3],
        gains[1][0],
        gains[1][1],
        gains[1][2],
        gains[1][3],
        masks[0][0],
        masks[0][1],
        masks[0][2],
        masks[0][3],
        masks[1][0],
        masks[1][1],
        masks[1][2],
        masks[1][3],
        cycles
    );
    if (code != 17) $fatal(1, "bad stimulus header");
    set_descriptors(gains, masks);
    foreach (sats[a]) sats[a] = 0;

    // Reset
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Cycle 0 of the stimulus is driven now, outputs are checked every cycle
    for (int cycle = 0; cycle < cycles + 8; cycle++) begin
      check_cycle(cycle);
      if (cycle < cycles) begin
        code = $fscanf(fd, "%d %h %h %d %h %h %h %d %d %d %d %d %d\n", tvalid, tuser, tdata, pulse,
                       num, slot, cp, size, bank, stype, stop, clear, cadence);
        if (code != 13) $fatal(1, "bad stimulus line %0d", cycle);
      end else begin
        tvalid = 0;
        pulse = 0;
        stop = 0;
        clear = 0;
      end
      s_tvalid = tvalid[0];
      s_tuser = tuser[4:0];
      s_tdata = tvalid[0] ? tdata : $urandom();
      sch_sym_valid = pulse[0];
      sch_sym_num = num[SYM_W-1:0];
      sch_sym_slot = slot[SLOT_W-1:0];
      sch_sym_cp = cp[CP_W-1:0];
      sch_sym_size = size[FFT_SIZE_W-1:0];
      sch_sym_dbank = bank[0];
      sch_sym_type = stype[SYMT_W-1:0];
      sch_sym_cadence = cadence[CADENCE_W-1:0];
      reg_intake_stop = stop[0];
      reg_dp_clear = clear[0];
      if (cycle % 20000 == 0) $display("tb_esm_ingest: cycle %0d, %0d errors", cycle, errors);
      @(negedge clk);
    end
    $fclose(fd);
    if (expected.size() != 0) fail($sformatf("%0d expected events never seen", expected.size()));

    $display("tb_esm_ingest: %0d samples, %0d aborts, %0d misaligned, %0d discarded", samples,
             aborts, misaligns, discards);
    $display("tb_esm_ingest: saturations per antenna %0d %0d %0d %0d", sats[0], sats[1], sats[2],
             sats[3]);
    if (errors == 0) $display("tb_esm_ingest: PASS");
    else $error("tb_esm_ingest: FAIL with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (700000) @(posedge clk);
    $fatal(1, "tb_esm_ingest: watchdog expired");
  end

endmodule
