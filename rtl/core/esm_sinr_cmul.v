// SINR complex multiplier, four stages

module esm_sinr_cmul #(
    parameter A_WIDTH = 24,
    parameter B_WIDTH = 32
) (
    input clk,
    input signed [A_WIDTH-1:0] in_a_re,
    input signed [A_WIDTH-1:0] in_a_im,
    input signed [B_WIDTH-1:0] in_b_re,
    input signed [B_WIDTH-1:0] in_b_im,
    output signed [A_WIDTH+B_WIDTH:0] out_re,
    output signed [A_WIDTH+B_WIDTH:0] out_im
);

  localparam integer SLICE_W = 8;
  localparam integer SLICES = B_WIDTH / SLICE_W;
  localparam integer PART_W = A_WIDTH + SLICE_W + 1;
  localparam integer PRODUCT_W = A_WIDTH + B_WIDTH;
  localparam integer OUT_W = PRODUCT_W + 1;

  // Operands
  reg signed [A_WIDTH-1:0] a_re_s1;
  reg signed [A_WIDTH-1:0] a_im_s1;
  reg signed [B_WIDTH-1:0] b_re_s1;
  reg signed [B_WIDTH-1:0] b_im_s1;

  always @(posedge clk) begin
    a_re_s1 <= in_a_re;
    a_im_s1 <= in_a_im;
    b_re_s1 <= in_b_re;
    b_im_s1 <= in_b_im;
  end

  // Slice of b: unsigned below the top slice, signed at the top
  function signed [SLICE_W:0] b_slice;
    input [B_WIDTH-1:0] value;
    input integer index;
    begin
      if (index == SLICES - 1) begin
        b_slice = {value[B_WIDTH-1], value[B_WIDTH-1-:SLICE_W]};
      end else begin
        b_slice = {1'b0, value[index*SLICE_W+:SLICE_W]};
      end
    end
  endfunction

  // Parts of the four real products by 8-bit slices of b
  reg signed [PART_W-1:0] re_re_s2[0:SLICES-1];
  reg signed [PART_W-1:0] im_im_s2[0:SLICES-1];
  reg signed [PART_W-1:0] re_im_s2[0:SLICES-1];
  reg signed [PART_W-1:0] im_re_s2[0:SLICES-1];
  integer slice;

  always @(posedge clk) begin
    for (slice = 0; slice < SLICES; slice = slice + 1) begin
      re_re_s2[slice] <= a_re_s1 * b_slice(b_re_s1, slice);
      im_im_s2[slice] <= a_im_s1 * b_slice(b_im_s1, slice);
      re_im_s2[slice] <= a_re_s1 * b_slice(b_im_s1, slice);
      im_re_s2[slice] <= a_im_s1 * b_slice(b_re_s1, slice);
    end
  end

  // Join the parts of one product
  function signed [PRODUCT_W-1:0] join_parts;
    input signed [PART_W-1:0] part0;
    input signed [PART_W-1:0] part1;
    input signed [PART_W-1:0] part2;
    input signed [PART_W-1:0] part3;
    reg signed [PRODUCT_W-1:0] wide0;
    reg signed [PRODUCT_W-1:0] wide1;
    reg signed [PRODUCT_W-1:0] wide2;
    reg signed [PRODUCT_W-1:0] wide3;
    begin
      wide0 = {{(PRODUCT_W - PART_W) {part0[PART_W-1]}}, part0};
      wide1 = {{(PRODUCT_W - PART_W) {part1[PART_W-1]}}, part1};
      wide2 = {{(PRODUCT_W - PART_W) {part2[PART_W-1]}}, part2};
      wide3 = {{(PRODUCT_W - PART_W) {part3[PART_W-1]}}, part3};
      join_parts = wide0 + (wide1 <<< SLICE_W) + (wide2 <<< (2 * SLICE_W)) + (wide3 <<< (3 * SLICE_W));
    end
  endfunction

  // Real products
  reg signed [PRODUCT_W-1:0] re_re_s3;
  reg signed [PRODUCT_W-1:0] im_im_s3;
  reg signed [PRODUCT_W-1:0] re_im_s3;
  reg signed [PRODUCT_W-1:0] im_re_s3;

  always @(posedge clk) begin
    re_re_s3 <= join_parts(re_re_s2[0], re_re_s2[1], re_re_s2[2], re_re_s2[3]);
    im_im_s3 <= join_parts(im_im_s2[0], im_im_s2[1], im_im_s2[2], im_im_s2[3]);
    re_im_s3 <= join_parts(re_im_s2[0], re_im_s2[1], re_im_s2[2], re_im_s2[3]);
    im_re_s3 <= join_parts(im_re_s2[0], im_re_s2[1], im_re_s2[2], im_re_s2[3]);
  end

  // Cross terms
  reg signed [OUT_W-1:0] re_s4;
  reg signed [OUT_W-1:0] im_s4;

  always @(posedge clk) begin
    re_s4 <= {re_re_s3[PRODUCT_W-1], re_re_s3} - {im_im_s3[PRODUCT_W-1], im_im_s3};
    im_s4 <= {im_re_s3[PRODUCT_W-1], im_re_s3} + {re_im_s3[PRODUCT_W-1], re_im_s3};
  end

  assign out_re = re_s4;
  assign out_im = im_s4;

endmodule
