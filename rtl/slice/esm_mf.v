// Matched filter

module esm_mf (
    clk,
    rst_n,
    reg_dp_clear,
    dmp_data_valid,
    dmp_data_y,
    dmp_data_exp,
    dmp_data_ok,
    dmp_data_tag,
    dmp_data_ctl,
    che_h_valid,
    che_h_idx,
    che_h_word,
    che_h_exp,
    che_h_tag,
    che_h_noise_mant,
    che_h_noise_exp,
    che_h_noise_cnt,
    sch_pf_valid,
    sch_pf_tag,
    mf_h_rd_en,
    mf_h_rd_bank,
    mf_h_rd_prb,
    che_hrd_valid,
    che_hrd_idx,
    che_hrd_word,
    che_hrd_exp,
    mf_link
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  `include "esm_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;

  // Data REs
  input wire dmp_data_valid;
  input wire [ANT_PER_SLICE*CPLX_W-1:0] dmp_data_y;
  input wire [ANT_PER_SLICE*FFT_EXP_W-1:0] dmp_data_exp;
  input wire dmp_data_ok;
  input wire [TAG_W-1:0] dmp_data_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  // The RE control word travels with the RE but the matched filter needs none of it
  input wire [RECTL_W-1:0] dmp_data_ctl;
  /* verilator lint_on UNUSEDSIGNAL */

  // Gram H from the estimator
  input wire che_h_valid;
  input wire [2:0] che_h_idx;
  input wire [LINK_LANES*CPLX_W-1:0] che_h_word;
  input wire [EXP_W-1:0] che_h_exp;
  input wire [TAG_W-1:0] che_h_tag;
  input wire [MANT_W-1:0] che_h_noise_mant;
  input wire [EXP_W-1:0] che_h_noise_exp;
  input wire [NOISE_CNT_W-1:0] che_h_noise_cnt;

  // Prefetch and H RAM read port
  input wire sch_pf_valid;
  input wire [TAG_W-1:0] sch_pf_tag;
  output reg mf_h_rd_en;
  output reg mf_h_rd_bank;
  output reg [PRB_W-1:0] mf_h_rd_prb;
  input wire che_hrd_valid;
  input wire [2:0] che_hrd_idx;
  input wire [LINK_LANES*CPLX_W-1:0] che_hrd_word;
  input wire [EXP_W-1:0] che_hrd_exp;

  // Link
  output reg [LINK_W-1:0] mf_link;

  localparam integer H_BITS = NUM_LAYERS * ANT_PER_SLICE * CPLX_W;
  localparam integer WORD_BITS = LINK_LANES * CPLX_W;
  localparam integer PROD_W = 2 * IQ_W + 1;
  localparam integer SUM_W = PROD_W + 2;
  localparam integer LANE_W = MANT_W;
  localparam integer LINK_SHIFT = 11;
  localparam [11:0] LINK_SHIFT_EXP = 12'd11;
  localparam [SUM_W-1:0] ROUND_HALF = 1 << (LINK_SHIFT - 1);
  localparam integer REQUEST_DELAY = 8;
  localparam integer POST_STAGES = 6;
  localparam integer PART_LAST_GRAM = GRAM_CYCLES - 1;
  localparam integer ENTRY_W = 4;
  localparam integer PART_SLOTS = 1 << LINK_PART_W;

  // Row and column of entry n of the upper triangle, row-major
  function integer gram_row;
    input integer entry;
    integer row;
    integer remaining;
    begin
      remaining = entry;
      gram_row  = 0;
      for (row = 0; row < NUM_LAYERS; row = row + 1) begin
        if (remaining >= 0 && remaining < NUM_LAYERS - row) gram_row = row;
        remaining = remaining - (NUM_LAYERS - row);
      end
    end
  endfunction

  function integer gram_col;
    input integer entry;
    integer row;
    integer remaining;
    begin
      remaining = entry;
      gram_col  = 0;
      for (row = 0; row < NUM_LAYERS; row = row + 1) begin
        if (remaining >= 0 && remaining < NUM_LAYERS - row) gram_col = row + remaining;
        remaining = remaining - (NUM_LAYERS - row);
      end
    end
  endfunction

  // Clamp a wide exponent to int8
  function [EXP_W-1:0] exp_limit;
    input signed [11:0] value;
    begin
      if (value > 12'sd127) exp_limit = 8'sd127;
      else if (value < -12'sd128) exp_limit = EXP_EMPTY;
      else exp_limit = value[EXP_W-1:0];
    end
  endfunction

  // Saturate a rounded lane to 24 bits
  function [LANE_W-1:0] esm_mf_sat;
    input signed [SUM_W-LINK_SHIFT:0] value;
    begin
      if (value > $signed({{(SUM_W - LINK_SHIFT - LANE_W + 2) {1'b0}}, {(LANE_W - 1) {1'b1}}}))
        esm_mf_sat = {1'b0, {(LANE_W - 1) {1'b1}}};
      else if (value < $signed({{(SUM_W - LINK_SHIFT - LANE_W + 2) {1'b1}}, {(LANE_W - 1) {1'b0}}}))
        esm_mf_sat = {1'b1, {(LANE_W - 1) {1'b0}}};
      else esm_mf_sat = value[LANE_W-1:0];
    end
  endfunction

  genvar lane;
  genvar ant;
  genvar part;

  // ---------------------------------------------------------------------------
  // Prefetch delay and H RAM request
  // ---------------------------------------------------------------------------
  reg [REQUEST_DELAY-1:0] pf_valid_q;
  reg [REQUEST_DELAY-1:0] pf_bank_q;
  reg [REQUEST_DELAY*PRB_W-1:0] pf_prb_q;

  // Delay each prefetch so the older buffer is free before it is rewritten
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_valid_q <= {REQUEST_DELAY{1'b0}};
      pf_bank_q  <= {REQUEST_DELAY{1'b0}};
      pf_prb_q   <= {REQUEST_DELAY * PRB_W{1'b0}};
    end else if (reg_dp_clear) begin
      pf_valid_q <= {REQUEST_DELAY{1'b0}};
    end else begin
      pf_valid_q <= {pf_valid_q[REQUEST_DELAY-2:0], sch_pf_valid};
      pf_bank_q  <= {pf_bank_q[REQUEST_DELAY-2:0], sch_pf_tag[TAG_HBANK_BIT]};
      pf_prb_q   <= {pf_prb_q[(REQUEST_DELAY-1)*PRB_W-1:0], sch_pf_tag[TAG_PRB_LSB+:PRB_W]};
    end
  end

  wire request_now = pf_valid_q[REQUEST_DELAY-1];
  wire request_bank = pf_bank_q[REQUEST_DELAY-1];
  wire [PRB_W-1:0] request_prb = pf_prb_q[REQUEST_DELAY*PRB_W-1-:PRB_W];

  // Issue the request and claim the next buffer
  reg load_ptr_q;
  reg fill_ptr_q;
  reg [1:0] buf_valid_q;
  reg [1:0] buf_bank_q;
  reg [2*PRB_W-1:0] buf_prb_q;
  reg [EXP_W-1:0] buf0_exp_q;
  reg [EXP_W-1:0] buf1_exp_q;
  reg [H_BITS-1:0] buf0_h_q;
  reg [H_BITS-1:0] buf1_h_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_h_rd_en <= 1'b0;
      mf_h_rd_bank <= 1'b0;
      mf_h_rd_prb <= {PRB_W{1'b0}};
      load_ptr_q <= 1'b0;
      fill_ptr_q <= 1'b0;
      buf_valid_q <= 2'b00;
      buf_bank_q <= 2'b00;
      buf_prb_q <= {2 * PRB_W{1'b0}};
    end else if (reg_dp_clear) begin
      mf_h_rd_en  <= 1'b0;
      load_ptr_q  <= 1'b0;
      fill_ptr_q  <= 1'b0;
      buf_valid_q <= 2'b00;
    end else begin
      mf_h_rd_en <= request_now;
      if (request_now) begin
        mf_h_rd_bank <= request_bank;
        mf_h_rd_prb <= request_prb;
        load_ptr_q <= ~load_ptr_q;
        fill_ptr_q <= load_ptr_q;
        buf_valid_q[load_ptr_q] <= 1'b0;
        buf_bank_q[load_ptr_q] <= request_bank;
        buf_prb_q[load_ptr_q*PRB_W+:PRB_W] <= request_prb;
      end
      if (che_hrd_valid && che_hrd_idx == 3'd7) buf_valid_q[fill_ptr_q] <= 1'b1;
    end
  end

  // Store the H RAM words
  always @(posedge clk) begin
    if (che_hrd_valid && !fill_ptr_q) begin
      buf0_h_q[che_hrd_idx*WORD_BITS+:WORD_BITS] <= che_hrd_word;
      if (che_hrd_idx == 3'd0) buf0_exp_q <= che_hrd_exp;
    end
    if (che_hrd_valid && fill_ptr_q) begin
      buf1_h_q[che_hrd_idx*WORD_BITS+:WORD_BITS] <= che_hrd_word;
      if (che_hrd_idx == 3'd0) buf1_exp_q <= che_hrd_exp;
    end
  end

  // ---------------------------------------------------------------------------
  // Gram H collection
  // ---------------------------------------------------------------------------
  reg [H_BITS-WORD_BITS-1:0] gram_collect_q;
  reg [EXP_W-1:0] collect_exp_q;
  reg [TAG_W-1:0] collect_tag_q;
  reg [MANT_W-1:0] collect_noise_mant_q;
  reg [EXP_W-1:0] collect_noise_exp_q;
  reg [NOISE_CNT_W-1:0] collect_noise_cnt_q;
  reg [H_BITS-1:0] gram_h_q;
  reg [EXP_W-1:0] gram_exp_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Kind and subcarrier of the estimator tag are replaced on the link
  reg [TAG_W-1:0] gram_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MANT_W-1:0] gram_noise_mant_q;
  reg [EXP_W-1:0] gram_noise_exp_q;
  reg [NOISE_CNT_W-1:0] gram_noise_cnt_q;
  reg gram_wait_q;
  reg gram_busy_q;
  reg [LINK_PART_W-1:0] gram_part_q;

  wire h_last_word = che_h_valid && che_h_idx == 3'd7;

  // Collect words 0 to 6 and copy the whole PRB with word 7
  always @(posedge clk) begin
    if (che_h_valid && che_h_idx != 3'd7) begin
      gram_collect_q[che_h_idx*WORD_BITS+:WORD_BITS] <= che_h_word;
    end
    if (che_h_valid && che_h_idx == 3'd0) begin
      collect_exp_q <= che_h_exp;
      collect_tag_q <= che_h_tag;
      collect_noise_mant_q <= che_h_noise_mant;
      collect_noise_exp_q <= che_h_noise_exp;
      collect_noise_cnt_q <= che_h_noise_cnt;
    end
    if (h_last_word) begin
      gram_h_q <= {che_h_word, gram_collect_q};
      gram_exp_q <= collect_exp_q;
      gram_tag_q <= collect_tag_q;
      gram_noise_mant_q <= collect_noise_mant_q;
      gram_noise_exp_q <= collect_noise_exp_q;
      gram_noise_cnt_q <= collect_noise_cnt_q;
    end
  end

  // Step the Gram parts from two cycles after word 7
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_wait_q <= 1'b0;
      gram_busy_q <= 1'b0;
      gram_part_q <= {LINK_PART_W{1'b0}};
    end else if (reg_dp_clear) begin
      gram_wait_q <= 1'b0;
      gram_busy_q <= 1'b0;
      gram_part_q <= {LINK_PART_W{1'b0}};
    end else begin
      gram_wait_q <= h_last_word;
      if (gram_wait_q) begin
        gram_busy_q <= 1'b1;
        gram_part_q <= {LINK_PART_W{1'b0}};
      end else if (gram_busy_q) begin
        if (gram_part_q == PART_LAST_GRAM[LINK_PART_W-1:0]) gram_busy_q <= 1'b0;
        gram_part_q <= gram_part_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RE intake
  // ---------------------------------------------------------------------------
  wire [PRB_W-1:0] data_prb = dmp_data_tag[TAG_PRB_LSB+:PRB_W];
  wire data_bank = dmp_data_tag[TAG_HBANK_BIT];
  wire hit0 = buf_valid_q[0] && buf_bank_q[0] == data_bank && buf_prb_q[0+:PRB_W] == data_prb;
  wire hit1 = buf_valid_q[1] && buf_bank_q[1] == data_bank && buf_prb_q[PRB_W+:PRB_W] == data_prb;

  // Find the largest antenna exponent
  wire [FFT_EXP_W-1:0] data_exp0 = dmp_data_exp[0+:FFT_EXP_W];
  wire [FFT_EXP_W-1:0] data_exp1 = dmp_data_exp[FFT_EXP_W+:FFT_EXP_W];
  wire [FFT_EXP_W-1:0] data_exp2 = dmp_data_exp[2*FFT_EXP_W+:FFT_EXP_W];
  wire [FFT_EXP_W-1:0] data_exp3 = dmp_data_exp[3*FFT_EXP_W+:FFT_EXP_W];
  wire [FFT_EXP_W-1:0] data_max01 = (data_exp0 > data_exp1) ? data_exp0 : data_exp1;
  wire [FFT_EXP_W-1:0] data_max23 = (data_exp2 > data_exp3) ? data_exp2 : data_exp3;
  wire [FFT_EXP_W-1:0] data_max = (data_max01 > data_max23) ? data_max01 : data_max23;

  reg re_valid_s1;
  reg re_part_s1;
  reg re_sel_s1;
  reg re_hit_s1;
  reg re_ok_s1;
  reg [TAG_W-1:0] re_tag_s1;
  reg [ANT_PER_SLICE*CPLX_W-1:0] re_y_s1;
  reg [ANT_PER_SLICE*FFT_EXP_W-1:0] re_shift_s1;
  reg [FFT_EXP_W-1:0] re_max_s1;

  // Hold the RE for its two parts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_valid_s1 <= 1'b0;
      re_part_s1  <= 1'b0;
    end else if (reg_dp_clear) begin
      re_valid_s1 <= 1'b0;
      re_part_s1  <= 1'b0;
    end else begin
      re_valid_s1 <= dmp_data_valid || (re_valid_s1 && !re_part_s1);
      re_part_s1  <= !dmp_data_valid && re_valid_s1 && !re_part_s1;
    end
  end

  always @(posedge clk) begin
    if (dmp_data_valid) begin
      re_sel_s1 <= hit1;
      re_hit_s1 <= hit0 || hit1;
      re_ok_s1 <= dmp_data_ok;
      re_tag_s1 <= dmp_data_tag;
      re_y_s1 <= dmp_data_y;
      re_max_s1 <= data_max;
      re_shift_s1 <= {
        data_max - data_exp3, data_max - data_exp2, data_max - data_exp1, data_max - data_exp0
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Multiplier issue
  // ---------------------------------------------------------------------------
  wire gram_issue = gram_busy_q;
  wire re_issue = re_valid_s1 && !gram_issue;
  wire issue_valid = gram_issue || re_issue;
  wire [H_BITS-1:0] re_h = re_sel_s1 ? buf1_h_q : buf0_h_q;
  wire signed [EXP_W-1:0] re_h_exp = re_sel_s1 ? buf1_exp_q : buf0_exp_q;
  wire signed [EXP_W-1:0] gram_h_exp = gram_exp_q;

  // Link exponent and zero condition of the issue
  wire signed [11:0] re_exp_wide = {{4{re_h_exp[EXP_W-1]}}, re_h_exp} +
      {8'd0, re_max_s1} + LINK_SHIFT_EXP;
  wire signed [11:0] gram_exp_wide = {{3{gram_h_exp[EXP_W-1]}}, gram_h_exp, 1'b0} + LINK_SHIFT_EXP;
  wire re_zero = !re_hit_s1 || !re_ok_s1 || re_h_exp == EXP_EMPTY;
  wire gram_zero = gram_h_exp == EXP_EMPTY;
  wire issue_zero = gram_issue ? gram_zero : re_zero;
  wire [EXP_W-1:0] issue_exp = issue_zero ? EXP_EMPTY : gram_issue ? exp_limit(
      gram_exp_wide
  ) : exp_limit(
      re_exp_wide
  );

  // Gram tag: kind GRAM and subcarrier 0
  wire [TAG_W-1:0] gram_link_tag = {
    gram_tag_q[TAG_W-1:TAG_KIND_LSB+KIND_W],
    KIND_GRAM,
    gram_tag_q[TAG_KIND_LSB-1:TAG_PRB_LSB],
    {TAG_PRB_LSB{1'b0}}
  };

  // Row and column tables of the Gram lanes, one entry for every part code
  wire [PART_SLOTS*ENTRY_W-1:0] gram_rows[0:LINK_LANES-1];
  wire [PART_SLOTS*ENTRY_W-1:0] gram_cols[0:LINK_LANES-1];

  generate
    for (lane = 0; lane < LINK_LANES; lane = lane + 1) begin : g_table
      for (part = 0; part < PART_SLOTS; part = part + 1) begin : g_part
        localparam integer ROW = (part < GRAM_CYCLES) ? gram_row(part * LINK_LANES + lane) : 0;
        localparam integer COL = (part < GRAM_CYCLES) ? gram_col(part * LINK_LANES + lane) : 0;
        assign gram_rows[lane][part*ENTRY_W+:ENTRY_W] = ROW[ENTRY_W-1:0];
        assign gram_cols[lane][part*ENTRY_W+:ENTRY_W] = COL[ENTRY_W-1:0];
      end
    end
  endgenerate

  // Metadata pipeline beside the multipliers
  reg [POST_STAGES-1:0] post_valid_q;
  reg [POST_STAGES-1:0] post_gram_q;
  reg [POST_STAGES-1:0] post_zero_q;
  reg [POST_STAGES-1:0] post_ok_q;
  reg [POST_STAGES*LINK_PART_W-1:0] post_part_q;
  reg [POST_STAGES*TAG_W-1:0] post_tag_q;
  reg [POST_STAGES*EXP_W-1:0] post_exp_q;
  reg [3*ANT_PER_SLICE*FFT_EXP_W-1:0] post_shift_q;

  wire [LINK_PART_W-1:0] issue_part = gram_issue ? gram_part_q : {{(LINK_PART_W - 1) {1'b0}}, re_part_s1};
  wire [TAG_W-1:0] issue_tag = gram_issue ? gram_link_tag : re_tag_s1;
  wire issue_ok = gram_issue ? 1'b1 : re_ok_s1;
  wire [ANT_PER_SLICE*FFT_EXP_W-1:0] issue_shift = gram_issue ?
      {ANT_PER_SLICE * FFT_EXP_W{1'b0}} : re_shift_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_valid_q <= {POST_STAGES{1'b0}};
    end else if (reg_dp_clear) begin
      post_valid_q <= {POST_STAGES{1'b0}};
    end else begin
      post_valid_q <= {post_valid_q[POST_STAGES-2:0], issue_valid};
    end
  end

  always @(posedge clk) begin
    post_gram_q <= {post_gram_q[POST_STAGES-2:0], gram_issue};
    post_zero_q <= {post_zero_q[POST_STAGES-2:0], issue_zero};
    post_ok_q <= {post_ok_q[POST_STAGES-2:0], issue_ok};
    post_part_q <= {post_part_q[(POST_STAGES-1)*LINK_PART_W-1:0], issue_part};
    post_tag_q <= {post_tag_q[(POST_STAGES-1)*TAG_W-1:0], issue_tag};
    post_exp_q <= {post_exp_q[(POST_STAGES-1)*EXP_W-1:0], issue_exp};
    post_shift_q <= {post_shift_q[2*ANT_PER_SLICE*FFT_EXP_W-1:0], issue_shift};
  end

  // Alignment shifts in the cycle the products leave the multipliers
  wire [ANT_PER_SLICE*FFT_EXP_W-1:0] align_shift = post_shift_q[3*ANT_PER_SLICE*FFT_EXP_W-1-:ANT_PER_SLICE*FFT_EXP_W];

  // ---------------------------------------------------------------------------
  // Multipliers and lane sums
  // ---------------------------------------------------------------------------
  wire [LINK_LANES*2*LANE_W-1:0] lane_data;

  generate
    for (lane = 0; lane < LINK_LANES; lane = lane + 1) begin : g_lane
      localparam [LAYER_W-2:0] LANE_INDEX = lane;
      wire [ENTRY_W-1:0] row = gram_rows[lane][gram_part_q*ENTRY_W+:ENTRY_W];
      wire [ENTRY_W-1:0] col = gram_cols[lane][gram_part_q*ENTRY_W+:ENTRY_W];
      wire [LAYER_W-1:0] layer = {re_part_s1, LANE_INDEX};
      reg signed [PROD_W-1:0] term_re_s5[0:ANT_PER_SLICE-1];
      reg signed [PROD_W-1:0] term_im_s5[0:ANT_PER_SLICE-1];
      reg signed [PROD_W:0] pair_re_s6[0:1];
      reg signed [PROD_W:0] pair_im_s6[0:1];
      reg signed [SUM_W-1:0] biased_re_s7;
      reg signed [SUM_W-1:0] biased_im_s7;

      for (ant = 0; ant < ANT_PER_SLICE; ant = ant + 1) begin : g_ant
        localparam [1:0] ANT_INDEX = ant;
        wire [CPLX_W-1:0] gram_a = gram_h_q[{ANT_INDEX, col}*CPLX_W+:CPLX_W];
        wire [CPLX_W-1:0] gram_b = gram_h_q[{ANT_INDEX, row}*CPLX_W+:CPLX_W];
        wire [CPLX_W-1:0] re_a = re_y_s1[ant*CPLX_W+:CPLX_W];
        wire [CPLX_W-1:0] re_b = re_h[{ANT_INDEX, layer}*CPLX_W+:CPLX_W];
        reg [CPLX_W-1:0] op_a_s2;
        reg [CPLX_W-1:0] op_b_s2;
        wire signed [PROD_W-1:0] prod_re;
        wire signed [PROD_W-1:0] prod_im;
        wire [FFT_EXP_W-1:0] shift = align_shift[ant*FFT_EXP_W+:FFT_EXP_W];

        // Register the operands so the multipliers start from flops
        always @(posedge clk) begin
          op_a_s2 <= gram_issue ? gram_a : re_a;
          op_b_s2 <= gram_issue ? gram_b : re_b;
        end

        // Form a * conj(b)
        esm_cmul2 #(
            .A_WIDTH(IQ_W),
            .B_WIDTH(IQ_W)
        ) u_cmul (
            .clk(clk),
            .rst_n(rst_n),
            .in_valid(post_valid_q[0]),
            .in_conj(1'b1),
            .in_a_re(op_a_s2[IQ_W-1:0]),
            .in_a_im(op_a_s2[CPLX_W-1:IQ_W]),
            .in_b_re(op_b_s2[IQ_W-1:0]),
            .in_b_im(op_b_s2[CPLX_W-1:IQ_W]),
            /* verilator lint_off PINCONNECTEMPTY */
            // The link valid comes from the metadata pipeline
            .out_valid(),
            /* verilator lint_on PINCONNECTEMPTY */
            .out_re(prod_re),
            .out_im(prod_im)
        );

        // Align to the largest antenna exponent
        always @(posedge clk) begin
          term_re_s5[ant] <= prod_re >>> shift;
          term_im_s5[ant] <= prod_im >>> shift;
        end
      end

      // Add the four antennas and the rounding half
      always @(posedge clk) begin
        pair_re_s6[0] <= term_re_s5[0] + term_re_s5[1];
        pair_im_s6[0] <= term_im_s5[0] + term_im_s5[1];
        pair_re_s6[1] <= term_re_s5[2] + term_re_s5[3];
        pair_im_s6[1] <= term_im_s5[2] + term_im_s5[3];
        biased_re_s7  <= pair_re_s6[0] + pair_re_s6[1] + $signed(ROUND_HALF);
        biased_im_s7  <= pair_im_s6[0] + pair_im_s6[1] + $signed(ROUND_HALF);
      end

      // Round and saturate to the lane width in the link stage
      wire signed [SUM_W-LINK_SHIFT:0] round_re = {
        biased_re_s7[SUM_W-1], biased_re_s7[SUM_W-1:LINK_SHIFT]
      };
      wire signed [SUM_W-LINK_SHIFT:0] round_im = {
        biased_im_s7[SUM_W-1], biased_im_s7[SUM_W-1:LINK_SHIFT]
      };

      assign lane_data[lane*2*LANE_W+LANE_RE_LSB+:LANE_W] = esm_mf_sat(round_re);
      assign lane_data[lane*2*LANE_W+LANE_IM_LSB+:LANE_W] = esm_mf_sat(round_im);
    end
  endgenerate


  // ---------------------------------------------------------------------------
  // Link word
  // ---------------------------------------------------------------------------
  wire out_valid = post_valid_q[POST_STAGES-1];
  wire out_gram = post_gram_q[POST_STAGES-1];
  wire out_zero = post_zero_q[POST_STAGES-1];
  wire out_ok = post_ok_q[POST_STAGES-1];
  wire [LINK_PART_W-1:0] out_part = post_part_q[POST_STAGES*LINK_PART_W-1-:LINK_PART_W];
  wire [TAG_W-1:0] out_tag = post_tag_q[POST_STAGES*TAG_W-1-:TAG_W];
  wire [EXP_W-1:0] out_exp = post_exp_q[POST_STAGES*EXP_W-1-:EXP_W];
  wire out_noise = out_gram && out_part == {LINK_PART_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_link <= {LINK_W{1'b0}};
    end else if (reg_dp_clear || !out_valid) begin
      mf_link <= {LINK_W{1'b0}};
    end else begin
      mf_link[LINK_DATA_LSB+:LANES_W] <= out_zero ? {LANES_W{1'b0}} : lane_data;
      mf_link[LINK_EXP_LSB+:EXP_W] <= out_exp;
      mf_link[LINK_TAG_LSB+:TAG_W] <= out_tag;
      mf_link[LINK_VALID_BIT] <= 1'b1;
      mf_link[LINK_OK_BIT] <= out_ok;
      mf_link[LINK_NOISE_MANT_LSB+:MANT_W] <= out_noise ? gram_noise_mant_q : {MANT_W{1'b0}};
      mf_link[LINK_NOISE_EXP_LSB+:EXP_W] <= out_noise ? gram_noise_exp_q : EXP_EMPTY;
      mf_link[LINK_NOISE_CNT_LSB+:NOISE_CNT_W] <= out_noise ? gram_noise_cnt_q : {NOISE_CNT_W{1'b0}};
      mf_link[LINK_PART_LSB+:LINK_PART_W] <= out_part;
    end
  end

endmodule
