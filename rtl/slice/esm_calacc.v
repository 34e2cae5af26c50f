// Calibration accumulator

module esm_calacc (
    clk,
    rst_n,
    reg_dp_clear,
    reg_desc0,
    reg_desc1,
    dmp_pilot_valid,
    dmp_pilot_y,
    dmp_pilot_exp,
    dmp_pilot_ok,
    dmp_pilot_tag,
    dmp_pilot_ctl,
    cal_run_active,
    cal_run_step,
    cal_run_buf,
    rbs_crd_valid,
    rbs_crd_buf,
    rbs_crd_entry,
    cac_rd_grant,
    cac_rd_valid,
    cac_rd_data,
    cac_rd_exp,
    cac_rd_ok
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_desc.vh"
  `include "esm_option.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRY_W = 5;

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;

  // Descriptor banks, only the calibration fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DESC_W-1:0] reg_desc0;
  input wire [DESC_W-1:0] reg_desc1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pilot and calibration REs from the demapper
  input wire dmp_pilot_valid;
  input wire [ANT_PER_SLICE*CPLX_W-1:0] dmp_pilot_y;
  input wire [ANT_PER_SLICE*FFT_EXP_W-1:0] dmp_pilot_exp;
  input wire dmp_pilot_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  // Kind, PRB, subcarrier and bank are taken from the tag, index and pilot from the control
  input wire [TAG_W-1:0] dmp_pilot_tag;
  input wire [RECTL_W-1:0] dmp_pilot_ctl;
  /* verilator lint_on UNUSEDSIGNAL */

  // Run position from the calibration unit
  input wire cal_run_active;
  input wire [CAL_STEP_W-1:0] cal_run_step;
  input wire cal_run_buf;

  // Normalizing read port
  input wire rbs_crd_valid;
  input wire rbs_crd_buf;
  input wire [ENTRY_W-1:0] rbs_crd_entry;
  output wire cac_rd_grant;
  output reg cac_rd_valid;
  output reg [RB_DATA_W-1:0] cac_rd_data;
  output reg [EXP_W-1:0] cac_rd_exp;
  output reg cac_rd_ok;

  localparam integer VALUES = 2 * ANT_PER_SLICE;
  localparam integer LOW_W = 28;
  localparam integer HIGH_W = CAL_ACC_W - LOW_W;
  localparam integer PROD_W = 2 * IQ_W + 1;
  localparam integer SHIFTED_W = PROD_W + 15;
  localparam integer WORD_W = VALUES * CAL_ACC_W;
  localparam integer ADDR_W = ENTRY_W + 1;
  localparam integer DEPTH = 2 * (1 << ENTRY_W);
  localparam integer SCAN_LSB = CAL_MANT_W - 1;
  localparam integer SCAN_W = CAL_ACC_W - 1 - SCAN_LSB;
  localparam integer SHIFT_W = 6;
  localparam [CAL_SB_W:0] SUBBAND_LIMIT = 4'd8;

  genvar value;
  genvar ant;

  // ---------------------------------------------------------------------------
  // RE intake
  // ---------------------------------------------------------------------------
  wire in_cal = dmp_pilot_valid && dmp_pilot_tag[TAG_KIND_LSB+:KIND_W] == KIND_CAL && cal_run_active;

  reg take_s1;
  reg [ANT_PER_SLICE*CPLX_W-1:0] sample_s1;
  reg [ANT_PER_SLICE*FFT_EXP_W-1:0] exp_s1;
  reg [CPLX_W-1:0] pilot_s1;
  reg ok_s1;
  reg [RE_W-1:0] re_s1;
  reg [PRB_W-1:0] prb_s1;
  reg [3:0] sc_s1;
  reg [CAL_STEP_W-1:0] step_s1;
  reg buf_s1;
  reg [DESC_SUBBAND_W-1:0] subbands_s1;
  reg [DESC_SB_PRBS_W-1:0] sb_prbs_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_s1 <= 1'b0;
    end else if (reg_dp_clear) begin
      take_s1 <= 1'b0;
    end else begin
      take_s1 <= in_cal;
    end
  end

  // Register the RE and the run position
  always @(posedge clk) begin
    sample_s1 <= dmp_pilot_y;
    exp_s1 <= dmp_pilot_exp;
    pilot_s1 <= dmp_pilot_ctl[RECTL_PILOT_LSB+:CPLX_W];
    ok_s1 <= dmp_pilot_ok;
    re_s1 <= dmp_pilot_ctl[RECTL_RE_LSB+:RE_W];
    prb_s1 <= dmp_pilot_tag[TAG_PRB_LSB+:PRB_W];
    sc_s1 <= dmp_pilot_tag[TAG_SC_LSB+:4];
    step_s1 <= cal_run_step;
    buf_s1 <= cal_run_buf;
  end

  // Take the subband fields from the RE's descriptor bank
  always @(posedge clk) begin
    if (dmp_pilot_tag[TAG_DBANK_BIT]) begin
      subbands_s1 <= reg_desc1[DESC_CAL_SUBBAND_LSB+:DESC_SUBBAND_W];
      sb_prbs_s1  <= reg_desc1[DESC_CAL_SB_PRBS_LSB+:DESC_SB_PRBS_W];
    end else begin
      subbands_s1 <= reg_desc0[DESC_CAL_SUBBAND_LSB+:DESC_SUBBAND_W];
      sb_prbs_s1  <= reg_desc0[DESC_CAL_SB_PRBS_LSB+:DESC_SB_PRBS_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Subband, transmitting antenna and entry
  // ---------------------------------------------------------------------------
  reg [CAL_SB_W:0] sb_q;
  reg [DESC_SB_PRBS_W-1:0] sb_prb_q;
  reg [CAL_SB_W:0] sb_now;
  reg [DESC_SB_PRBS_W-1:0] sb_prb_now;

  // Count PRBs into subbands, restarting at PRB 0
  always @(*) begin
    sb_now = sb_q;
    sb_prb_now = sb_prb_q;
    if (prb_s1 == {PRB_W{1'b0}}) begin
      sb_now = {(CAL_SB_W + 1) {1'b0}};
      sb_prb_now = {DESC_SB_PRBS_W{1'b0}};
    end else if (sc_s1 == 4'd0) begin
      if (sb_prb_q + 1'b1 == sb_prbs_s1) begin
        sb_now = (sb_q == SUBBAND_LIMIT) ? sb_q : sb_q + 1'b1;
        sb_prb_now = {DESC_SB_PRBS_W{1'b0}};
      end else begin
        sb_prb_now = sb_prb_q + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_q <= {(CAL_SB_W + 1) {1'b0}};
      sb_prb_q <= {DESC_SB_PRBS_W{1'b0}};
    end else if (reg_dp_clear) begin
      sb_q <= {(CAL_SB_W + 1) {1'b0}};
      sb_prb_q <= {DESC_SB_PRBS_W{1'b0}};
    end else if (take_s1) begin
      sb_q <= sb_now;
      sb_prb_q <= sb_prb_now;
    end
  end

  wire [1:0] tx_ant = re_s1[1:0] - step_s1;
  wire in_subband = {1'b0, sb_now} < {1'b0, subbands_s1} && sb_now != SUBBAND_LIMIT;
  wire first_of_entry = step_s1 == {CAL_STEP_W{1'b0}} && sb_prb_now == {DESC_SB_PRBS_W{1'b0}} &&
      sc_s1 < 4'd4;

  // Keep the ok flag of each buffer
  reg [1:0] ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_q <= 2'b00;
    end else if (reg_dp_clear) begin
      ok_q <= 2'b00;
    end else if (take_s1) begin
      if (step_s1 == {CAL_STEP_W{1'b0}} && re_s1 == {RE_W{1'b0}}) ok_q[buf_s1] <= ok_s1;
      else ok_q[buf_s1] <= ok_q[buf_s1] && ok_s1;
    end
  end

  // Carry the entry beside the multipliers
  reg [4:0] acc_valid_q;
  reg [5*ADDR_W-1:0] addr_q;
  reg [1:0] clear_q;
  reg [VALUES-1:0] clear_s4;
  reg [2*ANT_PER_SLICE*FFT_EXP_W-1:0] exp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q <= 5'b00000;
    end else if (reg_dp_clear) begin
      acc_valid_q <= 5'b00000;
    end else begin
      acc_valid_q <= {acc_valid_q[3:0], take_s1 && in_subband};
    end
  end

  always @(posedge clk) begin
    addr_q <= {addr_q[4*ADDR_W-1:0], buf_s1, sb_now[CAL_SB_W-1:0], tx_ant};
    clear_q <= {clear_q[0], first_of_entry};
    clear_s4 <= {VALUES{clear_q[1]}};
    exp_q <= {exp_q[ANT_PER_SLICE*FFT_EXP_W-1:0], exp_s1};
  end

  // Name the stages of the entry pipeline
  wire acc_read = acc_valid_q[1];
  wire [ADDR_W-1:0] acc_read_addr = addr_q[ADDR_W+:ADDR_W];
  wire acc_write = acc_valid_q[4];
  wire [ADDR_W-1:0] acc_write_addr = addr_q[4*ADDR_W+:ADDR_W];

  // ---------------------------------------------------------------------------
  // Products y * conj(p) << e
  // ---------------------------------------------------------------------------
  reg [VALUES*SHIFTED_W-1:0] shifted_s4;

  generate
    for (ant = 0; ant < ANT_PER_SLICE; ant = ant + 1) begin : g_cmul
      wire [CPLX_W-1:0] sample = sample_s1[ant*CPLX_W+:CPLX_W];
      wire signed [PROD_W-1:0] prod_re;
      wire signed [PROD_W-1:0] prod_im;
      wire [FFT_EXP_W-1:0] shift = exp_q[ANT_PER_SLICE*FFT_EXP_W+ant*FFT_EXP_W+:FFT_EXP_W];
      wire signed [SHIFTED_W-1:0] prod_re_wide = {
        {(SHIFTED_W - PROD_W) {prod_re[PROD_W-1]}}, prod_re
      };
      wire signed [SHIFTED_W-1:0] prod_im_wide = {
        {(SHIFTED_W - PROD_W) {prod_im[PROD_W-1]}}, prod_im
      };

      // Form y * conj(p) exactly
      esm_cmul2 #(
          .A_WIDTH(IQ_W),
          .B_WIDTH(IQ_W)
      ) u_cmul (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(take_s1),
          .in_conj(1'b1),
          .in_a_re(sample[IQ_W-1:0]),
          .in_a_im(sample[CPLX_W-1:IQ_W]),
          .in_b_re(pilot_s1[IQ_W-1:0]),
          .in_b_im(pilot_s1[CPLX_W-1:IQ_W]),
          /* verilator lint_off PINCONNECTEMPTY */
          // The entry pipeline runs beside the multiplier
          .out_valid(),
          /* verilator lint_on PINCONNECTEMPTY */
          .out_re(prod_re),
          .out_im(prod_im)
      );

      // Scale by the antenna's FFT exponent
      always @(posedge clk) begin
        shifted_s4[(2*ant)*SHIFTED_W+:SHIFTED_W]   <= prod_re_wide <<< shift;
        shifted_s4[(2*ant+1)*SHIFTED_W+:SHIFTED_W] <= prod_im_wide <<< shift;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read, add and write back
  // ---------------------------------------------------------------------------
  wire [WORD_W-1:0] ram_rdata;
  reg [1:0] rb_count_q;
  reg [2*ADDR_W-1:0] rb_addr_q;
  wire rb_read = rb_count_q != 2'd0 && !acc_read;
  wire [1:0] rb_slot = rb_count_q - {1'b0, rb_read};
  wire [ADDR_W-1:0] rb_addr = rb_addr_q[ADDR_W-1:0];
  reg [VALUES*(LOW_W+1)-1:0] low_s5;
  reg [VALUES*HIGH_W-1:0] old_high_s5;
  reg [VALUES*(SHIFTED_W-LOW_W)-1:0] add_high_s5;
  reg [WORD_W-1:0] write_s6;

  // An entry recurs every fourth RE, at least eight cycles after its read, and
  // its write follows the read by three cycles, so the sum needs no forwarding.
  // The low part is kept short because it starts from the RAM's read data.
  generate
    for (value = 0; value < VALUES; value = value + 1) begin : g_add
      wire [CAL_ACC_W-1:0] old_value = clear_s4[value] ? {CAL_ACC_W{1'b0}} :
          ram_rdata[value*CAL_ACC_W+:CAL_ACC_W];
      wire [SHIFTED_W-1:0] addend = shifted_s4[value*SHIFTED_W+:SHIFTED_W];
      wire [SHIFTED_W-LOW_W-1:0] add_high = add_high_s5[value*(SHIFTED_W-LOW_W)+:SHIFTED_W-LOW_W];
      wire [HIGH_W-1:0] add_high_wide = {
        {(CAL_ACC_W - SHIFTED_W) {add_high[SHIFTED_W-LOW_W-1]}}, add_high
      };
      wire [HIGH_W-1:0] high_sum = old_high_s5[value*HIGH_W+:HIGH_W] + add_high_wide +
          {{(HIGH_W - 1) {1'b0}}, low_s5[value*(LOW_W+1)+LOW_W]};

      // Add the low parts, then the high parts with the carry
      always @(posedge clk) begin
        low_s5[value*(LOW_W+1)+:LOW_W+1] <= {1'b0, old_value[LOW_W-1:0]} + {1'b0, addend[LOW_W-1:0]};
        old_high_s5[value*HIGH_W+:HIGH_W] <= old_value[CAL_ACC_W-1:LOW_W];
        add_high_s5[value*(SHIFTED_W-LOW_W)+:SHIFTED_W-LOW_W] <= addend[SHIFTED_W-1:LOW_W];
        write_s6[value*CAL_ACC_W+:CAL_ACC_W] <= {high_sum, low_s5[value*(LOW_W+1)+:LOW_W]};
      end
    end
  endgenerate

  esm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_sums (
      .clk  (clk),
      .ren  (acc_read || rb_read),
      .raddr(acc_read ? acc_read_addr : rb_addr),
      .rdata(ram_rdata),
      .wen  (acc_write),
      .waddr(acc_write_addr),
      .wdata(write_s6)
  );

  assign cac_rd_grant = rb_read;

  // Queue up to two read commands, read in the cycles the accumulation leaves free
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_count_q <= 2'd0;
    end else if (reg_dp_clear) begin
      rb_count_q <= 2'd0;
    end else begin
      rb_count_q <= rb_slot + {1'b0, rbs_crd_valid};
    end
  end

  always @(posedge clk) begin
    if (rb_read) rb_addr_q[ADDR_W-1:0] <= rb_addr_q[ADDR_W+:ADDR_W];
    if (rbs_crd_valid) rb_addr_q[rb_slot[0]*ADDR_W+:ADDR_W] <= {rbs_crd_buf, rbs_crd_entry};
  end

  // ---------------------------------------------------------------------------
  // Normalized read
  // ---------------------------------------------------------------------------
  reg rb_valid_r1;
  reg rb_ok_r1;
  reg rb_valid_r2;
  reg rb_ok_r2;
  reg [WORD_W-1:0] values_r2;
  reg [SCAN_W-1:0] scan_r2;
  reg rb_valid_r3;
  reg rb_ok_r3;
  reg [WORD_W-1:0] values_r3;
  reg [SHIFT_W-1:0] shift_r3;
  reg [CAL_ACC_W-2:0] sign_change;
  reg [SHIFT_W-1:0] shift_now;
  integer bit_index;
  integer item;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_valid_r1  <= 1'b0;
      rb_valid_r2  <= 1'b0;
      rb_valid_r3  <= 1'b0;
      cac_rd_valid <= 1'b0;
    end else if (reg_dp_clear) begin
      rb_valid_r1  <= 1'b0;
      rb_valid_r2  <= 1'b0;
      rb_valid_r3  <= 1'b0;
      cac_rd_valid <= 1'b0;
    end else begin
      rb_valid_r1  <= rb_read;
      rb_valid_r2  <= rb_valid_r1;
      rb_valid_r3  <= rb_valid_r2;
      cac_rd_valid <= rb_valid_r3;
    end
  end

  // Mark every bit that differs from the bit above it, over the eight values
  always @(*) begin
    sign_change = {(CAL_ACC_W - 1) {1'b0}};
    for (item = 0; item < VALUES; item = item + 1) begin
      sign_change = sign_change | (ram_rdata[item*CAL_ACC_W+:CAL_ACC_W-1] ^
          ram_rdata[item*CAL_ACC_W+1+:CAL_ACC_W-1]);
    end
  end

  // Find the shift from the highest change above bit 22
  always @(*) begin
    shift_now = {SHIFT_W{1'b0}};
    for (bit_index = 0; bit_index < SCAN_W; bit_index = bit_index + 1) begin
      if (scan_r2[bit_index]) shift_now = bit_index[SHIFT_W-1:0] + 1'b1;
    end
  end

  always @(posedge clk) begin
    rb_ok_r1 <= ok_q[rb_addr[ADDR_W-1]];
    rb_ok_r2 <= rb_ok_r1;
    values_r2 <= ram_rdata;
    scan_r2 <= sign_change[CAL_ACC_W-2:SCAN_LSB];
    rb_ok_r3 <= rb_ok_r2;
    values_r3 <= values_r2;
    shift_r3 <= shift_now;
    cac_rd_ok <= rb_ok_r3;
    cac_rd_exp <= {{(EXP_W - SHIFT_W) {1'b0}}, shift_r3};
    cac_rd_data[RB_DATA_W-1:ANT_PER_SLICE*CAL_RESP_W] <= {(RB_DATA_W - ANT_PER_SLICE * CAL_RESP_W) {1'b0}};
  end

  generate
    for (value = 0; value < VALUES; value = value + 1) begin : g_norm
      wire signed [CAL_ACC_W-1:0] full_value = values_r3[value*CAL_ACC_W+:CAL_ACC_W];
      /* verilator lint_off UNUSEDSIGNAL */
      // Only the 24 bits above the shift are kept
      wire signed [CAL_ACC_W-1:0] shifted_value = full_value >>> shift_r3;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        cac_rd_data[(value/2)*CAL_RESP_W+(value%2)*CAL_MANT_W+:CAL_MANT_W] <=
            shifted_value[CAL_MANT_W-1:0];
      end
    end
  endgenerate

endmodule
