// Calibration common-mode factor

module esm_cal_common (
    clk,
    rst_n,
    reg_dp_clear,
    cm_row_valid,
    cm_row_used,
    cm_row_first,
    cm_row_last,
    cm_u_re,
    cm_u_im,
    cm_v_re,
    cm_v_im,
    cm_q_re,
    cm_q_im,
    cm_alpha_valid,
    cm_alpha_re,
    cm_alpha_im
);

  localparam integer B_W = 24;
  localparam integer V_W = 25;
  localparam integer Q_W = 24;
  localparam integer A_W = 26;
  localparam integer NUM_TERM_W = Q_W + B_W;
  localparam integer DEN_TERM_W = A_W + B_W;
  localparam integer ACC_W = 58;
  localparam integer LEN_W = 6;
  localparam integer NORM_W = 25;
  localparam integer NORM_BITS = 24;
  localparam integer M_W = 2 * NORM_W;
  localparam integer G_W = 2 * NORM_W + 1;
  localparam integer PIVOT_W = 25;
  localparam integer RECIP_W = 24;
  localparam integer RECIP_HALF_W = 12;
  localparam integer PART_W = G_W + RECIP_HALF_W + 1;
  localparam integer GR_W = G_W + RECIP_W;
  localparam integer SHIFT_W = 8;
  localparam integer WIDE_W = GR_W + 26;
  localparam signed [SHIFT_W-1:0] SHIFT_BIAS = 8'sd5;
  localparam signed [SHIFT_W-1:0] SHIFT_MIN = -8'sd25;
  localparam signed [SHIFT_W-1:0] SHIFT_MAX = 8'sd75;
  localparam integer FACTOR_STAGES = 8;
  localparam integer RESULT_STAGES = 3;

  input clk;
  input rst_n;
  input reg_dp_clear;
  input cm_row_valid;
  input cm_row_used;
  input cm_row_first;
  input cm_row_last;
  input [B_W-1:0] cm_u_re;
  input [B_W-1:0] cm_u_im;
  input [V_W-1:0] cm_v_re;
  input [V_W-1:0] cm_v_im;
  input [Q_W-1:0] cm_q_re;
  input [Q_W-1:0] cm_q_im;
  output cm_alpha_valid;
  output [B_W-1:0] cm_alpha_re;
  output [B_W-1:0] cm_alpha_im;

  // Track rows and the factor through their stages
  reg [5:0] row_valid_q;
  reg [4:0] row_first_q;
  reg [5:0] row_last_q;
  reg [FACTOR_STAGES-1:0] factor_valid_q;
  reg [RESULT_STAGES-1:0] result_valid_q;
  wire recip_resp_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= 6'd0;
      factor_valid_q <= {FACTOR_STAGES{1'b0}};
      result_valid_q <= {RESULT_STAGES{1'b0}};
    end else if (reg_dp_clear) begin
      row_valid_q <= 6'd0;
      factor_valid_q <= {FACTOR_STAGES{1'b0}};
      result_valid_q <= {RESULT_STAGES{1'b0}};
    end else begin
      row_valid_q <= {row_valid_q[4:0], cm_row_valid};
      factor_valid_q <= {factor_valid_q[FACTOR_STAGES-2:0], row_valid_q[5] && row_last_q[5]};
      result_valid_q <= {result_valid_q[RESULT_STAGES-2:0], recip_resp_valid};
    end
  end

  always @(posedge clk) begin
    row_first_q <= {row_first_q[3:0], cm_row_first};
    row_last_q  <= {row_last_q[4:0], cm_row_last};
  end

  // Register the row operands, zero for an unused row
  reg signed [B_W-1:0] u_re_q1;
  reg signed [B_W-1:0] u_im_q1;
  reg signed [V_W-1:0] v_re_q1;
  reg signed [V_W-1:0] v_im_q1;
  reg signed [Q_W-1:0] q_re_q1;
  reg signed [Q_W-1:0] q_im_q1;

  always @(posedge clk) begin
    u_re_q1 <= cm_row_used ? cm_u_re : {B_W{1'b0}};
    u_im_q1 <= cm_row_used ? cm_u_im : {B_W{1'b0}};
    v_re_q1 <= cm_v_re;
    v_im_q1 <= cm_v_im;
    q_re_q1 <= cm_q_re;
    q_im_q1 <= cm_q_im;
  end

  // Form (A u)_i = u_i - v_i
  reg signed [B_W-1:0] u_re_q2;
  reg signed [B_W-1:0] u_im_q2;
  reg signed [A_W-1:0] a_re_q2;
  reg signed [A_W-1:0] a_im_q2;
  reg signed [Q_W-1:0] q_re_q2;
  reg signed [Q_W-1:0] q_im_q2;

  always @(posedge clk) begin
    u_re_q2 <= u_re_q1;
    u_im_q2 <= u_im_q1;
    a_re_q2 <= $signed(
        {{(A_W - B_W) {u_re_q1[B_W-1]}}, u_re_q1}
    ) - $signed(
        {{(A_W - V_W) {v_re_q1[V_W-1]}}, v_re_q1}
    );
    a_im_q2 <= $signed(
        {{(A_W - B_W) {u_im_q1[B_W-1]}}, u_im_q1}
    ) - $signed(
        {{(A_W - V_W) {v_im_q1[V_W-1]}}, v_im_q1}
    );
    q_re_q2 <= q_re_q1;
    q_im_q2 <= q_im_q1;
  end

  // Multiply by conj(u)
  // The multipliers' valids are replaced by the row pipeline's own
  /* verilator lint_off UNUSEDSIGNAL */
  wire num_valid;
  wire den_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [NUM_TERM_W:0] num_term_re;
  wire signed [NUM_TERM_W:0] num_term_im;
  wire signed [DEN_TERM_W:0] den_term_re;
  wire signed [DEN_TERM_W:0] den_term_im;

  esm_cmul3 #(
      .A_WIDTH(Q_W),
      .B_WIDTH(B_W)
  ) u_num (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(row_valid_q[1]),
      .in_conj(1'b1),
      .in_a_re(q_re_q2),
      .in_a_im(q_im_q2),
      .in_b_re(u_re_q2),
      .in_b_im(u_im_q2),
      .out_valid(num_valid),
      .out_re(num_term_re),
      .out_im(num_term_im)
  );

  esm_cmul3 #(
      .A_WIDTH(A_W),
      .B_WIDTH(B_W)
  ) u_den (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(row_valid_q[1]),
      .in_conj(1'b1),
      .in_a_re(a_re_q2),
      .in_a_im(a_im_q2),
      .in_b_re(u_re_q2),
      .in_b_im(u_im_q2),
      .out_valid(den_valid),
      .out_re(den_term_re),
      .out_im(den_term_im)
  );

  // Accumulate the numerator and the denominator over the rows
  localparam integer NUM_EXT_W = ACC_W - NUM_TERM_W - 1;
  localparam integer DEN_EXT_W = ACC_W - DEN_TERM_W - 1;
  wire signed [ACC_W-1:0] num_term_wide_re = {{NUM_EXT_W{num_term_re[NUM_TERM_W]}}, num_term_re};
  wire signed [ACC_W-1:0] num_term_wide_im = {{NUM_EXT_W{num_term_im[NUM_TERM_W]}}, num_term_im};
  wire signed [ACC_W-1:0] den_term_wide_re = {{DEN_EXT_W{den_term_re[DEN_TERM_W]}}, den_term_re};
  wire signed [ACC_W-1:0] den_term_wide_im = {{DEN_EXT_W{den_term_im[DEN_TERM_W]}}, den_term_im};
  reg signed  [ACC_W-1:0] num_re_q;
  reg signed  [ACC_W-1:0] num_im_q;
  reg signed  [ACC_W-1:0] den_re_q;
  reg signed  [ACC_W-1:0] den_im_q;

  always @(posedge clk) begin
    if (row_valid_q[4]) begin
      num_re_q <= row_first_q[4] ? num_term_wide_re : num_re_q + num_term_wide_re;
      num_im_q <= row_first_q[4] ? num_term_wide_im : num_im_q + num_term_wide_im;
      den_re_q <= row_first_q[4] ? den_term_wide_re : den_re_q + den_term_wide_re;
      den_im_q <= row_first_q[4] ? den_term_wide_im : den_im_q + den_term_wide_im;
    end
  end

  // Take the magnitude bits of both sums
  wire [ACC_W-1:0] num_abs_re = num_re_q[ACC_W-1] ? -num_re_q : num_re_q;
  wire [ACC_W-1:0] num_abs_im = num_im_q[ACC_W-1] ? -num_im_q : num_im_q;
  wire [ACC_W-1:0] den_abs_re = den_re_q[ACC_W-1] ? -den_re_q : den_re_q;
  wire [ACC_W-1:0] den_abs_im = den_im_q[ACC_W-1] ? -den_im_q : den_im_q;
  reg  [ACC_W-1:0] num_bits_f1;
  reg  [ACC_W-1:0] den_bits_f1;

  always @(posedge clk) begin
    num_bits_f1 <= num_abs_re | num_abs_im;
    den_bits_f1 <= den_abs_re | den_abs_im;
  end

  // Find the normalizing shifts
  reg [LEN_W-1:0] num_len;
  reg [LEN_W-1:0] den_len;
  integer bit_index;

  always @(*) begin
    num_len = {LEN_W{1'b0}};
    den_len = {LEN_W{1'b0}};
    for (bit_index = 0; bit_index < ACC_W; bit_index = bit_index + 1) begin
      if (num_bits_f1[bit_index]) num_len = bit_index[LEN_W-1:0] + 1'b1;
      if (den_bits_f1[bit_index]) den_len = bit_index[LEN_W-1:0] + 1'b1;
    end
  end

  reg [LEN_W-1:0] num_shift_f2;
  reg [LEN_W-1:0] den_shift_f2;
  reg den_zero_f2;

  always @(posedge clk) begin
    num_shift_f2 <= (num_len > NORM_BITS[LEN_W-1:0]) ? num_len - NORM_BITS[LEN_W-1:0] :
        {LEN_W{1'b0}};
    den_shift_f2 <= (den_len > NORM_BITS[LEN_W-1:0]) ? den_len - NORM_BITS[LEN_W-1:0] :
        {LEN_W{1'b0}};
    den_zero_f2 <= (den_bits_f1 == {ACC_W{1'b0}});
  end

  // Normalize both sums to int25
  // The shifts leave at most 25 significant bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ ACC_W-1:0] num_norm_re = num_re_q >>> num_shift_f2;
  wire signed [ ACC_W-1:0] num_norm_im = num_im_q >>> num_shift_f2;
  wire signed [ ACC_W-1:0] den_norm_re = den_re_q >>> den_shift_f2;
  wire signed [ ACC_W-1:0] den_norm_im = den_im_q >>> den_shift_f2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [NORM_W-1:0] nn_re_f3;
  reg signed  [NORM_W-1:0] nn_im_f3;
  reg signed  [NORM_W-1:0] dn_re_f3;
  reg signed  [NORM_W-1:0] dn_im_f3;

  always @(posedge clk) begin
    nn_re_f3 <= num_norm_re[NORM_W-1:0];
    nn_im_f3 <= num_norm_im[NORM_W-1:0];
    dn_re_f3 <= den_norm_re[NORM_W-1:0];
    dn_im_f3 <= den_norm_im[NORM_W-1:0];
  end

  // Multiply out |dn|^2 and nn conj(dn)
  // The multipliers' valids are replaced by the factor's own, and the square's imaginary part is zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire square_valid;
  wire product_valid;
  wire signed [G_W-1:0] square_re;
  wire signed [G_W-1:0] square_im;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [G_W-1:0] product_re;
  wire signed [G_W-1:0] product_im;

  esm_cmul3 #(
      .A_WIDTH(NORM_W),
      .B_WIDTH(NORM_W)
  ) u_square (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(factor_valid_q[2]),
      .in_conj(1'b1),
      .in_a_re(dn_re_f3),
      .in_a_im(dn_im_f3),
      .in_b_re(dn_re_f3),
      .in_b_im(dn_im_f3),
      .out_valid(square_valid),
      .out_re(square_re),
      .out_im(square_im)
  );

  esm_cmul3 #(
      .A_WIDTH(NORM_W),
      .B_WIDTH(NORM_W)
  ) u_product (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(factor_valid_q[2]),
      .in_conj(1'b1),
      .in_a_re(nn_re_f3),
      .in_a_im(nn_im_f3),
      .in_b_re(dn_re_f3),
      .in_b_im(dn_im_f3),
      .out_valid(product_valid),
      .out_re(product_re),
      .out_im(product_im)
  );

  wire [M_W-1:0] m_f5 = square_re[M_W-1:0];
  reg signed [G_W-1:0] g_re_q;
  reg signed [G_W-1:0] g_im_q;

  always @(posedge clk) begin
    if (factor_valid_q[5]) begin
      g_re_q <= product_re;
      g_im_q <= product_im;
    end
  end

  // Reduce |dn|^2 to the pivot of the reciprocal unit
  reg [LEN_W-1:0] m_len;

  always @(*) begin
    m_len = {LEN_W{1'b0}};
    for (bit_index = 0; bit_index < M_W; bit_index = bit_index + 1) begin
      if (m_f5[bit_index]) m_len = bit_index[LEN_W-1:0] + 1'b1;
    end
  end

  reg [M_W-1:0] m_f6;
  reg [LEN_W-1:0] m_len_f6;
  reg [PIVOT_W-1:0] pivot_f7;
  reg signed [SHIFT_W-1:0] shift_q;
  reg den_zero_q;
  wire signed [SHIFT_W-1:0] shift_raw = $signed(
      {2'b00, m_len_f6}
  ) + $signed(
      {2'b00, den_shift_f2}
  ) - $signed(
      {2'b00, num_shift_f2}
  ) + SHIFT_BIAS;
  wire [LEN_W-1:0] pivot_shift = (m_len_f6 > PIVOT_W[LEN_W-1:0]) ? m_len_f6 - PIVOT_W[LEN_W-1:0] :
      {LEN_W{1'b0}};
  // The shift leaves at most 25 significant bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [M_W-1:0] pivot_full = m_f6 >> pivot_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    m_f6 <= m_f5;
    m_len_f6 <= m_len;
    pivot_f7 <= pivot_full[PIVOT_W-1:0];
    if (factor_valid_q[6]) begin
      shift_q <= (shift_raw < SHIFT_MIN) ? SHIFT_MIN : ((shift_raw > SHIFT_MAX) ? SHIFT_MAX :
          shift_raw);
      den_zero_q <= den_zero_f2;
    end
  end

  // Take the reciprocal of |dn|^2
  wire [RECIP_W-1:0] recip_value;
  // The engine tag and the unit's bit length are not needed for a single request
  /* verilator lint_off UNUSEDSIGNAL */
  wire recip_resp_engine;
  wire [4:0] recip_resp_bitlen;
  /* verilator lint_on UNUSEDSIGNAL */
  reg pivot_valid_f7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pivot_valid_f7 <= 1'b0;
    end else if (reg_dp_clear) begin
      pivot_valid_f7 <= 1'b0;
    end else begin
      pivot_valid_f7 <= factor_valid_q[FACTOR_STAGES-1];
    end
  end

  esm_ldl_recip #(
      .ENGINE_W(1)
  ) u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .req_valid(pivot_valid_f7),
      .req_engine(1'b0),
      .req_pivot(pivot_f7),
      .resp_valid(recip_resp_valid),
      .resp_engine(recip_resp_engine),
      .resp_recip(recip_value),
      .resp_bitlen(recip_resp_bitlen)
  );

  // Multiply g by the reciprocal in two halves
  reg signed [PART_W-1:0] high_re_r1;
  reg signed [PART_W-1:0] high_im_r1;
  reg signed [PART_W-1:0] low_re_r1;
  reg signed [PART_W-1:0] low_im_r1;

  always @(posedge clk) begin
    high_re_r1 <= g_re_q * $signed({1'b0, recip_value[RECIP_W-1:RECIP_HALF_W]});
    high_im_r1 <= g_im_q * $signed({1'b0, recip_value[RECIP_W-1:RECIP_HALF_W]});
    low_re_r1  <= g_re_q * $signed({1'b0, recip_value[RECIP_HALF_W-1:0]});
    low_im_r1  <= g_im_q * $signed({1'b0, recip_value[RECIP_HALF_W-1:0]});
  end

  reg signed [WIDE_W-1:0] gr_re_r2;
  reg signed [WIDE_W-1:0] gr_im_r2;

  always @(posedge clk) begin
    gr_re_r2 <= ($signed(
        {{(WIDE_W - PART_W) {high_re_r1[PART_W-1]}}, high_re_r1}
    ) <<< RECIP_HALF_W) + $signed(
        {{(WIDE_W - PART_W) {low_re_r1[PART_W-1]}}, low_re_r1}
    );
    gr_im_r2 <= ($signed(
        {{(WIDE_W - PART_W) {high_im_r1[PART_W-1]}}, high_im_r1}
    ) <<< RECIP_HALF_W) + $signed(
        {{(WIDE_W - PART_W) {low_im_r1[PART_W-1]}}, low_im_r1}
    );
  end

  // Round, shift and saturate alpha
  localparam signed [WIDE_W-1:0] ALPHA_MAX = 8388607;
  localparam signed [WIDE_W-1:0] ALPHA_MIN = -8388608;
  localparam [B_W-1:0] ALPHA_ONE = 24'd262144;
  wire shift_left = shift_q[SHIFT_W-1];
  wire [SHIFT_W-1:0] shift_right_amount = shift_q;
  wire [SHIFT_W-1:0] shift_left_amount = -shift_q;
  wire signed [WIDE_W-1:0] round_bias = (shift_left || (shift_q == {SHIFT_W{1'b0}})) ?
      {WIDE_W{1'b0}} : ($signed(
      {{(WIDE_W - 1) {1'b0}}, 1'b1}
  ) <<< (shift_right_amount - 1'b1));
  wire signed [WIDE_W-1:0] scaled_re = shift_left ? (gr_re_r2 <<< shift_left_amount) :
      ((gr_re_r2 + round_bias) >>> shift_right_amount);
  wire signed [WIDE_W-1:0] scaled_im = shift_left ? (gr_im_r2 <<< shift_left_amount) :
      ((gr_im_r2 + round_bias) >>> shift_right_amount);
  reg signed [WIDE_W-1:0] scaled_re_r3;
  reg signed [WIDE_W-1:0] scaled_im_r3;
  reg [B_W-1:0] alpha_re_q;
  reg [B_W-1:0] alpha_im_q;
  reg alpha_valid_q;

  always @(posedge clk) begin
    scaled_re_r3 <= scaled_re;
    scaled_im_r3 <= scaled_im;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alpha_valid_q <= 1'b0;
      alpha_re_q <= ALPHA_ONE;
      alpha_im_q <= {B_W{1'b0}};
    end else if (reg_dp_clear) begin
      alpha_valid_q <= 1'b0;
    end else begin
      alpha_valid_q <= result_valid_q[RESULT_STAGES-1];
      if (result_valid_q[RESULT_STAGES-1]) begin
        if (den_zero_q) begin
          alpha_re_q <= ALPHA_ONE;
          alpha_im_q <= {B_W{1'b0}};
        end else begin
          alpha_re_q <= (scaled_re_r3 > ALPHA_MAX) ? ALPHA_MAX[B_W-1:0] :
              ((scaled_re_r3 < ALPHA_MIN) ? ALPHA_MIN[B_W-1:0] : scaled_re_r3[B_W-1:0]);
          alpha_im_q <= (scaled_im_r3 > ALPHA_MAX) ? ALPHA_MAX[B_W-1:0] :
              ((scaled_im_r3 < ALPHA_MIN) ? ALPHA_MIN[B_W-1:0] : scaled_im_r3[B_W-1:0]);
        end
      end
    end
  end

  assign cm_alpha_valid = alpha_valid_q;
  assign cm_alpha_re = alpha_re_q;
  assign cm_alpha_im = alpha_im_q;

endmodule
