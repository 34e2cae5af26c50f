// Estimator conjugate multiply, pilot hold RAM and time despreading

module esm_chest_pilot (
    clk,
    rst_n,
    reg_dp_clear,
    in_first,
    in_last,
    in_re,
    in_sc,
    in_half,
    in_pilot,
    dmp_pilot_y,
    occ_two_q,
    shift_first,
    shift_last,
    pilot_buf0_q,
    pilot_buf1_q
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  `include "esm_desc.vh"
  `include "esm_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer Z_W = 18;
  localparam integer T_W = 19;
  localparam integer PROD_W = 2 * IQ_W + 1;
  localparam integer HOLD_W = ANT_PER_SLICE * 2 * Z_W;
  localparam integer T_ENTRY_W = ANT_PER_SLICE * 2 * 2 * T_W;

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;

  // Pilot RE of either pilot symbol
  input wire in_first;
  input wire in_last;
  input wire [RE_W-1:0] in_re;
  input wire [3:0] in_sc;
  input wire in_half;
  input wire [CPLX_W-1:0] in_pilot;
  input wire [ANT_PER_SLICE*CPLX_W-1:0] dmp_pilot_y;

  // Occasion kind and antenna exponent shifts
  input wire occ_two_q;
  input wire [ANT_PER_SLICE*FFT_EXP_W-1:0] shift_first;
  input wire [ANT_PER_SLICE*FFT_EXP_W-1:0] shift_last;

  // T0 and T1 of the 12 subcarriers, by PRB parity
  output reg [12*T_ENTRY_W-1:0] pilot_buf0_q;
  output reg [12*T_ENTRY_W-1:0] pilot_buf1_q;

  genvar ant;
  genvar pilot;

  // ---------------------------------------------------------------------------
  // Conjugate multiply and pilot hold RAM
  // ---------------------------------------------------------------------------
  reg [3:0] re_valid_q;
  reg [3:0] re_first_q;
  reg [4*RE_W-1:0] re_index_q;
  reg [3*4-1:0] re_sc_q;
  reg [2:0] re_half_q;
  reg [ANT_PER_SLICE*CPLX_W-1:0] sample_s1;
  reg [CPLX_W-1:0] pilot_s1;
  reg hold_read_s1;
  wire [HOLD_W-1:0] hold_rdata;
  reg [HOLD_W-1:0] hold_s3;
  reg [HOLD_W-1:0] z_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_valid_q   <= 4'b0000;
      hold_read_s1 <= 1'b0;
    end else if (reg_dp_clear) begin
      re_valid_q   <= 4'b0000;
      hold_read_s1 <= 1'b0;
    end else begin
      re_valid_q   <= {re_valid_q[2:0], in_first || in_last};
      hold_read_s1 <= in_last;
    end
  end

  // Register the RE ahead of the multipliers and the hold RAM
  always @(posedge clk) begin
    re_first_q <= {re_first_q[2:0], in_first};
    re_index_q <= {re_index_q[3*RE_W-1:0], in_re};
    re_sc_q <= {re_sc_q[7:0], in_sc};
    re_half_q <= {re_half_q[1:0], in_half};
    sample_s1 <= dmp_pilot_y;
    pilot_s1 <= in_pilot;
    hold_s3 <= hold_rdata;
  end

  generate
    for (ant = 0; ant < ANT_PER_SLICE; ant = ant + 1) begin : g_cmul
      wire [CPLX_W-1:0] sample = sample_s1[ant*CPLX_W+:CPLX_W];
      wire signed [PROD_W-1:0] prod_re;
      wire signed [PROD_W-1:0] prod_im;
      /* verilator lint_off UNUSEDSIGNAL */
      // The rounding drops the 15 fraction bits
      wire signed [PROD_W-1:0] prod_re_wide = prod_re;
      wire signed [PROD_W-1:0] prod_im_wide = prod_im;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [Z_W-1:0] round_re = prod_re_wide[PROD_W-1:15] + {{(Z_W - 1) {1'b0}}, prod_re_wide[14]};
      wire signed [Z_W-1:0] round_im = prod_im_wide[PROD_W-1:15] + {{(Z_W - 1) {1'b0}}, prod_im_wide[14]};
      wire [FFT_EXP_W-1:0] shift = re_first_q[2] ? {FFT_EXP_W{1'b0}} : shift_last[ant*FFT_EXP_W+:FFT_EXP_W];

      // Form y * conj(p)
      esm_cmul2 #(
          .A_WIDTH(IQ_W),
          .B_WIDTH(IQ_W)
      ) u_cmul (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(re_valid_q[0]),
          .in_conj(1'b1),
          .in_a_re(sample[IQ_W-1:0]),
          .in_a_im(sample[CPLX_W-1:IQ_W]),
          .in_b_re(pilot_s1[IQ_W-1:0]),
          .in_b_im(pilot_s1[CPLX_W-1:IQ_W]),
          /* verilator lint_off PINCONNECTEMPTY */
          // The RE valid pipeline runs beside the multiplier
          .out_valid(),
          /* verilator lint_on PINCONNECTEMPTY */
          .out_re(prod_re),
          .out_im(prod_im)
      );

      // Round to 18 bits, which holds every product of a pilot of magnitude one or less, and align
      always @(posedge clk) begin
        z_s4[ant*2*Z_W+:Z_W] <= round_re >>> shift;
        z_s4[ant*2*Z_W+Z_W+:Z_W] <= round_im >>> shift;
      end

    end
  endgenerate

  // Read the held products beside the last symbol, write them in the first
  wire hold_write = re_valid_q[3] && re_first_q[3];

  esm_ram_sp #(
      .DEPTH(MAX_SC),
      .WIDTH(HOLD_W)
  ) u_hold (
      .clk  (clk),
      .ce   (hold_read_s1 || hold_write),
      .we   (hold_write),
      .addr (hold_write ? re_index_q[3*RE_W+:RE_W] : re_index_q[0+:RE_W]),
      .wdata(z_s4),
      .rdata(hold_rdata)
  );

  // ---------------------------------------------------------------------------
  // Exponent alignment and time despreading
  // ---------------------------------------------------------------------------
  reg u_valid_s4;
  reg [3:0] u_sc_s4;
  reg u_half_s4;
  reg [HOLD_W-1:0] u_first_s4;
  integer comp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_valid_s4 <= 1'b0;
    end else if (reg_dp_clear) begin
      u_valid_s4 <= 1'b0;
    end else begin
      u_valid_s4 <= re_valid_q[2] && !re_first_q[2];
    end
  end

  always @(posedge clk) begin
    u_sc_s4   <= re_sc_q[11:8];
    u_half_s4 <= re_half_q[2];
    for (comp = 0; comp < 2 * ANT_PER_SLICE; comp = comp + 1) begin
      u_first_s4[comp*Z_W+:Z_W] <= $signed(hold_s3[comp*Z_W+:Z_W]) >>>
          shift_first[(comp/2)*FFT_EXP_W+:FFT_EXP_W];
    end
  end

  // Form T0 and T1 of the RE and the buffer entry it goes to
  wire [T_ENTRY_W-1:0] t_entry;
  reg [T_ENTRY_W-1:0] t_entry_s5;
  reg [2*12-1:0] t_write_s5;

  generate
    for (pilot = 0; pilot < 2 * ANT_PER_SLICE; pilot = pilot + 1) begin : g_time
      wire signed [Z_W-1:0] first_value = u_first_s4[pilot*Z_W+:Z_W];
      wire signed [Z_W-1:0] last_value = z_s4[pilot*Z_W+:Z_W];
      wire signed [T_W-1:0] first_wide = {first_value[Z_W-1], first_value};
      wire signed [T_W-1:0] last_wide = {last_value[Z_W-1], last_value};
      wire signed [T_W-1:0] sum = occ_two_q ? first_wide + last_wide : last_wide;
      wire signed [T_W-1:0] difference = occ_two_q ? first_wide - last_wide : {T_W{1'b0}};
      assign t_entry[pilot*T_W+:T_W] = sum;
      assign t_entry[(2*ANT_PER_SLICE+pilot)*T_W+:T_W] = difference;
    end

    // Store the entry in the PRB's pilot buffer a cycle later
    for (pilot = 0; pilot < 12; pilot = pilot + 1) begin : g_buf
      localparam [3:0] SC_INDEX = pilot;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          t_write_s5[pilot] <= 1'b0;
          t_write_s5[12+pilot] <= 1'b0;
        end else if (reg_dp_clear) begin
          t_write_s5[pilot] <= 1'b0;
          t_write_s5[12+pilot] <= 1'b0;
        end else begin
          t_write_s5[pilot] <= u_valid_s4 && u_sc_s4 == SC_INDEX && !u_half_s4;
          t_write_s5[12+pilot] <= u_valid_s4 && u_sc_s4 == SC_INDEX && u_half_s4;
        end
      end

      always @(posedge clk) begin
        if (t_write_s5[pilot]) pilot_buf0_q[pilot*T_ENTRY_W+:T_ENTRY_W] <= t_entry_s5;
        if (t_write_s5[12+pilot]) pilot_buf1_q[pilot*T_ENTRY_W+:T_ENTRY_W] <= t_entry_s5;
      end
    end
  endgenerate

  always @(posedge clk) t_entry_s5 <= t_entry;


endmodule
