// LDL^H engine complex multiplier

module esm_ldl_cmul (
    clk,
    in_conj,
    in_a_re,
    in_a_im,
    in_b_re,
    in_b_im,
    out_re,
    out_im
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_factor.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Operands: a normalized entry or W value, and an L entry or reciprocal
  localparam integer A_W = LDL_ENTRY_W;
  localparam integer B_W = FAC_DINV_MANT_W + 1;
  localparam integer OUT_W = A_W + B_W + 1;

  input wire clk;
  input wire in_conj;
  input signed [A_W-1:0] in_a_re;
  input signed [A_W-1:0] in_a_im;
  input signed [B_W-1:0] in_b_re;
  input signed [B_W-1:0] in_b_im;
  output signed [OUT_W-1:0] out_re;
  output signed [OUT_W-1:0] out_im;

  localparam integer HALF_W = OUT_W / 2;
  localparam integer A_LOW_W = 13;
  localparam integer B_SLICE_W = 8;
  localparam integer PART_W = 22;
  localparam integer PARTS = 6;
  localparam integer ROWS = 2 * PARTS + 1;
  localparam [OUT_W-1:0] NEGATE_FIX = {{(OUT_W - 8) {1'b0}}, PARTS[7:0]};

  // Weight of each part, the a half plus the b slice
  function integer part_shift;
    input integer index;
    begin
      part_shift = (index / 3) * A_LOW_W + (index % 3) * B_SLICE_W;
    end
  endfunction

  // Place the parts of a product at their weights, inverted when it is subtracted
  function [PARTS*OUT_W-1:0] part_rows;
    input [PARTS*PART_W-1:0] parts;
    input negate;
    reg [OUT_W-1:0] row;
    integer index;
    begin
      for (index = 0; index < PARTS; index = index + 1) begin
        row = {{(OUT_W - PART_W) {parts[index*PART_W+PART_W-1]}}, parts[index*PART_W+:PART_W]};
        part_rows[index*OUT_W+:OUT_W] = (row << part_shift(index)) ^ {OUT_W{negate}};
      end
    end
  endfunction

  // Reduce three rows to two with full adders, modulo 2^OUT_W
  function [2*OUT_W-1:0] compress;
    input [OUT_W-1:0] x;
    input [OUT_W-1:0] y;
    input [OUT_W-1:0] z;
    begin
      compress = {((x & y) | (x & z) | (y & z)) << 1, x ^ y ^ z};
    end
  endfunction

  // Reduce the thirteen rows of one component to a sum and a carry row
  function [2*OUT_W-1:0] reduce_rows;
    input [ROWS*OUT_W-1:0] rows;
    reg [9*OUT_W-1:0] level1;
    reg [6*OUT_W-1:0] level2;
    reg [4*OUT_W-1:0] level3;
    reg [3*OUT_W-1:0] level4;
    integer group;
    begin
      for (group = 0; group < 4; group = group + 1) begin
        level1[2*group*OUT_W+:2*OUT_W] = compress(
            rows[3*group*OUT_W+:OUT_W],
            rows[(3*group+1)*OUT_W+:OUT_W],
            rows[(3*group+2)*OUT_W+:OUT_W]
        );
      end
      level1[8*OUT_W+:OUT_W] = rows[12*OUT_W+:OUT_W];
      for (group = 0; group < 3; group = group + 1) begin
        level2[2*group*OUT_W+:2*OUT_W] = compress(
            level1[3*group*OUT_W+:OUT_W],
            level1[(3*group+1)*OUT_W+:OUT_W],
            level1[(3*group+2)*OUT_W+:OUT_W]
        );
      end
      for (group = 0; group < 2; group = group + 1) begin
        level3[2*group*OUT_W+:2*OUT_W] = compress(
            level2[3*group*OUT_W+:OUT_W],
            level2[(3*group+1)*OUT_W+:OUT_W],
            level2[(3*group+2)*OUT_W+:OUT_W]
        );
      end
      level4[0+:2*OUT_W] = compress(level3[0+:OUT_W], level3[OUT_W+:OUT_W], level3[2*OUT_W+:OUT_W]);
      level4[2*OUT_W+:OUT_W] = level3[3*OUT_W+:OUT_W];
      reduce_rows = compress(level4[0+:OUT_W], level4[OUT_W+:OUT_W], level4[2*OUT_W+:OUT_W]);
    end
  endfunction

  // Register the operands, a copy for each part
  // A real product is formed as six parts, the low and the high 13 bits of
  // a times the two low bytes and the high nine bits of b. Each part has its
  // own operand registers, kept apart from their equal copies, so that an
  // operand bit drives one small multiplier.
  reg conj_s1;
  (* keep *) reg conj_re_s2;
  (* keep *) reg conj_im_s2;
  wire [4*PARTS*PART_W-1:0] parts_s2;
  genvar product;
  genvar part;

  always @(posedge clk) begin
    conj_s1 <= in_conj;
    conj_re_s2 <= conj_s1;
    conj_im_s2 <= conj_s1;
  end

  generate
    for (product = 0; product < 4; product = product + 1) begin : g_product
      // Products: re x re, im x im, re x im, im x re
      wire [A_W-1:0] a_word = (product == 0 || product == 2) ? in_a_re : in_a_im;
      wire [B_W-1:0] b_word = (product == 0 || product == 3) ? in_b_re : in_b_im;

      for (part = 0; part < PARTS; part = part + 1) begin : g_part
        localparam integer A_HIGH = part / 3;
        localparam integer B_SLICE = part % 3;
        // The low half of a and the low bytes of b are unsigned, and take a
        // zero sign bit after their registers
        localparam integer B_REG_W = (B_SLICE == 2) ? B_SLICE_W + 1 : B_SLICE_W;
        wire [A_LOW_W-1:0] a_half = (A_HIGH == 1) ? a_word[A_W-1:A_LOW_W] : a_word[A_LOW_W-1:0];
        wire [B_REG_W-1:0] b_slice = b_word[B_SLICE*B_SLICE_W+:B_REG_W];
        (* keep *) reg [A_LOW_W-1:0] a_half_s1;
        (* keep *) reg [B_REG_W-1:0] b_slice_s1;
        wire signed [A_LOW_W:0] a_operand = {(A_HIGH == 1) && a_half_s1[A_LOW_W-1], a_half_s1};
        wire signed [B_SLICE_W:0] b_operand;
        reg signed [PART_W-1:0] part_s2;

        if (B_SLICE == 2) begin : g_signed_slice
          assign b_operand = b_slice_s1;
        end else begin : g_unsigned_slice
          assign b_operand = {1'b0, b_slice_s1};
        end

        // Multiply the part
        always @(posedge clk) begin
          a_half_s1  <= a_half;
          b_slice_s1 <= b_slice;
          part_s2    <= a_operand * b_operand;
        end

        assign parts_s2[(product*PARTS+part)*PART_W+:PART_W] = part_s2;
      end
    end
  endgenerate

  wire [PARTS*PART_W-1:0] re_re_s2 = parts_s2[0*PARTS*PART_W+:PARTS*PART_W];
  wire [PARTS*PART_W-1:0] im_im_s2 = parts_s2[1*PARTS*PART_W+:PARTS*PART_W];
  wire [PARTS*PART_W-1:0] re_im_s2 = parts_s2[2*PARTS*PART_W+:PARTS*PART_W];
  wire [PARTS*PART_W-1:0] im_re_s2 = parts_s2[3*PARTS*PART_W+:PARTS*PART_W];

  // Reduce each component to two rows
  // The real part subtracts im x im unless conjugated, the imaginary part
  // subtracts re x im when conjugated. An inverted row needs a one added.
  wire [OUT_W-1:0] re_fix = conj_re_s2 ? {OUT_W{1'b0}} : NEGATE_FIX;
  wire [OUT_W-1:0] im_fix = conj_im_s2 ? NEGATE_FIX : {OUT_W{1'b0}};
  wire [ROWS*OUT_W-1:0] re_rows = {
    re_fix, part_rows(im_im_s2, !conj_re_s2), part_rows(re_re_s2, 1'b0)
  };
  wire [ROWS*OUT_W-1:0] im_rows = {
    im_fix, part_rows(re_im_s2, conj_im_s2), part_rows(im_re_s2, 1'b0)
  };
  reg [2*OUT_W-1:0] re_pair_s3;
  reg [2*OUT_W-1:0] im_pair_s3;

  always @(posedge clk) begin
    re_pair_s3 <= reduce_rows(re_rows);
    im_pair_s3 <= reduce_rows(im_rows);
  end

  // Add the low halves of the two rows
  reg [HALF_W:0] re_low_s4;
  reg [HALF_W:0] im_low_s4;
  reg [2*HALF_W-1:0] re_high_s4;
  reg [2*HALF_W-1:0] im_high_s4;

  always @(posedge clk) begin
    re_low_s4  <= {1'b0, re_pair_s3[0+:HALF_W]} + {1'b0, re_pair_s3[OUT_W+:HALF_W]};
    im_low_s4  <= {1'b0, im_pair_s3[0+:HALF_W]} + {1'b0, im_pair_s3[OUT_W+:HALF_W]};
    re_high_s4 <= {re_pair_s3[OUT_W+HALF_W+:HALF_W], re_pair_s3[HALF_W+:HALF_W]};
    im_high_s4 <= {im_pair_s3[OUT_W+HALF_W+:HALF_W], im_pair_s3[HALF_W+:HALF_W]};
  end

  // Add the high halves with the carry of the low halves
  reg [OUT_W-1:0] re_s5;
  reg [OUT_W-1:0] im_s5;

  always @(posedge clk) begin
    re_s5 <= {
      re_high_s4[0+:HALF_W] + re_high_s4[HALF_W+:HALF_W] + {{(HALF_W - 1) {1'b0}}, re_low_s4[HALF_W]},
      re_low_s4[HALF_W-1:0]
    };
    im_s5 <= {
      im_high_s4[0+:HALF_W] + im_high_s4[HALF_W+:HALF_W] + {{(HALF_W - 1) {1'b0}}, im_low_s4[HALF_W]},
      im_low_s4[HALF_W-1:0]
    };
  end

  assign out_re = re_s5;
  assign out_im = im_s5;

endmodule
