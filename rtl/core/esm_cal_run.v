// Calibration run control and readback

module esm_cal_run (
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
    solve_hold,
    solve_resp_busy,
    resp_wr_en,
    resp_wr_bank,
    resp_wr_addr,
    resp_wr_data,
    run_waiting,
    run_complete,
    run_valid,
    run_xmax,
    run_mask,
    run_ref,
    run_sweeps,
    run_subbands,
    run_sb_prbs,
    run_symbol,
    run_skip,
    run_skipped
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
  localparam integer LANES_W = ANT_PER_SLICE * CAL_RESP_W;
  localparam integer RESP_WORD_W = LANES_W + X_W;
  localparam integer RESP_ADDR_W = 12;
  localparam integer POS_W = 6;
  localparam integer DELAY_W = 7;
  localparam integer ADVANCE_LOAD_INT = CAL_ADVANCE_DELAY - 1;
  localparam [DELAY_W-1:0] ADVANCE_LOAD = ADVANCE_LOAD_INT[DELAY_W-1:0];
  localparam [X_W-1:0] X_LIMIT = {X_W{1'b1}};

  input clk;
  input rst_n;
  input reg_dp_clear;
  // Only the calibration fields of the descriptors are read
  /* verilator lint_off UNUSEDSIGNAL */
  input [DESC_W-1:0] reg_desc0;
  input [DESC_W-1:0] reg_desc1;
  input [TAG_W-1:0] sch_re_tag;
  input [RECTL_W-1:0] sch_re_ctl;
  input [RB_DATA_W-1:0] rb_rsp_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input reg_cal_enable;
  input [REG_CAL_GROUPS_W-1:0] reg_cal_groups;
  input reg_cal_ctrl_change;
  input reg_cal_skipped_clear;
  input sch_re_valid;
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
  input [EXP_W-1:0] rb_rsp_exp;
  input rb_rsp_ok;
  input rb_rsp_last;
  input solve_hold;
  input solve_resp_busy;
  output resp_wr_en;
  output resp_wr_bank;
  output [RESP_ADDR_W-1:0] resp_wr_addr;
  output [RESP_WORD_W-1:0] resp_wr_data;
  output run_waiting;
  output run_complete;
  output [PAIRS-1:0] run_valid;
  output [X_ENTRIES*X_W-1:0] run_xmax;
  output [NUM_ANT-1:0] run_mask;
  output [ANT_W-1:0] run_ref;
  output [DESC_SWEEPS_W-1:0] run_sweeps;
  output [DESC_SUBBAND_W-1:0] run_subbands;
  output [DESC_SB_PRBS_W-1:0] run_sb_prbs;
  output [REG_CAL_RUN_SYMBOL_W-1:0] run_symbol;
  output run_skip;
  output run_skipped;

  reg armed_q;
  reg [POS_W-1:0] pos_q;
  reg [POS_W-1:0] last_pos_q;
  reg symbol_busy_q;
  reg symbol_counted_q;
  reg symbol_seen_q;
  reg [DELAY_W-1:0] delay_q;
  reg complete_wait_q;
  reg request_q;
  reg request_due_q;
  reg request_buf_q;
  reg [RB_WORDS_W-1:0] request_words_q;
  reg readback_busy_q;
  reg readback_drop_q;
  reg [CAL_GROUP_W-1:0] readback_group_q;
  reg complete_q;
  reg complete_s2;
  reg [PAIRS-1:0] valid_q;
  reg [X_W-1:0] xmax_q[0:X_ENTRIES-1];
  reg [NUM_ANT-1:0] mask_q;
  reg [ANT_W-1:0] ref_q;
  reg [DESC_SWEEPS_W-1:0] sweeps_q;
  reg [DESC_SUBBAND_W-1:0] subbands_q;
  reg [DESC_SB_PRBS_W-1:0] sb_prbs_q;

  reg rsp_valid_s1;
  reg [SLICE_W-1:0] rsp_slice_s1;
  reg [RB_WORDS_W-1:0] rsp_word_s1;
  reg [LANES_W-1:0] rsp_lanes_s1;
  reg [X_W-1:0] rsp_exp_s1;
  reg rsp_ok_s1;
  reg rsp_last_s1;

  integer entry;

  // Decode the RE broadcast
  wire cal_re = sch_re_valid && (sch_re_tag[TAG_KIND_LSB+:KIND_W] == KIND_CAL);
  wire cal_re_last = cal_re && sch_re_ctl[RECTL_SYM_LAST_BIT];
  // Only the calibration fields of the selected bank are read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DESC_W-1:0] re_desc = sch_re_tag[TAG_DBANK_BIT] ? reg_desc1 : reg_desc0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DESC_SUBBAND_W-1:0] re_subbands = re_desc[DESC_CAL_SUBBAND_LSB+:DESC_SUBBAND_W];

  // Find the advance and the end of the run
  // The position p counts every calibration symbol that begins with ENABLE set, modulo 4 G, and
  // a run arms only at p = 0. A skip therefore never shifts the group order of a later run.
  wire advance = (delay_q == {{(DELAY_W - 1) {1'b0}}, 1'b1});
  wire advance_pos = advance && symbol_seen_q;
  wire advance_run = advance && symbol_counted_q && armed_q;
  wire pos_last = (pos_q == last_pos_q);
  wire group_done = advance_run && (pos_q[1:0] == 2'b11);
  wire run_done = advance_run && pos_last;
  // A write that changes CAL_CTRL abandons a run that has begun, and one armed at p = 0 stays armed
  wire run_begun = (pos_q != {POS_W{1'b0}}) || symbol_busy_q;
  wire abandon = armed_q && (!reg_cal_enable || (reg_cal_ctrl_change && run_begun));
  wire arm_ready = !armed_q && (pos_q == {POS_W{1'b0}}) && !complete_wait_q && reg_cal_enable &&
      !symbol_busy_q && !solve_hold;

  // Keep a symbol that begins in the arming cycle out of the run
  // It is skipped, so it moves p past 0 and the run waits for the next group cycle. The valid
  // bits and exponents are cleared without this term, which keeps the RE decode off their
  // enables.
  wire arm = arm_ready && !cal_re;

  // Register the last position of the group cycle
  // GROUPS changes only with a write that changes CAL_CTRL, which clears p, so the cycle of delay
  // is safe.
  wire groups_full = (reg_cal_groups == {REG_CAL_GROUPS_W{1'b0}}) ||
      (reg_cal_groups > NUM_SLICES[REG_CAL_GROUPS_W-1:0]);
  wire [POS_W-1:0] last_pos = groups_full ? {POS_W{1'b1}} :
      ({reg_cal_groups[POS_W-3:0], 2'b00} - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_pos_q <= {POS_W{1'b1}};
    else last_pos_q <= last_pos;
  end

  // Skip a symbol that begins while no run is armed
  // The skip advances p like an accumulated symbol, so the next run still starts at the first
  // symbol of a group cycle.
  wire symbol_first = cal_re && !symbol_busy_q;
  wire skip = symbol_first && reg_cal_enable && !armed_q && !reg_dp_clear;
  wire [DESC_SUBBAND_W-1:0] subbands_used = (subbands_q > CAL_MAX_SUBBANDS[DESC_SUBBAND_W-1:0]) ?
      CAL_MAX_SUBBANDS[DESC_SUBBAND_W-1:0] :
      ((subbands_q == {DESC_SUBBAND_W{1'b0}}) ? {{(DESC_SUBBAND_W - 1) {1'b0}}, 1'b1} : subbands_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      pos_q <= {POS_W{1'b0}};
      symbol_busy_q <= 1'b0;
      symbol_counted_q <= 1'b0;
      symbol_seen_q <= 1'b0;
      delay_q <= {DELAY_W{1'b0}};
      complete_wait_q <= 1'b0;
    end else if (reg_dp_clear) begin
      armed_q <= 1'b0;
      pos_q <= {POS_W{1'b0}};
      symbol_busy_q <= 1'b0;
      symbol_counted_q <= 1'b0;
      symbol_seen_q <= 1'b0;
      delay_q <= {DELAY_W{1'b0}};
      complete_wait_q <= 1'b0;
    end else begin
      // Track the calibration symbol in flight
      if (symbol_first) begin
        symbol_busy_q <= 1'b1;
        symbol_counted_q <= armed_q && reg_cal_enable;
        symbol_seen_q <= reg_cal_enable;
      end
      if (cal_re_last) delay_q <= ADVANCE_LOAD;
      else if (delay_q != {DELAY_W{1'b0}}) delay_q <= delay_q - 1'b1;
      if (advance) begin
        symbol_busy_q <= 1'b0;
        symbol_counted_q <= 1'b0;
        symbol_seen_q <= 1'b0;
      end

      // Drop the symbol in flight from the position at a write that changes CAL_CTRL
      if (reg_cal_ctrl_change) symbol_seen_q <= 1'b0;

      // Advance the position
      if (reg_cal_ctrl_change) pos_q <= {POS_W{1'b0}};
      else if (advance_pos) pos_q <= pos_last ? {POS_W{1'b0}} : pos_q + 1'b1;

      // Arm, finish or abandon the run
      if (abandon) begin
        armed_q <= 1'b0;
      end else if (run_done) begin
        armed_q <= 1'b0;
        complete_wait_q <= 1'b1;
      end else if (arm) begin
        armed_q <= 1'b1;
      end
      if (complete_wait_q && complete_q) begin
        complete_wait_q <= 1'b0;
      end
    end
  end

  // Request the readback once the precompute has left the response RAM, hold until the grant
  wire readback_abandon = readback_busy_q && abandon;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= 1'b0;
      request_due_q <= 1'b0;
      request_buf_q <= 1'b0;
      request_words_q <= {RB_WORDS_W{1'b0}};
      readback_busy_q <= 1'b0;
      readback_drop_q <= 1'b0;
      readback_group_q <= {CAL_GROUP_W{1'b0}};
      complete_q <= 1'b0;
      complete_s2 <= 1'b0;
    end else if (reg_dp_clear) begin
      request_q <= 1'b0;
      request_due_q <= 1'b0;
      readback_busy_q <= 1'b0;
      readback_drop_q <= 1'b0;
      complete_q <= 1'b0;
      complete_s2 <= 1'b0;
    end else begin
      complete_q  <= complete_s2;
      complete_s2 <= 1'b0;
      if (group_done && !abandon) begin
        request_due_q <= 1'b1;
        request_buf_q <= pos_q[2];
        request_words_q <= {subbands_used[RB_WORDS_W-3:0], 2'b00};
        readback_busy_q <= 1'b1;
        readback_drop_q <= 1'b0;
        readback_group_q <= pos_q[POS_W-1:2];
      end else if (request_due_q && readback_abandon) begin
        request_due_q   <= 1'b0;
        readback_busy_q <= 1'b0;
      end else if (request_due_q && !solve_resp_busy) begin
        request_due_q <= 1'b0;
        request_q <= 1'b1;
      end else if (request_q && cal_rb_grant) begin
        request_q <= 1'b0;
      end
      if (readback_abandon && !request_due_q) readback_drop_q <= 1'b1;
      if (rsp_valid_s1 && rsp_last_s1) begin
        readback_busy_q <= 1'b0;
        readback_drop_q <= 1'b0;
        complete_s2 <= complete_wait_q;
      end
    end
  end

  // Copy the descriptor fields of every counted calibration RE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= {NUM_ANT{1'b0}};
      ref_q <= {ANT_W{1'b0}};
      sweeps_q <= {DESC_SWEEPS_W{1'b0}};
      subbands_q <= {DESC_SUBBAND_W{1'b0}};
      sb_prbs_q <= {DESC_SB_PRBS_W{1'b0}};
    end else if (cal_re && armed_q && reg_cal_enable && (symbol_counted_q || !symbol_busy_q)) begin
      mask_q <= re_desc[DESC_ANT_MASK_LSB+:NUM_ANT];
      ref_q <= re_desc[DESC_CAL_REF_LSB+:ANT_W];
      sweeps_q <= re_desc[DESC_CAL_SWEEPS_LSB+:DESC_SWEEPS_W];
      subbands_q <= re_subbands;
      sb_prbs_q <= re_desc[DESC_CAL_SB_PRBS_LSB+:DESC_SB_PRBS_W];
    end
  end

  // Register the skip pulse and hold SKIPPED until software clears it
  // Both leave the unit from registers, so the RE broadcast reaches no output through logic. A
  // skip in the cycle of the clear leaves the bit set.
  reg skip_q;
  reg skipped_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) skip_q <= 1'b0;
    else skip_q <= skip;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) skipped_q <= 1'b0;
    else if (skip) skipped_q <= 1'b1;
    else if (reg_cal_skipped_clear) skipped_q <= 1'b0;
  end

  // Register the response words of this unit's requests
  wire rsp_take = rb_rsp_valid && (rb_rsp_kind == RB_KIND_CAL) && readback_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_s1 <= 1'b0;
    end else if (reg_dp_clear) begin
      rsp_valid_s1 <= 1'b0;
    end else begin
      rsp_valid_s1 <= rsp_take;
    end
  end

  always @(posedge clk) begin
    rsp_slice_s1 <= rb_rsp_slice;
    rsp_word_s1 <= rb_rsp_word;
    rsp_lanes_s1 <= rb_rsp_data[LANES_W-1:0];
    rsp_exp_s1 <= (rb_rsp_exp[EXP_W-1:X_W] != {(EXP_W - X_W) {1'b0}}) ? X_LIMIT : rb_rsp_exp[X_W-1:0];
    rsp_ok_s1 <= rb_rsp_ok;
    rsp_last_s1 <= rb_rsp_last;
  end

  // Collect the valid bits and row exponents of the run
  // The largest exponent of a band's four words is folded into the table in two stages after
  // the band's last word.
  wire rsp_keep = rsp_valid_s1 && !readback_drop_q;
  wire [CAL_SB_W-1:0] rsp_band = rsp_word_s1[CAL_SB_W+1:2];
  wire [7:0] pair_index = {readback_group_q, rsp_slice_s1};
  wire [6:0] x_index = {rsp_slice_s1, rsp_band};
  wire [X_W-1:0] word_x = rsp_ok_s1 ? rsp_exp_s1 : {X_W{1'b0}};
  reg [X_W-1:0] band_max_q;
  wire [X_W-1:0] band_x = ((rsp_word_s1[1:0] != 2'b00) && (band_max_q > word_x)) ? band_max_q : word_x;
  reg x_update_s2;
  reg [6:0] x_index_s2;
  reg [X_W-1:0] x_value_s2;
  reg [X_W-1:0] x_stored_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_update_s2 <= 1'b0;
    end else if (reg_dp_clear) begin
      x_update_s2 <= 1'b0;
    end else begin
      x_update_s2 <= rsp_keep && (rsp_word_s1[1:0] == 2'b11) && (readback_group_q != rsp_slice_s1);
    end
  end

  always @(posedge clk) begin
    if (rsp_keep) band_max_q <= band_x;
    x_index_s2  <= x_index;
    x_value_s2  <= band_x;
    x_stored_s2 <= xmax_q[x_index];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {PAIRS{1'b0}};
      for (entry = 0; entry < X_ENTRIES; entry = entry + 1) xmax_q[entry] <= {X_W{1'b0}};
    end else if (arm_ready && !reg_dp_clear) begin
      valid_q <= {PAIRS{1'b0}};
      for (entry = 0; entry < X_ENTRIES; entry = entry + 1) xmax_q[entry] <= {X_W{1'b0}};
    end else begin
      if (rsp_keep) begin
        if (rsp_word_s1 == {RB_WORDS_W{1'b0}}) valid_q[pair_index] <= rsp_ok_s1;
        else valid_q[pair_index] <= valid_q[pair_index] && rsp_ok_s1;
      end
      if (x_update_s2 && (x_value_s2 > x_stored_s2)) xmax_q[x_index_s2] <= x_value_s2;
    end
  end

  genvar x_entry;
  generate
    for (x_entry = 0; x_entry < X_ENTRIES; x_entry = x_entry + 1) begin : g_xmax
      assign run_xmax[x_entry*X_W+:X_W] = xmax_q[x_entry];
    end
  endgenerate

  // Write bank a % 2 at address 512 b + 32 g + 2 k + a / 2
  assign resp_wr_en = rsp_keep;
  assign resp_wr_bank = rsp_word_s1[0];
  assign resp_wr_addr = {rsp_band, readback_group_q, rsp_slice_s1, rsp_word_s1[1]};
  assign resp_wr_data = {rsp_exp_s1, rsp_lanes_s1};

  assign cal_run_active = armed_q;
  assign cal_run_step = pos_q[1:0];
  assign cal_run_buf = pos_q[2];
  assign cal_rb_req = request_q;
  assign cal_rb_req_buf = request_buf_q;
  assign cal_rb_req_words = request_words_q;
  assign run_waiting = complete_wait_q;
  assign run_complete = complete_q;
  assign run_valid = valid_q;
  assign run_mask = mask_q;
  assign run_ref = ref_q;
  assign run_sweeps = sweeps_q;
  assign run_subbands = subbands_used;
  assign run_sb_prbs = sb_prbs_q;
  assign run_symbol = {1'b0, pos_q};
  assign run_skip = skip_q;
  assign run_skipped = skipped_q;

endmodule
