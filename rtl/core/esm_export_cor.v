// Export correction pipeline

module esm_export_cor (
    clk,
    rst_n,
    reg_dp_clear,
    rb_rsp_valid,
    rb_rsp_kind,
    rb_rsp_slice,
    rb_rsp_word,
    rb_rsp_data,
    rb_rsp_exp,
    rb_rsp_last,
    rx_discard,
    rx_subband,
    rx_pop,
    rx_slot,
    rx_index,
    rx_hbank,
    rx_cal,
    rx_seq,
    lock_buf,
    exp_cor_rd_en,
    exp_cor_rd_buf,
    exp_cor_rd_sb,
    exp_cor_rd_ant,
    cal_cor_rd_data,
    beat_valid,
    beat_data,
    entry_valid,
    entry_data
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_option.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = RB_DATA_W / CPLX_W;
  localparam integer COR_PART_W = COR_W / 2;
  localparam integer ROUND_SHIFT = COR_FRAC + EXP_HEADROOM;
  localparam integer PRODUCT_W = IQ_W + COR_PART_W + 1;
  localparam integer ROUNDED_W = PRODUCT_W - ROUND_SHIFT;
  localparam [PRODUCT_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);
  localparam integer ENTRY_W = RB_DATA_W;
  localparam integer EXPS_W = NUM_SLICES * EXP_W;
  localparam integer ANT_IN_SLICE_W = ANT_W - SLICE_W;
  localparam integer WORD_ANT_LSB = $clog2(RB_H_WORDS / ANT_PER_SLICE);
  localparam signed [EXP_W:0] EXP_MAX = (1 <<< (EXP_W - 1)) - 1;
  localparam signed [EXP_W:0] HEADROOM = EXP_HEADROOM[EXP_W:0];
  localparam signed [ROUNDED_W-1:0] OUT_MAX = (1 <<< (IQ_W - 1)) - 1;
  localparam signed [ROUNDED_W-1:0] OUT_MIN = -(1 <<< (IQ_W - 1));

  input clk;
  input rst_n;
  input reg_dp_clear;
  input rb_rsp_valid;
  input [RB_KIND_W-1:0] rb_rsp_kind;
  input [SLICE_W-1:0] rb_rsp_slice;
  input [RB_WORDS_W-1:0] rb_rsp_word;
  input [RB_DATA_W-1:0] rb_rsp_data;
  input [EXP_W-1:0] rb_rsp_exp;
  input rb_rsp_last;
  input rx_discard;
  input [CAL_SB_W-1:0] rx_subband;
  output rx_pop;
  input [SLOT_W-1:0] rx_slot;
  input rx_index;
  input rx_hbank;
  input rx_cal;
  input [EXP_SEQ_W-1:0] rx_seq;
  input lock_buf;
  output exp_cor_rd_en;
  output exp_cor_rd_buf;
  output [CAL_SB_W-1:0] exp_cor_rd_sb;
  output [ANT_W-1:0] exp_cor_rd_ant;
  input [COR_W-1:0] cal_cor_rd_data;
  output beat_valid;
  output [RB_DATA_W-1:0] beat_data;
  output entry_valid;
  output [ENTRY_W-1:0] entry_data;

  genvar lane;
  integer stage;

  // Take H words, dropping those of a discarded request
  wire take = rb_rsp_valid && (rb_rsp_kind == RB_KIND_H);
  wire keep = take && !rx_discard;

  // Register the correction read
  reg read_en_q;
  reg read_buf_q;
  reg [CAL_SB_W-1:0] read_sb_q;
  reg [ANT_W-1:0] read_ant_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_en_q <= 1'b0;
    end else if (reg_dp_clear) begin
      read_en_q <= 1'b0;
    end else begin
      read_en_q <= keep;
    end
  end

  always @(posedge clk) begin
    read_buf_q <= lock_buf;
    read_sb_q  <= rx_subband;
    read_ant_q <= {rb_rsp_slice, rb_rsp_word[WORD_ANT_LSB+:ANT_IN_SLICE_W]};
  end

  // Hold the word until its correction is registered
  localparam integer DELAY = COR_RD_LAT + 2;
  reg delay_valid_q[0:DELAY-1];
  reg [RB_DATA_W-1:0] delay_data_q[0:DELAY-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < DELAY; stage = stage + 1) delay_valid_q[stage] <= 1'b0;
    end else if (reg_dp_clear) begin
      for (stage = 0; stage < DELAY; stage = stage + 1) delay_valid_q[stage] <= 1'b0;
    end else begin
      delay_valid_q[0] <= keep;
      for (stage = 1; stage < DELAY; stage = stage + 1) begin
        delay_valid_q[stage] <= delay_valid_q[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    delay_data_q[0] <= rb_rsp_data;
    for (stage = 1; stage < DELAY; stage = stage + 1) begin
      delay_data_q[stage] <= delay_data_q[stage-1];
    end
  end

  wire mul_in_valid = delay_valid_q[DELAY-1];
  wire [RB_DATA_W-1:0] mul_in_data = delay_data_q[DELAY-1];
  // Register the correction, which arrives late in its cycle
  reg [COR_W-1:0] cor_q;

  always @(posedge clk) begin
    cor_q <= cal_cor_rd_data;
  end

  wire signed [COR_PART_W-1:0] cor_re = cor_q[COR_PART_W-1:0];
  wire signed [COR_PART_W-1:0] cor_im = cor_q[COR_W-1:COR_PART_W];

  // Multiply, round and saturate every lane
  wire [LANES-1:0] mul_valid;
  reg round_valid_q;
  reg [RB_DATA_W-1:0] round_data_q;
  wire [RB_DATA_W-1:0] round_data;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [PRODUCT_W-1:0] product_re;
      wire signed [PRODUCT_W-1:0] product_im;
      // The fraction bits below the rounding point are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [PRODUCT_W-1:0] biased_re = product_re + ROUND_HALF;
      wire signed [PRODUCT_W-1:0] biased_im = product_im + ROUND_HALF;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [ROUNDED_W-1:0] rounded_re = biased_re[PRODUCT_W-1:ROUND_SHIFT];
      wire signed [ROUNDED_W-1:0] rounded_im = biased_im[PRODUCT_W-1:ROUND_SHIFT];
      wire [IQ_W-1:0] out_re = (rounded_re > OUT_MAX) ? OUT_MAX[IQ_W-1:0]
          : (rounded_re < OUT_MIN) ? OUT_MIN[IQ_W-1:0] : rounded_re[IQ_W-1:0];
      wire [IQ_W-1:0] out_im = (rounded_im > OUT_MAX) ? OUT_MAX[IQ_W-1:0]
          : (rounded_im < OUT_MIN) ? OUT_MIN[IQ_W-1:0] : rounded_im[IQ_W-1:0];

      esm_cmul2 #(
          .A_WIDTH(IQ_W),
          .B_WIDTH(COR_PART_W)
      ) u_cmul (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(mul_in_valid),
          .in_conj(1'b0),
          .in_a_re(mul_in_data[lane*CPLX_W+:IQ_W]),
          .in_a_im(mul_in_data[lane*CPLX_W+IQ_W+:IQ_W]),
          .in_b_re(cor_re),
          .in_b_im(cor_im),
          .out_valid(mul_valid[lane]),
          .out_re(product_re),
          .out_im(product_im)
      );

      assign round_data[lane*CPLX_W+:CPLX_W] = {out_im, out_re};
    end
  endgenerate

  // Follow the two multiplier stages with a cleared valid
  reg mul_valid_s1;
  reg mul_valid_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_s1  <= 1'b0;
      mul_valid_s2  <= 1'b0;
      round_valid_q <= 1'b0;
    end else if (reg_dp_clear) begin
      mul_valid_s1  <= 1'b0;
      mul_valid_s2  <= 1'b0;
      round_valid_q <= 1'b0;
    end else begin
      mul_valid_s1  <= mul_in_valid;
      mul_valid_s2  <= mul_valid_s1;
      round_valid_q <= mul_valid_s2;
    end
  end

  always @(posedge clk) begin
    round_data_q <= round_data;
  end

  // Collect the slice exponents after the headroom
  reg [EXPS_W-1:0] exps_q;
  reg entry_valid_q;
  reg [ENTRY_W-1:0] entry_q;
  wire signed [EXP_W:0] exp_raised = {rb_rsp_exp[EXP_W-1], rb_rsp_exp} + HEADROOM;
  wire [EXP_W-1:0] exp_out = (exp_raised > EXP_MAX) ? EXP_MAX[EXP_W-1:0] : exp_raised[EXP_W-1:0];
  wire exp_take = keep && (rb_rsp_word == {RB_WORDS_W{1'b0}});

  always @(posedge clk) begin
    if (exp_take) exps_q[rb_rsp_slice*EXP_W+:EXP_W] <= exp_out;
  end

  // Form the exponent entry at the last word
  wire [ENTRY_W-1:0] entry_fields = {
    {(ENTRY_W - EXP_ENTRY_SEQ_LSB - EXP_SEQ_W) {1'b0}},
    rx_seq,
    {(EXP_ENTRY_SEQ_LSB - EXP_ENTRY_CAL_BIT - 1) {1'b0}},
    rx_cal,
    rx_hbank,
    {(EXP_ENTRY_HBANK_BIT - EXP_ENTRY_OCC_LSB - 1) {1'b0}},
    rx_index,
    {(EXP_ENTRY_OCC_LSB - EXP_ENTRY_SLOT_LSB - SLOT_W) {1'b0}},
    rx_slot,
    exps_q
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
    end else if (reg_dp_clear) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= keep && rb_rsp_last;
    end
  end

  always @(posedge clk) begin
    if (keep && rb_rsp_last) entry_q <= entry_fields;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The pipeline keeps its own valid, cleared by the datapath reset
  wire unused_mul_valid = |mul_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rx_pop = take && rb_rsp_last;
  assign exp_cor_rd_en = read_en_q;
  assign exp_cor_rd_buf = read_buf_q;
  assign exp_cor_rd_sb = read_sb_q;
  assign exp_cor_rd_ant = read_ant_q;
  assign beat_valid = round_valid_q;
  assign beat_data = round_data_q;
  assign entry_valid = entry_valid_q;
  assign entry_data = entry_q;

endmodule
