// Calibration precompute pass 2: the Q entries of one subband

module esm_cal_qword (
    clk,
    rst_n,
    reg_dp_clear,
    pass2_read,
    pass2_compute,
    block_index,
    block_phase,
    pair_g_q,
    pair_k_q,
    resp_rd_data0,
    resp_rd_data1,
    sol_valid,
    sol_mask,
    row_xs,
    lengths,
    recips,
    nonzero_q,
    c_valid_c8,
    c_row_c8,
    c_col_c8,
    q_word_c8
);

  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_option.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GROUPS = NUM_SLICES;
  localparam integer PAIRS = GROUPS * GROUPS;
  localparam integer X_W = 6;
  localparam integer LANES = ANT_PER_SLICE;
  localparam integer RESP_WORD_W = LANES * CAL_RESP_W + X_W;
  localparam integer Q_W = 24;
  localparam integer Q_FRAC = 18;
  localparam integer Q_WORD_W = LANES * 2 * Q_W;
  localparam integer LEN_W = 6;
  localparam integer RECIP_W = 24;
  localparam integer U_W = 26;
  localparam integer W_W = 51;
  localparam integer RND_W = 52;
  localparam integer SPLIT_W = 26;
  localparam integer HIGH_W = MANT_W + U_W - SPLIT_W;
  localparam integer SHIFT_W = 9;
  localparam integer WIDE_W = 77;
  localparam integer SHIFT_MIN = -25;
  localparam integer SHIFT_MAX = 51;
  localparam signed [SHIFT_W-1:0] Q_FRAC_SHIFT = Q_FRAC[SHIFT_W-1:0];
  localparam signed [SHIFT_W-1:0] SHIFT_LOW = SHIFT_MIN[SHIFT_W-1:0];
  localparam signed [SHIFT_W-1:0] SHIFT_HIGH = SHIFT_MAX[SHIFT_W-1:0];
  localparam signed [2*MANT_W+1:0] ROUND_HALF = 50'sd4194304;

  input clk;
  input rst_n;
  input reg_dp_clear;

  // Pass 2 read and compute slots of the sequencer
  input pass2_read;
  input pass2_compute;
  // Only the parity of the block selects the buffer half
  /* verilator lint_off UNUSEDSIGNAL */
  input [7:0] block_index;
  /* verilator lint_on UNUSEDSIGNAL */
  input [3:0] block_phase;
  input [3:0] pair_g_q;
  input [3:0] pair_k_q;

  // Response RAM words of the two banks
  input [RESP_WORD_W-1:0] resp_rd_data0;
  input [RESP_WORD_W-1:0] resp_rd_data1;

  // Solve inputs and the results of pass 1 and the reciprocals
  input [PAIRS-1:0] sol_valid;
  input [NUM_ANT-1:0] sol_mask;
  input [GROUPS*X_W-1:0] row_xs;
  input [NUM_ANT*LEN_W-1:0] lengths;
  input [NUM_ANT*RECIP_W-1:0] recips;
  input [NUM_ANT-1:0] nonzero_q;

  // Q words
  output reg c_valid_c8;
  output reg [5:0] c_row_c8;
  output reg [3:0] c_col_c8;
  output reg [Q_WORD_W-1:0] q_word_c8;

  wire [X_W-1:0] row_x[0:GROUPS-1];
  wire [LEN_W-1:0] length_q[0:NUM_ANT-1];
  wire [RECIP_W-1:0] recip_q[0:NUM_ANT-1];

  genvar lane;
  genvar index;
  generate
    for (index = 0; index < GROUPS; index = index + 1) begin : g_row_x
      assign row_x[index] = row_xs[index*X_W+:X_W];
    end

    for (index = 0; index < NUM_ANT; index = index + 1) begin : g_ant
      assign length_q[index] = lengths[index*LEN_W+:LEN_W];
      assign recip_q[index]  = recips[index*RECIP_W+:RECIP_W];
    end
  endgenerate

  // Buffer two blocks in turn, W1[a] in slot a and W2[a] in slot 4 + a
  reg [RESP_WORD_W-1:0] block_q[0:15];
  reg read_valid_r1;
  reg [3:0] read_slot_r1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_valid_r1 <= 1'b0;
    else if (reg_dp_clear) read_valid_r1 <= 1'b0;
    else read_valid_r1 <= pass2_read;
  end

  always @(posedge clk) begin
    read_slot_r1 <= {block_index[0], block_phase[1:0], 1'b0};
    if (read_valid_r1) begin
      block_q[read_slot_r1] <= resp_rd_data0;
      block_q[read_slot_r1+1'b1] <= resp_rd_data1;
    end
  end

  // Compute row 4G + e in phase e < 4 and row 4K + e - 4 in the other phases
  wire compute_select = ~block_index[0];
  wire [2:0] compute_row = block_phase[2:0];
  reg [3:0] done_g_q;
  reg [3:0] done_k_q;

  always @(posedge clk) begin
    if (block_phase == 4'd7) begin
      done_g_q <= pair_g_q;
      done_k_q <= pair_k_q;
    end
  end

  wire [3:0] row_group = compute_row[2] ? done_k_q : done_g_q;
  wire [3:0] col_group = compute_row[2] ? done_g_q : done_k_q;
  wire [5:0] row_ant = {row_group, compute_row[1:0]};
  wire compute_pair_ok = sol_valid[{done_g_q, done_k_q}] && sol_valid[{done_k_q, done_g_q}];
  wire [RESP_WORD_W-1:0] row_word = block_q[{compute_select, compute_row}];

  reg c_valid_c1;
  reg c_valid_c2;
  reg c_valid_c3;
  reg c_valid_c4;
  reg c_valid_c5;
  reg c_valid_c6;
  reg c_valid_c7;
  reg [5:0] c_row_c1;
  reg [5:0] c_row_c2;
  reg [5:0] c_row_c3;
  reg [5:0] c_row_c4;
  reg [5:0] c_row_c5;
  reg [5:0] c_row_c6;
  reg [5:0] c_row_c7;
  reg [3:0] c_col_c1;
  reg [3:0] c_col_c2;
  reg [3:0] c_col_c3;
  reg [3:0] c_col_c4;
  reg [3:0] c_col_c5;
  reg [3:0] c_col_c6;
  reg [3:0] c_col_c7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_c1 <= 1'b0;
      c_valid_c2 <= 1'b0;
      c_valid_c3 <= 1'b0;
      c_valid_c4 <= 1'b0;
      c_valid_c5 <= 1'b0;
      c_valid_c6 <= 1'b0;
      c_valid_c7 <= 1'b0;
      c_valid_c8 <= 1'b0;
    end else if (reg_dp_clear) begin
      c_valid_c1 <= 1'b0;
      c_valid_c2 <= 1'b0;
      c_valid_c3 <= 1'b0;
      c_valid_c4 <= 1'b0;
      c_valid_c5 <= 1'b0;
      c_valid_c6 <= 1'b0;
      c_valid_c7 <= 1'b0;
      c_valid_c8 <= 1'b0;
    end else begin
      c_valid_c1 <= pass2_compute;
      c_valid_c2 <= c_valid_c1;
      c_valid_c3 <= c_valid_c2;
      c_valid_c4 <= c_valid_c3;
      c_valid_c5 <= c_valid_c4;
      c_valid_c6 <= c_valid_c5;
      c_valid_c7 <= c_valid_c6;
      c_valid_c8 <= c_valid_c7;
    end
  end

  always @(posedge clk) begin
    c_row_c1 <= row_ant;
    c_row_c2 <= c_row_c1;
    c_row_c3 <= c_row_c2;
    c_row_c4 <= c_row_c3;
    c_row_c5 <= c_row_c4;
    c_row_c6 <= c_row_c5;
    c_row_c7 <= c_row_c6;
    c_row_c8 <= c_row_c7;
    c_col_c1 <= col_group;
    c_col_c2 <= c_col_c1;
    c_col_c3 <= c_col_c2;
    c_col_c4 <= c_col_c3;
    c_col_c5 <= c_col_c4;
    c_col_c6 <= c_col_c5;
    c_col_c7 <= c_col_c6;
    c_col_c8 <= c_col_c7;
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_entry
      wire [RESP_WORD_W-1:0] partner_word = block_q[{compute_select, ~compute_row[2], lane[1:0]}];
      wire [5:0] col_ant = {col_group, lane[1:0]};
      wire entry_ok = compute_pair_ok && !sol_mask[row_ant] && !sol_mask[col_ant] && nonzero_q[row_ant];
      wire signed [MANT_W-1:0] m1_i = row_word[lane*CAL_RESP_W+CAL_RESP_RE_LSB+:MANT_W];
      wire signed [MANT_W-1:0] m1_q = row_word[lane*CAL_RESP_W+CAL_RESP_IM_LSB+:MANT_W];
      wire signed [MANT_W-1:0] m2_i =
          partner_word[compute_row[1:0]*CAL_RESP_W+CAL_RESP_RE_LSB+:MANT_W];
      wire signed [MANT_W-1:0] m2_q =
          partner_word[compute_row[1:0]*CAL_RESP_W+CAL_RESP_IM_LSB+:MANT_W];
      wire [X_W-1:0] x1 = row_word[RESP_WORD_W-1-:X_W];
      wire [X_W-1:0] x2 = partner_word[RESP_WORD_W-1-:X_W];
      wire signed [SHIFT_W-1:0] shift_raw = $signed(
          {3'b000, length_q[row_ant]}
      ) + $signed(
          {2'b00, row_x[row_group], 1'b0}
      ) - $signed(
          {3'b000, x1}
      ) - $signed(
          {3'b000, x2}
      ) - Q_FRAC_SHIFT;

      reg signed [MANT_W-1:0] m1_i_c1;
      reg signed [MANT_W-1:0] m1_q_c1;
      reg signed [MANT_W-1:0] m2_i_c1;
      reg signed [MANT_W-1:0] m2_q_c1;
      reg [RECIP_W-1:0] recip_c1;
      reg signed [SHIFT_W-1:0] shift_c1;
      reg signed [MANT_W-1:0] m1_i_c2;
      reg signed [MANT_W-1:0] m1_q_c2;
      reg signed [2*MANT_W:0] scaled_i_c2;
      reg signed [2*MANT_W:0] scaled_q_c2;
      reg signed [SHIFT_W-1:0] shift_c2;
      reg signed [MANT_W-1:0] m1_i_c3;
      reg signed [MANT_W-1:0] m1_q_c3;
      reg signed [U_W-1:0] u_i_c3;
      reg signed [U_W-1:0] u_q_c3;
      reg signed [SHIFT_W-1:0] shift_c3;
      reg signed [MANT_W+U_W-1:0] ii_c4;
      reg signed [MANT_W+U_W-1:0] qq_c4;
      reg signed [MANT_W+U_W-1:0] iq_c4;
      reg signed [MANT_W+U_W-1:0] qi_c4;
      reg signed [SHIFT_W-1:0] shift_c4;
      reg signed [SPLIT_W:0] low_i_c5;
      reg signed [SPLIT_W:0] low_q_c5;
      reg signed [HIGH_W-1:0] high_ii_c5;
      reg signed [HIGH_W-1:0] high_qq_c5;
      reg signed [HIGH_W-1:0] high_iq_c5;
      reg signed [HIGH_W-1:0] high_qi_c5;
      reg signed [SHIFT_W-1:0] shift_c5;
      reg signed [W_W-1:0] w_i_c6;
      reg signed [W_W-1:0] w_q_c6;
      reg signed [SHIFT_W-1:0] shift_c6;
      reg signed [RND_W-1:0] r_i_c7;
      reg signed [RND_W-1:0] r_q_c7;
      reg signed [SHIFT_W-1:0] shift_c7;

      wire signed [2*MANT_W:0] scaled_i = m2_i_c1 * $signed({1'b0, recip_c1});
      wire signed [2*MANT_W:0] scaled_q = m2_q_c1 * $signed({1'b0, recip_c1});
      // Rounded-away bits and the redundant sign bit
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [2*MANT_W+1:0] round_i = {scaled_i_c2[2*MANT_W], scaled_i_c2} + ROUND_HALF;
      wire signed [2*MANT_W+1:0] round_q = (-{scaled_q_c2[2*MANT_W], scaled_q_c2}) + ROUND_HALF;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [SHIFT_W-1:0] shift_right = shift_c6[SHIFT_W-1:0];
      wire signed [RND_W-1:0] half = (shift_c6 > 0) ? ($signed(
          {{(RND_W - 1) {1'b0}}, 1'b1}
      ) <<< (shift_right - 1'b1)) : {RND_W{1'b0}};
      wire signed [WIDE_W-1:0] wide_i = (shift_c7 > 0) ? ($signed(
          {{(WIDE_W - RND_W) {r_i_c7[RND_W-1]}}, r_i_c7}
      ) >>> shift_c7[SHIFT_W-1:0]) : ($signed(
          {{(WIDE_W - RND_W) {r_i_c7[RND_W-1]}}, r_i_c7}
      ) <<< (-shift_c7));
      wire signed [WIDE_W-1:0] wide_q = (shift_c7 > 0) ? ($signed(
          {{(WIDE_W - RND_W) {r_q_c7[RND_W-1]}}, r_q_c7}
      ) >>> shift_c7[SHIFT_W-1:0]) : ($signed(
          {{(WIDE_W - RND_W) {r_q_c7[RND_W-1]}}, r_q_c7}
      ) <<< (-shift_c7));
      // Add the upper halves with the borrow or carry of the lower halves
      wire signed [HIGH_W:0] high_i = $signed(
          {high_ii_c5[HIGH_W-1], high_ii_c5}
      ) - $signed(
          {high_qq_c5[HIGH_W-1], high_qq_c5}
      ) - $signed(
          {{HIGH_W{1'b0}}, low_i_c5[SPLIT_W]}
      );
      wire signed [HIGH_W:0] high_q = $signed(
          {high_iq_c5[HIGH_W-1], high_iq_c5}
      ) + $signed(
          {high_qi_c5[HIGH_W-1], high_qi_c5}
      ) + $signed(
          {{HIGH_W{1'b0}}, low_q_c5[SPLIT_W]}
      );
      wire signed [WIDE_W-1:0] q_max = (1 <<< (Q_W - 1)) - 1;
      wire signed [WIDE_W-1:0] q_min = -(1 <<< (Q_W - 1));
      wire [Q_W-1:0] sat_i = (wide_i > q_max) ? q_max[Q_W-1:0] : ((wide_i < q_min) ? q_min[Q_W-1:0] : wide_i[Q_W-1:0]);
      wire [Q_W-1:0] sat_q = (wide_q > q_max) ? q_max[Q_W-1:0] : ((wide_q < q_min) ? q_min[Q_W-1:0] : wide_q[Q_W-1:0]);

      // Select the pair, scale the reverse response by the reciprocal, multiply, align
      always @(posedge clk) begin
        m1_i_c1  <= entry_ok ? m1_i : {MANT_W{1'b0}};
        m1_q_c1  <= entry_ok ? m1_q : {MANT_W{1'b0}};
        m2_i_c1  <= entry_ok ? m2_i : {MANT_W{1'b0}};
        m2_q_c1  <= entry_ok ? m2_q : {MANT_W{1'b0}};
        recip_c1 <= recip_q[row_ant];
        if (shift_raw < SHIFT_LOW) shift_c1 <= SHIFT_LOW;
        else if (shift_raw > SHIFT_HIGH) shift_c1 <= SHIFT_HIGH;
        else shift_c1 <= shift_raw;
        m1_i_c2 <= m1_i_c1;
        m1_q_c2 <= m1_q_c1;
        scaled_i_c2 <= scaled_i;
        scaled_q_c2 <= scaled_q;
        shift_c2 <= shift_c1;
        m1_i_c3 <= m1_i_c2;
        m1_q_c3 <= m1_q_c2;
        u_i_c3 <= round_i[2*MANT_W:23];
        u_q_c3 <= round_q[2*MANT_W:23];
        shift_c3 <= shift_c2;
        ii_c4 <= m1_i_c3 * u_i_c3;
        qq_c4 <= m1_q_c3 * u_q_c3;
        iq_c4 <= m1_i_c3 * u_q_c3;
        qi_c4 <= m1_q_c3 * u_i_c3;
        shift_c4 <= shift_c3;
        low_i_c5 <= $signed({1'b0, ii_c4[SPLIT_W-1:0]}) - $signed({1'b0, qq_c4[SPLIT_W-1:0]});
        low_q_c5 <= $signed({1'b0, iq_c4[SPLIT_W-1:0]}) + $signed({1'b0, qi_c4[SPLIT_W-1:0]});
        high_ii_c5 <= ii_c4[MANT_W+U_W-1:SPLIT_W];
        high_qq_c5 <= qq_c4[MANT_W+U_W-1:SPLIT_W];
        high_iq_c5 <= iq_c4[MANT_W+U_W-1:SPLIT_W];
        high_qi_c5 <= qi_c4[MANT_W+U_W-1:SPLIT_W];
        shift_c5 <= shift_c4;
        w_i_c6 <= {high_i, low_i_c5[SPLIT_W-1:0]};
        w_q_c6 <= {high_q, low_q_c5[SPLIT_W-1:0]};
        shift_c6 <= shift_c5;
        r_i_c7 <= $signed({w_i_c6[W_W-1], w_i_c6}) + half;
        r_q_c7 <= $signed({w_q_c6[W_W-1], w_q_c6}) + half;
        shift_c7 <= shift_c6;
        q_word_c8[lane*2*Q_W+:2*Q_W] <= {sat_q, sat_i};
      end
    end
  endgenerate

endmodule
