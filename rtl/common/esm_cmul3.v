// Complex multiplier, three stages

module esm_cmul3 #(
    parameter A_WIDTH = 16,
    parameter B_WIDTH = 16
) (
    input clk,
    input rst_n,
    input in_valid,
    input in_conj,
    input signed [A_WIDTH-1:0] in_a_re,
    input signed [A_WIDTH-1:0] in_a_im,
    input signed [B_WIDTH-1:0] in_b_re,
    input signed [B_WIDTH-1:0] in_b_im,
    output out_valid,
    output signed [A_WIDTH+B_WIDTH:0] out_re,
    output signed [A_WIDTH+B_WIDTH:0] out_im
);

  localparam PRODUCT_WIDTH = A_WIDTH + B_WIDTH;
  localparam OUT_WIDTH = PRODUCT_WIDTH + 1;
  localparam LOW_WIDTH = B_WIDTH / 2;
  localparam HIGH_WIDTH = B_WIDTH - LOW_WIDTH;
  localparam LOW_PRODUCT_WIDTH = A_WIDTH + LOW_WIDTH + 1;
  localparam HIGH_PRODUCT_WIDTH = A_WIDTH + HIGH_WIDTH;

  reg valid_s1;
  reg valid_s2;
  reg valid_s3;
  reg conj_s1;
  reg conj_s2;
  reg signed [A_WIDTH-1:0] a_re_s1;
  reg signed [A_WIDTH-1:0] a_im_s1;
  reg signed [B_WIDTH-1:0] b_re_s1;
  reg signed [B_WIDTH-1:0] b_im_s1;
  reg signed [LOW_PRODUCT_WIDTH-1:0] re_re_low_s2;
  reg signed [LOW_PRODUCT_WIDTH-1:0] im_im_low_s2;
  reg signed [LOW_PRODUCT_WIDTH-1:0] re_im_low_s2;
  reg signed [LOW_PRODUCT_WIDTH-1:0] im_re_low_s2;
  reg signed [HIGH_PRODUCT_WIDTH-1:0] re_re_high_s2;
  reg signed [HIGH_PRODUCT_WIDTH-1:0] im_im_high_s2;
  reg signed [HIGH_PRODUCT_WIDTH-1:0] re_im_high_s2;
  reg signed [HIGH_PRODUCT_WIDTH-1:0] im_re_high_s2;
  reg signed [OUT_WIDTH-1:0] re_s3;
  reg signed [OUT_WIDTH-1:0] im_s3;

  // Split each coefficient into an unsigned low half and a signed high half
  wire signed [LOW_WIDTH:0] b_re_low = {1'b0, b_re_s1[LOW_WIDTH-1:0]};
  wire signed [LOW_WIDTH:0] b_im_low = {1'b0, b_im_s1[LOW_WIDTH-1:0]};
  wire signed [HIGH_WIDTH-1:0] b_re_high = b_re_s1[B_WIDTH-1:LOW_WIDTH];
  wire signed [HIGH_WIDTH-1:0] b_im_high = b_im_s1[B_WIDTH-1:LOW_WIDTH];

  // Rebuild each product from its halves, as part of the final sum
  function signed [OUT_WIDTH-1:0] join_halves;
    input signed [HIGH_PRODUCT_WIDTH-1:0] high;
    input signed [LOW_PRODUCT_WIDTH-1:0] low;
    reg signed [OUT_WIDTH-1:0] high_wide;
    reg signed [OUT_WIDTH-1:0] low_wide;
    begin
      high_wide = {{(OUT_WIDTH - HIGH_PRODUCT_WIDTH) {high[HIGH_PRODUCT_WIDTH-1]}}, high};
      low_wide = {{(OUT_WIDTH - LOW_PRODUCT_WIDTH) {low[LOW_PRODUCT_WIDTH-1]}}, low};
      join_halves = (high_wide <<< LOW_WIDTH) + low_wide;
    end
  endfunction

  wire signed [OUT_WIDTH-1:0] re_re_s2 = join_halves(re_re_high_s2, re_re_low_s2);
  wire signed [OUT_WIDTH-1:0] im_im_s2 = join_halves(im_im_high_s2, im_im_low_s2);
  wire signed [OUT_WIDTH-1:0] re_im_s2 = join_halves(re_im_high_s2, re_im_low_s2);
  wire signed [OUT_WIDTH-1:0] im_re_s2 = join_halves(im_re_high_s2, im_re_low_s2);

  // Track valid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  // Register the operands
  always @(posedge clk) begin
    a_re_s1 <= in_a_re;
    a_im_s1 <= in_a_im;
    b_re_s1 <= in_b_re;
    b_im_s1 <= in_b_im;
    conj_s1 <= in_conj;
  end

  // Register the eight half products, so that the final carry chain of each product moves to
  // the sum stage
  always @(posedge clk) begin
    re_re_low_s2  <= a_re_s1 * b_re_low;
    im_im_low_s2  <= a_im_s1 * b_im_low;
    re_im_low_s2  <= a_re_s1 * b_im_low;
    im_re_low_s2  <= a_im_s1 * b_re_low;
    re_re_high_s2 <= a_re_s1 * b_re_high;
    im_im_high_s2 <= a_im_s1 * b_im_high;
    re_im_high_s2 <= a_re_s1 * b_im_high;
    im_re_high_s2 <= a_im_s1 * b_re_high;
    conj_s2       <= conj_s1;
  end

  // Add or subtract the cross terms
  always @(posedge clk) begin
    if (conj_s2) begin
      re_s3 <= re_re_s2 + im_im_s2;
      im_s3 <= im_re_s2 - re_im_s2;
    end else begin
      re_s3 <= re_re_s2 - im_im_s2;
      im_s3 <= im_re_s2 + re_im_s2;
    end
  end

  assign out_valid = valid_s3;
  assign out_re = re_s3;
  assign out_im = im_s3;

endmodule
