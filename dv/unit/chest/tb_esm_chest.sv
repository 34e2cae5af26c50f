// Estimator testbench

module tb_esm_chest;

  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  `include "esm_desc.vh"
  `include "esm_timing.vh"

  localparam integer SLICE = 5;
  localparam integer RECORD_W = 320;
  localparam integer MAX_RECORDS = 4096;
  localparam integer WATCHDOG = 40000;
  localparam integer WORD_BITS = LINK_LANES * CPLX_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_dp_clear = 1'b0;
  logic [DESC_W-1:0] reg_desc0 = '0;
  logic [DESC_W-1:0] reg_desc1 = '0;
  logic [ANT_PER_SLICE-1:0] reg_slice_mask0;
  logic [ANT_PER_SLICE-1:0] reg_slice_mask1;
  logic dmp_pilot_valid = 1'b0;
  logic [ANT_PER_SLICE*CPLX_W-1:0] dmp_pilot_y = '0;
  logic [ANT_PER_SLICE*FFT_EXP_W-1:0] dmp_pilot_exp = '0;
  logic dmp_pilot_ok = 1'b0;
  logic [TAG_W-1:0] dmp_pilot_tag = '0;
  logic [RECTL_W-1:0] dmp_pilot_ctl = '0;
  logic che_h_valid;
  logic [2:0] che_h_idx;
  logic [WORD_BITS-1:0] che_h_word;
  logic [EXP_W-1:0] che_h_exp;
  logic [TAG_W-1:0] che_h_tag;
  logic [MANT_W-1:0] che_h_noise_mant;
  logic [EXP_W-1:0] che_h_noise_exp;
  logic [NOISE_CNT_W-1:0] che_h_noise_cnt;
  logic mf_h_rd_en = 1'b0;
  logic mf_h_rd_bank = 1'b0;
  logic [PRB_W-1:0] mf_h_rd_prb = '0;
  logic che_hrd_valid;
  logic [2:0] che_hrd_idx;
  logic [WORD_BITS-1:0] che_hrd_word;
  logic [EXP_W-1:0] che_hrd_exp;
  logic rbs_hrd_valid = 1'b0;
  logic rbs_hrd_bank = 1'b0;
  logic [PRB_W-1:0] rbs_hrd_prb = '0;
  logic [2:0] rbs_hrd_word = 3'd0;
  logic che_rbrd_grant;
  logic che_rbrd_valid;
  logic [WORD_BITS-1:0] che_rbrd_word;
  logic [EXP_W-1:0] che_rbrd_exp;

  always #1 clk = ~clk;

  // Select the masks of the slice under test, as esm_top does
  assign reg_slice_mask0 = reg_desc0[DESC_ANT_MASK_LSB+SLICE*ANT_PER_SLICE+:ANT_PER_SLICE];
  assign reg_slice_mask1 = reg_desc1[DESC_ANT_MASK_LSB+SLICE*ANT_PER_SLICE+:ANT_PER_SLICE];

  esm_chest u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .reg_desc0(reg_desc0),
      .reg_desc1(reg_desc1),
      .reg_slice_mask0(reg_slice_mask0),
      .reg_slice_mask1(reg_slice_mask1),
      .dmp_pilot_valid(dmp_pilot_valid),
      .dmp_pilot_y(dmp_pilot_y),
      .dmp_pilot_exp(dmp_pilot_exp),
      .dmp_pilot_ok(dmp_pilot_ok),
      .dmp_pilot_tag(dmp_pilot_tag),
      .dmp_pilot_ctl(dmp_pilot_ctl),
      .che_h_valid(che_h_valid),
      .che_h_idx(che_h_idx),
      .che_h_word(che_h_word),
      .che_h_exp(che_h_exp),
      .che_h_tag(che_h_tag),
      .che_h_noise_mant(che_h_noise_mant),
      .che_h_noise_exp(che_h_noise_exp),
      .che_h_noise_cnt(che_h_noise_cnt),
      .mf_h_rd_en(mf_h_rd_en),
      .mf_h_rd_bank(mf_h_rd_bank),
      .mf_h_rd_prb(mf_h_rd_prb),
      .che_hrd_valid(che_hrd_valid),
      .che_hrd_idx(che_hrd_idx),
      .che_hrd_word(che_hrd_word),
      .che_hrd_exp(che_hrd_exp),
      .rbs_hrd_valid(rbs_hrd_valid),
      .rbs_hrd_bank(rbs_hrd_bank),
      .rbs_hrd_prb(rbs_hrd_prb),
      .rbs_hrd_word(rbs_hrd_word),
      .che_rbrd_grant(che_rbrd_grant),
      .che_rbrd_valid(che_rbrd_valid),
      .che_rbrd_word(che_rbrd_word),
      .che_rbrd_exp(che_rbrd_exp)
  );

  // Expected H word 0 of a PRB
  class expected_prb;
    int unsigned cycle;
    logic [TAG_W-1:0] tag;
  endclass

  logic [RECORD_W-1:0] records[MAX_RECORDS];
  logic [DESC_W-1:0] descriptors[16];
  logic [31:0] count_mem[3];
  expected_prb expected[$];
  int unsigned cycle_count = 0;
  int errors = 0;
  int words_seen = 0;
  int prbs_seen = 0;
  int reads_checked = 0;
  int out_file;
  string stim_dir;
  logic [WORD_BITS+EXP_W-1:0] written[logic [PRB_W+3:0]];
  logic [PRB_W+3:0] written_keys[$];
  int unsigned clear_start = 0;
  int unsigned clear_cycles = 0;
  bit clear_done = 1'b0;
  bit readback_on = 1'b0;
  int readback_words = 0;
  int deferred_by_write = 0;
  int deferred_by_mf = 0;

  // Count cycles from reset release
  always @(posedge clk) if (rst_n) cycle_count <= cycle_count + 1;

  task automatic fail(input string text);
    errors++;
    $error("tb_esm_chest: %s", text);
  endtask

  // Drive every record in its cycle
  task automatic drive_records(input int total);
    int index;
    logic [RECORD_W-1:0] rec;
    index = 0;
    while (index < total) begin
      @(negedge clk);
      rec = records[index];
      if (rec[31:0] == cycle_count) begin
        if (rec[32+TAG_DBANK_BIT]) reg_desc1 = descriptors[rec[307:304]];
        else reg_desc0 = descriptors[rec[307:304]];
        dmp_pilot_valid = 1'b1;
        dmp_pilot_tag = rec[63:32];
        dmp_pilot_y = rec[191:64];
        dmp_pilot_exp = rec[207:192];
        dmp_pilot_ok = rec[208];
        dmp_pilot_ctl = rec[303:209];
        if (rec[32+TAG_KIND_LSB+:KIND_W] == KIND_PILOT_LAST && rec[32+TAG_SC_LSB+:4] == 0) begin
          automatic expected_prb item = new();
          item.cycle = cycle_count + LAT_CHE_H;
          item.tag = rec[63:32];
          expected.push_back(item);
        end
        index++;
        if (index % 240 == 0) $display("tb_esm_chest: %0d of %0d pilot REs driven", index, total);
      end else begin
        dmp_pilot_valid = 1'b0;
      end
    end
    @(negedge clk);
    dmp_pilot_valid = 1'b0;
  endtask

  // Check the H words against the expected cycles and tags
  logic [2:0] next_idx = 3'd0;
  int unsigned word0_cycle;
  always @(posedge clk) begin
    if (rst_n && che_h_valid) begin
      words_seen++;
      if (che_h_idx !== next_idx) fail($sformatf("word index %0d, expected %0d", che_h_idx, next_idx));
      if (che_h_idx == 3'd0) begin
        if (expected.size() == 0) begin
          fail($sformatf("unexpected H word 0 in cycle %0d", cycle_count));
        end else begin
          automatic expected_prb item = expected.pop_front();
          if (item.cycle != cycle_count)
            fail($sformatf("H word 0 of tag %h in cycle %0d, expected %0d", item.tag, cycle_count, item.cycle));
          if (item.tag !== che_h_tag) fail($sformatf("H tag %h, expected %h", che_h_tag, item.tag));
          word0_cycle = cycle_count;
          prbs_seen++;
        end
      end else if (cycle_count != word0_cycle + int'(che_h_idx)) begin
        fail($sformatf("H word %0d not on consecutive cycles", che_h_idx));
      end
      next_idx <= che_h_idx + 3'd1;
      if (!written.exists({che_h_tag[TAG_HBANK_BIT], che_h_tag[TAG_PRB_LSB+:PRB_W], che_h_idx}))
        written_keys.push_back({che_h_tag[TAG_HBANK_BIT], che_h_tag[TAG_PRB_LSB+:PRB_W], che_h_idx});
      written[{che_h_tag[TAG_HBANK_BIT], che_h_tag[TAG_PRB_LSB+:PRB_W], che_h_idx}] = {
        che_h_exp, che_h_word
      };
      $fdisplay(out_file, "%0d %0d %h %h %h %h %h %h", cycle_count, che_h_idx, che_h_exp, che_h_tag,
                che_h_noise_mant, che_h_noise_exp, che_h_noise_cnt, che_h_word);
    end
  end

  // Restart the word order at a datapath reset
  always @(posedge clk) if (reg_dp_clear) next_idx <= 3'd0;

  // Cut the traffic with a datapath reset and check the reset state after it
  initial begin
    wait (clear_cycles != 0);
    while (cycle_count != clear_start) @(negedge clk);
    reg_dp_clear = 1'b1;
    $display("tb_esm_chest: datapath reset in cycle %0d for %0d cycles", cycle_count, clear_cycles);
    @(negedge clk);
    // The PRBs still in the pipeline are abandoned
    expected.delete();
    repeat (clear_cycles - 1) @(negedge clk);
    reg_dp_clear = 1'b0;
    @(negedge clk);
    if (u_dut.hold_valid_q || u_dut.occ_two_q || u_dut.last_ok_q ||
        u_dut.u_pilot.re_valid_q != 4'd0 || u_dut.u_pilot.u_valid_s4 ||
        u_dut.u_pilot.t_write_s5 != 24'd0 || u_dut.meta_present_q != 8'd0 ||
        u_dut.start_valid_q != '0 || u_dut.u_despread.dsp_run_q ||
        u_dut.u_despread.dsp_valid_q != 6'd0 || u_dut.u_hram.rd_run_q || che_hrd_valid ||
        che_rbrd_valid || che_h_valid || u_dut.u_smooth.u_out.out_run_q)
      fail("the estimator is not in its reset state after the datapath reset");
    clear_done = 1'b1;
  end

  // The matched filter's reads hold the H RAM for the eight cycles after its request
  int mf_busy_left = 0;
  always @(posedge clk) begin
    if (mf_h_rd_en) mf_busy_left <= 8;
    else if (mf_busy_left > 0) mf_busy_left <= mf_busy_left - 1;
  end

  // Send readback commands for written words at random and check every returned word
  typedef struct {
    int unsigned cycle;
    logic [WORD_BITS+EXP_W-1:0] word;
  } rb_expect_t;
  rb_expect_t rb_expected[$];
  logic [PRB_W+3:0] rb_sent[$];

  // Follow the estimator's command queue: reads leave its head, new commands join its tail
  always @(posedge clk) begin
    if (reg_dp_clear) begin
      rb_expected.delete();
      rb_sent.delete();
    end else if (rst_n) begin
      if (rb_sent.size() > 0 && che_h_valid) deferred_by_write++;
      if (rb_sent.size() > 0 && mf_busy_left > 0) deferred_by_mf++;
      if (che_rbrd_grant) begin
        if (rb_sent.size() == 0) begin
          fail("readback read without a command");
        end else begin
          automatic logic [PRB_W+3:0] key = rb_sent.pop_front();
          if (che_h_valid)
            fail($sformatf("readback read beside an H RAM write in cycle %0d", cycle_count));
          if (mf_busy_left > 0)
            fail($sformatf("readback read beside a matched-filter read in cycle %0d", cycle_count));
          rb_expected.push_back('{cycle_count + HRAM_RD_LAT, written[key]});
        end
      end
      if (rbs_hrd_valid) rb_sent.push_back({rbs_hrd_bank, rbs_hrd_prb, rbs_hrd_word});
      if (che_rbrd_valid) begin
        if (rb_expected.size() == 0) begin
          fail($sformatf("readback word without a read in cycle %0d", cycle_count));
        end else begin
          automatic rb_expect_t item = rb_expected.pop_front();
          if (item.cycle != cycle_count)
            fail($sformatf("readback word in cycle %0d, expected %0d", cycle_count, item.cycle));
          if ({che_rbrd_exp, che_rbrd_word} !== item.word)
            fail($sformatf("readback word in cycle %0d differs from the written word", cycle_count));
          readback_words++;
        end
      end
    end
  end

  // Keep at most two commands in the estimator's queue
  initial begin
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      rbs_hrd_valid = 1'b0;
      if (readback_on && !reg_dp_clear && written_keys.size() > 0 && rb_sent.size() < 2 &&
          $urandom_range(2) == 0) begin
        automatic logic [PRB_W+3:0] key = written_keys[$urandom_range(written_keys.size() - 1)];
        rbs_hrd_valid = 1'b1;
        {rbs_hrd_bank, rbs_hrd_prb, rbs_hrd_word} = key;
      end
    end
  end

  // Read the H RAM back for every PRB written
  task automatic read_back();
    foreach (written[entry]) begin
      int unsigned request;
      logic [PRB_W:0] key;
      if (entry[2:0] != 3'd0) continue;
      key = entry[PRB_W+3:3];
      @(negedge clk);
      mf_h_rd_en = 1'b1;
      mf_h_rd_bank = key[PRB_W];
      mf_h_rd_prb = key[PRB_W-1:0];
      request = cycle_count;
      @(negedge clk);
      mf_h_rd_en = 1'b0;
      for (int word = 0; word < 8; word++) begin
        logic [WORD_BITS+EXP_W-1:0] stored;
        stored = written[{key, 3'(word)}];
        while (cycle_count < request + HRAM_RD_LAT + word) @(negedge clk);
        if (!che_hrd_valid || int'(che_hrd_idx) != word)
          fail($sformatf("H RAM word %0d of bank %0d PRB %0d not valid in its cycle", word,
                         key[PRB_W], key[PRB_W-1:0]));
        else if ({che_hrd_exp, che_hrd_word} !== stored)
          fail($sformatf("H RAM word %0d of bank %0d PRB %0d differs", word, key[PRB_W],
                         key[PRB_W-1:0]));
        reads_checked++;
      end
      repeat (16) @(negedge clk);
    end
  endtask

  initial begin
    int total;
    if (!$value$plusargs("STIM=%s", stim_dir)) stim_dir = "build/test/chest";
    $readmemh({stim_dir, "/chest_re.hex"}, records);
    $readmemh({stim_dir, "/chest_desc.hex"}, descriptors);
    $readmemh({stim_dir, "/chest_count.hex"}, count_mem);
    total = count_mem[0];
    clear_start = count_mem[1];
    clear_cycles = count_mem[2];
    out_file = $fopen({stim_dir, "/chest_out.txt"}, "w");
    $display("tb_esm_chest: %0d pilot REs from %s", total, stim_dir);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    readback_on = 1'b1;
    drive_records(total);
    repeat (400) @(negedge clk);
    if (expected.size() != 0) fail($sformatf("%0d PRBs never sent their H", expected.size()));
    $display("tb_esm_chest: %0d PRBs, %0d H words; reading the H RAM back", prbs_seen, words_seen);
    read_back();
    readback_on = 1'b0;
    repeat (8) @(negedge clk);
    $fclose(out_file);
    $display("tb_esm_chest: %0d H RAM words checked", reads_checked);
    $display("tb_esm_chest: %0d readback words checked, %0d request cycles deferred by writes, %0d by reads",
             readback_words, deferred_by_write, deferred_by_mf);
    if (rb_expected.size() != 0) fail($sformatf("%0d readback words never returned", rb_expected.size()));
    if (clear_cycles != 0 && !clear_done) fail("the datapath reset was not applied");
    if (readback_words == 0 || deferred_by_write == 0 || deferred_by_mf == 0)
      fail("the readback port was not exercised against H RAM writes and matched-filter reads");
    if (errors == 0 && prbs_seen > 0) $display("tb_esm_chest: PASS");
    else $fatal(1, "tb_esm_chest: FAIL with %0d errors", errors);
    $finish;
  end

  // Stop a hung run
  initial begin
    #(2 * WATCHDOG * 10);
    $fatal(1, "tb_esm_chest: FAIL, watchdog expired");
  end

endmodule
