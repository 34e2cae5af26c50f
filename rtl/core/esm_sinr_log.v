// SINR code from the regularized inverse diagonal

module esm_sinr_log #(
    parameter SIDE_W = 8
) (
    clk,
    rst_n,
    reg_dp_clear,
    in_valid,
    in_q,
    in_side,
    out_valid,
    out_code,
    out_side
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_factor.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;
  input wire in_valid;
  input wire [SINR_Q_W-1:0] in_q;
  input wire [SIDE_W-1:0] in_side;
  output wire out_valid;
  output wire [SINR_CODE_W-1:0] out_code;
  output wire [SIDE_W-1:0] out_side;

  localparam integer STAGES = 9;
  localparam integer Q_FRAC = 40;
  localparam integer RATIO_W = Q_FRAC + 1;
  localparam integer LEN_W = 6;
  localparam [LEN_W-1:0] NO_LEN = {LEN_W{1'b0}};
  localparam integer FRAC_W = 16;
  localparam integer ROM_INDEX_W = 6;
  localparam integer INTERP_FRAC = FRAC_W - ROM_INDEX_W;
  localparam integer BASE_W = 17;
  localparam integer STEP_W = 11;
  localparam integer INTERP_W = STEP_W + INTERP_FRAC;
  localparam integer LOG_W = 1 + LEN_W + FRAC_W;
  localparam integer DIFF_W = LOG_W + 1;
  localparam integer SCALE_W = 18;
  localparam integer SCALED_W = DIFF_W + SCALE_W;
  localparam integer ROUND_SHIFT = 22;
  localparam integer ROUNDED_W = SCALED_W - ROUND_SHIFT;
  localparam signed [SCALED_W-1:0] ROUND_HALF = {
    {(SCALED_W - ROUND_SHIFT) {1'b0}}, 1'b1, {(ROUND_SHIFT - 1) {1'b0}}
  };
  localparam integer Q_FRAC_W = 40;
  localparam [SINR_Q_W-1:0] Q_ONE = {{(SINR_Q_W - Q_FRAC_W - 1) {1'b0}}, 1'b1, {Q_FRAC_W{1'b0}}};
  localparam signed [SCALE_W-1:0] LOG_SCALE = 18'sd49321;
  localparam [SINR_CODE_W-1:0] CODE_MAX = {1'b0, {(SINR_CODE_W - 1) {1'b1}}};
  localparam [SINR_CODE_W-1:0] CODE_MIN = {1'b1, {(SINR_CODE_W - 1) {1'b0}}};
  localparam signed [ROUNDED_W-1:0] ROUNDED_MAX = (1 << (SINR_CODE_W - 1)) - 1;
  localparam signed [ROUNDED_W-1:0] ROUNDED_MIN = -(1 << (SINR_CODE_W - 1));

  reg [STAGES-1:0] valid_q;
  reg [SINR_Q_W-1:0] q_s1;
  reg [SIDE_W-1:0] side_q[0:STAGES-1];
  reg zero_q[1:STAGES-2];
  reg negative_q[1:STAGES-2];

  // Track valid, sideband and the special cases
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {STAGES{1'b0}};
    end else if (reg_dp_clear) begin
      valid_q <= {STAGES{1'b0}};
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  integer stage;

  always @(posedge clk) begin
    side_q[0] <= in_side;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      side_q[stage] <= side_q[stage-1];
    end
    zero_q[1] <= (q_s1 == {SINR_Q_W{1'b0}});
    negative_q[1] <= (q_s1 >= Q_ONE);
    for (stage = 2; stage < STAGES - 1; stage = stage + 1) begin
      zero_q[stage] <= zero_q[stage-1];
      negative_q[stage] <= negative_q[stage-1];
    end
  end

  // Register the input, then form the two operands of the ratio
  reg [RATIO_W-1:0] num_s2;
  reg [RATIO_W-1:0] den_s2;

  always @(posedge clk) begin
    q_s1   <= in_q;
    num_s2 <= Q_ONE[RATIO_W-1:0] - q_s1[RATIO_W-1:0];
    den_s2 <= q_s1[RATIO_W-1:0];
  end

  // Find the bit lengths
  reg [LEN_W-1:0] num_len;
  reg [LEN_W-1:0] den_len;
  integer bit_index;

  always @(*) begin
    num_len = {LEN_W{1'b0}};
    den_len = {LEN_W{1'b0}};
    for (bit_index = 0; bit_index < RATIO_W; bit_index = bit_index + 1) begin
      if (num_s2[bit_index]) num_len = bit_index[LEN_W-1:0] + 1'b1;
      if (den_s2[bit_index]) den_len = bit_index[LEN_W-1:0] + 1'b1;
    end
  end

  reg [RATIO_W-1:0] num_s3;
  reg [RATIO_W-1:0] den_s3;
  reg [  LEN_W-1:0] num_len_s3;
  reg [  LEN_W-1:0] den_len_s3;

  always @(posedge clk) begin
    num_s3     <= num_s2;
    den_s3     <= den_s2;
    num_len_s3 <= num_len;
    den_len_s3 <= den_len;
  end

  // Take the 16 bits below the leading one
  // Bits above the fraction are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [RATIO_W+FRAC_W-1:0] num_aligned;
  reg [RATIO_W+FRAC_W-1:0] den_aligned;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [FRAC_W-1:0] num_frac_s4;
  reg [FRAC_W-1:0] den_frac_s4;
  reg [LEN_W-1:0] num_len_s4;
  reg [LEN_W-1:0] den_len_s4;

  always @(*) begin
    num_aligned = {num_s3, {FRAC_W{1'b0}}} >> ((num_len_s3 == NO_LEN) ? NO_LEN : num_len_s3 - 1'b1);
    den_aligned = {den_s3, {FRAC_W{1'b0}}} >> ((den_len_s3 == NO_LEN) ? NO_LEN : den_len_s3 - 1'b1);
  end

  always @(posedge clk) begin
    num_frac_s4 <= num_aligned[FRAC_W-1:0];
    den_frac_s4 <= den_aligned[FRAC_W-1:0];
    num_len_s4  <= num_len_s3;
    den_len_s4  <= den_len_s3;
  end

  // Look the table up
  wire [BASE_W-1:0] num_base;
  wire [STEP_W-1:0] num_step;
  wire [BASE_W-1:0] den_base;
  wire [STEP_W-1:0] den_step;

  esm_sinr_log_rom u_num_rom (
      .index(num_frac_s4[FRAC_W-1:INTERP_FRAC]),
      .base (num_base),
      .step (num_step)
  );

  esm_sinr_log_rom u_den_rom (
      .index(den_frac_s4[FRAC_W-1:INTERP_FRAC]),
      .base (den_base),
      .step (den_step)
  );

  reg [BASE_W-1:0] num_base_s5;
  reg [LEN_W-1:0] num_len_s5;
  reg [BASE_W-1:0] den_base_s5;
  // The fraction bits of the interpolation are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [INTERP_W-1:0] num_interp_s5;
  reg [INTERP_W-1:0] den_interp_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LEN_W-1:0] den_len_s5;

  always @(posedge clk) begin
    num_base_s5   <= num_base;
    num_interp_s5 <= num_step * num_frac_s4[INTERP_FRAC-1:0];
    num_len_s5    <= num_len_s4;
    den_base_s5   <= den_base;
    den_interp_s5 <= den_step * den_frac_s4[INTERP_FRAC-1:0];
    den_len_s5    <= den_len_s4;
  end

  // Add the integer part, the table entry and the interpolation
  reg  [LOG_W-1:0] num_log_s6;
  reg  [LOG_W-1:0] den_log_s6;
  wire [LEN_W-1:0] num_int = (num_len_s5 == NO_LEN) ? NO_LEN : num_len_s5 - 1'b1;
  wire [LEN_W-1:0] den_int = (den_len_s5 == NO_LEN) ? NO_LEN : den_len_s5 - 1'b1;

  always @(posedge clk) begin
    num_log_s6 <= {1'b0, num_int, {FRAC_W{1'b0}}} + {{(LOG_W - BASE_W) {1'b0}}, num_base_s5} +
        {{(LOG_W - STEP_W) {1'b0}}, num_interp_s5[INTERP_W-1:INTERP_FRAC]};
    den_log_s6 <= {1'b0, den_int, {FRAC_W{1'b0}}} + {{(LOG_W - BASE_W) {1'b0}}, den_base_s5} +
        {{(LOG_W - STEP_W) {1'b0}}, den_interp_s5[INTERP_W-1:INTERP_FRAC]};
  end

  // Subtract, then scale the difference to 1/256 dB
  reg signed [  DIFF_W-1:0] diff_s7;
  reg signed [SCALED_W-1:0] scaled_s8;

  always @(posedge clk) begin
    diff_s7   <= $signed({1'b0, num_log_s6}) - $signed({1'b0, den_log_s6});
    scaled_s8 <= diff_s7 * LOG_SCALE;
  end

  // Round, saturate and apply the special cases
  // The rounded-away bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SCALED_W-1:0] rounded_full = scaled_s8 + ROUND_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ROUNDED_W-1:0] rounded = rounded_full[SCALED_W-1:ROUND_SHIFT];
  reg [SINR_CODE_W-1:0] code_s9;

  always @(posedge clk) begin
    if (zero_q[STAGES-2]) code_s9 <= CODE_MAX;
    else if (negative_q[STAGES-2]) code_s9 <= CODE_MIN;
    else if (rounded > ROUNDED_MAX) code_s9 <= CODE_MAX;
    else if (rounded < ROUNDED_MIN) code_s9 <= CODE_MIN;
    else code_s9 <= rounded[SINR_CODE_W-1:0];
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_code  = code_s9;
  assign out_side  = side_q[STAGES-1];

endmodule
