// Detection solver stage

module esm_det_stage #(
    parameter integer PIVOT      = 0,
    parameter integer MODE       = 0,
    parameter integer SIDE_W     = 8,
    parameter integer SLOT_IDX_W = 4,
    parameter integer PASS       = 32'h0000ffff
) (
    clk,
    rst_n,
    clear,
    in_valid,
    in_side,
    in_vec,
    wr_en,
    wr_addr,
    wr_entries,
    out_valid,
    out_side,
    out_vec
);

  localparam integer ELEMENTS = 16;
  localparam integer VAL_W = 32;
  localparam integer ELEM_W = 2 * VAL_W;
  localparam integer VEC_W = ELEMENTS * ELEM_W;
  localparam integer MANT_W = 24;
  localparam integer SHIFT_W = 6;
  localparam integer ENTRY_W = 2 * MANT_W + SHIFT_W;
  localparam integer COEF_HALF_W = (MODE == 2) ? (MANT_W + 1) : MANT_W;
  localparam integer PRODUCT_W = VAL_W + COEF_HALF_W + 1;
  localparam integer QUOTIENT_W = 35;
  localparam integer SPLIT_W = 18;
  localparam integer UPPER_W = QUOTIENT_W + 1 - SPLIT_W;
  localparam integer ADDR_W = SLOT_IDX_W + 1;
  localparam integer DELAY = 8;
  localparam integer SLOT_DEPTH = 1 << ADDR_W;

  // Modes
  localparam integer MODE_FORWARD = 0;
  localparam integer MODE_BACK = 1;
  localparam integer MODE_SCALE = 2;

  // Rows of the stage, split over the two cycles of an RE
  localparam integer ROWS = (MODE == MODE_FORWARD) ? (ELEMENTS - 1 - PIVOT) :
      (MODE == MODE_BACK) ? PIVOT : ELEMENTS;
  localparam integer FIRST_ROW = (MODE == MODE_FORWARD) ? (PIVOT + 1) : 0;
  localparam integer MULTS = (ROWS + 1) / 2;
  localparam integer WORD_W = MULTS * ENTRY_W;

  input clk;
  input rst_n;
  input clear;
  input in_valid;
  input [SIDE_W-1:0] in_side;
  input [VEC_W-1:0] in_vec;
  input wr_en;
  input [ADDR_W-1:0] wr_addr;
  input [ELEMENTS*ENTRY_W-1:0] wr_entries;
  output out_valid;
  output [SIDE_W-1:0] out_side;
  output [VEC_W-1:0] out_vec;

  reg valid_q[1:DELAY];
  reg [SIDE_W-1:0] side_q[1:DELAY];
  // Rows that a step does not need read as zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VEC_W-1:0] vec_a;
  wire [VEC_W-1:0] vec_b;
  wire [VEC_W-1:0] vec_c;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VEC_W-1:0] result;
  reg [MULTS*SHIFT_W-1:0] shift_s1;
  reg [MULTS*SHIFT_W-1:0] shift_s2;
  reg [MULTS*SHIFT_W-1:0] shift_s3;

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

  // Delay the control
  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= DELAY; stage = stage + 1) valid_q[stage] <= 1'b0;
    end else if (clear) begin
      for (stage = 1; stage <= DELAY; stage = stage + 1) valid_q[stage] <= 1'b0;
    end else begin
      valid_q[1] <= in_valid;
      for (stage = 2; stage <= DELAY; stage = stage + 1) valid_q[stage] <= valid_q[stage-1];
    end
  end

  always @(posedge clk) begin
    side_q[1] <= in_side;
    for (stage = 2; stage <= DELAY; stage = stage + 1) side_q[stage] <= side_q[stage-1];
  end

  // Read the coefficients of the RE's slot, first half then second half
  wire [SLOT_IDX_W-1:0] in_slot = in_side[SLOT_IDX_W-1:0];
  wire [SLOT_IDX_W-1:0] held_slot = side_q[1][SLOT_IDX_W-1:0];
  wire coef_ren = in_valid || valid_q[1];
  wire [ADDR_W-1:0] coef_raddr = in_valid ? {in_slot, 1'b0} : {held_slot, 1'b1};
  wire [WORD_W-1:0] coef_word;
  wire [WORD_W-1:0] word_first;
  wire [WORD_W-1:0] word_second;
  wire second_s1 = valid_q[2];

  esm_ram_1r1w #(
      .DEPTH(SLOT_DEPTH),
      .WIDTH(WORD_W)
  ) u_coef (
      .clk  (clk),
      .ren  (coef_ren),
      .raddr(coef_raddr),
      .rdata(coef_word),
      .wen  (wr_en),
      .waddr(wr_addr),
      .wdata(wr_addr[0] ? word_second : word_first)
  );

  // Delay the shifts to the product
  always @(posedge clk) begin
    shift_s2 <= shift_s1;
    shift_s3 <= shift_s2;
  end

  genvar mult;
  genvar row;
  generate
    for (mult = 0; mult < MULTS; mult = mult + 1) begin : g_mult
      localparam integer ROW_FIRST = FIRST_ROW + mult;
      localparam integer HAS_SECOND = (MULTS + mult < ROWS) ? 1 : 0;
      localparam integer ROW_SECOND = (HAS_SECOND != 0) ? (FIRST_ROW + MULTS + mult) : ROW_FIRST;
      localparam integer SOURCE_FIRST = (MODE == MODE_SCALE) ? ROW_FIRST : PIVOT;
      localparam integer SOURCE_SECOND = (MODE == MODE_SCALE) ? ROW_SECOND : PIVOT;

      // Pack the write word of both halves
      assign word_first[mult*ENTRY_W+:ENTRY_W] = wr_entries[ROW_FIRST*ENTRY_W+:ENTRY_W];
      if (HAS_SECOND != 0) begin : g_second_word
        assign word_second[mult*ENTRY_W+:ENTRY_W] = wr_entries[ROW_SECOND*ENTRY_W+:ENTRY_W];
      end else begin : g_no_second_word
        assign word_second[mult*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
      end

      // Pick the operands of this cycle
      wire [ENTRY_W-1:0] entry = coef_word[mult*ENTRY_W+:ENTRY_W];
      wire [MANT_W-1:0] entry_re = entry[MANT_W-1:0];
      wire [MANT_W-1:0] entry_im = entry[2*MANT_W-1:MANT_W];
      wire [COEF_HALF_W-1:0] coef_re;
      wire [COEF_HALF_W-1:0] coef_im;
      // The reciprocal pivots are unsigned, so only the scaling needs a 25-bit operand
      if (MODE == MODE_SCALE) begin : g_unsigned
        assign coef_re = {1'b0, entry_re};
        assign coef_im = {COEF_HALF_W{1'b0}};
        /* verilator lint_off UNUSEDSIGNAL */
        wire [MANT_W-1:0] unused_im = entry_im;
        /* verilator lint_on UNUSEDSIGNAL */
      end else begin : g_signed
        assign coef_re = entry_re;
        assign coef_im = entry_im;
      end


      wire [ELEM_W-1:0] source = second_s1 ? vec_a[SOURCE_SECOND*ELEM_W+:ELEM_W] :
          vec_a[SOURCE_FIRST*ELEM_W+:ELEM_W];

      always @(posedge clk) begin
        shift_s1[mult*SHIFT_W+:SHIFT_W] <= entry[2*MANT_W+:SHIFT_W];
      end

      wire product_valid;
      wire signed [PRODUCT_W-1:0] product_re;
      wire signed [PRODUCT_W-1:0] product_im;
      reg signed [QUOTIENT_W-1:0] quotient_re_s5;
      reg signed [QUOTIENT_W-1:0] quotient_im_s5;
      wire [SHIFT_W-1:0] mult_shift = shift_s3[mult*SHIFT_W+:SHIFT_W];

      esm_cmul3 #(
          .A_WIDTH(VAL_W),
          .B_WIDTH(COEF_HALF_W)
      ) u_cmul (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(valid_q[1] || valid_q[2]),
          .in_conj(MODE == MODE_BACK),
          .in_a_re(source[VAL_W-1:0]),
          .in_a_im(source[ELEM_W-1:VAL_W]),
          .in_b_re(coef_re),
          .in_b_im(coef_im),
          .out_valid(product_valid),
          .out_re(product_re),
          .out_im(product_im)
      );

      // Shift the product towards the element LSB
      always @(posedge clk) begin
        quotient_re_s5 <= pre_shift(product_re, mult_shift);
        quotient_im_s5 <= pre_shift(product_im, mult_shift);
      end

      wire signed [QUOTIENT_W:0] half_re = {
        {2{quotient_re_s5[QUOTIENT_W-1]}}, quotient_re_s5[QUOTIENT_W-1:1]
      };
      wire signed [QUOTIENT_W:0] half_im = {
        {2{quotient_im_s5[QUOTIENT_W-1]}}, quotient_im_s5[QUOTIENT_W-1:1]
      };
      wire round_re = quotient_re_s5[0];
      wire round_im = quotient_im_s5[0];
      wire signed [QUOTIENT_W:0] next_re_s6;
      wire signed [QUOTIENT_W:0] next_im_s6;
      reg [SPLIT_W:0] lower_re_s6;
      reg [SPLIT_W:0] lower_im_s6;
      reg [UPPER_W-1:0] upper_a_re_s6;
      reg [UPPER_W-1:0] upper_a_im_s6;

      // Round, as the half plus the dropped bit, with the carry chain split over two cycles
      if (MODE == MODE_SCALE) begin : g_scale
        always @(posedge clk) begin
          lower_re_s6   <= {1'b0, half_re[SPLIT_W-1:0]} + {{SPLIT_W{1'b0}}, round_re};
          lower_im_s6   <= {1'b0, half_im[SPLIT_W-1:0]} + {{SPLIT_W{1'b0}}, round_im};
          upper_a_re_s6 <= half_re[QUOTIENT_W:SPLIT_W];
          upper_a_im_s6 <= half_im[QUOTIENT_W:SPLIT_W];
        end

        wire [UPPER_W-1:0] upper_re = upper_a_re_s6 + {{(UPPER_W - 1) {1'b0}}, lower_re_s6[SPLIT_W]};
        wire [UPPER_W-1:0] upper_im = upper_a_im_s6 + {{(UPPER_W - 1) {1'b0}}, lower_im_s6[SPLIT_W]};
        assign next_re_s6 = {upper_re, lower_re_s6[SPLIT_W-1:0]};
        assign next_im_s6 = {upper_im, lower_im_s6[SPLIT_W-1:0]};
      end else begin : g_subtract
        // Register the base of each half ahead of the subtract, the first row from the
        // vector that is still in vec_b
        reg [ELEM_W-1:0] base_s5;
        if (HAS_SECOND != 0) begin : g_base_select
          reg first_s4;
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) first_s4 <= 1'b0;
            else if (clear) first_s4 <= 1'b0;
            else first_s4 <= valid_q[3];
          end

          always @(posedge clk) begin
            base_s5 <= first_s4 ? vec_b[ROW_FIRST*ELEM_W+:ELEM_W] : vec_c[ROW_SECOND*ELEM_W+:ELEM_W];
          end
        end else begin : g_base_first
          // The second half of a multiplier without a second row is never written
          always @(posedge clk) begin
            base_s5 <= vec_b[ROW_FIRST*ELEM_W+:ELEM_W];
          end
        end

        wire signed [VAL_W-1:0] base_re = base_s5[VAL_W-1:0];
        wire signed [VAL_W-1:0] base_im = base_s5[ELEM_W-1:VAL_W];
        wire signed [QUOTIENT_W:0] base_re_wide = {
          {(QUOTIENT_W - VAL_W + 1) {base_re[VAL_W-1]}}, base_re
        };
        wire signed [QUOTIENT_W:0] base_im_wide = {
          {(QUOTIENT_W - VAL_W + 1) {base_im[VAL_W-1]}}, base_im
        };
        // Subtract the lower part with its borrow out, and register the upper parts
        reg [UPPER_W-1:0] upper_b_re_s6;
        reg [UPPER_W-1:0] upper_b_im_s6;
        always @(posedge clk) begin
          lower_re_s6 <= {1'b0, base_re_wide[SPLIT_W-1:0]} - {1'b0, half_re[SPLIT_W-1:0]} -
              {{SPLIT_W{1'b0}}, round_re};
          lower_im_s6 <= {1'b0, base_im_wide[SPLIT_W-1:0]} - {1'b0, half_im[SPLIT_W-1:0]} -
              {{SPLIT_W{1'b0}}, round_im};
          upper_a_re_s6 <= base_re_wide[QUOTIENT_W:SPLIT_W];
          upper_a_im_s6 <= base_im_wide[QUOTIENT_W:SPLIT_W];
          upper_b_re_s6 <= half_re[QUOTIENT_W:SPLIT_W];
          upper_b_im_s6 <= half_im[QUOTIENT_W:SPLIT_W];
        end

        // Subtract the upper part with the borrow
        wire [UPPER_W-1:0] upper_re = upper_a_re_s6 - upper_b_re_s6 -
            {{(UPPER_W - 1) {1'b0}}, lower_re_s6[SPLIT_W]};
        wire [UPPER_W-1:0] upper_im = upper_a_im_s6 - upper_b_im_s6 -
            {{(UPPER_W - 1) {1'b0}}, lower_im_s6[SPLIT_W]};
        assign next_re_s6 = {upper_re, lower_re_s6[SPLIT_W-1:0]};
        assign next_im_s6 = {upper_im, lower_im_s6[SPLIT_W-1:0]};
      end

      // Write the first row in the first cycle and the second row in the next
      reg [ELEM_W-1:0] first_q;
      always @(posedge clk) begin
        if (valid_q[6]) begin
          first_q[VAL_W-1:0] <= sat_value(next_re_s6);
          first_q[ELEM_W-1:VAL_W] <= sat_value(next_im_s6);
        end
      end

      assign result[ROW_FIRST*ELEM_W+:ELEM_W] = first_q;

      // Copy the second-half select for each multiplier with a second row, since one register
      // cannot drive the enables of every row in time
      if (HAS_SECOND != 0) begin : g_second_row
        reg second_s6;
        reg [ELEM_W-1:0] second_q;
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) second_s6 <= 1'b0;
          else if (clear) second_s6 <= 1'b0;
          else second_s6 <= valid_q[6];
        end

        always @(posedge clk) begin
          if (second_s6) begin
            second_q[VAL_W-1:0] <= sat_value(next_re_s6);
            second_q[ELEM_W-1:VAL_W] <= sat_value(next_im_s6);
          end
        end

        assign result[ROW_SECOND*ELEM_W+:ELEM_W] = second_q;
      end

      /* verilator lint_off UNUSEDSIGNAL */
      // The stage keeps its own valid pipeline beside the multiplier's
      wire unused_valid = product_valid;
      /* verilator lint_on UNUSEDSIGNAL */
    end

    // Hold each row for as long as a step reads it, since REs are at least two cycles apart
    for (row = 0; row < ELEMENTS; row = row + 1) begin : g_row
      localparam integer UPDATED = ((row >= FIRST_ROW) && (row < FIRST_ROW + ROWS)) ? 1 : 0;
      localparam integer SECOND = ((row >= FIRST_ROW + MULTS) && (row < FIRST_ROW + ROWS)) ? 1 : 0;
      localparam integer OPERAND = ((MODE == MODE_SCALE) || (row == PIVOT)) ? 1 : 0;
      localparam integer PASSED = ((UPDATED == 0) && (((PASS >> row) & 1) != 0)) ? 1 : 0;
      localparam integer SUBTRACT = ((MODE != MODE_SCALE) && (UPDATED != 0)) ? 1 : 0;
      localparam integer HOLD_A = ((UPDATED != 0) || (OPERAND != 0) || (PASSED != 0)) ? 1 : 0;
      localparam integer HOLD_B = ((SUBTRACT != 0) || (PASSED != 0)) ? 1 : 0;
      localparam integer HOLD_C = (((SUBTRACT != 0) && (SECOND != 0)) || (PASSED != 0)) ? 1 : 0;

      if (HOLD_A != 0) begin : g_a
        reg [ELEM_W-1:0] vec_a_q;
        always @(posedge clk) begin
          if (in_valid) vec_a_q <= in_vec[row*ELEM_W+:ELEM_W];
        end
        assign vec_a[row*ELEM_W+:ELEM_W] = vec_a_q;
      end else begin : g_no_a
        assign vec_a[row*ELEM_W+:ELEM_W] = {ELEM_W{1'b0}};
        /* verilator lint_off UNUSEDSIGNAL */
        // A delay line carries the row past the stage
        wire [ELEM_W-1:0] unused_in = in_vec[row*ELEM_W+:ELEM_W];
        /* verilator lint_on UNUSEDSIGNAL */
      end

      if (HOLD_B != 0) begin : g_b
        reg [ELEM_W-1:0] vec_b_q;
        always @(posedge clk) begin
          if (valid_q[2]) vec_b_q <= vec_a[row*ELEM_W+:ELEM_W];
        end
        assign vec_b[row*ELEM_W+:ELEM_W] = vec_b_q;
      end else begin : g_no_b
        assign vec_b[row*ELEM_W+:ELEM_W] = {ELEM_W{1'b0}};
      end

      if (HOLD_C != 0) begin : g_c
        reg [ELEM_W-1:0] vec_c_q;
        always @(posedge clk) begin
          if (valid_q[4]) vec_c_q <= vec_b[row*ELEM_W+:ELEM_W];
        end
        assign vec_c[row*ELEM_W+:ELEM_W] = vec_c_q;
      end else begin : g_no_c
        assign vec_c[row*ELEM_W+:ELEM_W] = {ELEM_W{1'b0}};
      end

      // Pass the rows that the stage does not update, with a copy of the second-half select
      // for each
      if (PASSED != 0) begin : g_pass
        reg second_s5;
        reg [ELEM_W-1:0] pass_q;
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) second_s5 <= 1'b0;
          else if (clear) second_s5 <= 1'b0;
          else second_s5 <= valid_q[5];
        end

        always @(posedge clk) begin
          if (second_s5) pass_q <= vec_c[row*ELEM_W+:ELEM_W];
        end

        assign result[row*ELEM_W+:ELEM_W] = pass_q;
      end else if (UPDATED == 0) begin : g_drop
        assign result[row*ELEM_W+:ELEM_W] = {ELEM_W{1'b0}};
      end

      if (UPDATED == 0) begin : g_no_entry
        /* verilator lint_off UNUSEDSIGNAL */
        // Rows outside the stage have no coefficient
        wire [ENTRY_W-1:0] unused_entry = wr_entries[row*ENTRY_W+:ENTRY_W];
        /* verilator lint_on UNUSEDSIGNAL */
      end
    end
  endgenerate

  assign out_valid = valid_q[DELAY];
  assign out_side  = side_q[DELAY];
  assign out_vec   = result;

endmodule
