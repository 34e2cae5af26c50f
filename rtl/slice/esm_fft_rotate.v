// FFT twiddle rotation

module esm_fft_rotate #(
    parameter WIDTH = 18
) (
    input clk,
    input rst_n,
    input clear,
    input in_valid,
    input in_first,
    input [1:0] in_size,
    input [11:0] in_exp,
    input signed [WIDTH-1:0] in_re,
    input signed [WIDTH-1:0] in_im,
    output out_valid,
    output out_first,
    output [1:0] out_size,
    output signed [WIDTH-1:0] out_re,
    output signed [WIDTH-1:0] out_im
);

  localparam integer TW_W = 18;
  localparam integer TW_FRAC = 16;
  localparam integer PROD_W = WIDTH + TW_W + 1;
  localparam integer LAT = 7;
  localparam integer SIDE_W = 4;

  reg [SIDE_W-1:0] side_q[1:LAT];
  reg [9:0] index_s1;
  reg [2:0] octant_s1;
  reg [2:0] octant_s2;
  reg signed [WIDTH-1:0] re_s1;
  reg signed [WIDTH-1:0] im_s1;
  reg signed [WIDTH-1:0] re_s2;
  reg signed [WIDTH-1:0] im_s2;
  reg signed [WIDTH-1:0] re_s3;
  reg signed [WIDTH-1:0] im_s3;
  reg [TW_W-1:0] cos_s2;
  reg [TW_W-1:0] sin_s2;
  reg signed [TW_W-1:0] tw_re_s3;
  reg signed [TW_W-1:0] tw_im_s3;
  reg signed [WIDTH-1:0] re_s7;
  reg signed [WIDTH-1:0] im_s7;

  wire [TW_W-1:0] rom_cos;
  wire [TW_W-1:0] rom_sin;
  wire [9:0] fold_index = {1'b0, in_exp[8:0]};
  wire product_valid;
  wire signed [PROD_W-1:0] product_re;
  wire signed [PROD_W-1:0] product_im;
  wire signed [PROD_W-1:0] half_lsb = {{(PROD_W - TW_FRAC) {1'b0}}, 1'b1, {(TW_FRAC - 1) {1'b0}}};
  // Only the bits below the bound are kept; the product never needs more
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] rounded_re = product_re + half_lsb;
  wire signed [PROD_W-1:0] rounded_im = product_im + half_lsb;
  /* verilator lint_on UNUSEDSIGNAL */

  integer stage;

  // Carry valid, first and size
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= LAT; stage = stage + 1) side_q[stage] <= {SIDE_W{1'b0}};
    end else if (clear) begin
      for (stage = 1; stage <= LAT; stage = stage + 1) side_q[stage] <= {SIDE_W{1'b0}};
    end else begin
      side_q[1] <= {in_size, in_first & in_valid, in_valid};
      for (stage = 2; stage <= LAT; stage = stage + 1) side_q[stage] <= side_q[stage-1];
    end
  end

  // Fold the angle into the first octant
  always @(posedge clk) begin
    octant_s1 <= in_exp[11:9];
    index_s1  <= in_exp[9] ? 10'd512 - fold_index : fold_index;
    re_s1     <= in_re;
    im_s1     <= in_im;
  end

  esm_twiddle_rom u_rom (
      .index(index_s1),
      .cos_value(rom_cos),
      .sin_value(rom_sin)
  );

  // Look up the octant values
  always @(posedge clk) begin
    cos_s2 <= rom_cos;
    sin_s2 <= rom_sin;
    octant_s2 <= octant_s1;
    re_s2 <= re_s1;
    im_s2 <= im_s1;
  end

  // Unfold to cos - j sin of the full angle
  always @(posedge clk) begin
    case (octant_s2)
      3'd0: begin
        tw_re_s3 <= cos_s2;
        tw_im_s3 <= -sin_s2;
      end
      3'd1: begin
        tw_re_s3 <= sin_s2;
        tw_im_s3 <= -cos_s2;
      end
      3'd2: begin
        tw_re_s3 <= -sin_s2;
        tw_im_s3 <= -cos_s2;
      end
      3'd3: begin
        tw_re_s3 <= -cos_s2;
        tw_im_s3 <= -sin_s2;
      end
      3'd4: begin
        tw_re_s3 <= -cos_s2;
        tw_im_s3 <= sin_s2;
      end
      3'd5: begin
        tw_re_s3 <= -sin_s2;
        tw_im_s3 <= cos_s2;
      end
      3'd6: begin
        tw_re_s3 <= sin_s2;
        tw_im_s3 <= cos_s2;
      end
      default: begin
        tw_re_s3 <= cos_s2;
        tw_im_s3 <= sin_s2;
      end
    endcase
    re_s3 <= re_s2;
    im_s3 <= im_s2;
  end

  esm_cmul3 #(
      .A_WIDTH(WIDTH),
      .B_WIDTH(TW_W)
  ) u_cmul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(side_q[3][0]),
      .in_conj(1'b0),
      .in_a_re(re_s3),
      .in_a_im(im_s3),
      .in_b_re(tw_re_s3),
      .in_b_im(tw_im_s3),
      .out_valid(product_valid),
      .out_re(product_re),
      .out_im(product_im)
  );

  // Round the product back to the data width
  always @(posedge clk) begin
    re_s7 <= rounded_re[TW_FRAC+:WIDTH];
    im_s7 <= rounded_im[TW_FRAC+:WIDTH];
  end

  assign out_valid = side_q[LAT][0];
  assign out_first = side_q[LAT][1];
  assign out_size = side_q[LAT][3:2];
  assign out_re = re_s7;
  assign out_im = im_s7;

  // The multiplier's own valid matches the carried one
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_product_valid = product_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
