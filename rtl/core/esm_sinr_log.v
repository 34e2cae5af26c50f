// SINR code from the regularized inverse diagonal

module esm_sinr_log #(
    parameter SIDE_W = 8
) (
    input clk,
    input rst_n,
    input reg_dp_clear,
    input in_valid,
    input [43:0] in_q,
    input [SIDE_W-1:0] in_side,
    output out_valid,
    output [15:0] out_code,
    output [SIDE_W-1:0] out_side
);

  localparam integer STAGES = 9;
  localparam [43:0] Q_ONE = 44'h100_0000_0000;
  localparam signed [17:0] LOG_SCALE = 18'sd49321;

  reg [STAGES-1:0] valid_q;
  reg [43:0] q_s1;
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
    zero_q[1] <= (q_s1 == 44'd0);
    negative_q[1] <= (q_s1 >= Q_ONE);
    for (stage = 2; stage < STAGES - 1; stage = stage + 1) begin
      zero_q[stage] <= zero_q[stage-1];
      negative_q[stage] <= negative_q[stage-1];
    end
  end

  // Register the input, then form the two operands of the ratio
  reg [40:0] num_s2;
  reg [40:0] den_s2;

  always @(posedge clk) begin
    q_s1   <= in_q;
    num_s2 <= Q_ONE[40:0] - q_s1[40:0];
    den_s2 <= q_s1[40:0];
  end

  // Find the bit lengths
  reg [5:0] num_len;
  reg [5:0] den_len;
  integer bit_index;

  always @(*) begin
    num_len = 6'd0;
    den_len = 6'd0;
    for (bit_index = 0; bit_index < 41; bit_index = bit_index + 1) begin
      if (num_s2[bit_index]) num_len = bit_index[5:0] + 6'd1;
      if (den_s2[bit_index]) den_len = bit_index[5:0] + 6'd1;
    end
  end

  reg [40:0] num_s3;
  reg [40:0] den_s3;
  reg [ 5:0] num_len_s3;
  reg [ 5:0] den_len_s3;

  always @(posedge clk) begin
    num_s3     <= num_s2;
    den_s3     <= den_s2;
    num_len_s3 <= num_len;
    den_len_s3 <= den_len;
  end

  // Take the 16 bits below the leading one
  // Bits above the fraction are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [56:0] num_aligned;
  reg [56:0] den_aligned;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [15:0] num_frac_s4;
  reg [15:0] den_frac_s4;
  reg [ 5:0] num_len_s4;
  reg [ 5:0] den_len_s4;

  always @(*) begin
    num_aligned = {num_s3, 16'd0} >> ((num_len_s3 == 6'd0) ? 6'd0 : num_len_s3 - 6'd1);
    den_aligned = {den_s3, 16'd0} >> ((den_len_s3 == 6'd0) ? 6'd0 : den_len_s3 - 6'd1);
  end

  always @(posedge clk) begin
    num_frac_s4 <= num_aligned[15:0];
    den_frac_s4 <= den_aligned[15:0];
    num_len_s4  <= num_len_s3;
    den_len_s4  <= den_len_s3;
  end

  // Look the table up
  wire [16:0] num_base;
  wire [10:0] num_step;
  wire [16:0] den_base;
  wire [10:0] den_step;

  esm_sinr_log_rom u_num_rom (
      .index(num_frac_s4[15:10]),
      .base (num_base),
      .step (num_step)
  );

  esm_sinr_log_rom u_den_rom (
      .index(den_frac_s4[15:10]),
      .base (den_base),
      .step (den_step)
  );

  reg [16:0] num_base_s5;
  reg [ 5:0] num_len_s5;
  reg [16:0] den_base_s5;
  // The fraction bits of the interpolation are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [20:0] num_interp_s5;
  reg [20:0] den_interp_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ 5:0] den_len_s5;

  always @(posedge clk) begin
    num_base_s5   <= num_base;
    num_interp_s5 <= num_step * num_frac_s4[9:0];
    num_len_s5    <= num_len_s4;
    den_base_s5   <= den_base;
    den_interp_s5 <= den_step * den_frac_s4[9:0];
    den_len_s5    <= den_len_s4;
  end

  // Add the integer part, the table entry and the interpolation
  reg  [22:0] num_log_s6;
  reg  [22:0] den_log_s6;
  wire [ 5:0] num_int = (num_len_s5 == 6'd0) ? 6'd0 : num_len_s5 - 6'd1;
  wire [ 5:0] den_int = (den_len_s5 == 6'd0) ? 6'd0 : den_len_s5 - 6'd1;

  always @(posedge clk) begin
    num_log_s6 <= {1'b0, num_int, 16'd0} + {6'd0, num_base_s5} + {12'd0, num_interp_s5[20:10]};
    den_log_s6 <= {1'b0, den_int, 16'd0} + {6'd0, den_base_s5} + {12'd0, den_interp_s5[20:10]};
  end

  // Subtract, then scale the difference to 1/256 dB
  reg signed [23:0] diff_s7;
  reg signed [41:0] scaled_s8;

  always @(posedge clk) begin
    diff_s7   <= $signed({1'b0, num_log_s6}) - $signed({1'b0, den_log_s6});
    scaled_s8 <= diff_s7 * LOG_SCALE;
  end

  // Round, saturate and apply the special cases
  // The rounded-away bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [41:0] rounded_full = scaled_s8 + 42'sd2097152;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [19:0] rounded = rounded_full[41:22];
  reg [15:0] code_s9;

  always @(posedge clk) begin
    if (zero_q[STAGES-2]) code_s9 <= 16'h7fff;
    else if (negative_q[STAGES-2]) code_s9 <= 16'h8000;
    else if (rounded > 20'sd32767) code_s9 <= 16'h7fff;
    else if (rounded < -20'sd32768) code_s9 <= 16'h8000;
    else code_s9 <= rounded[15:0];
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_code  = code_s9;
  assign out_side  = side_q[STAGES-1];

endmodule
