// LDL^H engine unit testbench

`timescale 1ns / 1ps

module tb_esm_ldl #(
    parameter int ENGINES  = 42,
    parameter int ENGINE_W = 6
);

  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  `include "esm_desc.vh"
  `include "esm_factor.vh"
  `include "esm_timing.vh"

  localparam integer PARTS_TOTAL = 17;
  localparam integer WATCHDOG_SLACK = 20000;
  localparam integer CLEAR_CYCLES = 16;
  localparam integer PROBE_SLACK = 40;
  localparam integer TB_NPRB_BASE = 200;
  localparam integer TB_SLOT_XOR = 'h155;
  localparam int TB_PILOT_SYMBOLS[3] = '{2, 3, 9};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_dp_clear = 1'b0;
  logic [DESC_W-1:0] reg_desc0 = '0;
  logic [DESC_W-1:0] reg_desc1 = '0;
  logic cmb_gram_valid = 1'b0;
  logic [LINK_PART_W-1:0] cmb_gram_part = '0;
  logic [TAG_W-1:0] cmb_gram_tag = '0;
  logic [CMB_LANES_W-1:0] cmb_gram_lanes = '0;
  logic [EXP_W-1:0] cmb_gram_exp = '0;
  logic cmb_gram_incomplete = 1'b0;
  logic [NUM_LAYERS-1:0] cmb_gram_mask = '0;
  logic [MANT_W-1:0] cmb_noise_mant = '0;
  logic [EXP_W-1:0] cmb_noise_exp = '0;
  logic [ANT_CNT_W-1:0] cmb_noise_cnt = '0;
  logic det_fac_rd_en = 1'b0;
  logic det_fac_rd_bank = 1'b0;
  logic [PRB_W-1:0] det_fac_rd_prb = '0;
  wire ldl_fac_valid;
  wire [FAC_WORD_IDX_W-1:0] ldl_fac_idx;
  wire [FAC_WORD_W-1:0] ldl_fac_word;
  wire ldl_ready_bank;
  wire ldl_ready_start;
  logic sinr_fac_rd_valid = 1'b0;
  logic sinr_fac_rd_bank = 1'b0;
  logic [PRB_W-1:0] sinr_fac_rd_prb = '0;
  logic [FAC_WORD_IDX_W-1:0] sinr_fac_rd_idx = '0;
  wire ldl_sinr_rd_ready;
  wire ldl_sinr_valid;
  wire [FAC_WORD_IDX_W-1:0] ldl_sinr_idx;
  wire [FAC_WORD_W-1:0] ldl_sinr_word;
  wire [PRB_W:0] ldl_ready_count;
  wire evt_floor;
  wire [1:0] ldl_dbank_busy;

  esm_ldl #(
      .ENGINES (ENGINES),
      .ENGINE_W(ENGINE_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .reg_desc0(reg_desc0),
      .reg_desc1(reg_desc1),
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
      .det_fac_rd_en(det_fac_rd_en),
      .det_fac_rd_bank(det_fac_rd_bank),
      .det_fac_rd_prb(det_fac_rd_prb),
      .ldl_fac_valid(ldl_fac_valid),
      .ldl_fac_idx(ldl_fac_idx),
      .ldl_fac_word(ldl_fac_word),
      .sinr_fac_rd_valid(sinr_fac_rd_valid),
      .sinr_fac_rd_bank(sinr_fac_rd_bank),
      .sinr_fac_rd_prb(sinr_fac_rd_prb),
      .sinr_fac_rd_idx(sinr_fac_rd_idx),
      .ldl_sinr_rd_ready(ldl_sinr_rd_ready),
      .ldl_sinr_valid(ldl_sinr_valid),
      .ldl_sinr_idx(ldl_sinr_idx),
      .ldl_sinr_word(ldl_sinr_word),
      .ldl_ready_start(ldl_ready_start),
      .ldl_ready_bank(ldl_ready_bank),
      .ldl_ready_count(ldl_ready_count),
      .evt_floor(evt_floor),
      .ldl_dbank_busy(ldl_dbank_busy)
  );

  always #1 clk = ~clk;

  // Make random low-priority SINR reads, held until granted, and count them.
  // The words follow each other in order, as the factor RAM expects of its reader.
  int sinr_grants = 0;
  wire sinr_grant = sinr_fac_rd_valid && ldl_sinr_rd_ready;

  always @(posedge clk) begin
    if (sinr_grant) begin
      sinr_grants++;
      sinr_fac_rd_idx <= (sinr_fac_rd_idx == FAC_WORD_IDX_W'(FAC_WORDS - 1)) ? '0 :
          sinr_fac_rd_idx + 1'b1;
    end
    if (!sinr_fac_rd_valid || sinr_grant) begin
      sinr_fac_rd_valid <= rst_n && ($urandom_range(0, 3) != 0);
      sinr_fac_rd_bank  <= 1'($urandom_range(0, 1));
      sinr_fac_rd_prb   <= PRB_W'($urandom_range(0, MAX_PRB - 1));
    end
  end

  // Stimulus read from the generator's files
  class gram_prb;
    int start;
    int prb;
    int hbank;
    int dbank;
    int mask;
    int exponent;
    int noise_mant;
    int noise_exp;
    int count;
    bit incomplete[PARTS_TOTAL];
    bit [CMB_LANES_W-1:0] lanes[PARTS_TOTAL];
  endclass


  gram_prb prbs[$];
  string dir;
  int run_cycles;
  int clear_cycle = -1;
  int records_read = 0;
  int reads_expected = 0;
  int cycle = 0;
  int errors = 0;
  int record_file;
  int ready_file;
  int floor_file;
  int probe_file;

  // Reads of records whose VALID bit the generator knows from its plan
  int probe_cycle[$];
  int probe_bank[$];
  int probe_prb[$];
  int probe_valid[$];

  task automatic fail(input string text);
    errors++;
    $error("tb_esm_ldl: %s", text);
  endtask

  task automatic read_inputs();
    int handle;
    int count;
    int values [9];
    int ovr_en, scale, ovr_mant, ovr_exp, pivot_floor;
    handle = $fopen({dir, "/desc.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_esm_ldl: cannot open %s/desc.txt", dir);
    for (int bank = 0; bank < 2; bank++) begin
      logic [DESC_W-1:0] desc = '0;
      void'($fscanf(handle, "%d %d %d %d %d", ovr_en, scale, ovr_mant, ovr_exp, pivot_floor));
      desc[DESC_NOISE_OVR_EN_BIT] = ovr_en[0];
      desc[DESC_NOISE_SCALE_LSB+:DESC_SCALE_W] = scale[15:0];
      desc[DESC_NOISE_OVR_MANT_LSB+:DESC_NOISE_MANT_W] = ovr_mant[15:0];
      desc[DESC_NOISE_OVR_EXP_LSB+:EXP_W] = ovr_exp[7:0];
      desc[DESC_FLOOR_LSB+:DESC_FLOOR_W] = pivot_floor[23:0];
      desc[DESC_NPRB_LSB+:PRB_W] = PRB_W'(TB_NPRB_BASE + bank);
      foreach (TB_PILOT_SYMBOLS[index]) begin
        desc[DESC_SYMT_LSB+TB_PILOT_SYMBOLS[index]*SYMT_W+:SYMT_W] = SYMT_PILOT;
      end
      if (bank == 0) reg_desc0 = desc;
      else reg_desc1 = desc;
    end
    $fclose(handle);
    handle = $fopen({dir, "/clear.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_esm_ldl: cannot open %s/clear.txt", dir);
    void'($fscanf(handle, "%d", clear_cycle));
    $fclose(handle);
    handle = $fopen({dir, "/probes.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_esm_ldl: cannot open %s/probes.txt", dir);
    void'($fscanf(handle, "%d", count));
    for (int index = 0; index < count; index++) begin
      void'($fscanf(handle, "%d %d %d %d", values[0], values[1], values[2], values[3]));
      probe_cycle.push_back(values[0]);
      probe_bank.push_back(values[1]);
      probe_prb.push_back(values[2]);
      probe_valid.push_back(values[3]);
    end
    $fclose(handle);
    handle = $fopen({dir, "/gram.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_esm_ldl: cannot open %s/gram.txt", dir);
    void'($fscanf(handle, "%d %d", count, run_cycles));
    for (int index = 0; index < count; index++) begin
      gram_prb item = new();
      void'($fscanf(
          handle,
          "%d %d %d %d %d %d %d %d %d",
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          values[5],
          values[6],
          values[7],
          values[8]
      ));
      item.start = values[0];
      item.prb = values[1];
      item.hbank = values[2];
      item.dbank = values[3];
      item.mask = values[4];
      item.exponent = values[5];
      item.noise_mant = values[6];
      item.noise_exp = values[7];
      item.count = values[8];
      for (int part = 0; part < PARTS_TOTAL; part++) begin
        int flag;
        void'($fscanf(handle, "%d %h", flag, item.lanes[part]));
        item.incomplete[part] = flag[0];
      end
      prbs.push_back(item);
    end
    $fclose(handle);
    foreach (prbs[index]) if (prbs[index].start > clear_cycle) reads_expected++;
    $display("tb_esm_ldl: %0d PRBs over %0d cycles from %s, %0d to read back", prbs.size(),
             run_cycles, dir, reads_expected);
    if (clear_cycle >= 0) $display("tb_esm_ldl: datapath clear at cycle %0d", clear_cycle);
  endtask

  // Drive the Gram words at their cycles; there is no ready
  task automatic drive();
    foreach (prbs[index]) begin
      gram_prb item = prbs[index];
      while (cycle < item.start) @(posedge clk);
      for (int part = 0; part < PARTS_TOTAL; part++) begin
        cmb_gram_valid <= 1'b1;
        cmb_gram_part <= part[LINK_PART_W-1:0];
        cmb_gram_tag <= '0;
        cmb_gram_tag[TAG_PRB_LSB+:PRB_W] <= item.prb[PRB_W-1:0];
        cmb_gram_tag[TAG_KIND_LSB+:KIND_W] <= KIND_GRAM;
        cmb_gram_tag[TAG_HBANK_BIT] <= item.hbank[0];
        cmb_gram_tag[TAG_DBANK_BIT] <= item.dbank[0];
        cmb_gram_tag[TAG_SLOT_LSB+:SLOT_W] <= SLOT_W'(item.prb ^ TB_SLOT_XOR);
        cmb_gram_tag[TAG_SYM_LSB+:SYM_W] <= SYM_W'(item.prb % SYM_PER_SLOT);
        cmb_gram_lanes <= item.lanes[part];
        cmb_gram_exp <= item.exponent[7:0];
        cmb_gram_incomplete <= item.incomplete[part];
        cmb_gram_mask <= item.mask[15:0];
        cmb_noise_mant <= (part == 0) ? item.noise_mant[23:0] : 24'hx;
        cmb_noise_exp <= (part == 0) ? item.noise_exp[7:0] : 8'hx;
        cmb_noise_cnt <= (part == 0) ? item.count[6:0] : 7'hx;
        @(posedge clk);
      end
      cmb_gram_valid <= 1'b0;
      cmb_gram_part  <= 'x;
      cmb_gram_lanes <= 'x;
      if (index % 50 == 0)
        $display("tb_esm_ldl: cycle %0d, PRB %0d of bank %0d sent", cycle, item.prb, item.hbank);
    end
  endtask

  // Track ready counts and read every ready record once
  int ready_queue_bank[$];
  int ready_queue_prb[$];
  int last_count[2] = '{0, 0};
  int last_bank = 0;
  int next_read = 0;

  always @(posedge clk) begin
    if (rst_n) cycle <= cycle + 1;
  end

  // Sample outputs in the middle of the cycle
  always @(negedge clk) begin
    if (rst_n && reg_dp_clear) begin
      // Forget the cut occasion and mark the clear for the checker
      if (last_bank >= 0) begin
        $fdisplay(ready_file, "%0d -1 -1", cycle);
        ready_queue_bank.delete();
        ready_queue_prb.delete();
      end
      last_bank  = -1;
      last_count = '{0, 0};
    end else if (rst_n) begin
      if (last_bank < 0) begin
        // The clear leaves bank 0 with nothing ready
        if (ldl_ready_count !== '0 || ldl_ready_bank !== 1'b0)
          fail("ready count or bank not cleared");
        last_bank = 0;
      end
      if (^{ldl_ready_count, ldl_ready_bank, ldl_fac_valid, evt_floor} === 1'bx)
        fail("unknown value on a control output");
      if (evt_floor) $fdisplay(floor_file, "%0d", cycle);
      if (int'(ldl_ready_bank) != last_bank || int'(ldl_ready_count) != last_count[ldl_ready_bank]) begin
        int bank;
        int count;
        bank  = int'(ldl_ready_bank);
        count = int'(ldl_ready_count);
        if (count > last_count[bank] + 1 && bank == last_bank)
          fail($sformatf("ready count jumped to %0d", count));
        if (bank == last_bank && count < last_count[bank])
          fail("ready count went down within an occasion");
        $fdisplay(ready_file, "%0d %0d %0d", cycle, bank, count);
        if (count > 0) begin
          ready_queue_bank.push_back(bank);
          ready_queue_prb.push_back(count - 1);
        end
        last_bank = bank;
        last_count[bank] = count;
      end
    end
  end

  // Read one record and return its words
  task automatic read_record(input int bank, input int prb,
                             output logic [FAC_WORD_W-1:0] words[FAC_WORDS]);
    det_fac_rd_en   <= 1'b1;
    det_fac_rd_bank <= bank[0];
    det_fac_rd_prb  <= prb[PRB_W-1:0];
    @(posedge clk);
    det_fac_rd_en   <= 1'b0;
    det_fac_rd_bank <= 1'bx;
    det_fac_rd_prb  <= 'x;
    // Words leave on FAC_RD_LAT and the following cycles, exactly
    for (int wait_cycle = 1; wait_cycle < FAC_RD_LAT; wait_cycle++) begin
      @(negedge clk);
      if (ldl_fac_valid) fail("factor word before the read latency");
    end
    for (int word = 0; word < FAC_WORDS; word++) begin
      @(negedge clk);
      if (!ldl_fac_valid || ldl_fac_idx != word[FAC_WORD_IDX_W-1:0]) begin
        fail($sformatf(
             "read of bank %0d PRB %0d: word %0d missing (valid %b idx %0d)",
             bank,
             prb,
             word,
             ldl_fac_valid,
             ldl_fac_idx
             ));
      end
      words[word] = ldl_fac_word;
    end
    @(negedge clk);
    if (ldl_fac_valid) fail("factor word after the record");
    @(posedge clk);
  endtask

  task automatic reader();
    logic [FAC_WORD_W-1:0] words[FAC_WORDS];
    forever begin
      int bank;
      int prb;
      int start;
      while (cycle < next_read || near_clear() ||
             (ready_queue_prb.size() == 0 && (probe_cycle.size() == 0 || cycle < probe_cycle[0])))
      @(posedge clk);
      next_read = cycle + PRB_PERIOD + $urandom_range(0, 3) * $urandom_range(0, 4);
      start = cycle;
      if (probe_cycle.size() != 0 && cycle >= probe_cycle[0]) begin
        // Probe the VALID bit; the record words themselves are not compared
        int expected;
        int due;
        due = probe_cycle.pop_front();
        bank = probe_bank.pop_front();
        prb = probe_prb.pop_front();
        expected = probe_valid.pop_front();
        if (start > due + PROBE_SLACK)
          fail($sformatf("probe read due at cycle %0d issued at %0d", due, start));
        read_record(bank, prb, words);
        if (^words[FAC_META_WORD][FAC_VALID_BIT] === 1'bx) fail("unknown VALID bit");
        if (int'(words[FAC_META_WORD][FAC_VALID_BIT]) != expected) begin
          fail($sformatf(
               "probe at cycle %0d of bank %0d PRB %0d: VALID %b, expected %0d",
               start,
               bank,
               prb,
               words[FAC_META_WORD][FAC_VALID_BIT],
               expected
               ));
        end
        $display("tb_esm_ldl: cycle %0d, probe of bank %0d PRB %0d reads VALID %b (expected %0d)",
                 start, bank, prb, words[FAC_META_WORD][FAC_VALID_BIT], expected);
        $fdisplay(probe_file, "%0d %0d %0d %0d %0d", start, bank, prb, expected,
                  words[FAC_META_WORD][FAC_VALID_BIT]);
      end else begin
        bank = ready_queue_bank.pop_front();
        prb  = ready_queue_prb.pop_front();
        read_record(bank, prb, words);
        for (int word = 0; word < FAC_WORDS; word++) begin
          if (^words[word] === 1'bx)
            fail($sformatf("read of PRB %0d: unknown bits in word %0d", prb, word));
          $fdisplay(record_file, "%0d %0d %0d %0d %0128h", start, bank, prb, word, words[word]);
        end
        if (cycle > clear_cycle + CLEAR_CYCLES) records_read++;
      end
    end
  endtask

  // A read burst must not overlap the datapath clear
  function automatic bit near_clear();
    return clear_cycle >= 0 && cycle + FAC_RD_LAT + FAC_WORDS + 4 >= clear_cycle &&
        cycle <= clear_cycle + CLEAR_CYCLES;
  endfunction

  // Pulse the datapath clear
  task automatic clear_pulse();
    if (clear_cycle < 0) return;
    while (cycle < clear_cycle) @(posedge clk);
    $display("tb_esm_ldl: cycle %0d, datapath clear for %0d cycles", cycle, CLEAR_CYCLES);
    reg_dp_clear <= 1'b1;
    repeat (CLEAR_CYCLES) @(posedge clk);
    reg_dp_clear <= 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("DIR=%s", dir)) $fatal(1, "tb_esm_ldl: +DIR is required");
    read_inputs();
    record_file = $fopen({dir, "/records.txt"}, "w");
    ready_file  = $fopen({dir, "/ready.txt"}, "w");
    floor_file  = $fopen({dir, "/floor.txt"}, "w");
    probe_file  = $fopen({dir, "/probe_log.txt"}, "w");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    fork
      drive();
      reader();
      clear_pulse();
    join_none
    while (cycle < run_cycles || ready_queue_prb.size() != 0 || records_read < reads_expected ||
           probe_cycle.size() != 0) begin
      @(posedge clk);
      if (cycle > run_cycles + WATCHDOG_SLACK) begin
        fail($sformatf(
             "watchdog: %0d of %0d records read, %0d probes left",
             records_read,
             reads_expected,
             probe_cycle.size()
             ));
        break;
      end
    end
    repeat (40) @(posedge clk);
    $fclose(record_file);
    $fclose(ready_file);
    $fclose(floor_file);
    $fclose(probe_file);
    if (sinr_grants == 0) fail("no SINR read was granted");
    if (errors == 0) $display("tb_esm_ldl: PASS structural checks, %0d records read, %0d SINR reads granted",
                              records_read, sinr_grants);
    else $display("tb_esm_ldl: FAIL, %0d errors", errors);
    $finish;
  end

endmodule
