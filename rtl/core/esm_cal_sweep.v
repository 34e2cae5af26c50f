// Calibration sweeps of one subband

module esm_cal_sweep (
    clk,
    rst_n,
    reg_dp_clear,
    sw_start,
    sw_band,
    sw_ref,
    sw_sweeps,
    sw_nonzero,
    sw_phase1,
    sw_q_rd_en,
    sw_q_rd_addr,
    q_rd_data0,
    q_rd_data1,
    sw_cor_valid,
    sw_cor_ant,
    sw_cor_value,
    sw_cor_sat,
    cor_ready,
    sw_busy,
    sw_done
);

  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_desc.vh"
  `include "esm_option.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = ANT_PER_SLICE;
  localparam integer TERMS = 2 * LANES;
  localparam integer ADDR_W = 12;
  localparam integer Q_W = 24;
  localparam integer Q_WORD_W = LANES * 2 * Q_W;
  localparam integer B_W = 24;
  localparam integer B_FRAC = 18;
  localparam integer PRODUCT_W = Q_W + B_W + 1;
  localparam integer SUM1_W = PRODUCT_W + 1;
  localparam integer SUM2_W = PRODUCT_W + 2;
  localparam integer SUM3_W = PRODUCT_W + 3;
  localparam integer ACC_W = 56;
  localparam integer COR_PART_W = COR_W / 2;
  localparam integer COR_SHIFT = B_FRAC - COR_FRAC;
  localparam integer PIPE_STAGES = 11;
  localparam integer PASS_W = 5;
  localparam integer V_W = 25;
  localparam integer RM_W = 24;
  localparam integer RM_HALF_W = 12;
  localparam integer T_W = 5;
  localparam integer SCALE_W = RM_W + T_W;
  localparam integer SCALE_LSB = 2 * Q_W;
  localparam integer SCALED_W = V_W + RM_W;
  localparam integer DEFAULT_SWEEPS = 8;
  localparam [B_W-1:0] B_ONE = 24'd262144;

  localparam integer ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_ROWS = 3'd1;
  localparam [ST_W-1:0] ST_CM_WAIT = 3'd2;
  localparam [ST_W-1:0] ST_CM_ROWS = 3'd3;
  localparam [ST_W-1:0] ST_CM_FACTOR = 3'd4;
  localparam [ST_W-1:0] ST_CM_SCALE = 3'd5;
  localparam [ST_W-1:0] ST_STREAM = 3'd6;
  localparam integer SCALE_COUNT_W = 7;
  localparam integer SCALE_LATENCY = 3;
  localparam integer SCALE_END = NUM_ANT + SCALE_LATENCY - 1;

  input clk;
  input rst_n;
  input reg_dp_clear;
  input sw_start;
  input [CAL_SB_W-1:0] sw_band;
  input [ANT_W-1:0] sw_ref;
  input [DESC_SWEEPS_W-1:0] sw_sweeps;
  input [NUM_ANT-1:0] sw_nonzero;
  input [NUM_ANT-1:0] sw_phase1;
  output sw_q_rd_en;
  output [ADDR_W-1:0] sw_q_rd_addr;
  input [Q_WORD_W-1:0] q_rd_data0;
  input [Q_WORD_W-1:0] q_rd_data1;
  output sw_cor_valid;
  output [ANT_W-1:0] sw_cor_ant;
  output [COR_W-1:0] sw_cor_value;
  output sw_cor_sat;
  input cor_ready;
  output sw_busy;
  output sw_done;

  reg [ST_W-1:0] state_q;
  reg [CAL_SB_W-1:0] band_q;
  reg [ANT_W-1:0] ref_q;
  reg [PASS_W-1:0] last_pass_q;
  reg [PASS_W-1:0] pass_q;
  reg [ANT_W-1:0] row_q;
  reg [2:0] phase_q;
  reg [ANT_W:0] stream_q;
  reg [SCALE_COUNT_W-1:0] scale_count_q;
  reg final_pass_q;
  reg done_q;
  reg cor_valid_q;
  reg [ANT_W-1:0] cor_ant_q;
  reg [COR_W-1:0] cor_value_q;
  reg cor_sat_q;
  reg [NUM_ANT-1:0] b_sat_q;
  reg signed [B_W-1:0] b_re_q[0:NUM_ANT-1];
  reg signed [B_W-1:0] b_im_q[0:NUM_ANT-1];

  reg [PIPE_STAGES-1:0] pipe_valid_q;
  reg [PIPE_STAGES-1:0] pipe_last_q;
  reg [PIPE_STAGES-1:0] pipe_first_q;
  reg [PIPE_STAGES-1:0] pipe_start_a_q;
  reg [PIPE_STAGES-1:0] pipe_start_b_q;
  reg [PIPE_STAGES-1:0] pipe_common_q;
  reg [ANT_W-1:0] pipe_row_q[0:PIPE_STAGES-1];

  integer ant;
  integer stage;

  // Hold a group's first row until every earlier row is written back
  wire pipe_busy = |pipe_valid_q;
  wire group_start = (row_q[1:0] == 2'b00) && (phase_q == 3'd0);
  wire common_pass = (state_q == ST_CM_ROWS);
  // The bound checker watches the factor wait
  /* verilator lint_off UNUSEDSIGNAL */
  wire cm_factor_wait = (state_q == ST_CM_FACTOR);
  /* verilator lint_on UNUSEDSIGNAL */
  wire cm_scaling = (state_q == ST_CM_SCALE);
  wire issue = ((state_q == ST_ROWS) && !(group_start && pipe_busy)) || common_pass;
  wire [2:0] pair_index = row_q[5:3] + 3'd1 + phase_q;
  wire last_phase = (phase_q == 3'd7);
  wire last_row = (row_q == {ANT_W{1'b1}});
  wire last_pass = (pass_q == last_pass_q);
  wire start_a = (pass_q == {PASS_W{1'b0}});
  wire start_b = (pass_q == {{(PASS_W - 1) {1'b0}}, 1'b1});
  wire start_pass = start_a || start_b;
  wire cm_alpha_valid;
  wire [B_W-1:0] cm_alpha_re;
  wire [B_W-1:0] cm_alpha_im;

  // Two start passes, then the sweeps, 0 selecting the default
  wire [PASS_W-1:0] sweeps_used = (sw_sweeps == {DESC_SWEEPS_W{1'b0}}) ?
      DEFAULT_SWEEPS[PASS_W-1:0] : {{(PASS_W - DESC_SWEEPS_W) {1'b0}}, sw_sweeps};

  // Sequence sweeps, rows and the correction stream
  wire stream_take = (state_q == ST_STREAM) && (!cor_valid_q || cor_ready) &&
      (stream_q != NUM_ANT[ANT_W:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      band_q <= {CAL_SB_W{1'b0}};
      ref_q <= {ANT_W{1'b0}};
      last_pass_q <= {PASS_W{1'b0}};
      pass_q <= {PASS_W{1'b0}};
      row_q <= {ANT_W{1'b0}};
      phase_q <= 3'd0;
      stream_q <= {(ANT_W + 1) {1'b0}};
      scale_count_q <= {SCALE_COUNT_W{1'b0}};
      final_pass_q <= 1'b0;
      done_q <= 1'b0;
    end else if (reg_dp_clear) begin
      state_q <= ST_IDLE;
      pass_q <= {PASS_W{1'b0}};
      row_q <= {ANT_W{1'b0}};
      phase_q <= 3'd0;
      stream_q <= {(ANT_W + 1) {1'b0}};
      scale_count_q <= {SCALE_COUNT_W{1'b0}};
      final_pass_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (sw_start) begin
            band_q <= sw_band;
            ref_q <= sw_ref;
            last_pass_q <= sweeps_used + 1'b1;
            pass_q <= {PASS_W{1'b0}};
            row_q <= {ANT_W{1'b0}};
            phase_q <= 3'd0;
            stream_q <= {(ANT_W + 1) {1'b0}};
            state_q <= ST_ROWS;
          end
        end
        ST_ROWS: begin
          if (issue) begin
            phase_q <= phase_q + 1'b1;
            if (last_phase) begin
              row_q <= row_q + 1'b1;
              if (last_row) begin
                pass_q <= pass_q + 1'b1;
                final_pass_q <= last_pass;
                if (!start_pass) state_q <= ST_CM_WAIT;
              end
            end
          end
        end
        ST_CM_WAIT: begin
          if (!pipe_busy) state_q <= ST_CM_ROWS;
        end
        ST_CM_ROWS: begin
          phase_q <= phase_q + 1'b1;
          if (last_phase) begin
            row_q <= row_q + 1'b1;
            if (last_row) state_q <= ST_CM_FACTOR;
          end
        end
        ST_CM_FACTOR: begin
          scale_count_q <= {SCALE_COUNT_W{1'b0}};
          if (cm_alpha_valid) state_q <= ST_CM_SCALE;
        end
        ST_CM_SCALE: begin
          scale_count_q <= scale_count_q + 1'b1;
          if (scale_count_q == SCALE_END[SCALE_COUNT_W-1:0]) begin
            state_q <= final_pass_q ? ST_STREAM : ST_ROWS;
          end
        end
        ST_STREAM: begin
          if (stream_take) stream_q <= stream_q + 1'b1;
          if ((stream_q == NUM_ANT[ANT_W:0]) && (!cor_valid_q || cor_ready)) begin
            state_q <= ST_IDLE;
            done_q  <= 1'b1;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign sw_q_rd_en   = issue;
  assign sw_q_rd_addr = {band_q, row_q, pair_index};

  // Track rows down the pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= {PIPE_STAGES{1'b0}};
    end else if (reg_dp_clear) begin
      pipe_valid_q <= {PIPE_STAGES{1'b0}};
    end else begin
      pipe_valid_q <= {pipe_valid_q[PIPE_STAGES-2:0], issue};
    end
  end

  always @(posedge clk) begin
    pipe_last_q <= {pipe_last_q[PIPE_STAGES-2:0], last_phase};
    pipe_first_q <= {pipe_first_q[PIPE_STAGES-2:0], phase_q == 3'd0};
    pipe_start_a_q <= {pipe_start_a_q[PIPE_STAGES-2:0], start_a};
    pipe_start_b_q <= {pipe_start_b_q[PIPE_STAGES-2:0], start_b};
    pipe_common_q <= {pipe_common_q[PIPE_STAGES-2:0], common_pass};
    pipe_row_q[0] <= row_q;
    for (stage = 1; stage < PIPE_STAGES; stage = stage + 1) begin
      pipe_row_q[stage] <= pipe_row_q[stage-1];
    end
  end

  // Multiply eight terms per cycle
  // The row's own group is zero in the sweeps. In a start pass its entry 0 is the start value,
  // taken times 1.0, and pass B keeps only the columns of the phase-1 antennas. The common-mode
  // pass drops the reference column.
  reg [TERMS*B_W-1:0] b_re_sel_q;
  reg [TERMS*B_W-1:0] b_im_sel_q;
  reg [TERMS-1:0] zero_q;
  reg [TERMS-1:0] own_q;
  wire signed [PRODUCT_W-1:0] product_re[0:TERMS-1];
  wire signed [PRODUCT_W-1:0] product_im[0:TERMS-1];

  genvar term;
  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      localparam integer BANK = term / LANES;
      localparam integer ENTRY = term % LANES;
      // Each term reads one entry of its bank's word
      /* verilator lint_off UNUSEDSIGNAL */
      wire [Q_WORD_W-1:0] word = (BANK == 0) ? q_rd_data0 : q_rd_data1;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [Q_W-1:0] q_re = zero_q[term] ? {Q_W{1'b0}} : word[ENTRY*2*Q_W+:Q_W];
      wire signed [Q_W-1:0] q_im = zero_q[term] ? {Q_W{1'b0}} : word[ENTRY*2*Q_W+Q_W+:Q_W];
      wire [ANT_W-1:0] column = {pair_index, BANK[0], ENTRY[1:0]};
      wire own = (column[5:2] == row_q[5:2]);
      wire start_value = own && start_pass && (ENTRY == 0);
      wire common_ref = common_pass && (column == ref_q);
      // The multiplier's valid is replaced by the pipeline's own
      /* verilator lint_off UNUSEDSIGNAL */
      wire product_valid;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        b_re_sel_q[term*B_W+:B_W] <= start_value ? B_ONE : b_re_q[column];
        b_im_sel_q[term*B_W+:B_W] <= start_value ? {B_W{1'b0}} : b_im_q[column];
        own_q[term] <= own;
        if (own) zero_q[term] <= !start_value;
        else zero_q[term] <= start_a || (start_b && !sw_phase1[column]) || common_ref;
      end

      esm_cmul3 #(
          .A_WIDTH(Q_W),
          .B_WIDTH(B_W)
      ) u_mul (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(pipe_valid_q[0]),
          .in_conj(1'b0),
          .in_a_re(q_re),
          .in_a_im(q_im),
          .in_b_re(b_re_sel_q[term*B_W+:B_W]),
          .in_b_im(b_im_sel_q[term*B_W+:B_W]),
          .out_valid(product_valid),
          .out_re(product_re[term]),
          .out_im(product_im[term])
      );
    end
  endgenerate

  // Sum the eight products in three levels
  reg signed [SUM1_W-1:0] sum1_re_q[0:3];
  reg signed [SUM1_W-1:0] sum1_im_q[0:3];
  reg signed [SUM2_W-1:0] sum2_re_q[0:1];
  reg signed [SUM2_W-1:0] sum2_im_q[0:1];
  reg signed [SUM3_W-1:0] sum3_re_q;
  reg signed [SUM3_W-1:0] sum3_im_q;
  reg signed [ACC_W-1:0] acc_re_q;
  reg signed [ACC_W-1:0] acc_im_q;
  integer pair;

  always @(posedge clk) begin
    for (pair = 0; pair < 4; pair = pair + 1) begin
      sum1_re_q[pair] <= product_re[2*pair] + product_re[2*pair+1];
      sum1_im_q[pair] <= product_im[2*pair] + product_im[2*pair+1];
    end
    for (pair = 0; pair < 2; pair = pair + 1) begin
      sum2_re_q[pair] <= sum1_re_q[2*pair] + sum1_re_q[2*pair+1];
      sum2_im_q[pair] <= sum1_im_q[2*pair] + sum1_im_q[2*pair+1];
    end
    sum3_re_q <= sum2_re_q[0] + sum2_re_q[1];
    sum3_im_q <= sum2_im_q[0] + sum2_im_q[1];
  end

  // Accumulate a row over its eight cycles
  localparam integer ACC_STAGE = 6;
  wire acc_first = pipe_first_q[ACC_STAGE];
  wire signed [ACC_W-1:0] sum3_re_wide = {{(ACC_W - SUM3_W) {sum3_re_q[SUM3_W-1]}}, sum3_re_q};
  wire signed [ACC_W-1:0] sum3_im_wide = {{(ACC_W - SUM3_W) {sum3_im_q[SUM3_W-1]}}, sum3_im_q};

  always @(posedge clk) begin
    if (pipe_valid_q[ACC_STAGE]) begin
      acc_re_q <= acc_first ? sum3_re_wide : acc_re_q + sum3_re_wide;
      acc_im_q <= acc_first ? sum3_im_wide : acc_im_q + sum3_im_wide;
    end
  end

  // Pick up the start scale from the row's own-group word
  localparam integer SCALE_DELAY = ACC_STAGE;
  wire [SCALE_W-1:0] scale_word0 = own_q[1] ? q_rd_data0[SCALE_LSB+:SCALE_W] : {SCALE_W{1'b0}};
  wire [SCALE_W-1:0] scale_word1 = own_q[LANES+1] ? q_rd_data1[SCALE_LSB+:SCALE_W] :
      {SCALE_W{1'b0}};
  reg [SCALE_W-1:0] scale_pipe_q[1:SCALE_DELAY];
  reg [SCALE_W-1:0] scale_acc_q;
  integer scale_stage;

  always @(posedge clk) begin
    scale_pipe_q[1] <= scale_word0 | scale_word1;
    for (scale_stage = 2; scale_stage <= SCALE_DELAY; scale_stage = scale_stage + 1) begin
      scale_pipe_q[scale_stage] <= scale_pipe_q[scale_stage-1];
    end
    if (pipe_valid_q[ACC_STAGE]) begin
      scale_acc_q <= acc_first ? scale_pipe_q[SCALE_DELAY] :
          (scale_acc_q | scale_pipe_q[SCALE_DELAY]);
    end
  end

  // Round the row sum to v, with the identity scale in the sweeps
  localparam integer V_STAGE = 7;
  localparam signed [ACC_W-1:0] ACC_HALF = 56'sd131072;
  localparam signed [ACC_W-1:0] V_MAX = 56'sd16777215;
  localparam signed [ACC_W-1:0] V_MIN = -56'sd16777216;
  localparam [SCALE_W-1:0] SCALE_IDENTITY = {5'd23, 24'h800000};
  wire signed [ACC_W-1:0] round_re = (acc_re_q + ACC_HALF) >>> B_FRAC;
  wire signed [ACC_W-1:0] round_im = (acc_im_q + ACC_HALF) >>> B_FRAC;
  wire v_re_high = (round_re > V_MAX);
  wire v_re_low = (round_re < V_MIN);
  wire v_im_high = (round_im > V_MAX);
  wire v_im_low = (round_im < V_MIN);
  wire start_row = pipe_start_a_q[V_STAGE] || pipe_start_b_q[V_STAGE];
  reg signed [V_W-1:0] v_re_q;
  reg signed [V_W-1:0] v_im_q;
  reg [RM_W-1:0] rm_q;
  reg [T_W-1:0] t_q;
  reg v_sat_q;

  always @(posedge clk) begin
    v_re_q <= v_re_high ? V_MAX[V_W-1:0] : (v_re_low ? V_MIN[V_W-1:0] : round_re[V_W-1:0]);
    v_im_q <= v_im_high ? V_MAX[V_W-1:0] : (v_im_low ? V_MIN[V_W-1:0] : round_im[V_W-1:0]);
    v_sat_q <= v_re_high || v_re_low || v_im_high || v_im_low;
    {t_q, rm_q} <= start_row ? scale_acc_q : SCALE_IDENTITY;
  end

  // Scale by rm in two halves
  localparam integer PART_W = V_W + RM_HALF_W + 1;
  reg signed [PART_W-1:0] high_re_q;
  reg signed [PART_W-1:0] high_im_q;
  reg signed [PART_W-1:0] low_re_q;
  reg signed [PART_W-1:0] low_im_q;
  reg [T_W-1:0] t_s9;
  reg v_sat_s9;

  always @(posedge clk) begin
    high_re_q <= v_re_q * $signed({1'b0, rm_q[RM_W-1:RM_HALF_W]});
    high_im_q <= v_im_q * $signed({1'b0, rm_q[RM_W-1:RM_HALF_W]});
    low_re_q <= v_re_q * $signed({1'b0, rm_q[RM_HALF_W-1:0]});
    low_im_q <= v_im_q * $signed({1'b0, rm_q[RM_HALF_W-1:0]});
    t_s9 <= t_q;
    v_sat_s9 <= v_sat_q;
  end

  // Add the halves with the rounding bias of the shift
  localparam integer FULL_W = SCALED_W + 1;
  wire signed [FULL_W-1:0] half_t = (t_s9 == {T_W{1'b0}}) ? {FULL_W{1'b0}} : ($signed(
      {{(FULL_W - 1) {1'b0}}, 1'b1}
  ) <<< (t_s9 - 1'b1));
  wire signed [FULL_W-1:0] full_re = ($signed(
      {{(FULL_W - PART_W) {high_re_q[PART_W-1]}}, high_re_q}
  ) <<< RM_HALF_W) + $signed(
      {{(FULL_W - PART_W) {low_re_q[PART_W-1]}}, low_re_q}
  ) + half_t;
  wire signed [FULL_W-1:0] full_im = ($signed(
      {{(FULL_W - PART_W) {high_im_q[PART_W-1]}}, high_im_q}
  ) <<< RM_HALF_W) + $signed(
      {{(FULL_W - PART_W) {low_im_q[PART_W-1]}}, low_im_q}
  ) + half_t;
  reg signed [FULL_W-1:0] full_re_q;
  reg signed [FULL_W-1:0] full_im_q;
  reg [T_W-1:0] t_s10;
  reg v_sat_s10;

  always @(posedge clk) begin
    full_re_q <= full_re;
    full_im_q <= full_im;
    t_s10 <= t_s9;
    v_sat_s10 <= v_sat_s9;
  end

  // Shift, saturate and write back b
  localparam integer WB_STAGE = 10;
  localparam signed [FULL_W-1:0] B_MAX = 50'sd8388607;
  localparam signed [FULL_W-1:0] B_MIN = -50'sd8388608;
  wire signed [FULL_W-1:0] shifted_re = full_re_q >>> t_s10;
  wire signed [FULL_W-1:0] shifted_im = full_im_q >>> t_s10;
  wire b_re_high = (shifted_re > B_MAX);
  wire b_re_low = (shifted_re < B_MIN);
  wire b_im_high = (shifted_im > B_MAX);
  wire b_im_low = (shifted_im < B_MIN);
  wire [B_W-1:0] new_re = b_re_high ? B_MAX[B_W-1:0] : (b_re_low ? B_MIN[B_W-1:0] :
      shifted_re[B_W-1:0]);
  wire [B_W-1:0] new_im = b_im_high ? B_MAX[B_W-1:0] : (b_im_low ? B_MIN[B_W-1:0] :
      shifted_im[B_W-1:0]);
  wire new_sat = v_sat_s10 || b_re_high || b_re_low || b_im_high || b_im_low;
  wire [ANT_W-1:0] wb_row = pipe_row_q[WB_STAGE];
  wire wb_pass_ok = pipe_start_a_q[WB_STAGE] ? sw_phase1[wb_row] :
      (pipe_start_b_q[WB_STAGE] ? !sw_phase1[wb_row] : 1'b1);
  wire wb_write = pipe_valid_q[WB_STAGE] && pipe_last_q[WB_STAGE] && (wb_row != ref_q) &&
      sw_nonzero[wb_row] && wb_pass_ok && !pipe_common_q[WB_STAGE];

  // Capture the reference column entry of each row
  localparam integer CM_STAGE = 8;
  reg ref_hit_q;
  reg [2*Q_W-1:0] ref_entry_q[1:CM_STAGE];
  wire [Q_WORD_W-1:0] ref_word = ref_q[2] ? q_rd_data1 : q_rd_data0;
  wire [2*Q_W-1:0] ref_entry = ref_hit_q ? ref_word[ref_q[1:0]*2*Q_W+:2*Q_W] : {(2 * Q_W) {1'b0}};
  integer cm_stage;

  always @(posedge clk) begin
    ref_hit_q <= (pair_index == ref_q[5:3]) && (row_q[5:2] != ref_q[5:2]);
    ref_entry_q[1] <= pipe_first_q[0] ? ref_entry : (ref_entry_q[1] | ref_entry);
    for (cm_stage = 2; cm_stage <= CM_STAGE; cm_stage = cm_stage + 1) begin
      ref_entry_q[cm_stage] <= ref_entry_q[cm_stage-1];
    end
  end

  // Sum the common-mode factor over the rows
  wire [ANT_W-1:0] cm_row = pipe_row_q[CM_STAGE];

  esm_cal_common u_common (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .cm_row_valid(pipe_valid_q[CM_STAGE] && pipe_last_q[CM_STAGE] && pipe_common_q[CM_STAGE]),
      .cm_row_used((cm_row != ref_q) && sw_nonzero[cm_row]),
      .cm_row_first(cm_row == {ANT_W{1'b0}}),
      .cm_row_last(cm_row == {ANT_W{1'b1}}),
      .cm_u_re(b_re_q[cm_row]),
      .cm_u_im(b_im_q[cm_row]),
      .cm_v_re(v_re_q),
      .cm_v_im(v_im_q),
      .cm_q_re(ref_entry_q[CM_STAGE][Q_W-1:0]),
      .cm_q_im(ref_entry_q[CM_STAGE][2*Q_W-1:Q_W]),
      .cm_alpha_valid(cm_alpha_valid),
      .cm_alpha_re(cm_alpha_re),
      .cm_alpha_im(cm_alpha_im)
  );

  // Scale every row by alpha, one row per cycle
  reg signed [B_W-1:0] alpha_re_q;
  reg signed [B_W-1:0] alpha_im_q;
  reg [SCALE_LATENCY-1:0] scale_valid_q;
  reg [ANT_W-1:0] scale_row_q[0:SCALE_LATENCY-1];
  wire [ANT_W-1:0] scale_row = scale_count_q[ANT_W-1:0];
  wire scale_issue = cm_scaling && !scale_count_q[ANT_W] && (scale_row != ref_q) &&
      sw_nonzero[scale_row];
  wire [ANT_W-1:0] scaled_row = scale_row_q[SCALE_LATENCY-1];
  wire scaled_valid = scale_valid_q[SCALE_LATENCY-1];
  wire signed [2*B_W:0] scaled_product_re;
  wire signed [2*B_W:0] scaled_product_im;
  integer scale_stage_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_q <= {SCALE_LATENCY{1'b0}};
    end else if (reg_dp_clear) begin
      scale_valid_q <= {SCALE_LATENCY{1'b0}};
    end else begin
      scale_valid_q <= {scale_valid_q[SCALE_LATENCY-2:0], scale_issue};
    end
  end

  always @(posedge clk) begin
    if (cm_alpha_valid) begin
      alpha_re_q <= cm_alpha_re;
      alpha_im_q <= cm_alpha_im;
    end
    scale_row_q[0] <= scale_row;
    for (
        scale_stage_index = 1;
        scale_stage_index < SCALE_LATENCY;
        scale_stage_index = scale_stage_index + 1
    ) begin
      scale_row_q[scale_stage_index] <= scale_row_q[scale_stage_index-1];
    end
  end

  // The multiplier's valid is replaced by the scaling pipeline's own, which a datapath reset clears
  /* verilator lint_off UNUSEDSIGNAL */
  wire scale_product_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  esm_cmul3 #(
      .A_WIDTH(B_W),
      .B_WIDTH(B_W)
  ) u_scale_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(scale_issue),
      .in_conj(1'b0),
      .in_a_re(alpha_re_q),
      .in_a_im(alpha_im_q),
      .in_b_re(b_re_q[scale_row]),
      .in_b_im(b_im_q[scale_row]),
      .out_valid(scale_product_valid),
      .out_re(scaled_product_re),
      .out_im(scaled_product_im)
  );

  localparam integer SCALE_SUM_W = 2 * B_W + 1;
  localparam signed [SCALE_SUM_W-1:0] SCALE_HALF = 49'sd131072;
  localparam signed [SCALE_SUM_W-1:0] SCALE_MAX = 49'sd8388607;
  localparam signed [SCALE_SUM_W-1:0] SCALE_MIN = -49'sd8388608;
  wire signed [SCALE_SUM_W-1:0] scaled_re = (scaled_product_re + SCALE_HALF) >>> B_FRAC;
  wire signed [SCALE_SUM_W-1:0] scaled_im = (scaled_product_im + SCALE_HALF) >>> B_FRAC;
  wire scaled_re_high = (scaled_re > SCALE_MAX);
  wire scaled_re_low = (scaled_re < SCALE_MIN);
  wire scaled_im_high = (scaled_im > SCALE_MAX);
  wire scaled_im_low = (scaled_im < SCALE_MIN);
  wire [B_W-1:0] scaled_new_re = scaled_re_high ? SCALE_MAX[B_W-1:0] :
      (scaled_re_low ? SCALE_MIN[B_W-1:0] : scaled_re[B_W-1:0]);
  wire [B_W-1:0] scaled_new_im = scaled_im_high ? SCALE_MAX[B_W-1:0] :
      (scaled_im_low ? SCALE_MIN[B_W-1:0] : scaled_im[B_W-1:0]);
  wire scaled_sat = scaled_re_high || scaled_re_low || scaled_im_high || scaled_im_low;

  always @(posedge clk) begin
    if ((state_q == ST_IDLE) && sw_start) begin
      for (ant = 0; ant < NUM_ANT; ant = ant + 1) begin
        b_re_q[ant] <= B_ONE;
        b_im_q[ant] <= {B_W{1'b0}};
      end
    end else if (wb_write) begin
      b_re_q[wb_row] <= new_re;
      b_im_q[wb_row] <= new_im;
    end else if (scaled_valid) begin
      b_re_q[scaled_row] <= scaled_new_re;
      b_im_q[scaled_row] <= scaled_new_im;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_sat_q <= {NUM_ANT{1'b0}};
    end else if ((state_q == ST_IDLE) && sw_start) begin
      b_sat_q <= {NUM_ANT{1'b0}};
    end else if (wb_write && new_sat) begin
      b_sat_q[wb_row] <= 1'b1;
    end else if (scaled_valid && scaled_sat) begin
      b_sat_q[scaled_row] <= 1'b1;
    end
  end

  // Round the corrections and stream them out
  wire [ANT_W-1:0] stream_ant = stream_q[ANT_W-1:0];
  localparam signed [B_W:0] COR_HALF = 25'sd8;
  localparam signed [B_W:0] COR_MAX = 25'sd524287;
  localparam signed [B_W:0] COR_MIN = -25'sd524288;
  wire signed [B_W:0] cor_re_round = ($signed(
      {b_re_q[stream_ant][B_W-1], b_re_q[stream_ant]}
  ) + COR_HALF) >>> COR_SHIFT;
  wire signed [B_W:0] cor_im_round = ($signed(
      {b_im_q[stream_ant][B_W-1], b_im_q[stream_ant]}
  ) + COR_HALF) >>> COR_SHIFT;
  wire cor_re_high = (cor_re_round > COR_MAX);
  wire cor_re_low = (cor_re_round < COR_MIN);
  wire cor_im_high = (cor_im_round > COR_MAX);
  wire cor_im_low = (cor_im_round < COR_MIN);
  wire [COR_PART_W-1:0] cor_re = cor_re_high ? COR_MAX[COR_PART_W-1:0] :
      (cor_re_low ? COR_MIN[COR_PART_W-1:0] : cor_re_round[COR_PART_W-1:0]);
  wire [COR_PART_W-1:0] cor_im = cor_im_high ? COR_MAX[COR_PART_W-1:0] :
      (cor_im_low ? COR_MIN[COR_PART_W-1:0] : cor_im_round[COR_PART_W-1:0]);
  wire cor_sat = b_sat_q[stream_ant] || cor_re_high || cor_re_low || cor_im_high || cor_im_low;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_valid_q <= 1'b0;
      cor_ant_q   <= {ANT_W{1'b0}};
      cor_value_q <= {COR_W{1'b0}};
      cor_sat_q   <= 1'b0;
    end else if (reg_dp_clear) begin
      cor_valid_q <= 1'b0;
    end else if (stream_take) begin
      cor_valid_q <= 1'b1;
      cor_ant_q   <= stream_ant;
      cor_value_q <= {cor_im, cor_re};
      cor_sat_q   <= cor_sat;
    end else if (cor_ready) begin
      cor_valid_q <= 1'b0;
    end
  end

  assign sw_cor_valid = cor_valid_q;
  assign sw_cor_ant = cor_ant_q;
  assign sw_cor_value = cor_value_q;
  assign sw_cor_sat = cor_sat_q;
  assign sw_busy = (state_q != ST_IDLE);
  assign sw_done = done_q;

endmodule
