// Estimator smoothing FIR, PRB peak and exponent

module esm_chest_fir (
    clk,
    tap_raw_s2,
    tap_coef_s2,
    occ_exp,
    rec_mask_q,
    half_at6,
    layer_at6,
    valid_at9,
    layer_at9,
    valid_at10,
    layer_at10,
    half_at10,
    hs_s7,
    rec_peak_empty_q,
    rec_exp_q
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RAW_W = 22;
  localparam integer RAW_ENTRY_W = ANT_PER_SLICE * 2 * RAW_W;
  localparam integer X_W = 6;
  localparam integer PROD_W = COEF_W + RAW_W;
  localparam integer ACC_W = PROD_W + 3;
  localparam integer HS_W = 28;
  localparam integer SMOOTH_FRAC = COEF_FRAC;
  localparam integer MAG_W = HS_W;
  localparam integer TOTAL_W = 44;
  localparam [LAYER_W-1:0] LAST_LAYER = 4'd15;

  input wire clk;

  // Raw estimates and coefficients of the seven taps
  input wire [SMOOTH_TAPS*RAW_ENTRY_W-1:0] tap_raw_s2;
  input wire [SMOOTH_TAPS*COEF_W-1:0] tap_coef_s2;

  // Occasion exponents and the layer masks of the two PRB parities
  input wire [ANT_PER_SLICE*X_W-1:0] occ_exp;
  input wire [2*NUM_LAYERS-1:0] rec_mask_q;

  // Control pipeline stages
  input wire half_at6;
  input wire [LAYER_W-1:0] layer_at6;
  input wire valid_at9;
  input wire [LAYER_W-1:0] layer_at9;
  input wire valid_at10;
  input wire [LAYER_W-1:0] layer_at10;
  input wire half_at10;

  // Smoothed values and PRB exponents
  output wire [ANT_PER_SLICE*2*HS_W-1:0] hs_s7;
  output reg [1:0] rec_peak_empty_q;
  output reg [2*EXP_W-1:0] rec_exp_q;

  genvar ant;
  genvar tap;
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

  // Taps of the allocation
  wire [RAW_ENTRY_W-1:0] tap_raw[0:SMOOTH_TAPS-1];
  wire signed [COEF_W-1:0] tap_coef[0:SMOOTH_TAPS-1];

  generate
    for (tap = 0; tap < SMOOTH_TAPS; tap = tap + 1) begin : g_tap
      assign tap_raw[tap]  = tap_raw_s2[tap*RAW_ENTRY_W+:RAW_ENTRY_W];
      assign tap_coef[tap] = tap_coef_s2[tap*COEF_W+:COEF_W];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // FIR per antenna and component
  // ---------------------------------------------------------------------------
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
      wire centre_in = rec_mask_q[{half_at6, layer_at6}];
      integer index;

      // Multiply every tap
      always @(posedge clk) begin
        for (index = 0; index < SMOOTH_TAPS; index = index + 1) begin
          prod_s3[index] <= tap_coef[index] * $signed(tap_raw[index][part*RAW_W+:RAW_W]);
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
  // PRB peak and exponent
  // ---------------------------------------------------------------------------
  // The bit length of the largest magnitude is that of the OR of all magnitudes
  reg [MAG_W-1:0] peak_q;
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

endmodule
