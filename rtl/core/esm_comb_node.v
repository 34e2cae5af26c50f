// Combining tree node

module esm_comb_node #(
    parameter integer COMPONENTS = 16,
    parameter integer MANT_WIDTH = 24,
    parameter integer IS_SIGNED = 1,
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

  localparam integer BUS_W = COMPONENTS * MANT_WIDTH;
  localparam integer SHIFT_W = 6;
  localparam [SHIFT_W-1:0] SHIFT_LIMIT = MANT_WIDTH[SHIFT_W-1:0];
  localparam signed [EXP_W-1:0] EXP_LOW = -8'sd128;
  localparam signed [EXP_W-1:0] EXP_HIGH = 8'sd127;

  input clk;
  input rst_n;
  input [BUS_W-1:0] a_mant;
  input signed [EXP_W-1:0] a_exp;
  input [BUS_W-1:0] b_mant;
  input signed [EXP_W-1:0] b_exp;
  output [BUS_W-1:0] sum_mant;
  output signed [EXP_W-1:0] sum_exp;

  reg [BUS_W-1:0] a_mant_s1;
  reg [BUS_W-1:0] b_mant_s1;
  reg [SHIFT_W-1:0] a_shift_s1;
  reg [SHIFT_W-1:0] b_shift_s1;
  reg signed [EXP_W-1:0] exp_s1;
  reg signed [EXP_W-1:0] exp_s2;
  reg [BUS_W-1:0] mant_s2;

  wire signed [EXP_W-1:0] max_exp = (a_exp > b_exp) ? a_exp : b_exp;
  wire signed [EXP_W+1:0] grown_exp = {{2{max_exp[EXP_W-1]}}, max_exp} + 10'sd1;
  wire signed [EXP_W+1:0] a_diff = grown_exp - {{2{a_exp[EXP_W-1]}}, a_exp};
  wire signed [EXP_W+1:0] b_diff = grown_exp - {{2{b_exp[EXP_W-1]}}, b_exp};
  wire both_empty = (a_exp == EXP_LOW) && (b_exp == EXP_LOW);

  // Limit shift counts at the mantissa width
  function [SHIFT_W-1:0] limit_shift;
    input signed [EXP_W+1:0] diff;
    begin
      if (diff >= $signed({4'd0, SHIFT_LIMIT})) limit_shift = SHIFT_LIMIT;
      else limit_shift = diff[SHIFT_W-1:0];
    end
  endfunction

  // Find the exponent and shift counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_s1 <= EXP_LOW;
      a_shift_s1 <= {SHIFT_W{1'b0}};
      b_shift_s1 <= {SHIFT_W{1'b0}};
    end else begin
      if (both_empty) exp_s1 <= EXP_LOW;
      else if (max_exp == EXP_HIGH) exp_s1 <= EXP_HIGH;
      else exp_s1 <= grown_exp[EXP_W-1:0];
      a_shift_s1 <= limit_shift(a_diff);
      b_shift_s1 <= limit_shift(b_diff);
    end
  end

  // Hold the mantissas
  always @(posedge clk) begin
    a_mant_s1 <= a_mant;
    b_mant_s1 <= b_mant;
  end

  // Align and add every component
  genvar c;
  generate
    for (c = 0; c < COMPONENTS; c = c + 1) begin : g_component
      wire [MANT_WIDTH-1:0] a_part = a_mant_s1[c*MANT_WIDTH+:MANT_WIDTH];
      wire [MANT_WIDTH-1:0] b_part = b_mant_s1[c*MANT_WIDTH+:MANT_WIDTH];
      wire [MANT_WIDTH-1:0] a_aligned;
      wire [MANT_WIDTH-1:0] b_aligned;
      if (IS_SIGNED != 0) begin : g_signed
        assign a_aligned = $signed(a_part) >>> a_shift_s1;
        assign b_aligned = $signed(b_part) >>> b_shift_s1;
      end else begin : g_unsigned
        assign a_aligned = a_part >> a_shift_s1;
        assign b_aligned = b_part >> b_shift_s1;
      end
      always @(posedge clk) begin
        mant_s2[c*MANT_WIDTH+:MANT_WIDTH] <= a_aligned + b_aligned;
      end
    end
  endgenerate

  // Pass the exponent on
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) exp_s2 <= EXP_LOW;
    else exp_s2 <= exp_s1;
  end

  assign sum_mant = mant_s2;
  assign sum_exp  = exp_s2;

endmodule
