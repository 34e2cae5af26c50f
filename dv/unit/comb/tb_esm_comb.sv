// Combining network testbench

`timescale 1ns / 1ps

module tb_esm_comb;

  localparam int SLICES = 16;
  localparam int LINK_W = 466;
  localparam int TAG_W = 32;
  localparam int STIM_W = SLICES * LINK_W + 55;
  localparam int MAX_CYCLES = 4096;
  localparam int WATCHDOG = 20000;
  localparam int CMB_W = 28;
  localparam real BOUND = 5.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_dp_clear = 1'b0;
  logic [SLICES*LINK_W-1:0] mf_link_all = '0;
  logic sch_cmb_valid = 1'b0;
  logic [TAG_W-1:0] sch_cmb_tag = '0;
  logic [4:0] sch_cmb_part = '0;
  logic [15:0] sch_cmb_mask = '0;

  logic cmb_re_valid;
  logic [4:0] cmb_re_part;
  logic [TAG_W-1:0] cmb_re_tag;
  logic [16*CMB_W-1:0] cmb_re_lanes;
  logic signed [7:0] cmb_re_exp;
  logic cmb_re_incomplete;
  logic cmb_gram_valid;
  logic [4:0] cmb_gram_part;
  logic [TAG_W-1:0] cmb_gram_tag;
  logic [16*CMB_W-1:0] cmb_gram_lanes;
  logic signed [7:0] cmb_gram_exp;
  logic cmb_gram_incomplete;
  logic [15:0] cmb_gram_mask;
  logic [23:0] cmb_noise_mant;
  logic signed [7:0] cmb_noise_exp;
  logic [6:0] cmb_noise_cnt;
  logic evt_tag_err;
  logic evt_incomplete;

  logic [STIM_W-1:0] stim[MAX_CYCLES];

  esm_comb u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .mf_link_all(mf_link_all),
      .sch_cmb_valid(sch_cmb_valid),
      .sch_cmb_tag(sch_cmb_tag),
      .sch_cmb_part(sch_cmb_part),
      .sch_cmb_mask(sch_cmb_mask),
      .cmb_re_valid(cmb_re_valid),
      .cmb_re_part(cmb_re_part),
      .cmb_re_tag(cmb_re_tag),
      .cmb_re_lanes(cmb_re_lanes),
      .cmb_re_exp(cmb_re_exp),
      .cmb_re_incomplete(cmb_re_incomplete),
      .cmb_gram_valid(cmb_gram_valid),
      .cmb_gram_part(cmb_gram_part),
      .cmb_gram_tag(cmb_gram_tag),
      .cmb_gram_lanes(cmb_gram_lanes),
      .cmb_gram_exp(cmb_gram_exp),
      .cmb_gram_incomplete(cmb_gram_incomplete),
      .cmb_gram_mask(cmb_gram_mask),
      .cmb_noise_mant(cmb_noise_mant),
      .cmb_noise_exp(cmb_noise_exp),
      .cmb_noise_cnt(cmb_noise_cnt),
      .evt_tag_err(evt_tag_err),
      .evt_incomplete(evt_incomplete)
  );

  always #1 clk = ~clk;

  int errors = 0;
  int checked_words = 0;
  int cycle = 0;

  // Compare one output cycle with its expectation line
  task automatic check_cycle(input int fd, input int u);
    int re_valid, gram_valid, part, mask, incomplete, tag_err, evt_inc, exp, noise_exp;
    int noise_cnt, noise_check, count;
    longint unsigned tag;
    int exact[16];
    int exact_noise;
    real sums[16];
    real noise_sum;
    logic [16*CMB_W-1:0] lanes;
    int out_exp;
    count = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d", re_valid, gram_valid, tag, part,
                    mask, incomplete, tag_err, evt_inc, exp, noise_exp, noise_cnt, noise_check);
    for (int i = 0; i < 16; i++) count += $fscanf(fd, "%d", exact[i]);
    count += $fscanf(fd, "%d", exact_noise);
    for (int i = 0; i < 16; i++) count += $fscanf(fd, "%f", sums[i]);
    count += $fscanf(fd, "%f", noise_sum);
    if (count != 46) begin
      $error("cycle %0d: expectation line unreadable (%0d fields)", u, count);
      errors++;
      return;
    end
    if (cmb_re_valid !== re_valid[0] || cmb_gram_valid !== gram_valid[0]) begin
      $error("cycle %0d: valid re %b gram %b, expected %0d %0d", u, cmb_re_valid,
             cmb_gram_valid, re_valid, gram_valid);
      errors++;
    end
    if (evt_tag_err !== tag_err[0] || evt_incomplete !== evt_inc[0]) begin
      $error("cycle %0d: events tag_err %b incomplete %b, expected %0d %0d", u, evt_tag_err,
             evt_incomplete, tag_err, evt_inc);
      errors++;
    end
    if (!(re_valid != 0 || gram_valid != 0)) return;
    checked_words++;
    lanes = (re_valid != 0) ? cmb_re_lanes : cmb_gram_lanes;
    out_exp = (re_valid != 0) ? int'(cmb_re_exp) : int'(cmb_gram_exp);
    if (((re_valid != 0) ? cmb_re_tag : cmb_gram_tag) !== tag[31:0]
        || ((re_valid != 0) ? cmb_re_part : cmb_gram_part) !== part[4:0]
        || ((re_valid != 0) ? cmb_re_incomplete : cmb_gram_incomplete) !== incomplete[0]) begin
      $error("cycle %0d: tag, part or incomplete differ (tag %h exp %h)", u,
             (re_valid != 0) ? cmb_re_tag : cmb_gram_tag, tag[31:0]);
      errors++;
    end
    if (gram_valid != 0 && cmb_gram_mask !== mask[15:0]) begin
      $error("cycle %0d: Gram mask %h, expected %h", u, cmb_gram_mask, mask[15:0]);
      errors++;
    end
    if (out_exp != exp) begin
      $error("cycle %0d: exponent %0d, expected %0d", u, out_exp, exp);
      errors++;
    end
    // Every component lies within 5 LSBs of the float64 sum and equals the integer rule
    for (int i = 0; i < 16; i++) begin
      real value;
      int component;
      component = int'($signed(lanes[i*CMB_W+:CMB_W]));
      value = real'(component);
      if (!(value <= sums[i] + BOUND + 1e-3 && value >= sums[i] - BOUND - 1e-3)) begin
        $error("cycle %0d: component %0d is %0d, float64 sum %f", u, i, component, sums[i]);
        errors++;
      end
      if (component != exact[i]) begin
        $error("cycle %0d: component %0d is %0d, integer rule %0d", u, i, component, exact[i]);
        errors++;
      end
    end
    if (noise_check != 0) begin
      real value;
      value = real'(cmb_noise_mant);
      if (int'(cmb_noise_exp) != noise_exp || int'(cmb_noise_cnt) != noise_cnt
          || !(value <= noise_sum + 1e-3 && value > noise_sum - 8.0 - 1e-3)
          || int'(cmb_noise_mant) != exact_noise) begin
        $error("cycle %0d: noise %0d exp %0d cnt %0d, expected sum %f (rule %0d) exp %0d cnt %0d",
               u, cmb_noise_mant, cmb_noise_exp, cmb_noise_cnt, noise_sum, exact_noise, noise_exp,
               noise_cnt);
        errors++;
      end
    end
  endtask

  initial begin
    string dir;
    int fd;
    int cycles;
    int total;
    if (!$value$plusargs("DIR=%s", dir)) dir = "build/test/comb";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 600;
    total = cycles + 12;
    $readmemh({dir, "/comb_stim.hex"}, stim);
    fd = $fopen({dir, "/comb_expect.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/comb_expect.txt", dir);
    $display("tb_esm_comb: %0d link cycles from %s", cycles, dir);

    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Drive cycle u at the rising edge and check it half a period later
    for (int u = 0; u < total; u++) begin
      #0.2;
      if (u < cycles) begin
        {reg_dp_clear, sch_cmb_valid, sch_cmb_tag, sch_cmb_part, sch_cmb_mask, mf_link_all} =
            stim[u];
      end else begin
        {reg_dp_clear, sch_cmb_valid, sch_cmb_tag, sch_cmb_part, sch_cmb_mask, mf_link_all} = '0;
      end
      @(negedge clk);
      check_cycle(fd, u);
      if (u % 100 == 0) $display("tb_esm_comb: cycle %0d, %0d words checked, %0d errors", u,
                                 checked_words, errors);
      @(posedge clk);
    end
    $fclose(fd);
    if (errors == 0 && checked_words > 0) begin
      $display("tb_esm_comb: PASS (%0d words checked)", checked_words);
    end else begin
      $display("tb_esm_comb: FAIL (%0d errors, %0d words checked)", errors, checked_words);
      $fatal(1, "tb_esm_comb failed");
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "tb_esm_comb: watchdog expired after %0d cycles", WATCHDOG);
  end

endmodule
