// Detection solver stage

module esm_det_stage #(
    parameter integer PIVOT  = 0,
    parameter integer MODE   = 0,
    parameter integer SIDE_W = 8
) (
    clk,
    rst_n,
    clear,
    in_valid,
    in_side,
    in_vec,
    coef,
    shift,
    out_valid,
    out_side,
    out_vec
);

  localparam integer ELEMENTS = 16;
  localparam integer VAL_W = 32;
  localparam integer ELEM_W = 2 * VAL_W;
  localparam integer VEC_W = ELEMENTS * ELEM_W;
  localparam integer COEF_HALF_W = 25;
  localparam integer COEF_W = 2 * COEF_HALF_W;
  localparam integer SHIFT_W = 6;
  localparam integer PRODUCT_W = VAL_W + COEF_HALF_W + 1;
  localparam integer QUOTIENT_W = 35;
  localparam integer DELAY = 4;

  // Modes
  localparam integer MODE_FORWARD = 0;
  localparam integer MODE_BACK = 1;
  localparam integer MODE_SCALE = 2;

  input clk;
  input rst_n;
  input clear;
  input in_valid;
  input [SIDE_W-1:0] in_side;
  input [VEC_W-1:0] in_vec;
  input [ELEMENTS*COEF_W-1:0] coef;
  input [ELEMENTS*SHIFT_W-1:0] shift;
  output out_valid;
  output [SIDE_W-1:0] out_side;
  output [VEC_W-1:0] out_vec;

  reg valid_q[1:DELAY+1];
  reg [SIDE_W-1:0] side_q[1:DELAY+1];
  reg [VEC_W-1:0] vec_q[1:DELAY];
  reg [ELEMENTS*SHIFT_W-1:0] shift_q[1:DELAY-1];
  reg [VEC_W-1:0] result_q;

  // Saturation limits
  localparam [PRODUCT_W:0] QUOTIENT_MAX = {
    {(PRODUCT_W - QUOTIENT_W + 2) {1'b0}}, {(QUOTIENT_W - 1) {1'b1}}
  };
  localparam [QUOTIENT_W:0] VALUE_MAX = {{(QUOTIENT_W - VAL_W + 2) {1'b0}}, {(VAL_W - 1) {1'b1}}};

  // Saturate a quotient to its register width
  function signed [QUOTIENT_W-1:0] sat_quotient;
    input signed [PRODUCT_W:0] value;
    begin
      if (value > $signed(QUOTIENT_MAX)) sat_quotient = {1'b0, {(QUOTIENT_W - 1) {1'b1}}};
      else if (value < $signed(~QUOTIENT_MAX)) sat_quotient = {1'b1, {(QUOTIENT_W - 1) {1'b0}}};
      else sat_quotient = value[QUOTIENT_W-1:0];
    end
  endfunction

  // Divide by 2^(s-1), or double for s = 0, so that one adder rounds later
  function signed [QUOTIENT_W-1:0] pre_shift;
    input signed [PRODUCT_W-1:0] product;
    input [SHIFT_W-1:0] amount;
    reg signed [PRODUCT_W:0] wide;
    begin
      wide = {product[PRODUCT_W-1], product};
      if (amount == {SHIFT_W{1'b0}}) pre_shift = sat_quotient(wide <<< 1);
      else pre_shift = sat_quotient(wide >>> (amount - 1'b1));
    end
  endfunction

  // Saturate to the element width
  function signed [VAL_W-1:0] sat_value;
    input signed [QUOTIENT_W:0] value;
    begin
      if (value > $signed(VALUE_MAX)) sat_value = {1'b0, {(VAL_W - 1) {1'b1}}};
      else if (value < $signed(~VALUE_MAX)) sat_value = {1'b1, {(VAL_W - 1) {1'b0}}};
      else sat_value = value[VAL_W-1:0];
    end
  endfunction

  // Delay the control, the vector and the shifts
  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= DELAY + 1; stage = stage + 1) valid_q[stage] <= 1'b0;
    end else if (clear) begin
      for (stage = 1; stage <= DELAY + 1; stage = stage + 1) valid_q[stage] <= 1'b0;
    end else begin
      valid_q[1] <= in_valid;
      for (stage = 2; stage <= DELAY + 1; stage = stage + 1) valid_q[stage] <= valid_q[stage-1];
    end
  end

  always @(posedge clk) begin
    side_q[1]  <= in_side;
    vec_q[1]   <= in_vec;
    shift_q[1] <= shift;
    for (stage = 2; stage <= DELAY + 1; stage = stage + 1) side_q[stage] <= side_q[stage-1];
    for (stage = 2; stage <= DELAY; stage = stage + 1) vec_q[stage] <= vec_q[stage-1];
    for (stage = 2; stage <= DELAY - 1; stage = stage + 1) shift_q[stage] <= shift_q[stage-1];
  end

  // Update every row of the stage
  genvar row;
  generate
    for (row = 0; row < ELEMENTS; row = row + 1) begin : g_row
      localparam integer ACTIVE = (MODE == MODE_FORWARD) ? ((row > PIVOT) ? 1 : 0) :
          (MODE == MODE_BACK) ? ((row < PIVOT) ? 1 : 0) : 1;
      localparam integer SOURCE = (MODE == MODE_SCALE) ? row : PIVOT;

      if (ACTIVE != 0) begin : g_update
        wire product_valid;
        wire signed [PRODUCT_W-1:0] product_re;
        wire signed [PRODUCT_W-1:0] product_im;
        reg signed [QUOTIENT_W-1:0] quotient_re_s4;
        reg signed [QUOTIENT_W-1:0] quotient_im_s4;
        wire [SHIFT_W-1:0] row_shift = shift_q[DELAY-1][row*SHIFT_W+:SHIFT_W];
        wire signed [QUOTIENT_W:0] half_re = {
          {2{quotient_re_s4[QUOTIENT_W-1]}}, quotient_re_s4[QUOTIENT_W-1:1]
        };
        wire signed [QUOTIENT_W:0] half_im = {
          {2{quotient_im_s4[QUOTIENT_W-1]}}, quotient_im_s4[QUOTIENT_W-1:1]
        };
        wire signed [QUOTIENT_W:0] next_re;
        wire signed [QUOTIENT_W:0] next_im;

        esm_cmul3 #(
            .A_WIDTH(VAL_W),
            .B_WIDTH(COEF_HALF_W)
        ) u_cmul (
            .clk(clk),
            .rst_n(rst_n),
            .in_valid(in_valid),
            .in_conj(MODE == MODE_BACK),
            .in_a_re(in_vec[SOURCE*ELEM_W+:VAL_W]),
            .in_a_im(in_vec[SOURCE*ELEM_W+VAL_W+:VAL_W]),
            .in_b_re(coef[row*COEF_W+:COEF_HALF_W]),
            .in_b_im(coef[row*COEF_W+COEF_HALF_W+:COEF_HALF_W]),
            .out_valid(product_valid),
            .out_re(product_re),
            .out_im(product_im)
        );

        // Shift the product towards the element LSB
        always @(posedge clk) begin
          quotient_re_s4 <= pre_shift(product_re, row_shift);
          quotient_im_s4 <= pre_shift(product_im, row_shift);
        end

        // Round in the carry of the final adder
        if (MODE == MODE_SCALE) begin : g_scale
          assign next_re = half_re + {{QUOTIENT_W{1'b0}}, quotient_re_s4[0]};
          assign next_im = half_im + {{QUOTIENT_W{1'b0}}, quotient_im_s4[0]};
        end else begin : g_subtract
          wire signed [VAL_W-1:0] base_re = vec_q[DELAY][row*ELEM_W+:VAL_W];
          wire signed [VAL_W-1:0] base_im = vec_q[DELAY][row*ELEM_W+VAL_W+:VAL_W];
          wire signed [QUOTIENT_W:0] base_re_wide = {
            {(QUOTIENT_W - VAL_W + 1) {base_re[VAL_W-1]}}, base_re
          };
          wire signed [QUOTIENT_W:0] base_im_wide = {
            {(QUOTIENT_W - VAL_W + 1) {base_im[VAL_W-1]}}, base_im
          };
          assign next_re = base_re_wide + ~half_re + {{QUOTIENT_W{1'b0}}, !quotient_re_s4[0]};
          assign next_im = base_im_wide + ~half_im + {{QUOTIENT_W{1'b0}}, !quotient_im_s4[0]};
        end

        always @(posedge clk) begin
          result_q[row*ELEM_W+:VAL_W] <= sat_value(next_re);
          result_q[row*ELEM_W+VAL_W+:VAL_W] <= sat_value(next_im);
        end

        /* verilator lint_off UNUSEDSIGNAL */
        // The stage keeps its own valid pipeline beside the multiplier's
        wire unused_valid = product_valid;
        /* verilator lint_on UNUSEDSIGNAL */
      end else begin : g_pass
        always @(posedge clk) begin
          result_q[row*ELEM_W+:ELEM_W] <= vec_q[DELAY][row*ELEM_W+:ELEM_W];
        end

        /* verilator lint_off UNUSEDSIGNAL */
        // Rows outside the stage need no coefficient
        wire [COEF_W+SHIFT_W-1:0] unused_coef = {
          coef[row*COEF_W+:COEF_W], shift_q[DELAY-1][row*SHIFT_W+:SHIFT_W]
        };
        /* verilator lint_on UNUSEDSIGNAL */
      end
    end
  endgenerate

  assign out_valid = valid_q[DELAY+1];
  assign out_side  = side_q[DELAY+1];
  assign out_vec   = result_q;

endmodule
