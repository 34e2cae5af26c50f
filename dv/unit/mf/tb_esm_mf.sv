// Matched filter testbench

module tb_esm_mf;

  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  `include "esm_timing.vh"

  localparam integer EVENT_W = 384;
  localparam integer MAX_EVENTS = 1024;
  localparam integer WORD_BITS = LINK_LANES * CPLX_W;
  localparam integer WATCHDOG = 20000;
  localparam integer CLEAR_CYCLES = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_dp_clear = 1'b0;
  logic dmp_data_valid = 1'b0;
  logic [ANT_PER_SLICE*CPLX_W-1:0] dmp_data_y = '0;
  logic [ANT_PER_SLICE*FFT_EXP_W-1:0] dmp_data_exp = '0;
  logic dmp_data_ok = 1'b0;
  logic [TAG_W-1:0] dmp_data_tag = '0;
  logic [RECTL_W-1:0] dmp_data_ctl = '0;
  logic che_h_valid = 1'b0;
  logic [2:0] che_h_idx = '0;
  logic [WORD_BITS-1:0] che_h_word = '0;
  logic [EXP_W-1:0] che_h_exp = '0;
  logic [TAG_W-1:0] che_h_tag = '0;
  logic [MANT_W-1:0] che_h_noise_mant = '0;
  logic [EXP_W-1:0] che_h_noise_exp = '0;
  logic [NOISE_CNT_W-1:0] che_h_noise_cnt = '0;
  logic sch_pf_valid = 1'b0;
  logic [TAG_W-1:0] sch_pf_tag = '0;
  logic mf_h_rd_en;
  logic mf_h_rd_bank;
  logic [PRB_W-1:0] mf_h_rd_prb;
  logic che_hrd_valid = 1'b0;
  logic [2:0] che_hrd_idx = '0;
  logic [WORD_BITS-1:0] che_hrd_word = '0;
  logic [EXP_W-1:0] che_hrd_exp = '0;
  logic [LINK_W-1:0] mf_link;

  always #1 clk = ~clk;

  esm_mf u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .dmp_data_valid(dmp_data_valid),
      .dmp_data_y(dmp_data_y),
      .dmp_data_exp(dmp_data_exp),
      .dmp_data_ok(dmp_data_ok),
      .dmp_data_tag(dmp_data_tag),
      .dmp_data_ctl(dmp_data_ctl),
      .che_h_valid(che_h_valid),
      .che_h_idx(che_h_idx),
      .che_h_word(che_h_word),
      .che_h_exp(che_h_exp),
      .che_h_tag(che_h_tag),
      .che_h_noise_mant(che_h_noise_mant),
      .che_h_noise_exp(che_h_noise_exp),
      .che_h_noise_cnt(che_h_noise_cnt),
      .sch_pf_valid(sch_pf_valid),
      .sch_pf_tag(sch_pf_tag),
      .mf_h_rd_en(mf_h_rd_en),
      .mf_h_rd_bank(mf_h_rd_bank),
      .mf_h_rd_prb(mf_h_rd_prb),
      .che_hrd_valid(che_hrd_valid),
      .che_hrd_idx(che_hrd_idx),
      .che_hrd_word(che_hrd_word),
      .che_hrd_exp(che_hrd_exp),
      .mf_link(mf_link)
  );

  // Link word the testbench expects in a given cycle
  class expected_word;
    int unsigned cycle;
    logic [TAG_W-1:0] tag;
    int part;
  endclass

  logic [EVENT_W-1:0] events[MAX_EVENTS];
  logic [WORD_BITS+EXP_W-1:0] hram[2*512*8];
  logic [31:0] count_mem[1];
  expected_word expected[$];
  int unsigned cycle_count = 0;
  int errors = 0;
  int link_words = 0;
  int clear_left = 0;
  int clears = 0;
  int flushed = 0;
  int out_file;
  string stim_dir;

  always @(posedge clk) if (rst_n) cycle_count <= cycle_count + 1;

  task automatic fail(input string text);
    errors++;
    $error("tb_esm_mf: %s", text);
  endtask

  // Answer H RAM requests HRAM_RD_LAT cycles later
  int unsigned read_base;
  int read_left = 0;
  always @(posedge clk) begin
    if (reg_dp_clear) begin
      // The H RAM read port is cleared with the rest of the datapath
      che_hrd_valid <= 1'b0;
      read_left <= 0;
    end else if (read_left > 0 && cycle_count >= read_base) begin
      che_hrd_valid <= 1'b1;
      che_hrd_idx <= 3'(8 - read_left);
      {che_hrd_exp, che_hrd_word} <= hram[{mf_h_rd_bank, mf_h_rd_prb, 3'(8 - read_left)}];
      read_left <= read_left - 1;
    end else begin
      che_hrd_valid <= 1'b0;
    end
    if (mf_h_rd_en) begin
      if (reg_dp_clear) fail("H RAM request during a datapath clear");
      if (read_left > 0) fail("H RAM request while a read is in progress");
      read_base <= cycle_count + HRAM_RD_LAT - 1;
      read_left <= 8;
    end
  end

  // Drive every event in its cycle
  task automatic drive_events(input int total);
    int index = 0;
    while (index < total) begin
      @(negedge clk);
      dmp_data_valid = 1'b0;
      sch_pf_valid = 1'b0;
      che_h_valid = 1'b0;
      reg_dp_clear = clear_left > 0;
      if (clear_left > 0) clear_left--;
      while (index < total && events[index][31:0] == cycle_count) begin
        logic [EVENT_W-1:0] ev = events[index];
        case (ev[39:32])
          3: begin
            // Words due after this cycle are lost with the pipeline
            int kept = 0;
            reg_dp_clear = 1'b1;
            clear_left = CLEAR_CYCLES - 1;
            clears++;
            foreach (expected[i]) if (expected[i].cycle <= cycle_count) kept++;
            flushed += expected.size() - kept;
            while (expected.size() > kept) void'(expected.pop_back());
            $display("tb_esm_mf: cycle %0d datapath clear, %0d link words in flight dropped",
                     cycle_count, flushed);
          end
          0: begin
            sch_pf_valid = 1'b1;
            sch_pf_tag = ev[71:40];
          end
          1: begin
            automatic expected_word part0 = new();
            automatic expected_word part1 = new();
            dmp_data_valid = 1'b1;
            dmp_data_tag = ev[71:40];
            dmp_data_y = ev[199:72];
            dmp_data_exp = ev[215:200];
            dmp_data_ok = ev[216];
            part0.cycle = cycle_count + LAT_MF_RE;
            part0.tag = ev[71:40];
            part0.part = 0;
            part1.cycle = cycle_count + LAT_MF_RE + 1;
            part1.tag = ev[71:40];
            part1.part = 1;
            expected.push_back(part0);
            expected.push_back(part1);
          end
          default: begin
            che_h_valid = 1'b1;
            che_h_tag = ev[71:40];
            che_h_word = ev[327:72];
            che_h_exp = ev[335:328];
            che_h_idx = ev[338:336];
            che_h_noise_mant = ev[363:340];
            che_h_noise_exp = ev[371:364];
            che_h_noise_cnt = ev[374:372];
            if (ev[338:336] == 0) begin
              for (int part = 0; part < GRAM_CYCLES; part++) begin
                automatic expected_word item = new();
                item.cycle = cycle_count + LAT_MF_GRAM + part;
                item.tag = ev[71:40];
                item.tag[TAG_KIND_LSB+:KIND_W] = KIND_GRAM;
                item.tag[TAG_SC_LSB+:4] = 4'd0;
                item.part = part;
                expected.push_back(item);
              end
            end
          end
        endcase
        index++;
      end
    end
    @(negedge clk);
    dmp_data_valid = 1'b0;
    sch_pf_valid = 1'b0;
    che_h_valid = 1'b0;
  endtask

  // Check the cycle, tag and part of every link word
  always @(posedge clk) begin
    if (rst_n && mf_link[LINK_VALID_BIT]) begin
      link_words++;
      if (expected.size() == 0) begin
        fail($sformatf("unexpected link word in cycle %0d", cycle_count));
      end else begin
        automatic expected_word item = expected.pop_front();
        if (item.cycle != cycle_count)
          fail($sformatf("link word of tag %h part %0d in cycle %0d, expected %0d", item.tag,
                         item.part, cycle_count, item.cycle));
        if (item.tag !== mf_link[LINK_TAG_LSB+:TAG_W])
          fail($sformatf("link tag %h, expected %h", mf_link[LINK_TAG_LSB+:TAG_W], item.tag));
        if (item.part != int'(mf_link[LINK_PART_LSB+:LINK_PART_W]))
          fail($sformatf("link part %0d, expected %0d", mf_link[LINK_PART_LSB+:LINK_PART_W], item.part));
      end
      $fdisplay(out_file, "%0d %h", cycle_count, mf_link);
    end
  end

  initial begin
    int total;
    if (!$value$plusargs("STIM=%s", stim_dir)) stim_dir = "build/test/mf";
    $readmemh({stim_dir, "/mf_events.hex"}, events);
    $readmemh({stim_dir, "/mf_hram.hex"}, hram);
    $readmemh({stim_dir, "/mf_count.hex"}, count_mem);
    total = count_mem[0];
    out_file = $fopen({stim_dir, "/mf_out.txt"}, "w");
    $display("tb_esm_mf: %0d events from %s", total, stim_dir);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    drive_events(total);
    repeat (100) @(negedge clk);
    if (expected.size() != 0) fail($sformatf("%0d link words never came", expected.size()));
    if (clears > 0 && flushed == 0) fail("no link word was in flight at the datapath clear");
    $fclose(out_file);
    $display("tb_esm_mf: %0d link words checked for cycle, tag and part", link_words);
    if (errors == 0 && link_words > 0) $display("tb_esm_mf: PASS");
    else $fatal(1, "tb_esm_mf: FAIL with %0d errors", errors);
    $finish;
  end

  // Stop a hung run
  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "tb_esm_mf: FAIL, watchdog expired");
  end

endmodule
