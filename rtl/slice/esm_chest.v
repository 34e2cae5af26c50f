// Channel estimator

module esm_chest #(
    parameter integer SLICE_INDEX = 0
) (
    clk,
    rst_n,
    reg_dp_clear,
    reg_desc0,
    reg_desc1,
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
  output reg che_hrd_valid;
  output reg [2:0] che_hrd_idx;
  output wire [LINK_LANES*CPLX_W-1:0] che_hrd_word;
  output wire [EXP_W-1:0] che_hrd_exp;

  // Readback read commands, served in cycles the H RAM is otherwise idle
  input wire rbs_hrd_valid;
  input wire rbs_hrd_bank;
  input wire [PRB_W-1:0] rbs_hrd_prb;
  input wire [2:0] rbs_hrd_word;
  output wire che_rbrd_grant;
  output reg che_rbrd_valid;
  output reg [LINK_LANES*CPLX_W-1:0] che_rbrd_word;
  output reg [EXP_W-1:0] che_rbrd_exp;

  localparam integer Z_W = 18;
  localparam integer T_W = 19;
  localparam integer S_W = 20;
  localparam integer PAIR_W = 21;
  localparam integer SUM_W = 23;
  localparam integer RAW_W = 22;
  localparam integer X_W = 6;
  localparam integer PAIRS = 3;
  localparam integer PILOTS = 6;
  localparam integer SLOTS = 8;
  localparam integer PROD_W = 2 * IQ_W + 1;
  localparam integer HOLD_W = ANT_PER_SLICE * 2 * Z_W;
  localparam integer T_ENTRY_W = ANT_PER_SLICE * 2 * 2 * T_W;
  localparam integer RAW_ENTRY_W = ANT_PER_SLICE * 2 * RAW_W;
  localparam integer PAIR_ENTRY_W = ANT_PER_SLICE * PAIRS * 2 * PAIR_W;
  localparam integer WORD_BITS = LINK_LANES * CPLX_W;
  localparam integer HRAM_DEPTH = 2 * MAX_PRB * 8;
  localparam integer HRAM_W = WORD_BITS + EXP_W;
  localparam [PRB_W:0] BANK_PRBS = 10'd273;
  localparam integer COEF_BITS = SMOOTH_SETS * SMOOTH_TAPS * COEF_W;
  localparam integer DESPREAD_START = 27;
  localparam integer SMOOTH_START = LAT_CHE_H - 39;
  localparam [15:0] TWO_THIRDS = 16'd43691;
  localparam [LAYER_W-1:0] LAST_LAYER = 4'd15;

  genvar ant;
  genvar pilot;
  genvar pair;
  genvar sub;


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
  wire [ANT_PER_SLICE-1:0] occ_ant_mask = desc[DESC_ANT_MASK_LSB+ANT_PER_SLICE*SLICE_INDEX+:ANT_PER_SLICE];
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
  // Conjugate multiply and pilot hold RAM
  // ---------------------------------------------------------------------------
  reg [3:0] re_valid_q;
  reg [3:0] re_first_q;
  reg [4*RE_W-1:0] re_index_q;
  reg [3*4-1:0] re_sc_q;
  reg [2:0] re_half_q;
  reg [ANT_PER_SLICE*CPLX_W-1:0] sample_s1;
  reg [CPLX_W-1:0] pilot_s1;
  reg hold_read_s1;
  wire [HOLD_W-1:0] hold_rdata;
  reg [HOLD_W-1:0] hold_s3;
  reg [HOLD_W-1:0] z_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_valid_q   <= 4'b0000;
      hold_read_s1 <= 1'b0;
    end else if (reg_dp_clear) begin
      re_valid_q   <= 4'b0000;
      hold_read_s1 <= 1'b0;
    end else begin
      re_valid_q   <= {re_valid_q[2:0], in_first || in_last};
      hold_read_s1 <= in_last;
    end
  end

  // Register the RE ahead of the multipliers and the hold RAM
  always @(posedge clk) begin
    re_first_q <= {re_first_q[2:0], in_first};
    re_index_q <= {re_index_q[3*RE_W-1:0], in_re};
    re_sc_q <= {re_sc_q[7:0], in_sc};
    re_half_q <= {re_half_q[1:0], in_prb[0]};
    sample_s1 <= dmp_pilot_y;
    pilot_s1 <= in_pilot;
    hold_s3 <= hold_rdata;
  end

  generate
    for (ant = 0; ant < ANT_PER_SLICE; ant = ant + 1) begin : g_cmul
      wire [CPLX_W-1:0] sample = sample_s1[ant*CPLX_W+:CPLX_W];
      wire signed [PROD_W-1:0] prod_re;
      wire signed [PROD_W-1:0] prod_im;
      /* verilator lint_off UNUSEDSIGNAL */
      // The rounding drops the 15 fraction bits
      wire signed [PROD_W-1:0] prod_re_wide = prod_re;
      wire signed [PROD_W-1:0] prod_im_wide = prod_im;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [Z_W-1:0] round_re = prod_re_wide[PROD_W-1:15] + {{(Z_W - 1) {1'b0}}, prod_re_wide[14]};
      wire signed [Z_W-1:0] round_im = prod_im_wide[PROD_W-1:15] + {{(Z_W - 1) {1'b0}}, prod_im_wide[14]};
      wire [FFT_EXP_W-1:0] shift = re_first_q[2] ? {FFT_EXP_W{1'b0}} : shift_last[ant*FFT_EXP_W+:FFT_EXP_W];

      // Form y * conj(p)
      esm_cmul2 #(
          .A_WIDTH(IQ_W),
          .B_WIDTH(IQ_W)
      ) u_cmul (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(re_valid_q[0]),
          .in_conj(1'b1),
          .in_a_re(sample[IQ_W-1:0]),
          .in_a_im(sample[CPLX_W-1:IQ_W]),
          .in_b_re(pilot_s1[IQ_W-1:0]),
          .in_b_im(pilot_s1[CPLX_W-1:IQ_W]),
          /* verilator lint_off PINCONNECTEMPTY */
          // The RE valid pipeline runs beside the multiplier
          .out_valid(),
          /* verilator lint_on PINCONNECTEMPTY */
          .out_re(prod_re),
          .out_im(prod_im)
      );

      // Round to 18 bits, which holds every product of a pilot of magnitude one or less, and align
      always @(posedge clk) begin
        z_s4[ant*2*Z_W+:Z_W] <= round_re >>> shift;
        z_s4[ant*2*Z_W+Z_W+:Z_W] <= round_im >>> shift;
      end

    end
  endgenerate

  // Read the held products beside the last symbol, write them in the first
  wire hold_write = re_valid_q[3] && re_first_q[3];

  esm_ram_sp #(
      .DEPTH(MAX_SC),
      .WIDTH(HOLD_W)
  ) u_hold (
      .clk  (clk),
      .ce   (hold_read_s1 || hold_write),
      .we   (hold_write),
      .addr (hold_write ? re_index_q[3*RE_W+:RE_W] : re_index_q[0+:RE_W]),
      .wdata(z_s4),
      .rdata(hold_rdata)
  );

  // ---------------------------------------------------------------------------
  // Exponent alignment and time despreading
  // ---------------------------------------------------------------------------
  reg u_valid_s4;
  reg [3:0] u_sc_s4;
  reg u_half_s4;
  reg [HOLD_W-1:0] u_first_s4;
  reg [12*T_ENTRY_W-1:0] pilot_buf0_q;
  reg [12*T_ENTRY_W-1:0] pilot_buf1_q;
  integer comp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_valid_s4 <= 1'b0;
    end else if (reg_dp_clear) begin
      u_valid_s4 <= 1'b0;
    end else begin
      u_valid_s4 <= re_valid_q[2] && !re_first_q[2];
    end
  end

  always @(posedge clk) begin
    u_sc_s4   <= re_sc_q[11:8];
    u_half_s4 <= re_half_q[2];
    for (comp = 0; comp < 2 * ANT_PER_SLICE; comp = comp + 1) begin
      u_first_s4[comp*Z_W+:Z_W] <= $signed(hold_s3[comp*Z_W+:Z_W]) >>>
          shift_first[(comp/2)*FFT_EXP_W+:FFT_EXP_W];
    end
  end

  // Form T0 and T1 of the RE and the buffer entry it goes to
  wire [T_ENTRY_W-1:0] t_entry;
  reg [T_ENTRY_W-1:0] t_entry_s5;
  reg [2*12-1:0] t_write_s5;

  generate
    for (pilot = 0; pilot < 2 * ANT_PER_SLICE; pilot = pilot + 1) begin : g_time
      wire signed [Z_W-1:0] first_value = u_first_s4[pilot*Z_W+:Z_W];
      wire signed [Z_W-1:0] last_value = z_s4[pilot*Z_W+:Z_W];
      wire signed [T_W-1:0] first_wide = {first_value[Z_W-1], first_value};
      wire signed [T_W-1:0] last_wide = {last_value[Z_W-1], last_value};
      wire signed [T_W-1:0] sum = occ_two_q ? first_wide + last_wide : last_wide;
      wire signed [T_W-1:0] difference = occ_two_q ? first_wide - last_wide : {T_W{1'b0}};
      assign t_entry[pilot*T_W+:T_W] = sum;
      assign t_entry[(2*ANT_PER_SLICE+pilot)*T_W+:T_W] = difference;
    end

    // Store the entry in the PRB's pilot buffer a cycle later
    for (pilot = 0; pilot < 12; pilot = pilot + 1) begin : g_buf
      localparam [3:0] SC_INDEX = pilot;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          t_write_s5[pilot] <= 1'b0;
          t_write_s5[12+pilot] <= 1'b0;
        end else if (reg_dp_clear) begin
          t_write_s5[pilot] <= 1'b0;
          t_write_s5[12+pilot] <= 1'b0;
        end else begin
          t_write_s5[pilot] <= u_valid_s4 && u_sc_s4 == SC_INDEX && !u_half_s4;
          t_write_s5[12+pilot] <= u_valid_s4 && u_sc_s4 == SC_INDEX && u_half_s4;
        end
      end

      always @(posedge clk) begin
        if (t_write_s5[pilot]) pilot_buf0_q[pilot*T_ENTRY_W+:T_ENTRY_W] <= t_entry_s5;
        if (t_write_s5[12+pilot]) pilot_buf1_q[pilot*T_ENTRY_W+:T_ENTRY_W] <= t_entry_s5;
      end
    end
  endgenerate

  always @(posedge clk) t_entry_s5 <= t_entry;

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
  reg dsp_run_q;
  reg [LAYER_W-1:0] dsp_layer_q;
  reg [2:0] dsp_slot_q;
  wire despread_arm = start_valid_q[DESPREAD_START-2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsp_run_q   <= 1'b0;
      dsp_layer_q <= {LAYER_W{1'b0}};
      dsp_slot_q  <= 3'd0;
    end else if (reg_dp_clear) begin
      dsp_run_q   <= 1'b0;
      dsp_layer_q <= {LAYER_W{1'b0}};
    end else if (despread_arm) begin
      dsp_run_q   <= 1'b1;
      dsp_layer_q <= {LAYER_W{1'b0}};
      dsp_slot_q  <= start_slot_q[(DESPREAD_START-2)*3+:3];
    end else if (dsp_run_q) begin
      if (dsp_layer_q == LAST_LAYER) dsp_run_q <= 1'b0;
      dsp_layer_q <= dsp_layer_q + 1'b1;
    end
  end

  // Code of the layer
  wire [DESC_COMB_OFF_W-1:0] layer_offset = occ_offsets[dsp_layer_q*DESC_COMB_OFF_W+:DESC_COMB_OFF_W];
  wire layer_fcode = occ_fcodes[dsp_layer_q];
  wire layer_tsel = occ_two_q && occ_tcode_en && occ_tcodes[dsp_layer_q];
  wire layer_parity = occ_comb4 && dsp_slot_q[0];

  // Subcarrier select and sign of every pilot of the layer
  reg [PILOTS*12-1:0] pick_s1;
  reg [PILOTS-1:0] negative_s1;
  reg tsel_s1;
  reg half_s1;

  always @(posedge clk) begin
    tsel_s1 <= layer_tsel;
    half_s1 <= dsp_slot_q[0];
  end

  generate
    for (pilot = 0; pilot < PILOTS; pilot = pilot + 1) begin : g_pick
      localparam [3:0] PILOT_INDEX = pilot;
      wire [3:0] pilot_sc = occ_comb4 ? {2'b00, layer_offset} + {PILOT_INDEX[1:0], 2'b00} :
          {3'b000, layer_offset[0]} + {PILOT_INDEX[2:0], 1'b0};
      wire pilot_used = !occ_comb4 || pilot < 3;

      // Only subcarriers 4n to 4n+3 (comb 4) and 2n, 2n+1 (comb 2) can hold pilot n
      for (sub = 0; sub < 12; sub = sub + 1) begin : g_sc
        localparam [3:0] SC_INDEX = sub;
        if ((sub / 4 == pilot && pilot < 3) || sub / 2 == pilot) begin : g_reach
          always @(posedge clk) pick_s1[pilot*12+sub] <= pilot_used && pilot_sc == SC_INDEX;
        end else begin : g_out
          always @(posedge clk) pick_s1[pilot*12+sub] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        negative_s1[pilot] <= layer_fcode && (layer_parity ^ PILOT_INDEX[0]);
      end
    end
  endgenerate

  // Pick the T values of every pilot
  reg [ANT_PER_SLICE*2*PILOTS*T_W-1:0] value_s2;
  reg [PILOTS-1:0] negative_s2;
  wire [12*2*ANT_PER_SLICE*T_W-1:0] sc_values;

  always @(posedge clk) negative_s2 <= negative_s1;

  generate
    for (pilot = 0; pilot < 12; pilot = pilot + 1) begin : g_sc_value
      wire [T_ENTRY_W-1:0] entry = half_s1 ? pilot_buf1_q[pilot*T_ENTRY_W+:T_ENTRY_W] :
          pilot_buf0_q[pilot*T_ENTRY_W+:T_ENTRY_W];
      assign sc_values[pilot*2*ANT_PER_SLICE*T_W+:2*ANT_PER_SLICE*T_W] = tsel_s1 ?
          entry[2*ANT_PER_SLICE*T_W+:2*ANT_PER_SLICE*T_W] : entry[0+:2*ANT_PER_SLICE*T_W];
    end

    for (pilot = 0; pilot < PILOTS; pilot = pilot + 1) begin : g_value
      integer sc;
      reg [2*ANT_PER_SLICE*T_W-1:0] picked;

      always @(*) begin
        picked = {2 * ANT_PER_SLICE * T_W{1'b0}};
        for (sc = 0; sc < 12; sc = sc + 1) begin
          picked = picked | ({2 * ANT_PER_SLICE * T_W{pick_s1[pilot*12+sc]}} &
              sc_values[sc*2*ANT_PER_SLICE*T_W+:2*ANT_PER_SLICE*T_W]);
        end
      end

      for (ant = 0; ant < 2 * ANT_PER_SLICE; ant = ant + 1) begin : g_comp
        always @(posedge clk) begin
          value_s2[(ant*PILOTS+pilot)*T_W+:T_W] <= picked[ant*T_W+:T_W];
        end
      end
    end
  endgenerate

  // Apply the frequency code signs
  reg [ANT_PER_SLICE*2*PILOTS*S_W-1:0] signed_s3;

  generate
    for (pilot = 0; pilot < PILOTS; pilot = pilot + 1) begin : g_sign
      for (ant = 0; ant < 2 * ANT_PER_SLICE; ant = ant + 1) begin : g_comp
        wire signed [T_W-1:0] value = value_s2[(ant*PILOTS+pilot)*T_W+:T_W];
        wire signed [S_W-1:0] value_wide = {value[T_W-1], value};

        always @(posedge clk) begin
          signed_s3[(ant*PILOTS+pilot)*S_W+:S_W] <= negative_s2[pilot] ? -value_wide : value_wide;
        end
      end
    end
  endgenerate

  // Despreading control pipeline
  reg [5:0] dsp_valid_q;
  reg [6*LAYER_W-1:0] dsp_layer_pipe_q;
  reg [6*3-1:0] dsp_slot_pipe_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsp_valid_q <= 6'd0;
    end else if (reg_dp_clear) begin
      dsp_valid_q <= 6'd0;
    end else begin
      dsp_valid_q <= {dsp_valid_q[4:0], dsp_run_q};
    end
  end

  always @(posedge clk) begin
    dsp_layer_pipe_q <= {dsp_layer_pipe_q[5*LAYER_W-1:0], dsp_layer_q};
    dsp_slot_pipe_q  <= {dsp_slot_pipe_q[14:0], dsp_slot_q};
  end

  // Pair values, raw sum and raw estimate
  reg [PAIR_ENTRY_W-1:0] pair_s4;
  reg [ANT_PER_SLICE*2*SUM_W-1:0] sum_s4;
  reg [ANT_PER_SLICE*2*(SUM_W+17)-1:0] scaled_s5;
  reg [ANT_PER_SLICE*2*SUM_W-1:0] sum_s5;
  reg [RAW_ENTRY_W-1:0] raw_s6;

  generate
    for (ant = 0; ant < 2 * ANT_PER_SLICE; ant = ant + 1) begin : g_pair
      wire signed [S_W-1:0] pilot_value[0:PILOTS-1];
      wire signed [SUM_W-1:0] pilot_wide[0:PILOTS-1];
      wire signed [PAIR_W-1:0] pair_value[0:PAIRS-1];
      wire signed [SUM_W-1:0] sum_value = sum_s4[ant*SUM_W+:SUM_W];
      wire signed [SUM_W+16:0] scaled = sum_value * $signed({1'b0, TWO_THIRDS});
      wire signed [SUM_W+16:0] scaled_value = scaled_s5[ant*(SUM_W+17)+:SUM_W+17];
      /* verilator lint_off UNUSEDSIGNAL */
      // round_shift(.., 16) drops the fraction, and both raw forms fit 22 bits
      wire signed [SUM_W+16:0] scaled_biased = scaled_value + (1 <<< 15);
      wire signed [SUM_W-1:0] direct_value = sum_s5[ant*SUM_W+:SUM_W];
      /* verilator lint_on UNUSEDSIGNAL */

      for (pilot = 0; pilot < PILOTS; pilot = pilot + 1) begin : g_value
        assign pilot_value[pilot] = signed_s3[(ant*PILOTS+pilot)*S_W+:S_W];
        assign pilot_wide[pilot] = {
          {(SUM_W - S_W) {pilot_value[pilot][S_W-1]}}, pilot_value[pilot]
        };
      end

      // Comb 4 pairs overlap, comb 2 pairs do not. Unused comb 4 pilots are zero.
      assign pair_value[0] = pilot_value[0] + pilot_value[1];
      assign pair_value[1] = occ_comb4 ? pilot_value[1] + pilot_value[2] :
          pilot_value[2] + pilot_value[3];
      assign pair_value[2] = pilot_value[4] + pilot_value[5];

      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_store
        always @(posedge clk) begin
          pair_s4[((ant/2*PAIRS+pair)*2+ant%2)*PAIR_W+:PAIR_W] <= pair_value[pair];
        end
      end

      // Sum the pairs straight from the pilots, the overlapping comb 4 pilot twice
      always @(posedge clk) begin
        sum_s4[ant*SUM_W+:SUM_W] <= pilot_wide[0] + pilot_wide[1] + pilot_wide[2] + pilot_wide[3] +
            pilot_wide[4] + pilot_wide[5] + (occ_comb4 ? pilot_wide[1] : {SUM_W{1'b0}});
        scaled_s5[ant*(SUM_W+17)+:SUM_W+17] <= scaled;
        sum_s5[ant*SUM_W+:SUM_W] <= sum_value;
        raw_s6[ant*RAW_W+:RAW_W] <= occ_comb4 ? direct_value[RAW_W-1:0] : scaled_biased[RAW_W+15:16];
      end
    end
  endgenerate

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
      .raw_wen       (dsp_valid_q[5]),
      .raw_slot      (dsp_slot_pipe_q[15+:3]),
      .raw_layer     (dsp_layer_pipe_q[5*LAYER_W+:LAYER_W]),
      .raw_wdata     (raw_s6),
      .pair_wen      (dsp_valid_q[3]),
      .pair_waddr    ({dsp_slot_pipe_q[9+:3], dsp_layer_pipe_q[3*LAYER_W+:LAYER_W]}),
      .pair_wdata    (pair_s4),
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
  reg rd_run_q;
  reg [2:0] rd_word_q;
  reg [PRB_W:0] rd_base_q;
  wire [PRB_W:0] wr_base = {1'b0, out_tag[TAG_PRB_LSB+:PRB_W]} +
      (out_tag[TAG_HBANK_BIT] ? BANK_PRBS : {(PRB_W + 1) {1'b0}});
  wire [HRAM_W-1:0] hram_rdata;

  // Step through the eight words of a read request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_run_q <= 1'b0;
      rd_word_q <= 3'd0;
      rd_base_q <= {(PRB_W + 1) {1'b0}};
      che_hrd_valid <= 1'b0;
      che_hrd_idx <= 3'd0;
    end else if (reg_dp_clear) begin
      rd_run_q <= 1'b0;
      rd_word_q <= 3'd0;
      che_hrd_valid <= 1'b0;
      che_hrd_idx <= 3'd0;
    end else begin
      if (mf_h_rd_en) begin
        rd_run_q  <= 1'b1;
        rd_word_q <= 3'd0;
        rd_base_q <= {1'b0, mf_h_rd_prb} + (mf_h_rd_bank ? BANK_PRBS : {(PRB_W + 1) {1'b0}});
      end else if (rd_run_q) begin
        if (rd_word_q == 3'd7) rd_run_q <= 1'b0;
        rd_word_q <= rd_word_q + 1'b1;
      end
      che_hrd_valid <= rd_run_q;
      che_hrd_idx   <= rd_word_q;
    end
  end

  // Queue up to two readback commands, each with its RAM address
  reg [1:0] rb_count_q;
  reg [2*(PRB_W+4)-1:0] rb_addr_q;
  wire [PRB_W:0] rb_base = {1'b0, rbs_hrd_prb} + (rbs_hrd_bank ? BANK_PRBS : {(PRB_W + 1) {1'b0}});

  // Take a readback read only where neither the output words nor the matched filter use the RAM
  wire rb_read = rb_count_q != 2'd0 && !out_valid && !rd_run_q;
  wire [1:0] rb_slot = rb_count_q - {1'b0, rb_read};
  wire [PRB_W+3:0] hram_addr = out_valid ? {wr_base, out_idx} :
      rd_run_q ? {rd_base_q, rd_word_q} : rb_addr_q[PRB_W+3:0];
  reg rb_read_r1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_count_q <= 2'd0;
    end else if (reg_dp_clear) begin
      rb_count_q <= 2'd0;
    end else begin
      rb_count_q <= rb_slot + {1'b0, rbs_hrd_valid};
    end
  end

  always @(posedge clk) begin
    if (rb_read) rb_addr_q[PRB_W+3:0] <= rb_addr_q[PRB_W+4+:PRB_W+4];
    if (rbs_hrd_valid) rb_addr_q[rb_slot[0]*(PRB_W+4)+:PRB_W+4] <= {rb_base, rbs_hrd_word};
  end

  esm_ram_sp #(
      .DEPTH(HRAM_DEPTH),
      .WIDTH(HRAM_W)
  ) u_hram (
      .clk  (clk),
      .ce   (out_valid || rd_run_q || rb_read),
      .we   (out_valid),
      .addr (hram_addr),
      .wdata({out_exp, out_word}),
      .rdata(hram_rdata)
  );

  assign che_hrd_word = hram_rdata[WORD_BITS-1:0];
  assign che_hrd_exp = hram_rdata[WORD_BITS+:EXP_W];
  assign che_rbrd_grant = rb_read;

  // Return a readback word two cycles after its read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_read_r1 <= 1'b0;
      che_rbrd_valid <= 1'b0;
    end else if (reg_dp_clear) begin
      rb_read_r1 <= 1'b0;
      che_rbrd_valid <= 1'b0;
    end else begin
      rb_read_r1 <= rb_read;
      che_rbrd_valid <= rb_read_r1;
    end
  end

  always @(posedge clk) begin
    if (rb_read_r1) begin
      che_rbrd_word <= hram_rdata[WORD_BITS-1:0];
      che_rbrd_exp  <= hram_rdata[WORD_BITS+:EXP_W];
    end
  end

endmodule
