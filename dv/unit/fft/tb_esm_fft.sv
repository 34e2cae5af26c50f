// esm_fft unit testbench

`timescale 1ns / 1ps

module tb_esm_fft;

  `include "esm_params.vh"

  localparam longint WATCHDOG = 400000;
  localparam longint DRAIN_LIMIT = 128;

  // Stimulus line flags
  localparam int FLAG_FIRST = 1;
  localparam int FLAG_LAST = 2;
  localparam int FLAG_ABORT = 4;
  localparam int FLAG_END = 8;
  localparam int FLAG_CLEAR = 16;
  localparam int CLEAR_CYCLES = 16;

  typedef struct {
    int size;
    int sym;
    int slot;
    longint t_last;
  } symbol_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_dp_clear = 1'b0;
  logic ing_valid = 1'b0;
  logic [CPLX_W-1:0] ing_data = '0;
  logic ing_first = 1'b0;
  logic ing_last = 1'b0;
  logic ing_abort = 1'b0;
  logic [FFT_SIZE_W-1:0] ing_size = '0;
  logic [SYM_W-1:0] ing_sym = '0;
  logic [SLOT_W-1:0] ing_slot = '0;
  logic dmp_rd_en = 1'b0;
  logic [BIN_W-1:0] dmp_rd_bin = '0;
  logic [4*2*FFT_STORE_W-1:0] fft_rd_data;
  logic [4*FFT_EXP_W-1:0] fft_rd_exp;
  logic [SYM_W-1:0] fft_rd_sym;
  logic [SLOT_W-1:0] fft_rd_slot;
  logic fft_rd_ok;

  longint cycle = 0;
  longint last_write = -1;
  int errors = 0;
  int symbols_done = 0;
  int ok_falls = 0;
  int complete_sent = 0;
  int clears = 0;
  int clear_falls = 0;
  bit stimulus_done = 1'b0;
  bit reading = 1'b0;
  string dir;
  int out_fd;
  symbol_t pending[$];

  esm_fft dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .ing_valid(ing_valid),
      .ing_data(ing_data),
      .ing_first(ing_first),
      .ing_last(ing_last),
      .ing_abort(ing_abort),
      .ing_size(ing_size),
      .ing_sym(ing_sym),
      .ing_slot(ing_slot),
      .dmp_rd_en(dmp_rd_en),
      .dmp_rd_bin(dmp_rd_bin),
      .fft_rd_data(fft_rd_data),
      .fft_rd_exp(fft_rd_exp),
      .fft_rd_sym(fft_rd_sym),
      .fft_rd_slot(fft_rd_slot),
      .fft_rd_ok(fft_rd_ok)
  );

  always #1 clk = ~clk;

  // Count cycles and watch the bank writes
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (dut.u_store.bank_write_s3) last_write <= cycle;
    if (cycle > WATCHDOG) begin
      $error("tb_esm_fft: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // Note every symbol whose last sample went in
  always @(posedge clk) begin
    if (rst_n && ing_valid && ing_last) begin
      symbol_t entry;
      entry.size = 1024 << ing_size;
      entry.sym = int'(ing_sym);
      entry.slot = int'(ing_slot);
      entry.t_last = cycle;
      pending.push_back(entry);
    end
  end

  // Drive the stimulus file, one line per sample or abort pulse
  task automatic drive();
    int in_fd;
    int gap;
    int data;
    int flags;
    int size;
    int sym;
    int slot;
    int lines = 0;
    in_fd = $fopen({dir, "/stim.txt"}, "r");
    if (in_fd == 0) $fatal(1, "tb_esm_fft: cannot open %s/stim.txt", dir);
    while ($fscanf(in_fd, "%h %h %h %h %h %h\n", gap, data, flags, size, sym, slot) == 6) begin
      if ((flags & FLAG_END) != 0) break;
      if ((flags & FLAG_CLEAR) != 0) begin
        datapath_clear();
        continue;
      end
      repeat (gap) begin
        @(negedge clk);
        ing_valid = 1'b0;
        ing_first = 1'b0;
        ing_last  = 1'b0;
        ing_abort = 1'b0;
      end
      @(negedge clk);
      ing_abort = (flags & FLAG_ABORT) != 0;
      ing_valid = (flags & FLAG_ABORT) == 0;
      ing_first = (flags & FLAG_FIRST) != 0;
      ing_last  = (flags & FLAG_LAST) != 0;
      ing_data  = data;
      if ((flags & FLAG_FIRST) != 0) begin
        ing_size = size[FFT_SIZE_W-1:0];
        ing_sym  = sym[SYM_W-1:0];
        ing_slot = slot[SLOT_W-1:0];
        $display("tb_esm_fft: cycle %0d symbol %0d slot %0d size %0d starts", cycle, sym, slot,
                 1024 << size);
      end
      if ((flags & FLAG_ABORT) != 0) $display("tb_esm_fft: cycle %0d abort", cycle);
      if ((flags & FLAG_LAST) != 0) complete_sent++;
      lines++;
    end
    @(negedge clk);
    ing_valid = 1'b0;
    ing_first = 1'b0;
    ing_last  = 1'b0;
    ing_abort = 1'b0;
    $fclose(in_fd);
    $display("tb_esm_fft: stimulus done, %0d lines", lines);
    stimulus_done = 1'b1;
  endtask

  // Apply a datapath clear in the middle of a symbol and check the reset state after it
  task automatic datapath_clear();
    @(negedge clk);
    ing_valid = 1'b0;
    ing_first = 1'b0;
    ing_last = 1'b0;
    ing_abort = 1'b0;
    if (pending.size() != 0 || reading) begin
      $error("tb_esm_fft: clear placed while a symbol drains or is read");
      errors++;
    end
    $display("tb_esm_fft: cycle %0d datapath clear for %0d cycles", cycle, CLEAR_CYCLES);
    reg_dp_clear = 1'b1;
    repeat (CLEAR_CYCLES) @(negedge clk);
    reg_dp_clear = 1'b0;
    clears++;
    if (fft_rd_ok !== 1'b0 || fft_rd_exp !== '0 || fft_rd_sym !== '0 || fft_rd_slot !== '0) begin
      $error("tb_esm_fft: read status not at its reset values after the clear");
      errors++;
    end
    if (dut.u_front.busy_q !== 1'b0) begin
      $error("tb_esm_fft: front end still busy after the clear");
      errors++;
    end
    // Nothing of the cleared symbol may be written afterwards
    repeat (4 * 4096) begin
      @(negedge clk);
      if (dut.u_store.bank_write_s3) begin
        $error("tb_esm_fft: bank write in cycle %0d after the clear", cycle);
        errors++;
        break;
      end
    end
  endtask

  // Read every bin of the symbol the RAM holds and write it out
  task automatic read_symbol(symbol_t entry);
    logic [4*FFT_EXP_W-1:0] exp_held;
    logic [4*2*FFT_STORE_W-1:0] words[$];
    longint write_seen;
    reading = 1'b1;
    exp_held = fft_rd_exp;
    write_seen = last_write;
    for (int bin = 0; bin < entry.size + 2; bin++) begin
      @(negedge clk);
      dmp_rd_en  = bin < entry.size;
      dmp_rd_bin = bin[BIN_W-1:0];
      if (bin >= 2) words.push_back(fft_rd_data);
    end
    @(negedge clk);
    dmp_rd_en = 1'b0;
    if (fft_rd_exp !== exp_held || !fft_rd_ok) begin
      $error("tb_esm_fft: status changed while symbol %0d was read", entry.sym);
      errors++;
    end
    if (last_write != write_seen) begin
      $error("tb_esm_fft: the next symbol wrote while symbol %0d was read", entry.sym);
      errors++;
    end
    $fwrite(out_fd, "S %0d %0d %0d %h %0d %0d\n", entry.size, fft_rd_sym, fft_rd_slot, exp_held,
            entry.t_last, write_seen);
    foreach (words[i]) $fwrite(out_fd, "%h\n", words[i]);
    reading = 1'b0;
  endtask

  // Check each completed write and read it back
  initial begin
    logic ok_prev;
    ok_prev = 1'b0;
    @(posedge rst_n);
    forever begin
      @(posedge clk);
      if (!fft_rd_ok && ok_prev && reg_dp_clear) clear_falls++;
      else if (!fft_rd_ok && ok_prev) ok_falls++;
      if (fft_rd_ok && !ok_prev) begin
        symbol_t entry;
        if (pending.size() == 0) begin
          $error("tb_esm_fft: fft_rd_ok rose with no complete symbol pending");
          errors++;
        end else begin
          entry = pending.pop_front();
          if (fft_rd_sym != entry.sym[SYM_W-1:0] || fft_rd_slot != entry.slot[SLOT_W-1:0]) begin
            $error("tb_esm_fft: status shows symbol %0d slot %0d, expected %0d %0d", fft_rd_sym,
                   fft_rd_slot, entry.sym, entry.slot);
            errors++;
          end
          if (last_write - entry.t_last > longint'(2 * entry.size) + DRAIN_LIMIT) begin
            $error("tb_esm_fft: last write at T_s + %0d, limit 2N + %0d = %0d",
                   last_write - entry.t_last, DRAIN_LIMIT, 2 * entry.size + DRAIN_LIMIT);
            errors++;
          end
          $display("tb_esm_fft: cycle %0d symbol %0d written, last write at T_s + %0d (2N + %0d)",
                   cycle, entry.sym, last_write - entry.t_last,
                   last_write - entry.t_last - 2 * entry.size);
          ok_prev = fft_rd_ok;
          read_symbol(entry);
          symbols_done++;
        end
      end
      ok_prev = fft_rd_ok;
    end
  end

  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "tb_esm_fft: +dir=<case folder> is required");
    out_fd = $fopen({dir, "/rtl_out.txt"}, "w");
    if (out_fd == 0) $fatal(1, "tb_esm_fft: cannot write %s/rtl_out.txt", dir);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // Clear once before the stream, as a datapath reset would
    reg_dp_clear = 1'b1;
    repeat (16) @(negedge clk);
    reg_dp_clear = 1'b0;
    repeat (5) @(negedge clk);

    drive();
    wait (pending.size() == 0 && !reading);
    repeat (20) @(negedge clk);
    $fclose(out_fd);

    // Every complete symbol appears once and clears ok once when its write starts
    if (symbols_done != complete_sent) begin
      $error("tb_esm_fft: %0d symbols written, %0d complete symbols sent", symbols_done,
             complete_sent);
      errors++;
    end
    // A clear drops ok, so the next write start finds it low
    if (ok_falls != complete_sent - 1 - clears || clear_falls != clears) begin
      $error("tb_esm_fft: fft_rd_ok fell %0d times and %0d times at a clear, expected %0d and %0d",
             ok_falls, clear_falls, complete_sent - 1 - clears, clears);
      errors++;
    end
    if (errors == 0) $display("tb_esm_fft: PASS structural checks, %0d symbols", symbols_done);
    else $error("tb_esm_fft: FAIL, %0d structural errors", errors);
    $finish;
  end

endmodule
