// Complex multiplier, two stages

module esm_cmul2 #(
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

  reg valid_s1;
  reg valid_s2;
  reg conj_s1;
  reg signed [PRODUCT_WIDTH-1:0] re_re_s1;
  reg signed [PRODUCT_WIDTH-1:0] im_im_s1;
  reg signed [PRODUCT_WIDTH-1:0] re_im_s1;
  reg signed [PRODUCT_WIDTH-1:0] im_re_s1;
  reg signed [OUT_WIDTH-1:0] re_s2;
  reg signed [OUT_WIDTH-1:0] im_s2;

  wire signed [PRODUCT_WIDTH-1:0] a_re_wide = {{B_WIDTH{in_a_re[A_WIDTH-1]}}, in_a_re};
  wire signed [PRODUCT_WIDTH-1:0] a_im_wide = {{B_WIDTH{in_a_im[A_WIDTH-1]}}, in_a_im};
  wire signed [PRODUCT_WIDTH-1:0] b_re_wide = {{A_WIDTH{in_b_re[B_WIDTH-1]}}, in_b_re};
  wire signed [PRODUCT_WIDTH-1:0] b_im_wide = {{A_WIDTH{in_b_im[B_WIDTH-1]}}, in_b_im};

  wire signed [OUT_WIDTH-1:0] re_re_wide = {re_re_s1[PRODUCT_WIDTH-1], re_re_s1};
  wire signed [OUT_WIDTH-1:0] im_im_wide = {im_im_s1[PRODUCT_WIDTH-1], im_im_s1};
  wire signed [OUT_WIDTH-1:0] re_im_wide = {re_im_s1[PRODUCT_WIDTH-1], re_im_s1};
  wire signed [OUT_WIDTH-1:0] im_re_wide = {im_re_s1[PRODUCT_WIDTH-1], im_re_s1};

  // Track valid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
    end
  end

  // Register the four products
  always @(posedge clk) begin
    re_re_s1 <= a_re_wide * b_re_wide;
    im_im_s1 <= a_im_wide * b_im_wide;
    re_im_s1 <= a_re_wide * b_im_wide;
    im_re_s1 <= a_im_wide * b_re_wide;
    conj_s1  <= in_conj;
  end

  // Add or subtract the cross terms
  always @(posedge clk) begin
    if (conj_s1) begin
      re_s2 <= re_re_wide + im_im_wide;
      im_s2 <= im_re_wide - re_im_wide;
    end else begin
      re_s2 <= re_re_wide - im_im_wide;
      im_s2 <= im_re_wide + re_im_wide;
    end
  end

  assign out_valid = valid_s2;
  assign out_re = re_s2;
  assign out_im = im_s2;

endmodule
