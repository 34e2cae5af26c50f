// Estimator noise residual and noise partial

module esm_chest_noise (
    clk,
    rst_n,
    reg_dp_clear,
    pair_wen,
    pair_waddr,
    pair_wdata,
    run_slot_q,
    valid_at6,
    layer_at6,
    hs_s7,
    rec_mask_q,
    half_at12,
    valid_at12,
    layer_at12,
    valid_at13,
    layer_at13,
    half_at13,
    occ_comb4,
    occ_two,
    occ_exp,
    occ_ant_mask,
    counted_q,
    rec_noise_zero_q,
    rec_noise_mant_q,
    rec_noise_exp_q
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS = 8;
  localparam integer PAIR_W = 21;
  localparam integer PAIRS = 3;
  localparam integer PAIR_ENTRY_W = ANT_PER_SLICE * PAIRS * 2 * PAIR_W;
  localparam integer X_W = 6;
  localparam integer HS_W = 28;
  localparam integer DIFF_W = HS_W + 1;
  localparam integer RES_W = 18;
  localparam integer SQ_W = 2 * RES_W;
  localparam integer TERM_W = SQ_W + 2;
  localparam integer ENERGY_W = 42;
  localparam integer TOTAL_W = ENERGY_W + 2;
  localparam [5:0] MANT_BITS = 6'd24;
  localparam [LAYER_W-1:0] LAST_LAYER = 4'd15;

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;

  // Pair values from the despreader
  input wire pair_wen;
  input wire [6:0] pair_waddr;
  input wire [PAIR_ENTRY_W-1:0] pair_wdata;

  // PRB slot, control pipeline stages and the smoothed values
  input wire [2:0] run_slot_q;
  input wire valid_at6;
  input wire [LAYER_W-1:0] layer_at6;
  input wire [ANT_PER_SLICE*2*HS_W-1:0] hs_s7;
  input wire [2*NUM_LAYERS-1:0] rec_mask_q;
  input wire half_at12;
  input wire valid_at12;
  input wire [LAYER_W-1:0] layer_at12;
  input wire valid_at13;
  input wire [LAYER_W-1:0] layer_at13;
  input wire half_at13;

  // Occasion settings
  input wire occ_comb4;
  input wire occ_two;
  input wire [ANT_PER_SLICE*X_W-1:0] occ_exp;
  input wire [ANT_PER_SLICE-1:0] occ_ant_mask;

  // Counted antennas and the noise of the two PRB parities
  output reg [ANT_PER_SLICE-1:0] counted_q;
  output reg [1:0] rec_noise_zero_q;
  output reg [2*MANT_W-1:0] rec_noise_mant_q;
  output reg [2*EXP_W-1:0] rec_noise_exp_q;

  genvar ant;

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
  wire layer_counted_at12 = rec_mask_q[{half_at12, layer_at12}];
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
  wire energy_done = valid_at13 && layer_at13 == LAST_LAYER;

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
    noise_half_q <= {noise_half_q[NOISE_STAGES-2:0], half_at13};
  end

  // Exponent of each antenna's energy and the largest counted one
  wire signed [X_W-1:0] occ_x[0:ANT_PER_SLICE-1];
  wire signed [EXP_W-1:0] energy_exp[0:ANT_PER_SLICE-1];
  wire [ANT_PER_SLICE-1:0] counted = ~occ_ant_mask;
  wire signed [EXP_W-1:0] energy_max01;
  wire signed [EXP_W-1:0] energy_max23;
  wire signed [EXP_W-1:0] energy_max;
  wire signed [EXP_W-1:0] energy_floor = -8'sd128;
  reg signed [EXP_W-1:0] energy_max_q;
  reg [ANT_PER_SLICE*ESHIFT_W-1:0] energy_shift_q;

  generate
    for (ant = 0; ant < ANT_PER_SLICE; ant = ant + 1) begin : g_energy_exp
      /* verilator lint_off UNUSEDSIGNAL */
      // A counted antenna is at most 32 below the largest, so six bits hold its shift
      wire signed [EXP_W-1:0] energy_gap = energy_max - energy_exp[ant];
      /* verilator lint_on UNUSEDSIGNAL */
      assign occ_x[ant] = occ_exp[ant*X_W+:X_W];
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

endmodule
