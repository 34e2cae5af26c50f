// Readback multiplexer and export unit testbench

`timescale 1ns / 1ps

module tb_esm_export;

  `include "esm_params.vh"
  `include "esm_option.vh"
  `include "esm_tag.vh"
  `include "esm_desc.vh"
  `include "esm_regmap.vh"
  `include "esm_timing.vh"

  localparam integer MAX_SYMBOLS = 64;
  localparam integer MAX_EVENTS = 2048;
  localparam integer H_WRITE_DELAY = LAT_DMP + LAT_CHE_H;
  localparam integer CLEAR_CYCLES = 16;
  localparam integer WATCHDOG_CYCLES = 200000;
  localparam integer IDLE_CYCLES = 64;
  localparam int unsigned UNWRITTEN = 32'hFFFF;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // Clock, resets and configuration
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_dp_clear = 1'b0;
  logic reg_flush_req = 1'b0;
  logic reg_exp_enable = 1'b0;
  logic [31:0] reg_exp_base = '0;
  logic [REG_EXPORT_REGIONS_W-1:0] reg_exp_regions = '0;
  logic [REG_EXPORT_SIZE_W-1:0] reg_exp_size = '0;
  logic [31:0] reg_exp_exp_base = '0;

  // RE broadcast
  logic sch_re_valid = 1'b0;
  logic [TAG_W-1:0] sch_re_tag = '0;
  logic [RECTL_W-1:0] sch_re_ctl = '0;

  // Readback bus
  logic cal_rb_req = 1'b0;
  logic cal_rb_req_buf = 1'b0;
  logic [RB_WORDS_W-1:0] cal_rb_req_words = '0;
  wire cal_rb_grant;
  wire exp_rb_req;
  wire exp_rb_req_bank;
  wire [PRB_W-1:0] exp_rb_req_prb;
  wire exp_rb_grant;
  wire rb_req_valid;
  wire [RB_KIND_W-1:0] rb_req_kind;
  wire rb_req_bank;
  wire [PRB_W-1:0] rb_req_prb;
  wire [RB_WORDS_W-1:0] rb_req_words;
  logic [NUM_SLICES-1:0] rb_valid_all = '0;
  logic [NUM_SLICES*RB_DATA_W-1:0] rb_data_all = '0;
  logic [NUM_SLICES*EXP_W-1:0] rb_exp_all = '0;
  logic [NUM_SLICES-1:0] rb_ok_all = '0;
  wire [NUM_SLICES-1:0] rb_pop_all;
  wire rb_rsp_valid;
  wire [RB_KIND_W-1:0] rb_rsp_kind;
  wire [SLICE_W-1:0] rb_rsp_slice;
  wire [RB_WORDS_W-1:0] rb_rsp_word;
  wire [RB_DATA_W-1:0] rb_rsp_data;
  wire [EXP_W-1:0] rb_rsp_exp;
  wire rb_rsp_ok;
  wire rb_rsp_last;

  // Correction port
  wire exp_cor_rd_en;
  wire exp_cor_rd_buf;
  wire [CAL_SB_W-1:0] exp_cor_rd_sb;
  wire [ANT_W-1:0] exp_cor_rd_ant;
  logic [COR_W-1:0] cal_cor_rd_data = COR_UNITY;
  logic cal_cor_buf = 1'b0;
  logic cal_cor_solved = 1'b0;
  logic [DESC_SB_PRBS_W-1:0] cal_cor_sb_prbs = '0;
  wire exp_cor_lock;
  wire exp_cor_lock_buf;

  // AXI4 master
  wire [31:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awvalid;
  logic m_axi_awready = 1'b0;
  wire [255:0] m_axi_wdata;
  wire [31:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  logic m_axi_wready = 1'b0;
  logic [1:0] m_axi_bresp = RESP_OKAY;
  logic m_axi_bvalid = 1'b0;
  wire m_axi_bready;

  // Status
  wire [PRB_W-1:0] exp_pos_prb;
  wire [REG_EXPORT_REGIONS_W-1:0] exp_pos_region;
  wire exp_busy;
  wire exp_quiet;
  wire evt_export_abort;
  wire evt_export_err;

  esm_rbmux u_rbmux (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .cal_rb_req(cal_rb_req),
      .cal_rb_req_buf(cal_rb_req_buf),
      .cal_rb_req_words(cal_rb_req_words),
      .cal_rb_grant(cal_rb_grant),
      .exp_rb_req(exp_rb_req),
      .exp_rb_req_bank(exp_rb_req_bank),
      .exp_rb_req_prb(exp_rb_req_prb),
      .exp_rb_grant(exp_rb_grant),
      .rb_req_valid(rb_req_valid),
      .rb_req_kind(rb_req_kind),
      .rb_req_bank(rb_req_bank),
      .rb_req_prb(rb_req_prb),
      .rb_req_words(rb_req_words),
      .rb_valid_all(rb_valid_all),
      .rb_data_all(rb_data_all),
      .rb_exp_all(rb_exp_all),
      .rb_ok_all(rb_ok_all),
      .rb_pop_all(rb_pop_all),
      .rb_rsp_valid(rb_rsp_valid),
      .rb_rsp_kind(rb_rsp_kind),
      .rb_rsp_slice(rb_rsp_slice),
      .rb_rsp_word(rb_rsp_word),
      .rb_rsp_data(rb_rsp_data),
      .rb_rsp_exp(rb_rsp_exp),
      .rb_rsp_ok(rb_rsp_ok),
      .rb_rsp_last(rb_rsp_last)
  );

  // H banks held by the export, seen only by the bank checker at the top level
  wire [1:0] export_hbank_busy;

  esm_export u_export (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .reg_flush_req(reg_flush_req),
      .reg_exp_enable(reg_exp_enable),
      .reg_exp_base(reg_exp_base),
      .reg_exp_regions(reg_exp_regions),
      .reg_exp_size(reg_exp_size),
      .reg_exp_exp_base(reg_exp_exp_base),
      .sch_re_valid(sch_re_valid),
      .sch_re_tag(sch_re_tag),
      .sch_re_ctl(sch_re_ctl),
      .exp_rb_req(exp_rb_req),
      .exp_rb_req_bank(exp_rb_req_bank),
      .exp_rb_req_prb(exp_rb_req_prb),
      .exp_rb_grant(exp_rb_grant),
      .rb_rsp_valid(rb_rsp_valid),
      .rb_rsp_kind(rb_rsp_kind),
      .rb_rsp_slice(rb_rsp_slice),
      .rb_rsp_word(rb_rsp_word),
      .rb_rsp_data(rb_rsp_data),
      .rb_rsp_exp(rb_rsp_exp),
      .rb_rsp_ok(rb_rsp_ok),
      .rb_rsp_last(rb_rsp_last),
      .exp_cor_rd_en(exp_cor_rd_en),
      .exp_cor_rd_buf(exp_cor_rd_buf),
      .exp_cor_rd_sb(exp_cor_rd_sb),
      .exp_cor_rd_ant(exp_cor_rd_ant),
      .cal_cor_rd_data(cal_cor_rd_data),
      .cal_cor_buf(cal_cor_buf),
      .cal_cor_solved(cal_cor_solved),
      .cal_cor_sb_prbs(cal_cor_sb_prbs),
      .exp_cor_lock(exp_cor_lock),
      .exp_cor_lock_buf(exp_cor_lock_buf),
      .export_hbank_busy(export_hbank_busy),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .exp_pos_prb(exp_pos_prb),
      .exp_pos_region(exp_pos_region),
      .exp_busy(exp_busy),
      .exp_quiet(exp_quiet),
      .evt_export_abort(evt_export_abort),
      .evt_export_err(evt_export_err)
  );

  always #1 clk = ~clk;

  // Synthetic contents, the same functions as export_hash.py
  function automatic int unsigned mix(input int unsigned value);
    int unsigned v;
    v = value;
    v = v ^ (v >> 16);
    v = v * 32'h7FEB352D;
    v = v ^ (v >> 15);
    v = v * 32'h846CA68B;
    v = v ^ (v >> 16);
    return v;
  endfunction

  function automatic int unsigned hash_key(input int unsigned a, input int unsigned b,
                                           input int unsigned c, input int unsigned d,
                                           input int unsigned e);
    return mix(a * 32'h9E3779B1 + b * 32'h85EBCA77 + c * 32'hC2B2AE3D + d * 32'h27D4EB2F +
               e * 32'h165667B1);
  endfunction

  function automatic logic [EXP_W-1:0] h_exp(input int unsigned uid, input int unsigned prb,
                                             input int unsigned slice_index);
    int unsigned value;
    int unsigned pick;
    int result;
    value = hash_key(uid, prb, slice_index, 99, 7);
    pick  = value % 53;
    if (pick == 0) result = 127;
    else if (pick == 1) result = 126;
    else if (pick == 2) result = -128;
    else result = int'(value % 41) - 20;
    return result[EXP_W-1:0];
  endfunction

  function automatic logic [COR_W-1:0] correction(input int unsigned buf_index,
                                                  input int unsigned gen,
                                                  input int unsigned subband,
                                                  input int unsigned antenna);
    logic [31:0] high;
    if (gen == 0) return COR_UNITY;
    high = hash_key(32'h1000 + buf_index, gen, subband, antenna, 4);
    return {high[7:0], hash_key(32'h1000 + buf_index, gen, subband, antenna, 3)};
  endfunction

  // Case contents
  string dir;
  int unsigned cfg_aw_pct = 100;
  int unsigned cfg_w_pct = 100;
  int unsigned cfg_b_max = 0;
  int unsigned cfg_err_pct = 0;
  int unsigned cfg_gap_pct = 0;
  longint end_cycle = 0;

  int symbol_count = 0;
  longint sym_start[MAX_SYMBOLS];
  int unsigned sym_kind[MAX_SYMBOLS];
  int unsigned sym_hbank[MAX_SYMBOLS];
  int unsigned sym_slot[MAX_SYMBOLS];
  int unsigned sym_number[MAX_SYMBOLS];
  int unsigned sym_prbs[MAX_SYMBOLS];
  int unsigned sym_uid[MAX_SYMBOLS];

  int solve_count = 0;
  longint solve_at[MAX_EVENTS];
  int calreq_count = 0;
  longint calreq_at[MAX_EVENTS];
  int unsigned calreq_buf[MAX_EVENTS];
  int unsigned calreq_words[MAX_EVENTS];
  int set_count = 0;
  longint set_at[MAX_EVENTS];
  string set_name[MAX_EVENTS];
  longint set_value[MAX_EVENTS];
  int flush_count = 0;
  int hard_count = 0;
  longint hard_at[MAX_EVENTS];
  longint flush_at[MAX_EVENTS];

  task automatic apply_setting(input string name, input longint value);
    if (name == "regions") reg_exp_regions = value[REG_EXPORT_REGIONS_W-1:0];
    else if (name == "size") reg_exp_size = value[REG_EXPORT_SIZE_W-1:0];
    else if (name == "base") reg_exp_base = value[31:0];
    else if (name == "exp_base") reg_exp_exp_base = value[31:0];
    else if (name == "sb_prbs") cal_cor_sb_prbs = value[DESC_SB_PRBS_W-1:0];
    else if (name == "aw_pct") cfg_aw_pct = value[31:0];
    else if (name == "w_pct") cfg_w_pct = value[31:0];
    else if (name == "b_max") cfg_b_max = value[31:0];
    else if (name == "err_pct") cfg_err_pct = value[31:0];
    else if (name == "gap_pct") cfg_gap_pct = value[31:0];
    else if (name == "enable") reg_exp_enable = value[0];
    else $fatal(1, "tb_esm_export: unknown setting %s", name);
  endtask

  task automatic read_case();
    int fd;
    int code;
    string keyword;
    string name;
    longint value;
    fd = $fopen({dir, "/case.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_esm_export: cannot open %s/case.txt", dir);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", keyword);
      if (code != 1) break;
      if (keyword == "cfg") begin
        code = $fscanf(fd, "%s %d", name, value);
        apply_setting(name, value);
      end else if (keyword == "sym") begin
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d",
            sym_start[symbol_count],
            sym_kind[symbol_count],
            sym_hbank[symbol_count],
            sym_slot[symbol_count],
            sym_number[symbol_count],
            sym_prbs[symbol_count],
            sym_uid[symbol_count]
        );
        symbol_count++;
      end else if (keyword == "solve") begin
        code = $fscanf(fd, "%d", solve_at[solve_count]);
        solve_count++;
      end else if (keyword == "calreq") begin
        code = $fscanf(
            fd,
            "%d %d %d",
            calreq_at[calreq_count],
            calreq_buf[calreq_count],
            calreq_words[calreq_count]
        );
        calreq_count++;
      end else if (keyword == "set") begin
        code = $fscanf(fd, "%d %s %d", set_at[set_count], set_name[set_count], set_value[set_count]);
        set_count++;
      end else if (keyword == "hardreset") begin
        code = $fscanf(fd, "%d", hard_at[hard_count]);
        hard_count++;
      end else if (keyword == "flush") begin
        code = $fscanf(fd, "%d", flush_at[flush_count]);
        flush_count++;
      end else if (keyword == "end") begin
        code = $fscanf(fd, "%d", end_cycle);
      end else begin
        $fatal(1, "tb_esm_export: unknown line %s", keyword);
      end
    end
    $fclose(fd);
    $display("tb_esm_export: %0d symbols, %0d solves, %0d calibration requests, %0d resets",
             symbol_count, solve_count, calreq_count, flush_count);
  endtask

  // Values sampled at the rising edge, for the model at the falling edge
  longint cycle = 0;
  logic s_aw_fire;
  logic [31:0] s_aw_addr;
  logic [7:0] s_aw_len;
  logic s_w_fire;
  logic [255:0] s_w_data;
  logic [31:0] s_w_strb;
  logic s_w_last;
  logic s_b_fire;
  logic [NUM_SLICES-1:0] s_pop;
  logic s_req_valid;
  logic [RB_KIND_W-1:0] s_req_kind;
  logic s_req_bank;
  logic [PRB_W-1:0] s_req_prb;
  logic [RB_WORDS_W-1:0] s_req_words;
  logic s_cal_grant;
  logic s_cor_en;
  logic s_cor_buf;
  logic [CAL_SB_W-1:0] s_cor_sb;
  logic [ANT_W-1:0] s_cor_ant;
  logic s_quiet;

  int errors = 0;
  int fd_log;

  task automatic fail(input string text);
    errors++;
    $error("tb_esm_export: cycle %0d: %s", cycle, text);
  endtask

  // Behavioural slices: H RAM contents by occasion, readback FIFOs
  int unsigned hram_uid[2][MAX_PRB];
  longint hw_due[$];
  int unsigned hw_bank[$];
  int unsigned hw_prb[$];
  int unsigned hw_uid[$];
  int unsigned pend_kind[NUM_SLICES][$];
  int unsigned pend_bank[NUM_SLICES][$];
  int unsigned pend_prb[NUM_SLICES][$];
  int unsigned pend_word[NUM_SLICES][$];
  logic [RB_DATA_W-1:0] fifo_data[NUM_SLICES][$];
  logic [EXP_W-1:0] fifo_exp[NUM_SLICES][$];

  // Behavioural calibration unit
  int unsigned cal_gen[2] = '{0, 0};
  int unsigned cal_gen_next = 1;
  int solves_waiting = 0;
  int solve_index = 0;
  logic prev_cor_buf = 1'b0;
  int unsigned prev_gen[2] = '{0, 0};
  logic prev_solved = 1'b0;
  logic cor_pipe_en[2];
  logic cor_pipe_buf[2];
  int unsigned cor_pipe_sb[2];
  int unsigned cor_pipe_ant[2];

  // Calibration readback client
  int calreq_index = 0;
  int unsigned cal_expect_buf[$];
  int unsigned cal_expect_words[$];
  int unsigned cal_slice = 0;
  int unsigned cal_word = 0;
  int cal_words_checked = 0;
  int h_slice = 0;
  int h_word = 0;

  // AXI4 memory
  logic [255:0] mem[longint unsigned];
  longint unsigned aw_queue_addr[$];
  int unsigned aw_queue_len[$];
  logic [255:0] wq_data[$];
  logic [31:0] wq_strb[$];
  logic wq_last[$];
  longint b_due[$];
  logic [1:0] b_resp[$];
  int bursts_waiting = 0;
  int injected_errors = 0;
  int zero_beats = 0;
  int zero_beats_outside = 0;
  int abort_pulses = 0;
  int err_pulses = 0;

  // Datapath reset sequence
  int flush_index = 0;
  int flush_state = 0;
  int clear_left = 0;
  longint flush_started = 0;
  int flush_open = 0;

  // Export starts
  logic busy_prev = 1'b0;
  int set_index = 0;

  // Sample the DUT outputs at the rising edge
  always @(posedge clk) begin
    s_aw_fire = m_axi_awvalid && m_axi_awready;
    s_aw_addr = m_axi_awaddr;
    s_aw_len = m_axi_awlen;
    s_w_fire = m_axi_wvalid && m_axi_wready;
    s_w_data = m_axi_wdata;
    s_w_strb = m_axi_wstrb;
    s_w_last = m_axi_wlast;
    s_b_fire = m_axi_bvalid && m_axi_bready;
    s_pop = rb_pop_all & rb_valid_all;
    s_req_valid = rb_req_valid;
    s_req_kind = rb_req_kind;
    s_req_bank = rb_req_bank;
    s_req_prb = rb_req_prb;
    s_req_words = rb_req_words;
    s_cal_grant = cal_rb_grant;
    s_cor_en = exp_cor_rd_en;
    s_cor_buf = exp_cor_rd_buf;
    s_cor_sb = exp_cor_rd_sb;
    s_cor_ant = exp_cor_rd_ant;
    s_quiet = exp_quiet;
    if (rst_n) sample_events();
  end

  // Log and check what happened in the cycle that ends
  task automatic sample_events();
    if (exp_rb_req && exp_rb_grant) $fdisplay(fd_log, "G %0d %0d %0d", cycle, exp_rb_req_prb, exp_rb_req_bank);
    if (exp_busy && !busy_prev) begin
      $fdisplay(fd_log, "S %0d %0d %0d %0d %0d", cycle, exp_pos_region, prev_cor_buf,
                prev_gen[prev_cor_buf], prev_solved);
    end
    if (!exp_busy && busy_prev) $fdisplay(fd_log, "E %0d", cycle);
    busy_prev = exp_busy;
    if (evt_export_abort) abort_pulses++;
    if (evt_export_err) err_pulses++;

    // Readback responses in slice and word order
    if (rb_rsp_valid && rb_rsp_kind == RB_KIND_H) begin
      if (rb_rsp_slice != h_slice[SLICE_W-1:0] || rb_rsp_word != h_word[RB_WORDS_W-1:0])
        fail($sformatf("H word of slice %0d word %0d, expected slice %0d word %0d",
                       rb_rsp_slice, rb_rsp_word, h_slice, h_word));
      if (rb_rsp_last != (h_slice == NUM_SLICES - 1 && h_word == RB_H_WORDS - 1))
        fail("rb_rsp_last misplaced on an H request");
      h_word++;
      if (h_word == RB_H_WORDS) begin
        h_word = 0;
        h_slice = (h_slice + 1) % NUM_SLICES;
      end
    end
    if (rb_rsp_valid && rb_rsp_kind == RB_KIND_CAL) check_cal_word();
  endtask

  task automatic check_cal_word();
    int unsigned lane;
    logic [RB_DATA_W-1:0] expected;
    if (cal_expect_buf.size() == 0) begin
      fail("calibration word without a request");
      return;
    end
    for (lane = 0; lane < RB_DATA_W / 32; lane++) begin
      expected[lane*32+:32] = hash_key(32'h2000 + cal_expect_buf[0], cal_slice, cal_word, lane, 5);
    end
    if (rb_rsp_slice != cal_slice[SLICE_W-1:0] || rb_rsp_word != cal_word[RB_WORDS_W-1:0]
        || rb_rsp_data != expected)
      fail($sformatf("calibration word slice %0d word %0d, expected slice %0d word %0d",
                     rb_rsp_slice, rb_rsp_word, cal_slice, cal_word));
    if (rb_rsp_last != (cal_slice == NUM_SLICES - 1 && cal_word == cal_expect_words[0] - 1))
      fail("rb_rsp_last misplaced on a calibration request");
    cal_words_checked++;
    cal_word++;
    if (cal_word == cal_expect_words[0]) begin
      cal_word = 0;
      cal_slice++;
      if (cal_slice == NUM_SLICES) begin
        cal_slice = 0;
        void'(cal_expect_buf.pop_front());
        void'(cal_expect_words.pop_front());
      end
    end
  endtask

  // Drive the RE broadcast of the current symbol
  int symbol_index = 0;

  task automatic drive_broadcast();
    longint offset;
    int unsigned re;
    int unsigned prb;
    int unsigned subcarrier;
    sch_re_valid = 1'b0;
    sch_re_tag   = '0;
    sch_re_ctl   = '0;
    while (symbol_index < symbol_count &&
           cycle >= sym_start[symbol_index] + 2 * SC_PER_PRB * sym_prbs[symbol_index])
      symbol_index++;
    if (symbol_index >= symbol_count || cycle < sym_start[symbol_index]) return;
    offset = cycle - sym_start[symbol_index];
    if (offset % 2 != 0) return;
    re = int'(offset / 2);
    prb = re / SC_PER_PRB;
    subcarrier = re % SC_PER_PRB;
    sch_re_valid = 1'b1;
    sch_re_tag[TAG_SC_LSB+:SC_IN_PRB_W] = subcarrier[SC_IN_PRB_W-1:0];
    sch_re_tag[TAG_PRB_LSB+:PRB_W] = prb[PRB_W-1:0];
    sch_re_tag[TAG_SYM_LSB+:SYM_W] = sym_number[symbol_index][SYM_W-1:0];
    sch_re_tag[TAG_KIND_LSB+:KIND_W] = sym_kind[symbol_index][KIND_W-1:0];
    sch_re_tag[TAG_SLOT_LSB+:SLOT_W] = sym_slot[symbol_index][SLOT_W-1:0];
    sch_re_tag[TAG_HBANK_BIT] = sym_hbank[symbol_index][0];
    sch_re_ctl[RECTL_RE_LSB+:RE_W] = re[RE_W-1:0];
    sch_re_ctl[RECTL_PRB_FIRST_BIT] = (subcarrier == 0);
    sch_re_ctl[RECTL_PRB_LAST_BIT] = (subcarrier == SC_PER_PRB - 1);
    sch_re_ctl[RECTL_SYM_LAST_BIT] = (re == SC_PER_PRB * sym_prbs[symbol_index] - 1);

    // Schedule the H RAM write of a last-pilot PRB
    if (sym_kind[symbol_index] == int'(KIND_PILOT_LAST) && subcarrier == 0) begin
      hw_due.push_back(cycle + longint'(H_WRITE_DELAY));
      hw_bank.push_back(sym_hbank[symbol_index]);
      hw_prb.push_back(prb);
      hw_uid.push_back(sym_uid[symbol_index]);
    end
  endtask

  // Run the slices: writes, pops, requests and FIFO fills
  task automatic run_slices();
    int slice_index;
    int unsigned lane;
    int unsigned uid;
    logic [RB_DATA_W-1:0] word;
    logic [EXP_W-1:0] exponent;
    while (hw_due.size() != 0 && hw_due[0] <= cycle) begin
      hram_uid[hw_bank[0]][hw_prb[0]] = hw_uid[0];
      void'(hw_due.pop_front());
      void'(hw_bank.pop_front());
      void'(hw_prb.pop_front());
      void'(hw_uid.pop_front());
    end
    for (slice_index = 0; slice_index < NUM_SLICES; slice_index++) begin
      if (s_pop[slice_index]) begin
        if (fifo_data[slice_index].size() == 0) fail($sformatf("pop of empty slice %0d", slice_index));
        else begin
          void'(fifo_data[slice_index].pop_front());
          void'(fifo_exp[slice_index].pop_front());
        end
      end
      if (s_req_valid) begin
        for (int word_index = 0; word_index < s_req_words; word_index++) begin
          pend_kind[slice_index].push_back(int'(s_req_kind));
          pend_bank[slice_index].push_back(int'(s_req_bank));
          pend_prb[slice_index].push_back(int'(s_req_prb));
          pend_word[slice_index].push_back(word_index);
        end
        if (pend_kind[slice_index].size() + fifo_data[slice_index].size() > RB_FIFO_DEPTH)
          fail($sformatf("slice %0d asked for more than %0d words", slice_index, RB_FIFO_DEPTH));
      end
      if (pend_kind[slice_index].size() != 0 && $urandom_range(99) >= cfg_gap_pct) begin
        if (pend_kind[slice_index][0] == int'(RB_KIND_H)) begin
          uid = hram_uid[pend_bank[slice_index][0]][pend_prb[slice_index][0]];
          for (lane = 0; lane < RB_DATA_W / 32; lane++)
            word[lane*32+:32] = hash_key(uid, pend_prb[slice_index][0], slice_index,
                                         pend_word[slice_index][0], lane);
          exponent = h_exp(uid, pend_prb[slice_index][0], slice_index);
        end else begin
          for (lane = 0; lane < RB_DATA_W / 32; lane++)
            word[lane*32+:32] = hash_key(32'h2000 + pend_bank[slice_index][0], slice_index,
                                         pend_word[slice_index][0], lane, 5);
          exponent = '0;
        end
        fifo_data[slice_index].push_back(word);
        fifo_exp[slice_index].push_back(exponent);
        void'(pend_kind[slice_index].pop_front());
        void'(pend_bank[slice_index].pop_front());
        void'(pend_prb[slice_index].pop_front());
        void'(pend_word[slice_index].pop_front());
      end
      rb_valid_all[slice_index] = (fifo_data[slice_index].size() != 0);
      rb_data_all[slice_index*RB_DATA_W+:RB_DATA_W] =
          rb_valid_all[slice_index] ? fifo_data[slice_index][0] : '0;
      rb_exp_all[slice_index*EXP_W+:EXP_W] = rb_valid_all[slice_index] ? fifo_exp[slice_index][0] : '0;
      rb_ok_all[slice_index] = rb_valid_all[slice_index];
    end
  endtask

  // Run the calibration unit: solves, correction reads, readback requests
  task automatic run_calibration();
    prev_cor_buf = cal_cor_buf;
    prev_gen[0]  = cal_gen[0];
    prev_gen[1]  = cal_gen[1];
    prev_solved  = cal_cor_solved;
    while (solve_index < solve_count && solve_at[solve_index] <= cycle) begin
      solves_waiting++;
      solve_index++;
    end

    // A solve writes the buffer that is not current, unless the export holds it
    if (solves_waiting != 0 && !(exp_cor_lock && exp_cor_lock_buf == !cal_cor_buf)) begin
      cal_gen[!cal_cor_buf] = cal_gen_next;
      cal_gen_next++;
      cal_cor_buf = !cal_cor_buf;
      cal_cor_solved = 1'b1;
      solves_waiting--;
      $fdisplay(fd_log, "C %0d %0d %0d", cycle, cal_cor_buf, cal_gen[cal_cor_buf]);
    end

    // Answer correction reads two cycles later
    cor_pipe_en[1] = cor_pipe_en[0];
    cor_pipe_buf[1] = cor_pipe_buf[0];
    cor_pipe_sb[1] = cor_pipe_sb[0];
    cor_pipe_ant[1] = cor_pipe_ant[0];
    cal_cor_rd_data = cor_pipe_en[1] ? correction(int'(cor_pipe_buf[1]), cal_gen[cor_pipe_buf[1]],
                                                  cor_pipe_sb[1], cor_pipe_ant[1]) : 'x;
    cor_pipe_en[0] = s_cor_en;
    cor_pipe_buf[0] = s_cor_buf;
    cor_pipe_sb[0] = int'(s_cor_sb);
    cor_pipe_ant[0] = int'(s_cor_ant);
    if (s_cor_en && exp_cor_lock && s_cor_buf != exp_cor_lock_buf)
      fail("correction read outside the locked buffer");

    // Raise and hold calibration readback requests
    if (cal_rb_req && s_cal_grant) begin
      cal_expect_buf.push_back(int'(cal_rb_req_buf));
      cal_expect_words.push_back(int'(cal_rb_req_words));
      cal_rb_req = 1'b0;
    end else if (!cal_rb_req && calreq_index < calreq_count && calreq_at[calreq_index] <= cycle
                 && !reg_flush_req) begin
      cal_rb_req = 1'b1;
      cal_rb_req_buf = calreq_buf[calreq_index][0];
      cal_rb_req_words = calreq_words[calreq_index][RB_WORDS_W-1:0];
      calreq_index++;
    end
  endtask

  // Run the memory: address and data queues, writes, responses
  task automatic run_memory();
    longint unsigned address;
    int unsigned beats;
    if (s_aw_fire) begin
      aw_queue_addr.push_back(longint'(s_aw_addr));
      aw_queue_len.push_back(int'(s_aw_len));
    end
    if (s_w_fire) begin
      wq_data.push_back(s_w_data);
      wq_strb.push_back(s_w_strb);
      wq_last.push_back(s_w_last);
      if (s_w_strb == '0) begin
        zero_beats++;
        if (flush_state == 0) zero_beats_outside++;
      end
    end

    // Write a burst once all its beats are in
    while (aw_queue_addr.size() != 0 && wq_data.size() >= aw_queue_len[0] + 1) begin
      beats = aw_queue_len[0] + 1;
      address = aw_queue_addr[0];
      for (int beat = 0; beat < beats; beat++) begin
        if (wq_last[0] != (beat == beats - 1)) fail($sformatf("WLAST wrong on beat %0d", beat));
        if (wq_strb[0] == '1) mem[address+32*beat] = wq_data[0];
        else if (wq_strb[0] != '0) fail("partial write strobe");
        void'(wq_data.pop_front());
        void'(wq_strb.pop_front());
        void'(wq_last.pop_front());
      end
      void'(aw_queue_addr.pop_front());
      void'(aw_queue_len.pop_front());
      b_due.push_back(cycle + longint'($urandom_range(cfg_b_max)));
      if ($urandom_range(99) < cfg_err_pct) begin
        b_resp.push_back(RESP_SLVERR);
      end else begin
        b_resp.push_back(RESP_OKAY);
      end
    end

    // Respond in order
    if (s_b_fire) begin
      if (b_resp[0] != RESP_OKAY) injected_errors++;
      void'(b_due.pop_front());
      void'(b_resp.pop_front());
    end
    m_axi_bvalid  = (b_due.size() != 0 && b_due[0] <= cycle);
    m_axi_bresp   = m_axi_bvalid ? b_resp[0] : RESP_OKAY;
    m_axi_awready = ($urandom_range(99) < cfg_aw_pct);
    m_axi_wready  = ($urandom_range(99) < cfg_w_pct);
  endtask

  // Run the datapath reset sequence of the register file
  task automatic run_reset();
    case (flush_state)
      0: begin
        if (flush_index < flush_count && flush_at[flush_index] <= cycle) begin
          flush_index++;
          flush_state = 1;
          flush_started = cycle;
          flush_open = (aw_queue_addr.size() != 0 || wq_data.size() != 0 || m_axi_awvalid
                        || m_axi_wvalid) ? 1 : 0;
          reg_flush_req = 1'b1;
        end
      end
      1: begin
        if (s_quiet) begin
          if (b_due.size() != 0 || aw_queue_addr.size() != 0 || wq_data.size() != 0)
            fail("exp_quiet with a burst or a response outstanding");
          $fdisplay(fd_log, "F %0d %0d %0d", flush_started, cycle, flush_open);
          flush_state = 2;
        end
      end
      2: begin
        reg_dp_clear = 1'b1;
        clear_left = CLEAR_CYCLES;
        flush_state = 3;
      end
      default: begin
        clear_left--;
        if (clear_left == 0) begin
          reg_dp_clear = 1'b0;
          reg_flush_req = 1'b0;
          flush_state = 0;
        end
      end
    endcase
  endtask

  // Advance the model at the falling edge and drive the next cycle
  logic running = 1'b0;
  int hard_index = 0;
  int hard_left = 0;

  // Hold the hard reset for a few cycles and reset every model with it, the memory included
  task automatic run_hard_reset();
    if (hard_left == 0 && hard_index < hard_count && hard_at[hard_index] <= cycle) begin
      hard_index++;
      hard_left = 5;
      $fdisplay(fd_log, "H %0d", cycle);
    end
    if (hard_left == 0) return;
    hard_left--;
    rst_n = (hard_left == 0);
    for (int slice_index = 0; slice_index < NUM_SLICES; slice_index++) begin
      pend_kind[slice_index].delete();
      pend_bank[slice_index].delete();
      pend_prb[slice_index].delete();
      pend_word[slice_index].delete();
      fifo_data[slice_index].delete();
      fifo_exp[slice_index].delete();
      rb_valid_all[slice_index] = 1'b0;
    end
    aw_queue_addr.delete();
    aw_queue_len.delete();
    wq_data.delete();
    wq_strb.delete();
    wq_last.delete();
    b_due.delete();
    b_resp.delete();
    m_axi_bvalid = 1'b0;
    cal_gen[0] = 0;
    cal_gen[1] = 0;
    cal_cor_buf = 1'b0;
    cal_cor_solved = 1'b0;
    solves_waiting = 0;
    cal_rb_req = 1'b0;
    cal_expect_buf.delete();
    cal_expect_words.delete();
    cal_slice = 0;
    cal_word = 0;
    h_slice = 0;
    h_word = 0;
    cor_pipe_en = '{1'b0, 1'b0};
    flush_state = 0;
    reg_flush_req = 1'b0;
    reg_dp_clear = 1'b0;
  endtask

  int idle_cycles = 0;

  always @(negedge clk) begin
    if (running) begin
      cycle++;
      while (set_index < set_count && set_at[set_index] <= cycle) begin
        apply_setting(set_name[set_index], set_value[set_index]);
        set_index++;
      end
      drive_broadcast();
      run_slices();
      run_calibration();
      run_memory();
      run_reset();
      run_hard_reset();
      if (reg_dp_clear && (m_axi_awvalid || m_axi_wvalid)) fail("AWVALID or WVALID during the clear");
    end
  end

  // Memory image and counts for check_export.py
  task automatic write_results();
    int fd_mem;
    fd_mem = $fopen({dir, "/mem.txt"}, "w");
    foreach (mem[address]) $fdisplay(fd_mem, "%08h %064h", address[31:0], mem[address]);
    $fclose(fd_mem);
    $fdisplay(fd_log, "A %0d", abort_pulses);
    $fdisplay(fd_log, "R %0d", err_pulses);
    $fdisplay(fd_log, "I %0d", injected_errors);
    $fdisplay(fd_log, "Z %0d %0d", zero_beats, zero_beats_outside);
    $fdisplay(fd_log, "K %0d", cal_words_checked);
    $fclose(fd_log);
  endtask

  function automatic bit idle();
    return !exp_busy && !exp_cor_lock && !exp_rb_req && aw_queue_addr.size() == 0 && wq_data.size() == 0
        && b_due.size() == 0 && !m_axi_awvalid && !m_axi_wvalid && !cal_rb_req
        && cal_expect_buf.size() == 0 && flush_state == 0 && !evt_export_abort;
  endfunction

  initial begin
    if (!$value$plusargs("DIR=%s", dir)) $fatal(1, "tb_esm_export: set +DIR");
    for (int bank = 0; bank < 2; bank++)
      for (int prb = 0; prb < MAX_PRB; prb++) hram_uid[bank][prb] = UNWRITTEN;
    cor_pipe_en = '{1'b0, 1'b0};
    read_case();
    fd_log = $fopen({dir, "/log.txt"}, "w");
    repeat (5) @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
    $display("tb_esm_export: reset released, running to cycle %0d", end_cycle);
    // Stop once the export has been idle for a while, so that buffered beats have left
    while (cycle < end_cycle || idle_cycles < IDLE_CYCLES) begin
      @(negedge clk);
      idle_cycles = idle() ? idle_cycles + 1 : 0;
      if (cycle % 20000 == 0) $display("tb_esm_export: cycle %0d", cycle);
      if (cycle > end_cycle + longint'(WATCHDOG_CYCLES)) begin
        fail("watchdog: the export did not become idle");
        break;
      end
    end
    repeat (4) @(negedge clk);
    write_results();
    $display("tb_esm_export: %0d abort pulses, %0d error pulses, %0d injected errors, %0d calibration words",
             abort_pulses, err_pulses, injected_errors, cal_words_checked);
    if (errors != 0) $fatal(1, "tb_esm_export: FAIL, %0d errors", errors);
    $display("tb_esm_export: simulation done, results in %s", dir);
    $finish;
  end

endmodule
