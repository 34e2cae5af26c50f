// Estimator smoothing, PRB exponent and noise

module esm_chest_smooth (
    clk,
    rst_n,
    reg_dp_clear,
    raw_wen,
    raw_slot,
    raw_layer,
    raw_wdata,
    pair_wen,
    pair_waddr,
    pair_wdata,
    prb_start,
    prb_slot,
    prb_ok,
    meta_present,
    meta_prb,
    meta_mask,
    meta_boundary,
    meta_tag,
    occ_comb4,
    occ_two,
    occ_exp,
    occ_coef,
    occ_ant_mask,
    out_valid,
    out_idx,
    out_word,
    out_exp,
    out_tag,
    out_noise_mant,
    out_noise_exp,
    out_noise_cnt
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS = 8;
  localparam integer RAW_W = 22;
  localparam integer PAIR_W = 21;
  localparam integer PAIRS = 3;
  localparam integer RAW_ENTRY_W = ANT_PER_SLICE * 2 * RAW_W;
  localparam integer PAIR_ENTRY_W = ANT_PER_SLICE * PAIRS * 2 * PAIR_W;
  localparam integer X_W = 6;
  localparam integer COEF_BITS = SMOOTH_SETS * SMOOTH_TAPS * COEF_W;

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;

  // Raw estimates and pair values from the despreader
  input wire raw_wen;
  input wire [2:0] raw_slot;
  input wire [LAYER_W-1:0] raw_layer;
  input wire [RAW_ENTRY_W-1:0] raw_wdata;
  input wire pair_wen;
  input wire [6:0] pair_waddr;
  input wire [PAIR_ENTRY_W-1:0] pair_wdata;

  // PRB to smooth, one cycle before its layer 0
  input wire prb_start;
  input wire [2:0] prb_slot;
  input wire prb_ok;

  // PRB records of the eight slots
  input wire [SLOTS-1:0] meta_present;
  input wire [SLOTS*PRB_W-1:0] meta_prb;
  input wire [SLOTS*NUM_LAYERS-1:0] meta_mask;
  input wire [SLOTS*NUM_LAYERS-1:0] meta_boundary;
  input wire [SLOTS*TAG_W-1:0] meta_tag;

  // Occasion settings
  input wire occ_comb4;
  input wire occ_two;
  input wire [ANT_PER_SLICE*X_W-1:0] occ_exp;
  input wire [COEF_BITS-1:0] occ_coef;
  input wire [ANT_PER_SLICE-1:0] occ_ant_mask;

  // H words
  output reg out_valid;
  output reg [2:0] out_idx;
  output reg [LINK_LANES*CPLX_W-1:0] out_word;
  output reg [EXP_W-1:0] out_exp;
  output reg [TAG_W-1:0] out_tag;
  output reg [MANT_W-1:0] out_noise_mant;
  output reg [EXP_W-1:0] out_noise_exp;
  output reg [NOISE_CNT_W-1:0] out_noise_cnt;

  localparam integer PROD_W = COEF_W + RAW_W;
  localparam integer ACC_W = PROD_W + 3;
  localparam integer HS_W = 28;
  localparam integer SMOOTH_FRAC = COEF_FRAC;
  localparam integer MAG_W = HS_W;
  localparam integer DIFF_W = HS_W + 1;
  localparam integer RES_W = 18;
  localparam integer SQ_W = 2 * RES_W;
  localparam integer TERM_W = SQ_W + 2;
  localparam integer ENERGY_W = 42;
  localparam integer TOTAL_W = ENERGY_W + 2;
  localparam integer WIDE_W = HS_W + 16;
  localparam integer OUT_START = 37;
  localparam [5:0] MANT_BITS = 6'd24;
  localparam [LAYER_W-1:0] LAST_LAYER = 4'd15;

  genvar ant;
  genvar tap;
  genvar slot;
  genvar layer;
  genvar part;

  // Bit length of a 44-bit value
  function [5:0] bit_length;
    input [TOTAL_W-1:0] value;
    integer bit_index;
    begin
      bit_length = 6'd0;
      for (bit_index = 0; bit_index < TOTAL_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) bit_length = bit_index[5:0] + 6'd1;
      end
    end
  endfunction

  // Saturate to 16 bits
  function [IQ_W-1:0] sat16;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > $signed({{(WIDE_W - IQ_W + 1) {1'b0}}, {(IQ_W - 1) {1'b1}}}))
        sat16 = {1'b0, {(IQ_W - 1) {1'b1}}};
      else if (value < $signed({{(WIDE_W - IQ_W + 1) {1'b1}}, {(IQ_W - 1) {1'b0}}}))
        sat16 = {1'b1, {(IQ_W - 1) {1'b0}}};
      else sat16 = value[IQ_W-1:0];
    end
  endfunction

  // Saturate a residual to 18 bits
  function [RES_W-1:0] sat18;
    input signed [DIFF_W-4:0] value;
    begin
      if (value > $signed({{(DIFF_W - 2 - RES_W) {1'b0}}, {(RES_W - 1) {1'b1}}}))
        sat18 = {1'b0, {(RES_W - 1) {1'b1}}};
      else if (value < $signed({{(DIFF_W - 2 - RES_W) {1'b1}}, {(RES_W - 1) {1'b0}}}))
        sat18 = {1'b1, {(RES_W - 1) {1'b0}}};
      else sat18 = value[RES_W-1:0];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // PRB start: allocation of every layer and the PRB record
  // ---------------------------------------------------------------------------
  wire [PRB_W-1:0] centre_prb = meta_prb[prb_slot*PRB_W+:PRB_W];
  wire [NUM_LAYERS-1:0] tap_mask[0:SMOOTH_TAPS-1];
  wire [NUM_LAYERS-1:0] tap_boundary[0:SMOOTH_TAPS-1];

  reg [SMOOTH_TAPS*NUM_LAYERS-1:0] tap_mask_q;
  reg [SMOOTH_TAPS*NUM_LAYERS-1:NUM_LAYERS] tap_boundary_q;
  reg [SMOOTH_TAPS*3-1:0] tap_slot_q;
  reg alloc_load_q;

  // Look up the neighbour PRBs, whose slot is the centre slot plus the tap offset
  generate
    for (tap = 0; tap < SMOOTH_TAPS; tap = tap + 1) begin : g_tap_meta
      localparam [PRB_W:0] TAP_OFFSET = tap;
      localparam [2:0] SLOT_OFFSET = tap;
      wire [PRB_W:0] neighbour = {1'b0, centre_prb} + TAP_OFFSET - 10'd3;
      wire [2:0] neighbour_slot = prb_slot + SLOT_OFFSET - 3'd3;
      wire neighbour_known = !neighbour[PRB_W] && meta_present[neighbour_slot] &&
          meta_prb[neighbour_slot*PRB_W+:PRB_W] == neighbour[PRB_W-1:0];
      assign tap_mask[tap] = neighbour_known ?
          meta_mask[neighbour_slot*NUM_LAYERS+:NUM_LAYERS] : {NUM_LAYERS{1'b0}};
      assign tap_boundary[tap] = meta_boundary[neighbour_slot*NUM_LAYERS+:NUM_LAYERS];

      always @(posedge clk) begin
        if (prb_start) begin
          tap_mask_q[tap*NUM_LAYERS+:NUM_LAYERS] <= tap_mask[tap];
          tap_slot_q[tap*3+:3] <= neighbour_slot;
        end
      end

      if (tap > 0) begin : g_boundary
        always @(posedge clk) begin
          if (prb_start) tap_boundary_q[tap*NUM_LAYERS+:NUM_LAYERS] <= tap_boundary[tap];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_load_q <= 1'b0;
    end else if (reg_dp_clear) begin
      alloc_load_q <= 1'b0;
    end else begin
      alloc_load_q <= prb_start;
    end
  end

  // Allocation and coefficient set of every layer, one cycle after the start
  reg [SMOOTH_TAPS*NUM_LAYERS-1:0] alloc_q;
  reg [4*NUM_LAYERS-1:0] set_q;
  reg [2:0] run_slot_q;
  reg run_half_q;

  generate
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin : g_alloc
      wire [SMOOTH_TAPS-1:0] mask_of;
      wire [SMOOTH_TAPS-1:1] boundary_of;

      for (tap = 0; tap < SMOOTH_TAPS; tap = tap + 1) begin : g_bit
        assign mask_of[tap] = tap_mask_q[tap*NUM_LAYERS+layer];
      end

      // The boundary bit of the farthest left PRB never splits the window
      for (tap = 1; tap < SMOOTH_TAPS; tap = tap + 1) begin : g_boundary
        assign boundary_of[tap] = tap_boundary_q[tap*NUM_LAYERS+layer];
      end

      wire in3 = mask_of[3];
      wire in4 = in3 && mask_of[4] && !boundary_of[4];
      wire in5 = in4 && mask_of[5] && !boundary_of[5];
      wire in6 = in5 && mask_of[6] && !boundary_of[6];
      wire in2 = in3 && mask_of[2] && !boundary_of[3];
      wire in1 = in2 && mask_of[1] && !boundary_of[2];
      wire in0 = in1 && mask_of[0] && !boundary_of[1];
      wire [1:0] left = {1'b0, in2} + {1'b0, in1} + {1'b0, in0};
      wire [1:0] right = {1'b0, in4} + {1'b0, in5} + {1'b0, in6};

      always @(posedge clk) begin
        if (alloc_load_q) begin
          alloc_q[layer*SMOOTH_TAPS+:SMOOTH_TAPS] <= {in6, in5, in4, in3, in2, in1, in0};
          set_q[layer*4+:4] <= {left, right};
        end
      end
    end
  endgenerate

  // Records per PRB parity, read again at the output
  reg [1:0] rec_ok_q;
  reg [2*TAG_W-1:0] rec_tag_q;
  reg [2*NUM_LAYERS-1:0] rec_mask_q;

  always @(posedge clk) begin
    if (prb_start) begin
      rec_ok_q[prb_slot[0]] <= prb_ok;
      rec_tag_q[prb_slot[0]*TAG_W+:TAG_W] <= meta_tag[prb_slot*TAG_W+:TAG_W];
      rec_mask_q[prb_slot[0]*NUM_LAYERS+:NUM_LAYERS] <= tap_mask[3];
      run_slot_q <= prb_slot;
      run_half_q <= prb_slot[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Layer sequencer and control pipeline
  // ---------------------------------------------------------------------------
  localparam integer CTRL_STAGES = 13;

  reg run_q;
  reg [LAYER_W-1:0] layer_q;
  reg [CTRL_STAGES-1:0] step_valid_q;
  reg [CTRL_STAGES*LAYER_W-1:0] step_layer_q;
  reg [CTRL_STAGES-1:0] step_half_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      layer_q <= {LAYER_W{1'b0}};
      step_valid_q <= {CTRL_STAGES{1'b0}};
    end else if (reg_dp_clear) begin
      run_q <= 1'b0;
      layer_q <= {LAYER_W{1'b0}};
      step_valid_q <= {CTRL_STAGES{1'b0}};
    end else begin
      if (alloc_load_q) begin
        run_q   <= 1'b1;
        layer_q <= {LAYER_W{1'b0}};
      end else if (run_q) begin
        if (layer_q == LAST_LAYER) run_q <= 1'b0;
        layer_q <= layer_q + 1'b1;
      end
      step_valid_q <= {step_valid_q[CTRL_STAGES-2:0], run_q};
    end
  end

  always @(posedge clk) begin
    step_layer_q <= {step_layer_q[(CTRL_STAGES-1)*LAYER_W-1:0], layer_q};
    step_half_q  <= {step_half_q[CTRL_STAGES-2:0], run_half_q};
  end

  // Stage k of the pipeline sees the layer issued k cycles earlier
  wire [LAYER_W-1:0] layer_at6 = step_layer_q[5*LAYER_W+:LAYER_W];
  wire [LAYER_W-1:0] layer_at7 = step_layer_q[6*LAYER_W+:LAYER_W];
  wire [LAYER_W-1:0] layer_at9 = step_layer_q[8*LAYER_W+:LAYER_W];
  wire [LAYER_W-1:0] layer_at10 = step_layer_q[9*LAYER_W+:LAYER_W];
  wire [LAYER_W-1:0] layer_at12 = step_layer_q[11*LAYER_W+:LAYER_W];
  wire valid_at6 = step_valid_q[5];
  wire valid_at7 = step_valid_q[6];
  wire valid_at9 = step_valid_q[8];
  wire valid_at10 = step_valid_q[9];
  wire valid_at12 = step_valid_q[11];
  wire half_at7 = step_half_q[6];
  wire half_at10 = step_half_q[9];

  // ---------------------------------------------------------------------------
  // Raw store: one RAM per PRB slot
  // ---------------------------------------------------------------------------
  wire [RAW_ENTRY_W-1:0] raw_rdata[0:SLOTS-1];

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_raw
      esm_ram_1r1w #(
          .DEPTH(NUM_LAYERS),
          .WIDTH(RAW_ENTRY_W)
      ) u_raw (
          .clk  (clk),
          .ren  (run_q),
          .raddr(layer_q),
          .rdata(raw_rdata[slot]),
          .wen  (raw_wen && raw_slot == slot),
          .waddr(raw_layer),
          .wdata(raw_wdata)
      );
    end
  endgenerate

  // Select the coefficients while the raw store is read
  wire [SMOOTH_TAPS-1:0] alloc_at0 = alloc_q[layer_q*SMOOTH_TAPS+:SMOOTH_TAPS];
  wire [3:0] set_at0 = set_q[layer_q*4+:4];
  reg [SMOOTH_TAPS-1:0] alloc_s1;
  reg [COEF_W-1:0] coef_s1[0:SMOOTH_TAPS-1];
  reg [RAW_ENTRY_W-1:0] tap_raw_s2[0:SMOOTH_TAPS-1];
  reg signed [COEF_W-1:0] tap_coef_s2[0:SMOOTH_TAPS-1];

  always @(posedge clk) alloc_s1 <= alloc_at0;

  generate
    for (tap = 0; tap < SMOOTH_TAPS; tap = tap + 1) begin : g_tap
      wire [SMOOTH_SETS*COEF_W-1:0] set_coefs;

      for (part = 0; part < SMOOTH_SETS; part = part + 1) begin : g_set
        assign set_coefs[part*COEF_W+:COEF_W] = occ_coef[(part*SMOOTH_TAPS+tap)*COEF_W+:COEF_W];
      end

      // Select the taps of the allocation, the raw store slot fixed for the PRB
      always @(posedge clk) begin
        coef_s1[tap] <= alloc_at0[tap] ? set_coefs[set_at0*COEF_W+:COEF_W] : {COEF_W{1'b0}};
        tap_raw_s2[tap] <= alloc_s1[tap] ? raw_rdata[tap_slot_q[tap*3+:3]] : {RAW_ENTRY_W{1'b0}};
        tap_coef_s2[tap] <= coef_s1[tap];
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // FIR per antenna and component
  // ---------------------------------------------------------------------------
  wire [ANT_PER_SLICE*2*HS_W-1:0] hs_s7;
  wire [ANT_PER_SLICE*2*MAG_W-1:0] mag_s9;
  wire signed [X_W-1:0] occ_x[0:ANT_PER_SLICE-1];
  wire signed [X_W-1:0] max_x01;
  wire signed [X_W-1:0] max_x23;
  wire signed [X_W-1:0] max_x;
  reg signed [X_W-1:0] max_x_q;
  reg [ANT_PER_SLICE*X_W-1:0] align_shift_q;

  assign max_x01 = (occ_x[0] > occ_x[1]) ? occ_x[0] : occ_x[1];
  assign max_x23 = (occ_x[2] > occ_x[3]) ? occ_x[2] : occ_x[3];
  assign max_x   = (max_x01 > max_x23) ? max_x01 : max_x23;

  // Copy the occasion exponents, which settle long before the first layer
  always @(posedge clk) max_x_q <= max_x;

  generate
    for (ant = 0; ant < ANT_PER_SLICE; ant = ant + 1) begin : g_x
      assign occ_x[ant] = occ_exp[ant*X_W+:X_W];

      always @(posedge clk) align_shift_q[ant*X_W+:X_W] <= max_x - occ_x[ant];
    end

    for (part = 0; part < 2 * ANT_PER_SLICE; part = part + 1) begin : g_fir
      localparam integer ANT_INDEX = part / 2;
      reg signed [PROD_W-1:0] prod_s3[0:SMOOTH_TAPS-1];
      reg signed [PROD_W:0] sum_s4[0:3];
      reg signed [PROD_W+1:0] sum_s5[0:1];
      reg signed [ACC_W-1:0] sum_s6;
      reg signed [HS_W-1:0] hs_q;
      reg signed [HS_W-1:0] aligned_s8;
      reg [MAG_W-1:0] mag_q;
      wire signed [ACC_W-1:0] rounded = sum_s6 + (1 <<< (SMOOTH_FRAC - 1));
      wire centre_in = rec_mask_q[{step_half_q[5], layer_at6}];
      integer index;

      // Multiply every tap
      always @(posedge clk) begin
        for (index = 0; index < SMOOTH_TAPS; index = index + 1) begin
          prod_s3[index] <= tap_coef_s2[index] * $signed(tap_raw_s2[index][part*RAW_W+:RAW_W]);
        end
      end

      // Add the seven products
      always @(posedge clk) begin
        sum_s4[0] <= prod_s3[0] + prod_s3[1];
        sum_s4[1] <= prod_s3[2] + prod_s3[3];
        sum_s4[2] <= prod_s3[4] + prod_s3[5];
        sum_s4[3] <= {prod_s3[6][PROD_W-1], prod_s3[6]};
        sum_s5[0] <= sum_s4[0] + sum_s4[1];
        sum_s5[1] <= sum_s4[2] + sum_s4[3];
        sum_s6 <= sum_s5[0] + sum_s5[1];
      end

      // Round and zero layers outside the mask
      always @(posedge clk) begin
        hs_q <= centre_in ? {rounded[ACC_W-1], rounded[ACC_W-1:SMOOTH_FRAC]} : {HS_W{1'b0}};
      end

      // Align to the largest antenna exponent, then take the magnitude
      always @(posedge clk) begin
        aligned_s8 <= hs_q >>> align_shift_q[ANT_INDEX*X_W+:X_W];
        mag_q <= aligned_s8[HS_W-1] ? -aligned_s8 : aligned_s8;
      end

      assign hs_s7[part*HS_W+:HS_W] = hs_q;
      assign mag_s9[part*MAG_W+:MAG_W] = mag_q;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Smoothed values buffer, one per PRB parity
  // ---------------------------------------------------------------------------
  localparam integer LAYER_BITS = ANT_PER_SLICE * 2 * HS_W;

  reg [NUM_LAYERS*LAYER_BITS-1:0] hs_buf0_q;
  reg [NUM_LAYERS*LAYER_BITS-1:0] hs_buf1_q;

  always @(posedge clk) begin
    if (valid_at7 && !half_at7) hs_buf0_q[layer_at7*LAYER_BITS+:LAYER_BITS] <= hs_s7;
    if (valid_at7 && half_at7) hs_buf1_q[layer_at7*LAYER_BITS+:LAYER_BITS] <= hs_s7;
  end

  // ---------------------------------------------------------------------------
  // PRB peak and exponent
  // ---------------------------------------------------------------------------
  // The bit length of the largest magnitude is that of the OR of all magnitudes
  reg [MAG_W-1:0] peak_q;
  reg [1:0] rec_peak_empty_q;
  reg [2*EXP_W-1:0] rec_exp_q;
  wire [MAG_W-1:0] mag_any = mag_s9[0*MAG_W+:MAG_W] | mag_s9[1*MAG_W+:MAG_W] |
      mag_s9[2*MAG_W+:MAG_W] | mag_s9[3*MAG_W+:MAG_W] | mag_s9[4*MAG_W+:MAG_W] |
      mag_s9[5*MAG_W+:MAG_W] | mag_s9[6*MAG_W+:MAG_W] | mag_s9[7*MAG_W+:MAG_W];

  // Collect the magnitude bits over the layers
  always @(posedge clk) begin
    if (valid_at9) peak_q <= (layer_at9 == {LAYER_W{1'b0}} ? {MAG_W{1'b0}} : peak_q) | mag_any;
  end

  // Turn the peak into the PRB exponent after the last layer
  wire peak_done = valid_at10 && layer_at10 == LAST_LAYER;
  wire [5:0] peak_bits = bit_length({{(TOTAL_W - MAG_W) {1'b0}}, peak_q});
  wire signed [EXP_W-1:0] peak_exp = {{(EXP_W - X_W) {max_x_q[X_W-1]}}, max_x_q} +
      {2'b00, peak_bits} - 8'sd17;

  always @(posedge clk) begin
    if (peak_done) begin
      rec_peak_empty_q[half_at10] <= peak_q == {MAG_W{1'b0}};
      rec_exp_q[half_at10*EXP_W+:EXP_W] <= peak_exp;
    end
  end

  // ---------------------------------------------------------------------------
  // Noise residual
  // ---------------------------------------------------------------------------
  wire [PAIR_ENTRY_W-1:0] pair_rdata;

  esm_ram_1r1w #(
      .DEPTH(SLOTS * NUM_LAYERS),
      .WIDTH(PAIR_ENTRY_W)
  ) u_pair (
      .clk  (clk),
      .ren  (valid_at6),
      .raddr({run_slot_q, layer_at6}),
      .rdata(pair_rdata),
      .wen  (pair_wen),
      .waddr(pair_waddr),
      .wdata(pair_wdata)
  );

  wire [ANT_PER_SLICE*ENERGY_W-1:0] energy;
  wire layer_counted_at12 = rec_mask_q[{step_half_q[11], layer_at12}];
  wire pair3 = !occ_comb4;

  generate
    for (ant = 0; ant < ANT_PER_SLICE; ant = ant + 1) begin : g_noise
      reg signed [DIFF_W-1:0] diff_s8[0:2*PAIRS-1];
      reg signed [RES_W-1:0] res_s9[0:2*PAIRS-1];
      reg [SQ_W-1:0] square_s10[0:2*PAIRS-1];
      reg [TERM_W-1:0] term_s11[0:2];
      reg [TERM_W-1:0] term_s12;
      reg [ENERGY_W-1:0] energy_q;
      integer index;

      // Residual of every pair and component
      always @(posedge clk) begin
        for (index = 0; index < 2 * PAIRS; index = index + 1) begin : residual
          reg signed [PAIR_W-1:0] pair_value;
          reg signed [  HS_W-1:0] smoothed;
          reg signed [DIFF_W-4:0] rounded;
          reg signed [DIFF_W-1:0] biased;
          reg signed [  SQ_W-1:0] residual_wide;
          pair_value = pair_rdata[((ant*PAIRS+index/2)*2+index%2)*PAIR_W+:PAIR_W];
          smoothed   = hs_s7[(ant*2+index%2)*HS_W+:HS_W];
          diff_s8[index] <= {{(DIFF_W - PAIR_W - 1) {pair_value[PAIR_W-1]}}, pair_value, 1'b0} -
              {smoothed[HS_W-1], smoothed};
          biased  = diff_s8[index] + $signed({{(DIFF_W - 4) {1'b0}}, 4'd8});
          rounded = {biased[DIFF_W-1], biased[DIFF_W-1:4]};
          res_s9[index] <= (index / 2 < 2 || pair3) ? sat18(rounded) : {RES_W{1'b0}};
          residual_wide = {{(SQ_W - RES_W) {res_s9[index][RES_W-1]}}, res_s9[index]};
          square_s10[index] <= residual_wide * residual_wide;
        end
      end

      // Sum the terms and accumulate the masked layers
      always @(posedge clk) begin
        term_s11[0] <= {2'b00, square_s10[0]} + {2'b00, square_s10[1]};
        term_s11[1] <= {2'b00, square_s10[2]} + {2'b00, square_s10[3]};
        term_s11[2] <= {2'b00, square_s10[4]} + {2'b00, square_s10[5]};
        term_s12 <= term_s11[0] + term_s11[1] + term_s11[2];
      end

      always @(posedge clk) begin
        if (valid_at12) begin
          energy_q <= (layer_at12 == {LAYER_W{1'b0}} ? {ENERGY_W{1'b0}} : energy_q) +
              (layer_counted_at12 ? {{(ENERGY_W - TERM_W) {1'b0}}, term_s12} : {ENERGY_W{1'b0}});
        end
      end

      assign energy[ant*ENERGY_W+:ENERGY_W] = energy_q;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Noise partial: align the antennas, normalize and scale
  // ---------------------------------------------------------------------------
  localparam integer NOISE_STAGES = 6;
  localparam integer ESHIFT_W = 6;

  reg [NOISE_STAGES-1:0] noise_valid_q;
  reg [NOISE_STAGES-1:0] noise_half_q;
  wire energy_done = step_valid_q[12] && step_layer_q[12*LAYER_W+:LAYER_W] == LAST_LAYER;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_valid_q <= {NOISE_STAGES{1'b0}};
    end else if (reg_dp_clear) begin
      noise_valid_q <= {NOISE_STAGES{1'b0}};
    end else begin
      noise_valid_q <= {noise_valid_q[NOISE_STAGES-2:0], energy_done};
    end
  end

  always @(posedge clk) begin
    noise_half_q <= {noise_half_q[NOISE_STAGES-2:0], step_half_q[12]};
  end

  // Exponent of each antenna's energy and the largest counted one
  wire signed [EXP_W-1:0] energy_exp[0:ANT_PER_SLICE-1];
  wire [ANT_PER_SLICE-1:0] counted = ~occ_ant_mask;
  wire signed [EXP_W-1:0] energy_max01;
  wire signed [EXP_W-1:0] energy_max23;
  wire signed [EXP_W-1:0] energy_max;
  wire signed [EXP_W-1:0] energy_floor = -8'sd128;
  reg signed [EXP_W-1:0] energy_max_q;
  reg [ANT_PER_SLICE-1:0] counted_q;
  reg [ANT_PER_SLICE*ESHIFT_W-1:0] energy_shift_q;

  generate
    for (ant = 0; ant < ANT_PER_SLICE; ant = ant + 1) begin : g_energy_exp
      /* verilator lint_off UNUSEDSIGNAL */
      // A counted antenna is at most 32 below the largest, so six bits hold its shift
      wire signed [EXP_W-1:0] energy_gap = energy_max - energy_exp[ant];
      /* verilator lint_on UNUSEDSIGNAL */
      assign energy_exp[ant] = {{(EXP_W - X_W - 1) {occ_x[ant][X_W-1]}}, occ_x[ant], 1'b0} + 8'sd4;

      // Copy the shifts, which depend on the occasion alone
      always @(posedge clk) energy_shift_q[ant*ESHIFT_W+:ESHIFT_W] <= energy_gap[ESHIFT_W-1:0];
    end
  endgenerate

  wire signed [EXP_W-1:0] counted_exp0 = counted[0] ? energy_exp[0] : energy_floor;
  wire signed [EXP_W-1:0] counted_exp1 = counted[1] ? energy_exp[1] : energy_floor;
  wire signed [EXP_W-1:0] counted_exp2 = counted[2] ? energy_exp[2] : energy_floor;
  wire signed [EXP_W-1:0] counted_exp3 = counted[3] ? energy_exp[3] : energy_floor;
  assign energy_max01 = (counted_exp0 > counted_exp1) ? counted_exp0 : counted_exp1;
  assign energy_max23 = (counted_exp2 > counted_exp3) ? counted_exp2 : counted_exp3;
  assign energy_max   = (energy_max01 > energy_max23) ? energy_max01 : energy_max23;

  always @(posedge clk) begin
    energy_max_q <= energy_max;
    counted_q <= counted;
  end

  reg [ENERGY_W-1:0] aligned_energy_n1[0:ANT_PER_SLICE-1];
  reg [TOTAL_W-1:0] energy_pair_n2[0:1];
  reg [TOTAL_W-1:0] energy_total_n3;
  reg [TOTAL_W-1:0] energy_total_n4;
  reg [5:0] norm_shift_n4;
  reg [MANT_W-1:0] energy_mant_n5;
  reg [5:0] norm_shift_n5;
  /* verilator lint_off UNUSEDSIGNAL */
  // The low product bits fall away in floor_shift(..., 16)
  reg [MANT_W+COEF_W-1:0] scaled_n6;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [5:0] norm_shift_n6;
  reg [1:0] rec_noise_zero_q;
  reg [2*MANT_W-1:0] rec_noise_mant_q;
  reg [2*EXP_W-1:0] rec_noise_exp_q;
  integer energy_index;

  // Align every counted antenna to the largest exponent
  always @(posedge clk) begin
    for (energy_index = 0; energy_index < ANT_PER_SLICE; energy_index = energy_index + 1) begin
      aligned_energy_n1[energy_index] <= counted_q[energy_index] ?
          energy[energy_index*ENERGY_W+:ENERGY_W] >>
          energy_shift_q[energy_index*ESHIFT_W+:ESHIFT_W] : {ENERGY_W{1'b0}};
    end
  end

  // Add the antennas
  always @(posedge clk) begin
    energy_pair_n2[0] <= {2'b00, aligned_energy_n1[0]} + {2'b00, aligned_energy_n1[1]};
    energy_pair_n2[1] <= {2'b00, aligned_energy_n1[2]} + {2'b00, aligned_energy_n1[3]};
    energy_total_n3   <= energy_pair_n2[0] + energy_pair_n2[1];
  end

  // Normalize to 24 bits
  wire [5:0] total_bits = bit_length(energy_total_n3);
  /* verilator lint_off UNUSEDSIGNAL */
  // The mantissa is the low 24 bits of the shifted total
  wire [TOTAL_W-1:0] total_shifted = energy_total_n4 >> norm_shift_n4;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    energy_total_n4 <= energy_total_n3;
    norm_shift_n4   <= (total_bits > MANT_BITS) ? total_bits - MANT_BITS : 6'd0;
    energy_mant_n5  <= total_shifted[MANT_W-1:0];
    norm_shift_n5   <= norm_shift_n4;
  end

  // Count the layers of the mask
  function [LAYER_W:0] popcount16;
    input [NUM_LAYERS-1:0] bits;
    integer bit_index;
    begin
      popcount16 = {(LAYER_W + 1) {1'b0}};
      for (bit_index = 0; bit_index < NUM_LAYERS; bit_index = bit_index + 1) begin
        popcount16 = popcount16 + {{LAYER_W{1'b0}}, bits[bit_index]};
      end
    end
  endfunction

  // Look up the pair and layer scale ahead of the multiply
  wire noise_half_n3 = noise_half_q[2];
  reg [LAYER_W:0] layer_count_n4;
  reg [COEF_W-1:0] noise_scale_n5;
  reg no_layer_n5;
  wire [COEF_W-1:0] noise_scale;
  /* verilator lint_off UNUSEDSIGNAL */
  // An empty mask wraps the index, and its scale is never used
  wire [LAYER_W:0] count_minus_one = layer_count_n4 - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  esm_chest_noise_k u_noise_k (
      .index({occ_comb4, count_minus_one[LAYER_W-1:0]}),
      .scale(noise_scale)
  );

  always @(posedge clk) begin
    layer_count_n4 <= popcount16(rec_mask_q[noise_half_n3*NUM_LAYERS+:NUM_LAYERS]);
    noise_scale_n5 <= noise_scale;
    no_layer_n5 <= layer_count_n4 == {(LAYER_W + 1) {1'b0}};
  end

  // Scale by the pair and layer count
  reg noise_none_n6;

  always @(posedge clk) begin
    scaled_n6 <= energy_mant_n5 * noise_scale_n5;
    norm_shift_n6 <= norm_shift_n5;
    noise_none_n6 <= no_layer_n5 || counted_q == {ANT_PER_SLICE{1'b0}} ||
        energy_mant_n5 == {MANT_W{1'b0}};
  end

  // Record the noise of the PRB
  wire noise_half_n6 = noise_half_q[5];
  wire signed [EXP_W-1:0] time_gain = occ_two ? 8'sd2 : 8'sd1;

  always @(posedge clk) begin
    if (noise_valid_q[5]) begin
      rec_noise_zero_q[noise_half_n6] <= noise_none_n6;
      rec_noise_mant_q[noise_half_n6*MANT_W+:MANT_W] <= scaled_n6[COEF_W+:MANT_W];
      rec_noise_exp_q[noise_half_n6*EXP_W+:EXP_W] <= energy_max_q + {2'b00, norm_shift_n6} +
          time_gain;
    end
  end

  // ---------------------------------------------------------------------------
  // Output words
  // ---------------------------------------------------------------------------
  reg [OUT_START-1:0] out_start_q;
  reg [OUT_START-1:0] out_half_q;
  reg out_run_q;
  reg [2:0] out_word_q;
  reg out_buf_q;

  // Start the word sequencer three cycles ahead of word 0 on the port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_start_q <= {OUT_START{1'b0}};
      out_run_q   <= 1'b0;
      out_word_q  <= 3'd0;
      out_buf_q   <= 1'b0;
    end else if (reg_dp_clear) begin
      out_start_q <= {OUT_START{1'b0}};
      out_run_q   <= 1'b0;
      out_word_q  <= 3'd0;
    end else begin
      out_start_q <= {out_start_q[OUT_START-2:0], prb_start};
      if (out_start_q[OUT_START-3]) begin
        out_run_q  <= 1'b1;
        out_word_q <= 3'd0;
        out_buf_q  <= out_half_q[OUT_START-3];
      end else if (out_run_q) begin
        if (out_word_q == 3'd7) out_run_q <= 1'b0;
        out_word_q <= out_word_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    out_half_q <= {out_half_q[OUT_START-2:0], prb_slot[0]};
  end

  // Pick the sixteen smoothed values of the word and their shift to the PRB exponent
  wire [1:0] word_ant = out_word_q[2:1];
  wire [NUM_LAYERS*LAYER_BITS-1:0] out_buffer = out_buf_q ? hs_buf1_q : hs_buf0_q;
  wire signed [EXP_W-1:0] word_exp = rec_exp_q[out_buf_q*EXP_W+:EXP_W];
  wire signed [X_W-1:0] word_x = occ_x[word_ant];
  /* verilator lint_off UNUSEDSIGNAL */
  // The shift lies in 1 to 44, so its top bits are always zero
  wire signed [EXP_W-1:0] word_shift = word_exp - {{(EXP_W - X_W) {word_x[X_W-1]}}, word_x} +
      8'sd17;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2*LINK_LANES*HS_W-1:0] value_o1;
  reg [5:0] shift_o1;
  reg [2:0] out_word_o1;
  reg out_buf_o1;
  reg signed [WIDE_W-1:0] wide_o2[0:2*LINK_LANES-1];
  reg [2:0] out_word_o2;
  reg out_buf_o2;
  reg out_valid_o1;
  reg out_valid_o2;

  generate
    for (part = 0; part < 2 * LINK_LANES; part = part + 1) begin : g_pick
      localparam integer LAYER_INDEX = part / 2;
      localparam [2:0] LAYER_LOW = LAYER_INDEX[2:0];
      localparam integer COMP = part % 2;
      wire [LAYER_W-1:0] word_layer = {out_word_q[0], LAYER_LOW};

      always @(posedge clk) begin
        value_o1[part*HS_W+:HS_W] <= out_buffer[word_layer*LAYER_BITS+(word_ant*2+COMP)*HS_W+:HS_W];
        wide_o2[part] <= $signed({value_o1[part*HS_W+:HS_W], 16'd0}) >>> shift_o1;
      end
    end
  endgenerate

  always @(posedge clk) begin
    shift_o1 <= word_shift[5:0];
    out_word_o1 <= out_word_q;
    out_buf_o1 <= out_buf_q;
    out_word_o2 <= out_word_o1;
    out_buf_o2 <= out_buf_o1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_o1 <= 1'b0;
      out_valid_o2 <= 1'b0;
      out_valid <= 1'b0;
    end else if (reg_dp_clear) begin
      out_valid_o1 <= 1'b0;
      out_valid_o2 <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      out_valid_o1 <= out_run_q;
      out_valid_o2 <= out_valid_o1;
      out_valid <= out_valid_o2;
    end
  end

  // Round, saturate and apply the empty and ok rules
  wire prb_zero = !rec_ok_q[out_buf_o2] || rec_peak_empty_q[out_buf_o2];
  wire noise_zero = !rec_ok_q[out_buf_o2] || rec_noise_zero_q[out_buf_o2];
  integer lane_index;

  always @(posedge clk) begin
    for (lane_index = 0; lane_index < 2 * LINK_LANES; lane_index = lane_index + 1) begin
      out_word[lane_index*IQ_W+:IQ_W] <= prb_zero ? {IQ_W{1'b0}} :
          sat16((wide_o2[lane_index] + $signed({{(WIDE_W - 1) {1'b0}}, 1'b1})) >>> 1);
    end
    out_idx <= out_word_o2;
    out_exp <= prb_zero ? EXP_EMPTY : rec_exp_q[out_buf_o2*EXP_W+:EXP_W];
    out_tag <= rec_tag_q[out_buf_o2*TAG_W+:TAG_W];
    out_noise_mant <= noise_zero ? {MANT_W{1'b0}} : rec_noise_mant_q[out_buf_o2*MANT_W+:MANT_W];
    out_noise_exp <= noise_zero ? EXP_EMPTY : rec_noise_exp_q[out_buf_o2*EXP_W+:EXP_W];
    out_noise_cnt <= rec_ok_q[out_buf_o2] ?
        {2'b00, counted_q[0]} + {2'b00, counted_q[1]} + {2'b00, counted_q[2]} + {2'b00, counted_q[3]} :
        {NOISE_CNT_W{1'b0}};
  end

endmodule
