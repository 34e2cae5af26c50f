// Reciprocity calibration

module esm_cal (
    clk,
    rst_n,
    reg_dp_clear,
    reg_desc0,
    reg_desc1,
    reg_cal_enable,
    reg_cal_groups,
    reg_cal_ctrl_change,
    reg_cal_skipped_clear,
    sch_re_valid,
    sch_re_tag,
    sch_re_ctl,
    cal_run_active,
    cal_run_step,
    cal_run_buf,
    cal_rb_req,
    cal_rb_req_buf,
    cal_rb_req_words,
    cal_rb_grant,
    rb_rsp_valid,
    rb_rsp_kind,
    rb_rsp_slice,
    rb_rsp_word,
    rb_rsp_data,
    rb_rsp_exp,
    rb_rsp_ok,
    rb_rsp_last,
    exp_cor_rd_en,
    exp_cor_rd_buf,
    exp_cor_rd_sb,
    exp_cor_rd_ant,
    cal_cor_rd_data,
    cal_cor_buf,
    cal_cor_solved,
    cal_cor_sb_prbs,
    exp_cor_lock,
    exp_cor_lock_buf,
    reg_cal_rd_en,
    reg_cal_rd_word,
    cal_rd_valid,
    cal_rd_data,
    evt_cal_done,
    evt_cal_skip,
    evt_cal_sat,
    cal_skipped,
    cal_dbank_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_desc.vh"
  `include "esm_regmap.vh"
  `include "esm_option.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GROUPS = NUM_SLICES;
  localparam integer PAIRS = GROUPS * NUM_SLICES;
  localparam integer X_W = 6;
  localparam integer X_ENTRIES = NUM_SLICES * CAL_MAX_SUBBANDS;
  localparam integer RESP_WORD_W = ANT_PER_SLICE * CAL_RESP_W + X_W;
  localparam integer RESP_DEPTH = 4096;
  localparam integer ADDR_W = 12;
  localparam integer WORD_W = 11;
  localparam integer COR_PART_W = COR_W / 2;
  localparam integer SAT_COUNT_W = 10;
  localparam [WORD_W-1:0] W_VALID = REG_CAL_VALID_BASE[12:2];
  localparam [WORD_W-1:0] W_FLAGGED0 = REG_CAL_FLAGGED0[12:2];
  localparam [WORD_W-1:0] W_FLAGGED1 = REG_CAL_FLAGGED1[12:2];
  localparam [WORD_W-1:0] W_STATUS = REG_CAL_STATUS[12:2];
  localparam [WORD_W-1:0] W_SATURATED0 = REG_CAL_SATURATED0[12:2];
  localparam [WORD_W-1:0] W_SATURATED1 = REG_CAL_SATURATED1[12:2];
  localparam [WORD_W-1:0] W_STALE0 = REG_CAL_STALE0[12:2];
  localparam [WORD_W-1:0] W_STALE1 = REG_CAL_STALE1[12:2];

  input clk;
  input rst_n;
  input reg_dp_clear;
  input [DESC_W-1:0] reg_desc0;
  input [DESC_W-1:0] reg_desc1;
  input reg_cal_enable;
  input [REG_CAL_GROUPS_W-1:0] reg_cal_groups;
  input reg_cal_ctrl_change;
  input reg_cal_skipped_clear;
  input sch_re_valid;
  input [TAG_W-1:0] sch_re_tag;
  input [RECTL_W-1:0] sch_re_ctl;
  output cal_run_active;
  output [CAL_STEP_W-1:0] cal_run_step;
  output cal_run_buf;
  output cal_rb_req;
  output cal_rb_req_buf;
  output [RB_WORDS_W-1:0] cal_rb_req_words;
  input cal_rb_grant;
  input rb_rsp_valid;
  input [RB_KIND_W-1:0] rb_rsp_kind;
  input [SLICE_W-1:0] rb_rsp_slice;
  input [RB_WORDS_W-1:0] rb_rsp_word;
  input [RB_DATA_W-1:0] rb_rsp_data;
  input [EXP_W-1:0] rb_rsp_exp;
  input rb_rsp_ok;
  input rb_rsp_last;
  input exp_cor_rd_en;
  input exp_cor_rd_buf;
  input [CAL_SB_W-1:0] exp_cor_rd_sb;
  input [ANT_W-1:0] exp_cor_rd_ant;
  output [COR_W-1:0] cal_cor_rd_data;
  output cal_cor_buf;
  output cal_cor_solved;
  output [DESC_SB_PRBS_W-1:0] cal_cor_sb_prbs;
  input exp_cor_lock;
  input exp_cor_lock_buf;
  input reg_cal_rd_en;
  input [WORD_W-1:0] reg_cal_rd_word;
  output cal_rd_valid;
  output [31:0] cal_rd_data;
  output evt_cal_done;
  output evt_cal_skip;
  output evt_cal_sat;
  output cal_skipped;
  output [1:0] cal_dbank_busy;

  wire resp_wr_en;
  wire resp_wr_bank;
  wire [ADDR_W-1:0] resp_wr_addr;
  wire [RESP_WORD_W-1:0] resp_wr_data;
  wire run_waiting;
  wire run_complete;
  wire [PAIRS-1:0] run_valid;
  wire [X_ENTRIES*X_W-1:0] run_xmax;
  wire [NUM_ANT-1:0] run_mask;
  wire [ANT_W-1:0] run_ref;
  wire [DESC_SWEEPS_W-1:0] run_sweeps;
  wire [DESC_SUBBAND_W-1:0] run_subbands;
  wire [DESC_SB_PRBS_W-1:0] run_sb_prbs;
  wire [REG_CAL_RUN_SYMBOL_W-1:0] run_symbol;
  wire run_skip;
  wire run_skipped;
  wire solve_resp_rd_en;
  wire [ADDR_W-1:0] solve_resp_rd_addr;
  wire [RESP_WORD_W-1:0] resp_rd_data0;
  wire [RESP_WORD_W-1:0] resp_rd_data1;
  wire solve_cor_valid;
  wire [CAL_SB_W-1:0] solve_cor_sb;
  wire [ANT_W-1:0] solve_cor_ant;
  wire [COR_W-1:0] solve_cor_value;
  wire solve_cor_copy;
  wire solve_cor_sat;
  wire cor_ready;
  wire solve_busy;
  wire solve_resp_busy;
  wire solve_done;
  wire solve_fail;
  wire solve_silent;
  wire [PAIRS-1:0] solve_valid;
  wire [NUM_ANT-1:0] solve_flagged;
  wire [NUM_ANT-1:0] solve_saturated;
  wire [REG_CAL_EXCLUDED_W-1:0] solve_excluded;
  wire [ANT_W-1:0] solve_ref;
  wire [DESC_SB_PRBS_W-1:0] solve_sb_prbs;
  wire cor_switch_due;
  wire cor_switched;
  wire cor_busy;
  wire host_rd_valid;
  wire [COR_W-1:0] host_rd_data;

  // Report the bank read by a calibration RE
  // The run copies the descriptor fields of every calibration RE in the cycle it is issued, and
  // the scheduler holds the bank busy in that cycle. The bit is registered, so no input of the
  // unit reaches an output through logic.
  wire cal_re = sch_re_valid && (sch_re_tag[TAG_KIND_LSB+:KIND_W] == KIND_CAL);
  reg [1:0] dbank_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbank_busy_q <= 2'b00;
    end else begin
      dbank_busy_q[0] <= cal_re && !sch_re_tag[TAG_DBANK_BIT];
      dbank_busy_q[1] <= cal_re && sch_re_tag[TAG_DBANK_BIT];
    end
  end

  assign cal_dbank_busy = dbank_busy_q;

  // Start a finished run's solve once the previous solve has written its corrections
  reg  pending_q;
  wire solve_start = pending_q && !solve_busy && !cor_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending_q <= 1'b0;
    else if (reg_dp_clear) pending_q <= 1'b0;
    else if (run_complete) pending_q <= 1'b1;
    else if (solve_start) pending_q <= 1'b0;
  end

  esm_cal_run u_run (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .reg_desc0(reg_desc0),
      .reg_desc1(reg_desc1),
      .reg_cal_enable(reg_cal_enable),
      .reg_cal_groups(reg_cal_groups),
      .reg_cal_ctrl_change(reg_cal_ctrl_change),
      .reg_cal_skipped_clear(reg_cal_skipped_clear),
      .sch_re_valid(sch_re_valid),
      .sch_re_tag(sch_re_tag),
      .sch_re_ctl(sch_re_ctl),
      .cal_run_active(cal_run_active),
      .cal_run_step(cal_run_step),
      .cal_run_buf(cal_run_buf),
      .cal_rb_req(cal_rb_req),
      .cal_rb_req_buf(cal_rb_req_buf),
      .cal_rb_req_words(cal_rb_req_words),
      .cal_rb_grant(cal_rb_grant),
      .rb_rsp_valid(rb_rsp_valid),
      .rb_rsp_kind(rb_rsp_kind),
      .rb_rsp_slice(rb_rsp_slice),
      .rb_rsp_word(rb_rsp_word),
      .rb_rsp_data(rb_rsp_data),
      .rb_rsp_exp(rb_rsp_exp),
      .rb_rsp_ok(rb_rsp_ok),
      .rb_rsp_last(rb_rsp_last),
      .solve_hold(pending_q || run_complete),
      .solve_resp_busy(solve_resp_busy),
      .resp_wr_en(resp_wr_en),
      .resp_wr_bank(resp_wr_bank),
      .resp_wr_addr(resp_wr_addr),
      .resp_wr_data(resp_wr_data),
      .run_waiting(run_waiting),
      .run_complete(run_complete),
      .run_valid(run_valid),
      .run_xmax(run_xmax),
      .run_mask(run_mask),
      .run_ref(run_ref),
      .run_sweeps(run_sweeps),
      .run_subbands(run_subbands),
      .run_sb_prbs(run_sb_prbs),
      .run_symbol(run_symbol),
      .run_skip(run_skip),
      .run_skipped(run_skipped)
  );

  // Bank the response RAM
  // A readback write wins over a precompute read in one cycle. The request guard and the
  // checker keep the two apart.
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_resp_bank
      wire write = resp_wr_en && (resp_wr_bank == bank[0]);
      wire [RESP_WORD_W-1:0] read_data;

      esm_ram_sp #(
          .DEPTH(RESP_DEPTH),
          .WIDTH(RESP_WORD_W)
      ) u_resp_ram (
          .clk(clk),
          .ce(write || solve_resp_rd_en),
          .we(write),
          .addr(write ? resp_wr_addr : solve_resp_rd_addr),
          .wdata(resp_wr_data),
          .rdata(read_data)
      );

      if (bank == 0) begin : g_data0
        assign resp_rd_data0 = read_data;
      end else begin : g_data1
        assign resp_rd_data1 = read_data;
      end
    end
  endgenerate

  esm_cal_solve u_solve (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .solve_start(solve_start),
      .run_valid(run_valid),
      .run_xmax(run_xmax),
      .run_mask(run_mask),
      .run_ref(run_ref),
      .run_sweeps(run_sweeps),
      .run_subbands(run_subbands),
      .run_sb_prbs(run_sb_prbs),
      .solve_resp_rd_en(solve_resp_rd_en),
      .solve_resp_rd_addr(solve_resp_rd_addr),
      .resp_rd_data0(resp_rd_data0),
      .resp_rd_data1(resp_rd_data1),
      .solve_cor_valid(solve_cor_valid),
      .solve_cor_sb(solve_cor_sb),
      .solve_cor_ant(solve_cor_ant),
      .solve_cor_value(solve_cor_value),
      .solve_cor_copy(solve_cor_copy),
      .solve_cor_sat(solve_cor_sat),
      .cor_ready(cor_ready),
      .solve_busy(solve_busy),
      .solve_resp_busy(solve_resp_busy),
      .solve_done(solve_done),
      .solve_fail(solve_fail),
      .solve_silent(solve_silent),
      .solve_valid(solve_valid),
      .solve_flagged(solve_flagged),
      .solve_saturated(solve_saturated),
      .solve_excluded(solve_excluded),
      .solve_ref(solve_ref),
      .solve_sb_prbs(solve_sb_prbs)
  );

  esm_cal_cor u_cor (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .solve_cor_valid(solve_cor_valid),
      .solve_cor_sb(solve_cor_sb),
      .solve_cor_ant(solve_cor_ant),
      .solve_cor_value(solve_cor_value),
      .solve_cor_copy(solve_cor_copy),
      .cor_ready(cor_ready),
      .solve_done(solve_done),
      .solve_sb_prbs(solve_sb_prbs),
      .cor_switch_due(cor_switch_due),
      .cor_switched(cor_switched),
      .cor_busy(cor_busy),
      .exp_cor_rd_en(exp_cor_rd_en),
      .exp_cor_rd_buf(exp_cor_rd_buf),
      .exp_cor_rd_sb(exp_cor_rd_sb),
      .exp_cor_rd_ant(exp_cor_rd_ant),
      .cal_cor_rd_data(cal_cor_rd_data),
      .exp_cor_lock(exp_cor_lock),
      .exp_cor_lock_buf(exp_cor_lock_buf),
      .host_rd_en(reg_cal_rd_en && !reg_cal_rd_word[WORD_W-1]),
      .host_rd_index(reg_cal_rd_word[WORD_W-2:1]),
      .host_rd_valid(host_rd_valid),
      .host_rd_data(host_rd_data),
      .cal_cor_buf(cal_cor_buf),
      .cal_cor_solved(cal_cor_solved),
      .cal_cor_sb_prbs(cal_cor_sb_prbs)
  );

  // Drop a buffer switch that meets a datapath reset, as the writer does
  wire cor_switch = cor_switch_due && !reg_dp_clear;

  // Keep the results of the last solve that ended
  // They are taken at the edge that switches the buffer or ends a failed solve. A failed solve
  // shows every antenna flagged and none saturated.
  reg [PAIRS-1:0] shown_valid_q;
  reg [NUM_ANT-1:0] shown_flagged_q;
  reg [NUM_ANT-1:0] shown_saturated_q;
  reg [REG_CAL_EXCLUDED_W-1:0] shown_excluded_q;
  reg no_anchor_q;
  reg silent_ref_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_valid_q <= {PAIRS{1'b0}};
      shown_flagged_q <= {NUM_ANT{1'b0}};
      shown_saturated_q <= {NUM_ANT{1'b0}};
      shown_excluded_q <= {REG_CAL_EXCLUDED_W{1'b0}};
    end else if (cor_switch || solve_fail) begin
      shown_valid_q <= solve_valid;
      shown_flagged_q <= solve_fail ? {NUM_ANT{1'b1}} : solve_flagged;
      shown_saturated_q <= solve_fail ? {NUM_ANT{1'b0}} : solve_saturated;
      shown_excluded_q <= solve_excluded;
    end
  end

  // Show the cause of the last solve that ended
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_anchor_q  <= 1'b0;
      silent_ref_q <= 1'b0;
    end else if (solve_fail) begin
      no_anchor_q  <= !solve_silent;
      silent_ref_q <= solve_silent;
    end else if (cor_switch) begin
      no_anchor_q  <= 1'b0;
      silent_ref_q <= 1'b0;
    end
  end

  // Track the reference of every antenna's corrections in the current buffer
  // A flagged antenna keeps the reference of the words it keeps, and a word that no solve
  // computed has none. The stale set of the running solve is registered, because its inputs
  // hold from the cycle after the solve starts until long after the switch.
  reg [ANT_W-1:0] word_ref_q[0:NUM_ANT-1];
  reg [NUM_ANT-1:0] word_solved_q;
  reg [NUM_ANT-1:0] stale_next_q;
  reg [NUM_ANT-1:0] stale_q;
  integer ant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_next_q <= {NUM_ANT{1'b0}};
    end else begin
      for (ant = 0; ant < NUM_ANT; ant = ant + 1) begin
        stale_next_q[ant] <= solve_flagged[ant] && word_solved_q[ant] &&
            (word_ref_q[ant] != solve_ref);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_solved_q <= {NUM_ANT{1'b0}};
      stale_q <= {NUM_ANT{1'b0}};
      for (ant = 0; ant < NUM_ANT; ant = ant + 1) word_ref_q[ant] <= {ANT_W{1'b0}};
    end else if (cor_switch) begin
      stale_q <= stale_next_q;
      for (ant = 0; ant < NUM_ANT; ant = ant + 1) begin
        if (!solve_flagged[ant]) begin
          word_solved_q[ant] <= 1'b1;
          word_ref_q[ant] <= solve_ref;
        end
      end
    end
  end

  // Count the saturated corrections of a solve when its buffer becomes current
  // The count goes out one pulse per cycle from the done pulse. A datapath reset drops the count
  // of an unfinished solve but not the pulses of a finished one.
  wire sat_written = solve_cor_sat && solve_cor_valid && cor_ready;
  reg [SAT_COUNT_W-1:0] sat_held_q;
  reg [SAT_COUNT_W-1:0] sat_drain_q;
  wire [SAT_COUNT_W-1:0] sat_left = cor_switched ? sat_held_q : sat_drain_q;
  wire sat_pulse = (sat_left != {SAT_COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sat_held_q <= {SAT_COUNT_W{1'b0}};
    else if (reg_dp_clear || solve_start) sat_held_q <= {SAT_COUNT_W{1'b0}};
    else if (sat_written) sat_held_q <= sat_held_q + 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sat_drain_q <= {SAT_COUNT_W{1'b0}};
    else sat_drain_q <= sat_left - {{(SAT_COUNT_W - 1) {1'b0}}, sat_pulse};
  end

  // Answer the host window
  // Busy from the end of a run's last symbol until its corrections are written
  // A finished run first waits for its last readback, then for the solver, and the two flags
  // hand over in one edge.
  wire busy = run_waiting || pending_q || solve_busy || cor_busy;
  reg [31:0] status_word;
  reg [31:0] window_word;
  reg register_valid_q;
  reg [31:0] register_data_q;

  always @(*) begin
    status_word = 32'd0;
    status_word[REG_CAL_EXCLUDED_LSB+:REG_CAL_EXCLUDED_W] = shown_excluded_q;
    status_word[REG_CAL_RUN_SYMBOL_LSB+:REG_CAL_RUN_SYMBOL_W] = run_symbol;
    status_word[REG_CAL_BUSY_BIT] = busy;
    status_word[REG_CAL_BUFFER_BIT] = cal_cor_buf;
    status_word[REG_CAL_SOLVED_ANY_BIT] = cal_cor_solved;
    status_word[REG_CAL_SKIPPED_BIT] = run_skipped;
    status_word[REG_CAL_NO_ANCHOR_BIT] = no_anchor_q;
    status_word[REG_CAL_SILENT_REF_BIT] = silent_ref_q;
    if ((reg_cal_rd_word & ~11'd15) == W_VALID) begin
      window_word = {16'd0, shown_valid_q[reg_cal_rd_word[3:0]*NUM_SLICES+:NUM_SLICES]};
    end else if (reg_cal_rd_word == W_FLAGGED0) begin
      window_word = shown_flagged_q[31:0];
    end else if (reg_cal_rd_word == W_FLAGGED1) begin
      window_word = shown_flagged_q[63:32];
    end else if (reg_cal_rd_word == W_STATUS) begin
      window_word = status_word;
    end else if (reg_cal_rd_word == W_SATURATED0) begin
      window_word = shown_saturated_q[31:0];
    end else if (reg_cal_rd_word == W_SATURATED1) begin
      window_word = shown_saturated_q[63:32];
    end else if (reg_cal_rd_word == W_STALE0) begin
      window_word = stale_q[31:0];
    end else if (reg_cal_rd_word == W_STALE1) begin
      window_word = stale_q[63:32];
    end else begin
      window_word = 32'd0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      register_valid_q <= 1'b0;
      register_data_q  <= 32'd0;
    end else begin
      register_valid_q <= reg_cal_rd_en && reg_cal_rd_word[WORD_W-1];
      if (reg_cal_rd_en) register_data_q <= window_word;
    end
  end

  // Sign-extend the I or Q half of a correction read
  reg host_half_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) host_half_q <= 1'b0;
    else if (reg_cal_rd_en) host_half_q <= reg_cal_rd_word[0];
  end

  wire [COR_PART_W-1:0] host_part = host_half_q ? host_rd_data[COR_W-1:COR_PART_W] :
      host_rd_data[COR_PART_W-1:0];

  assign cal_rd_valid = register_valid_q || host_rd_valid;
  assign cal_rd_data = register_valid_q ? register_data_q :
      {{(32 - COR_PART_W) {host_part[COR_PART_W-1]}}, host_part};
  assign evt_cal_done = cor_switched;
  assign evt_cal_skip = run_skip;
  assign evt_cal_sat = sat_pulse;
  assign cal_skipped = run_skipped;

endmodule
