// Channel estimator

module esm_chest (
    clk,
    rst_n,
    reg_dp_clear,
    reg_desc0,
    reg_desc1,
    reg_slice_mask0,
    reg_slice_mask1,
    dmp_pilot_valid,
    dmp_pilot_y,
    dmp_pilot_exp,
    dmp_pilot_ok,
    dmp_pilot_tag,
    dmp_pilot_ctl,
    che_h_valid,
    che_h_idx,
    che_h_word,
    che_h_exp,
    che_h_tag,
    che_h_noise_mant,
    che_h_noise_exp,
    che_h_noise_cnt,
    mf_h_rd_en,
    mf_h_rd_bank,
    mf_h_rd_prb,
    che_hrd_valid,
    che_hrd_idx,
    che_hrd_word,
    che_hrd_exp,
    rbs_hrd_valid,
    rbs_hrd_bank,
    rbs_hrd_prb,
    rbs_hrd_word,
    che_rbrd_grant,
    che_rbrd_valid,
    che_rbrd_word,
    che_rbrd_exp
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  `include "esm_desc.vh"
  `include "esm_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;
  input wire [DESC_W-1:0] reg_desc0;
  input wire [DESC_W-1:0] reg_desc1;
  input wire [ANT_PER_SLICE-1:0] reg_slice_mask0;
  input wire [ANT_PER_SLICE-1:0] reg_slice_mask1;

  // Pilot REs
  input wire dmp_pilot_valid;
  input wire [ANT_PER_SLICE*CPLX_W-1:0] dmp_pilot_y;
  input wire [ANT_PER_SLICE*FFT_EXP_W-1:0] dmp_pilot_exp;
  input wire dmp_pilot_ok;
  input wire [TAG_W-1:0] dmp_pilot_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bin, comb position, region and markers are not needed here
  input wire [RECTL_W-1:0] dmp_pilot_ctl;
  /* verilator lint_on UNUSEDSIGNAL */

  // H words for the Gram
  output wire che_h_valid;
  output wire [2:0] che_h_idx;
  output wire [LINK_LANES*CPLX_W-1:0] che_h_word;
  output wire [EXP_W-1:0] che_h_exp;
  output wire [TAG_W-1:0] che_h_tag;
  output wire [MANT_W-1:0] che_h_noise_mant;
  output wire [EXP_W-1:0] che_h_noise_exp;
  output wire [NOISE_CNT_W-1:0] che_h_noise_cnt;

  // H RAM read port
  input wire mf_h_rd_en;
  input wire mf_h_rd_bank;
  input wire [PRB_W-1:0] mf_h_rd_prb;
  output wire che_hrd_valid;
  output wire [2:0] che_hrd_idx;
  output wire [LINK_LANES*CPLX_W-1:0] che_hrd_word;
  output wire [EXP_W-1:0] che_hrd_exp;

  // Readback read commands, served in cycles the H RAM is otherwise idle
  input wire rbs_hrd_valid;
  input wire rbs_hrd_bank;
  input wire [PRB_W-1:0] rbs_hrd_prb;
  input wire [2:0] rbs_hrd_word;
  output wire che_rbrd_grant;
  output wire che_rbrd_valid;
  output wire [LINK_LANES*CPLX_W-1:0] che_rbrd_word;
  output wire [EXP_W-1:0] che_rbrd_exp;

  localparam integer T_W = 19;
  localparam integer PAIR_W = 21;
  localparam integer RAW_W = 22;
  localparam integer X_W = 6;
  localparam integer PAIRS = 3;
  localparam integer SLOTS = 8;
  localparam integer T_ENTRY_W = ANT_PER_SLICE * 2 * 2 * T_W;
  localparam integer RAW_ENTRY_W = ANT_PER_SLICE * 2 * RAW_W;
  localparam integer PAIR_ENTRY_W = ANT_PER_SLICE * PAIRS * 2 * PAIR_W;
  localparam integer WORD_BITS = LINK_LANES * CPLX_W;
  localparam integer COEF_BITS = SMOOTH_SETS * SMOOTH_TAPS * COEF_W;
  localparam integer DESPREAD_START = 27;
  localparam integer SMOOTH_START = LAT_CHE_H - 39;

  genvar ant;

  // ---------------------------------------------------------------------------
  // RE intake
  // ---------------------------------------------------------------------------
  wire [KIND_W-1:0] in_kind = dmp_pilot_tag[TAG_KIND_LSB+:KIND_W];
  wire in_first = dmp_pilot_valid && in_kind == KIND_PILOT_FIRST;
  wire in_last = dmp_pilot_valid && in_kind == KIND_PILOT_LAST;
  wire [RE_W-1:0] in_re = dmp_pilot_ctl[RECTL_RE_LSB+:RE_W];
  wire [3:0] in_sc = dmp_pilot_tag[TAG_SC_LSB+:4];
  wire [PRB_W-1:0] in_prb = dmp_pilot_tag[TAG_PRB_LSB+:PRB_W];
  wire [SYM_W-1:0] in_sym = dmp_pilot_tag[TAG_SYM_LSB+:SYM_W];
  wire [SLOT_W-1:0] in_slot = dmp_pilot_tag[TAG_SLOT_LSB+:SLOT_W];
  wire in_symbol_start = in_re == {RE_W{1'b0}};
  wire in_prb_start = in_last && in_sc == 4'd0;
  wire [CPLX_W-1:0] in_pilot = dmp_pilot_ctl[RECTL_PILOT_LSB+:CPLX_W];

  // Occasion state
  reg hold_valid_q;
  reg [SYM_W-1:0] hold_sym_q;
  reg [SLOT_W-1:0] hold_slot_q;
  reg hold_ok_q;
  reg [ANT_PER_SLICE*FFT_EXP_W-1:0] hold_exp_q;
  reg occ_two_q;
  reg occ_bank_q;
  reg last_ok_q;
  reg [ANT_PER_SLICE*FFT_EXP_W-1:0] last_exp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_sym_q <= {SYM_W{1'b0}};
      hold_slot_q <= {SLOT_W{1'b0}};
      hold_ok_q <= 1'b0;
      hold_exp_q <= {ANT_PER_SLICE * FFT_EXP_W{1'b0}};
      occ_two_q <= 1'b0;
      occ_bank_q <= 1'b0;
      last_ok_q <= 1'b0;
      last_exp_q <= {ANT_PER_SLICE * FFT_EXP_W{1'b0}};
    end else if (reg_dp_clear) begin
      hold_valid_q <= 1'b0;
      occ_two_q <= 1'b0;
      last_ok_q <= 1'b0;
    end else begin
      if (in_first && in_symbol_start) begin
        hold_valid_q <= 1'b1;
        hold_sym_q <= in_sym;
        hold_slot_q <= in_slot;
        hold_ok_q <= dmp_pilot_ok;
        hold_exp_q <= dmp_pilot_exp;
      end else if (in_first) begin
        hold_ok_q <= hold_ok_q && dmp_pilot_ok;
      end
      if (in_last && in_symbol_start) begin
        occ_two_q  <= hold_valid_q && hold_slot_q == in_slot && hold_sym_q + 1'b1 == in_sym;
        occ_bank_q <= dmp_pilot_tag[TAG_DBANK_BIT];
        last_ok_q  <= dmp_pilot_ok;
        last_exp_q <= dmp_pilot_exp;
      end else if (in_last) begin
        last_ok_q <= last_ok_q && dmp_pilot_ok;
      end
    end
  end

  // Descriptor of the occasion
  wire [DESC_W-1:0] desc = occ_bank_q ? reg_desc1 : reg_desc0;
  wire [ANT_PER_SLICE-1:0] occ_ant_mask = occ_bank_q ? reg_slice_mask1 : reg_slice_mask0;
  wire [COEF_BITS-1:0] occ_coef = desc[DESC_SMOOTH_LSB+:COEF_BITS];
  wire occ_ok = last_ok_q && (!occ_two_q || hold_ok_q);

  // Copy the despreading fields, which are read at least 26 cycles after the occasion starts
  reg occ_comb4;
  reg occ_tcode_en;
  reg [NUM_LAYERS*DESC_COMB_OFF_W-1:0] occ_offsets;
  reg [NUM_LAYERS-1:0] occ_fcodes;
  reg [NUM_LAYERS-1:0] occ_tcodes;

  always @(posedge clk) begin
    occ_comb4 <= desc[DESC_COMB4_BIT];
    occ_tcode_en <= desc[DESC_TCODE_EN_BIT];
    occ_offsets <= desc[DESC_COMB_OFF_LSB+:NUM_LAYERS*DESC_COMB_OFF_W];
    occ_fcodes <= desc[DESC_FCODE_LSB+:NUM_LAYERS];
    occ_tcodes <= desc[DESC_TCODE_LSB+:NUM_LAYERS];
  end

  // Antenna exponents of the occasion
  wire [ANT_PER_SLICE*X_W-1:0] occ_exp;
  wire [ANT_PER_SLICE*FFT_EXP_W-1:0] shift_first;
  wire [ANT_PER_SLICE*FFT_EXP_W-1:0] shift_last;

  generate
    for (ant = 0; ant < ANT_PER_SLICE; ant = ant + 1) begin : g_exp
      wire [FFT_EXP_W-1:0] exp_first = hold_exp_q[ant*FFT_EXP_W+:FFT_EXP_W];
      wire [FFT_EXP_W-1:0] exp_last = last_exp_q[ant*FFT_EXP_W+:FFT_EXP_W];
      wire [FFT_EXP_W-1:0] exp_max = (exp_first > exp_last) ? exp_first : exp_last;
      assign occ_exp[ant*X_W+:X_W] = occ_two_q ? {2'b00, exp_max} - 6'd1 : {2'b00, exp_last};
      assign shift_first[ant*FFT_EXP_W+:FFT_EXP_W] = exp_max - exp_first;
      assign shift_last[ant*FFT_EXP_W+:FFT_EXP_W] = occ_two_q ? exp_max - exp_last : {FFT_EXP_W{1'b0}};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Conjugate multiply, pilot hold RAM and time despreading
  // ---------------------------------------------------------------------------
  wire [12*T_ENTRY_W-1:0] pilot_buf0_q;
  wire [12*T_ENTRY_W-1:0] pilot_buf1_q;

  esm_chest_pilot u_pilot (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_dp_clear(reg_dp_clear),
      .in_first    (in_first),
      .in_last     (in_last),
      .in_re       (in_re),
      .in_sc       (in_sc),
      .in_half     (in_prb[0]),
      .in_pilot    (in_pilot),
      .dmp_pilot_y (dmp_pilot_y),
      .occ_two_q   (occ_two_q),
      .shift_first (shift_first),
      .shift_last  (shift_last),
      .pilot_buf0_q(pilot_buf0_q),
      .pilot_buf1_q(pilot_buf1_q)
  );

  // ---------------------------------------------------------------------------
  // PRB records and start pipeline
  // ---------------------------------------------------------------------------
  reg [SLOTS-1:0] meta_present_q;
  reg [SLOTS*PRB_W-1:0] meta_prb_q;
  reg [SLOTS*NUM_LAYERS-1:0] meta_mask_q;
  reg [SLOTS*NUM_LAYERS-1:0] meta_boundary_q;
  reg [SLOTS*TAG_W-1:0] meta_tag_q;
  reg [SMOOTH_START-1:0] start_valid_q;
  reg [SMOOTH_START*3-1:0] start_slot_q;
  wire [2:0] in_slot_index = in_prb[2:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_present_q <= {SLOTS{1'b0}};
      start_valid_q  <= {SMOOTH_START{1'b0}};
    end else if (reg_dp_clear) begin
      meta_present_q <= {SLOTS{1'b0}};
      start_valid_q  <= {SMOOTH_START{1'b0}};
    end else begin
      start_valid_q <= {start_valid_q[SMOOTH_START-2:0], in_prb_start};
      if (in_prb_start && in_symbol_start) begin
        meta_present_q <= {{(SLOTS - 1) {1'b0}}, 1'b1} << in_slot_index;
      end else if (in_prb_start) begin
        meta_present_q[in_slot_index] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    start_slot_q <= {start_slot_q[(SMOOTH_START-1)*3-1:0], in_slot_index};
    if (in_prb_start) begin
      meta_prb_q[in_slot_index*PRB_W+:PRB_W] <= in_prb;
      meta_mask_q[in_slot_index*NUM_LAYERS+:NUM_LAYERS] <= dmp_pilot_ctl[RECTL_MASK_LSB+:NUM_LAYERS];
      meta_boundary_q[in_slot_index*NUM_LAYERS+:NUM_LAYERS] <=
          dmp_pilot_ctl[RECTL_BOUNDARY_LSB+:NUM_LAYERS];
      meta_tag_q[in_slot_index*TAG_W+:TAG_W] <= dmp_pilot_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Frequency despreading, one layer per cycle
  // ---------------------------------------------------------------------------
  wire despread_arm = start_valid_q[DESPREAD_START-2];
  wire raw_wen;
  wire [2:0] raw_slot;
  wire [LAYER_W-1:0] raw_layer;
  wire [RAW_ENTRY_W-1:0] raw_wdata;
  wire pair_wen;
  wire [6:0] pair_waddr;
  wire [PAIR_ENTRY_W-1:0] pair_wdata;

  esm_chest_despread u_despread (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_dp_clear (reg_dp_clear),
      .despread_arm (despread_arm),
      .despread_slot(start_slot_q[(DESPREAD_START-2)*3+:3]),
      .occ_two_q    (occ_two_q),
      .occ_comb4    (occ_comb4),
      .occ_tcode_en (occ_tcode_en),
      .occ_offsets  (occ_offsets),
      .occ_fcodes   (occ_fcodes),
      .occ_tcodes   (occ_tcodes),
      .pilot_buf0_q (pilot_buf0_q),
      .pilot_buf1_q (pilot_buf1_q),
      .raw_wen      (raw_wen),
      .raw_slot     (raw_slot),
      .raw_layer    (raw_layer),
      .raw_wdata    (raw_wdata),
      .pair_wen     (pair_wen),
      .pair_waddr   (pair_waddr),
      .pair_wdata   (pair_wdata)
  );

  // ---------------------------------------------------------------------------
  // Smoothing, exponent and noise
  // ---------------------------------------------------------------------------
  wire smooth_start = start_valid_q[SMOOTH_START-1];
  wire [2:0] smooth_slot = start_slot_q[(SMOOTH_START-1)*3+:3];
  wire out_valid;
  wire [2:0] out_idx;
  wire [WORD_BITS-1:0] out_word;
  wire [EXP_W-1:0] out_exp;
  wire [TAG_W-1:0] out_tag;

  esm_chest_smooth u_smooth (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_dp_clear  (reg_dp_clear),
      .raw_wen       (raw_wen),
      .raw_slot      (raw_slot),
      .raw_layer     (raw_layer),
      .raw_wdata     (raw_wdata),
      .pair_wen      (pair_wen),
      .pair_waddr    (pair_waddr),
      .pair_wdata    (pair_wdata),
      .prb_start     (smooth_start),
      .prb_slot      (smooth_slot),
      .prb_ok        (occ_ok),
      .meta_present  (meta_present_q),
      .meta_prb      (meta_prb_q),
      .meta_mask     (meta_mask_q),
      .meta_boundary (meta_boundary_q),
      .meta_tag      (meta_tag_q),
      .occ_comb4     (occ_comb4),
      .occ_two       (occ_two_q),
      .occ_exp       (occ_exp),
      .occ_coef      (occ_coef),
      .occ_ant_mask  (occ_ant_mask),
      .out_valid     (out_valid),
      .out_idx       (out_idx),
      .out_word      (out_word),
      .out_exp       (out_exp),
      .out_tag       (out_tag),
      .out_noise_mant(che_h_noise_mant),
      .out_noise_exp (che_h_noise_exp),
      .out_noise_cnt (che_h_noise_cnt)
  );

  assign che_h_valid = out_valid;
  assign che_h_idx   = out_idx;
  assign che_h_word  = out_word;
  assign che_h_exp   = out_exp;
  assign che_h_tag   = out_tag;

  // ---------------------------------------------------------------------------
  // H RAM
  // ---------------------------------------------------------------------------
  esm_chest_hram u_hram (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_dp_clear  (reg_dp_clear),
      .out_valid     (out_valid),
      .out_idx       (out_idx),
      .out_word      (out_word),
      .out_exp       (out_exp),
      .out_tag       (out_tag),
      .mf_h_rd_en    (mf_h_rd_en),
      .mf_h_rd_bank  (mf_h_rd_bank),
      .mf_h_rd_prb   (mf_h_rd_prb),
      .che_hrd_valid (che_hrd_valid),
      .che_hrd_idx   (che_hrd_idx),
      .che_hrd_word  (che_hrd_word),
      .che_hrd_exp   (che_hrd_exp),
      .rbs_hrd_valid (rbs_hrd_valid),
      .rbs_hrd_bank  (rbs_hrd_bank),
      .rbs_hrd_prb   (rbs_hrd_prb),
      .rbs_hrd_word  (rbs_hrd_word),
      .che_rbrd_grant(che_rbrd_grant),
      .che_rbrd_valid(che_rbrd_valid),
      .che_rbrd_word (che_rbrd_word),
      .che_rbrd_exp  (che_rbrd_exp)
  );

endmodule
