// Streaming FFT of one slice

module esm_fft (
    clk,
    rst_n,
    reg_dp_clear,
    ing_valid,
    ing_data,
    ing_first,
    ing_last,
    ing_abort,
    ing_size,
    ing_sym,
    ing_slot,
    dmp_rd_en,
    dmp_rd_bin,
    fft_rd_data,
    fft_rd_exp,
    fft_rd_sym,
    fft_rd_slot,
    fft_rd_ok
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;
  input wire ing_valid;
  input wire [CPLX_W-1:0] ing_data;
  input wire ing_first;
  input wire ing_last;
  input wire ing_abort;
  input wire [FFT_SIZE_W-1:0] ing_size;
  input wire [SYM_W-1:0] ing_sym;
  input wire [SLOT_W-1:0] ing_slot;
  input wire dmp_rd_en;
  input wire [BIN_W-1:0] dmp_rd_bin;
  output wire [4*2*FFT_STORE_W-1:0] fft_rd_data;
  output wire [4*FFT_EXP_W-1:0] fft_rd_exp;
  output wire [SYM_W-1:0] fft_rd_sym;
  output wire [SLOT_W-1:0] fft_rd_slot;
  output wire fft_rd_ok;

  localparam integer TOKEN_W = IQ_W + 2;
  localparam integer PATH_STAGES = FFT_LOG2_MAX - 1;
  localparam integer PATH_OUT_W = TOKEN_W + PATH_STAGES;

  wire tok_valid;
  wire tok_first;
  wire [FFT_SIZE_W-1:0] tok_size;
  wire signed [TOKEN_W-1:0] sum_re;
  wire signed [TOKEN_W-1:0] sum_im;
  wire signed [TOKEN_W-1:0] diff_re;
  wire signed [TOKEN_W-1:0] diff_im;
  wire path_seq;
  wire path_cut;
  wire [SYM_W-1:0] path_sym;
  wire [SLOT_W-1:0] path_slot;
  wire even_valid;
  wire even_first;
  wire [FFT_SIZE_W-1:0] even_size;
  wire signed [PATH_OUT_W-1:0] even_re;
  wire signed [PATH_OUT_W-1:0] even_im;
  wire signed [PATH_OUT_W-1:0] odd_re;
  wire signed [PATH_OUT_W-1:0] odd_im;

  // Path B runs in lockstep with path A; the checker compares its control
  /* verilator lint_off UNUSEDSIGNAL */
  wire odd_valid;
  wire odd_first;
  wire [FFT_SIZE_W-1:0] odd_size;
  /* verilator lint_on UNUSEDSIGNAL */

  esm_fft_front u_front (
      .clk(clk),
      .rst_n(rst_n),
      .clear(reg_dp_clear),
      .ing_valid(ing_valid),
      .ing_data(ing_data),
      .ing_first(ing_first),
      .ing_last(ing_last),
      .ing_abort(ing_abort),
      .ing_size(ing_size),
      .ing_sym(ing_sym),
      .ing_slot(ing_slot),
      .tok_valid(tok_valid),
      .tok_first(tok_first),
      .tok_size(tok_size),
      .a_re(sum_re),
      .a_im(sum_im),
      .b_re(diff_re),
      .b_im(diff_im),
      .path_seq(path_seq),
      .path_cut(path_cut),
      .path_sym(path_sym),
      .path_slot(path_slot)
  );

  // Even bins
  esm_fft_path #(
      .IN_WIDTH(TOKEN_W),
      .STAGES  (PATH_STAGES)
  ) u_path_even (
      .clk(clk),
      .rst_n(rst_n),
      .clear(reg_dp_clear),
      .in_valid(tok_valid),
      .in_first(tok_first),
      .in_size(tok_size),
      .in_re(sum_re),
      .in_im(sum_im),
      .out_valid(even_valid),
      .out_first(even_first),
      .out_size(even_size),
      .out_re(even_re),
      .out_im(even_im)
  );

  // Odd bins
  esm_fft_path #(
      .IN_WIDTH(TOKEN_W),
      .STAGES  (PATH_STAGES)
  ) u_path_odd (
      .clk(clk),
      .rst_n(rst_n),
      .clear(reg_dp_clear),
      .in_valid(tok_valid),
      .in_first(tok_first),
      .in_size(tok_size),
      .in_re(diff_re),
      .in_im(diff_im),
      .out_valid(odd_valid),
      .out_first(odd_first),
      .out_size(odd_size),
      .out_re(odd_re),
      .out_im(odd_im)
  );

  esm_fft_store #(
      .IN_WIDTH(PATH_OUT_W)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .clear(reg_dp_clear),
      .in_valid(even_valid),
      .in_first(even_first),
      .in_size(even_size),
      .even_re(even_re),
      .even_im(even_im),
      .odd_re(odd_re),
      .odd_im(odd_im),
      .path_seq(path_seq),
      .path_cut(path_cut),
      .path_sym(path_sym),
      .path_slot(path_slot),
      .dmp_rd_en(dmp_rd_en),
      .dmp_rd_bin(dmp_rd_bin),
      .fft_rd_data(fft_rd_data),
      .fft_rd_exp(fft_rd_exp),
      .fft_rd_sym(fft_rd_sym),
      .fft_rd_slot(fft_rd_slot),
      .fft_rd_ok(fft_rd_ok)
  );

endmodule
