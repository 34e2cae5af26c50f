// Combining tree node

module esm_comb_node #(
    parameter integer COMPONENTS = 16,
    parameter integer MANT_WIDTH = 24,
    parameter integer IS_SIGNED = 1,
    parameter integer WIDEN = 1,
    parameter integer EXP_W = 8
) (
    clk,
    rst_n,
    a_mant,
    a_exp,
    b_mant,
    b_exp,
    sum_mant,
    sum_exp
);

  // WIDEN = 1: the sum grows by one bit, the smaller input is rounded to the
  // larger exponent. WIDEN = 0: the exponent grows by one, both inputs are
  // truncated to it. The exponents lead their mantissas by one cycle, at the
  // inputs and at the outputs, so the shift counts come from registers.
  localparam integer SUM_WIDTH = MANT_WIDTH + WIDEN;
  localparam integer EXT_WIDTH = MANT_WIDTH + 1;
  localparam integer IN_BUS_W = COMPONENTS * MANT_WIDTH;
  localparam integer SUM_BUS_W = COMPONENTS * SUM_WIDTH;
  localparam integer SHIFT_W = 5;
  localparam integer SHIFT_SPAN = 1 << SHIFT_W;
  localparam [SHIFT_W-1:0] SHIFT_LIMIT = EXT_WIDTH[SHIFT_W-1:0];
  localparam integer GROWTH = (WIDEN != 0) ? 0 : 1;
  localparam signed [EXP_W-1:0] EXP_LOW = -8'sd128;
  localparam signed [EXP_W-1:0] EXP_HIGH = 8'sd127;

  input clk;
  input rst_n;
  input [IN_BUS_W-1:0] a_mant;
  input signed [EXP_W-1:0] a_exp;
  input [IN_BUS_W-1:0] b_mant;
  input signed [EXP_W-1:0] b_exp;
  output [SUM_BUS_W-1:0] sum_mant;
  output signed [EXP_W-1:0] sum_exp;

  reg [SHIFT_W-1:0] a_shift_s0;
  reg [SHIFT_W-1:0] b_shift_s0;
  reg signed [EXP_W-1:0] exp_s0;
  reg signed [EXP_W-1:0] exp_s1;
  reg [SUM_BUS_W-1:0] a_term_s1;
  reg [SUM_BUS_W-1:0] b_term_s1;
  reg [COMPONENTS-1:0] round_s1;
  reg [SUM_BUS_W-1:0] mant_s2;

  wire signed [EXP_W:0] a_minus_b = {a_exp[EXP_W-1], a_exp} - {b_exp[EXP_W-1], b_exp};
  wire signed [EXP_W:0] b_minus_a = {b_exp[EXP_W-1], b_exp} - {a_exp[EXP_W-1], a_exp};
  wire signed [EXP_W-1:0] max_exp = a_minus_b[EXP_W] ? b_exp : a_exp;
  wire both_empty = (a_exp == EXP_LOW) && (b_exp == EXP_LOW);

  // Clamp a shift count at zero and one past the mantissa width
  function [SHIFT_W-1:0] limit_shift;
    input signed [EXP_W:0] diff;
    begin
      if (diff[EXP_W]) limit_shift = {SHIFT_W{1'b0}};
      else if (diff >= $signed({{(EXP_W + 1 - SHIFT_W) {1'b0}}, SHIFT_LIMIT}))
        limit_shift = SHIFT_LIMIT;
      else limit_shift = diff[SHIFT_W-1:0];
    end
  endfunction

  // Register shift counts and exponent while the mantissas are still one cycle away.
  // Only the input with the smaller exponent moves beyond the growth.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_shift_s0 <= {SHIFT_W{1'b0}};
      b_shift_s0 <= {SHIFT_W{1'b0}};
      exp_s0 <= EXP_LOW;
      exp_s1 <= EXP_LOW;
    end else begin
      a_shift_s0 <= limit_shift(b_minus_a);
      b_shift_s0 <= limit_shift(a_minus_b);
      if (WIDEN != 0) exp_s0 <= max_exp;
      else if (both_empty) exp_s0 <= EXP_LOW;
      else if (max_exp == EXP_HIGH) exp_s0 <= EXP_HIGH;
      else exp_s0 <= max_exp + 8'sd1;
      exp_s1 <= exp_s0;
    end
  end

  // Align every component
  genvar c;
  generate
    for (c = 0; c < COMPONENTS; c = c + 1) begin : g_component
      wire [MANT_WIDTH-1:0] a_part = a_mant[c*MANT_WIDTH+:MANT_WIDTH];
      wire [MANT_WIDTH-1:0] b_part = b_mant[c*MANT_WIDTH+:MANT_WIDTH];
      wire a_fill = (IS_SIGNED != 0) && a_part[MANT_WIDTH-1];
      wire b_fill = (IS_SIGNED != 0) && b_part[MANT_WIDTH-1];
      wire [EXT_WIDTH-1:0] a_ext = $signed({a_fill, a_part}) >>> GROWTH;
      wire [EXT_WIDTH-1:0] b_ext = $signed({b_fill, b_part}) >>> GROWTH;

      // The top bit is a sign copy when the exponent grows
      /* verilator lint_off UNUSEDSIGNAL */
      wire [EXT_WIDTH-1:0] a_aligned = $signed(a_ext) >>> a_shift_s0;
      wire [EXT_WIDTH-1:0] b_aligned = $signed(b_ext) >>> b_shift_s0;
      /* verilator lint_on UNUSEDSIGNAL */

      // Take the last bit shifted out, zero for no shift
      wire [SHIFT_SPAN-1:0] a_below = {{(SHIFT_SPAN - EXT_WIDTH - 1) {a_fill}}, a_ext, 1'b0};
      wire [SHIFT_SPAN-1:0] b_below = {{(SHIFT_SPAN - EXT_WIDTH - 1) {b_fill}}, b_ext, 1'b0};

      // At most one input is shifted, so one carry takes its round bit
      always @(posedge clk) begin
        a_term_s1[c*SUM_WIDTH+:SUM_WIDTH] <= a_aligned[SUM_WIDTH-1:0];
        b_term_s1[c*SUM_WIDTH+:SUM_WIDTH] <= b_aligned[SUM_WIDTH-1:0];
        round_s1[c] <= (WIDEN != 0) && (a_below[a_shift_s0] || b_below[b_shift_s0]);
      end

      // Add with the round bit as carry
      always @(posedge clk) begin
        mant_s2[c*SUM_WIDTH+:SUM_WIDTH] <= a_term_s1[c*SUM_WIDTH+:SUM_WIDTH]
            + b_term_s1[c*SUM_WIDTH+:SUM_WIDTH] + {{(SUM_WIDTH - 1) {1'b0}}, round_s1[c]};
      end
    end
  endgenerate

  assign sum_mant = mant_s2;
  assign sum_exp  = exp_s1;

endmodule
