// FFT radix-2 front stage

module esm_fft_front (
    clk,
    rst_n,
    clear,
    ing_valid,
    ing_data,
    ing_first,
    ing_last,
    ing_abort,
    ing_size,
    ing_sym,
    ing_slot,
    tok_valid,
    tok_first,
    tok_size,
    a_re,
    a_im,
    b_re,
    b_im,
    path_seq,
    path_cut,
    path_sym,
    path_slot
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire ing_valid;
  input wire [CPLX_W-1:0] ing_data;
  input wire ing_first;
  input wire ing_last;
  input wire ing_abort;
  input wire [FFT_SIZE_W-1:0] ing_size;
  input wire [SYM_W-1:0] ing_sym;
  input wire [SLOT_W-1:0] ing_slot;
  output wire tok_valid;
  output wire tok_first;
  output wire [FFT_SIZE_W-1:0] tok_size;
  output signed [IQ_W+1:0] a_re;
  output signed [IQ_W+1:0] a_im;
  output signed [IQ_W+1:0] b_re;
  output signed [IQ_W+1:0] b_im;
  output wire path_seq;
  output wire path_cut;
  output wire [SYM_W-1:0] path_sym;
  output wire [SLOT_W-1:0] path_slot;

  localparam integer TOKEN_W = IQ_W + 2;
  localparam integer SUM_W = IQ_W + 1;
  localparam integer COUNT_W = FFT_LOG2_MAX + 2;
  localparam integer HALF_W = FFT_LOG2_MAX + 1;
  localparam integer INDEX_W = FFT_LOG2_MAX - 1;
  localparam integer RAM_DEPTH = FFT_N_MAX;
  localparam integer RAM_ADDR_W = FFT_LOG2_MAX;
  localparam integer ALIGN = 7;

  // Input register
  reg valid_s1;
  reg first_s1;
  reg abort_s1;
  reg [CPLX_W-1:0] data_s1;
  reg [FFT_SIZE_W-1:0] size_s1;
  reg [SYM_W-1:0] sym_s1;
  reg [SLOT_W-1:0] slot_s1;

  // Symbol in progress
  reg busy_q;
  reg [COUNT_W-1:0] count_q;
  reg [FFT_SIZE_W-1:0] size_q;
  reg [SYM_W-1:0] sym_q;
  reg [SLOT_W-1:0] slot_q;
  reg [CPLX_W-1:0] hold_q;

  // Butterfly pipeline
  reg real_s2;
  reg odd_s2;
  reg first_s2;
  reg last_s2;
  reg cut_s2;
  reg [CPLX_W-1:0] sample_s2;
  reg [INDEX_W-1:0] index_s2;
  reg [FFT_SIZE_W-1:0] size_s2;
  reg [SYM_W-1:0] sym_s2;
  reg [SLOT_W-1:0] slot_s2;
  reg [CPLX_W-1:0] partner_q;
  reg real_s3;
  reg first_s3;
  reg last_s3;
  reg cut_s3;
  reg negate_s3;
  reg [INDEX_W-1:0] index_s3;
  reg [FFT_SIZE_W-1:0] size_s3;
  reg [SYM_W-1:0] sym_s3;
  reg [SLOT_W-1:0] slot_s3;
  reg signed [SUM_W-1:0] sum_re_s3;
  reg signed [SUM_W-1:0] sum_im_s3;
  reg signed [SUM_W-1:0] diff_re_s3;
  reg signed [SUM_W-1:0] diff_im_s3;

  // Token generator
  reg feeding_q;
  reg [COUNT_W-1:0] owed_q;
  reg [FFT_SIZE_W-1:0] token_size_q;
  reg seq_q;
  reg cut_q;
  reg [SYM_W-1:0] path_sym_q;
  reg [SLOT_W-1:0] path_slot_q;
  reg valid_s4;
  reg first_s4;
  reg [FFT_SIZE_W-1:0] size_s4;
  reg [FFT_LOG2_MAX-1:0] angle_s4;
  reg signed [TOKEN_W-1:0] a_re_s4;
  reg signed [TOKEN_W-1:0] a_im_s4;
  reg signed [TOKEN_W-1:0] b_re_s4;
  reg signed [TOKEN_W-1:0] b_im_s4;
  reg [2*TOKEN_W-1:0] align_q[1:ALIGN];

  integer stage;

  // The sample count ends the symbol; the checker compares ing_last with it
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_last = ing_last;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sample position and size of this cycle
  wire start = valid_s1 && first_s1;
  wire take = valid_s1 && (start || (busy_q && !abort_s1));
  wire [COUNT_W-1:0] position = start ? {COUNT_W{1'b0}} : count_q;
  wire [FFT_SIZE_W-1:0] size_now = start ? size_s1 : size_q;
  wire [COUNT_W-1:0] two_n = (size_now == FFT_SIZE_1024) ? 14'd2048 :
      (size_now == FFT_SIZE_2048) ? 14'd4096 : 14'd8192;
  wire [COUNT_W-1:0] last_position = {two_n[COUNT_W-2:0], 1'b0} - 1'b1;
  wire second = position >= two_n;
  wire [COUNT_W-1:0] half_position = position - two_n;
  wire [RAM_ADDR_W-1:0] read_word = half_position[HALF_W-1:1];
  wire at_last = position == last_position;
  wire [COUNT_W-1:0] two_n_held = (size_q == FFT_SIZE_1024) ? 14'd2048 :
      (size_q == FFT_SIZE_2048) ? 14'd4096 : 14'd8192;
  wire cut = busy_q && (count_q > two_n_held) && (abort_s1 || start);

  // Front RAM: write pairs in the first half, read partners in the second
  wire ram_ce = take && (second ? !position[0] : position[0]);
  wire [RAM_ADDR_W-1:0] ram_addr = second ? read_word : position[HALF_W-1:1];
  wire [2*CPLX_W-1:0] ram_rdata;

  esm_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(2 * CPLX_W)
  ) u_ram (
      .clk(clk),
      .ce(ram_ce),
      .we(!second),
      .addr(ram_addr),
      .wdata({data_s1, hold_q}),
      .rdata(ram_rdata)
  );

  // Register the input
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
      abort_s1 <= 1'b0;
    end else if (clear) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
      abort_s1 <= 1'b0;
    end else begin
      valid_s1 <= ing_valid;
      first_s1 <= ing_valid && ing_first;
      abort_s1 <= ing_abort;
    end
  end

  always @(posedge clk) begin
    data_s1 <= ing_data;
    size_s1 <= ing_size;
    sym_s1  <= ing_sym;
    slot_s1 <= ing_slot;
  end

  // Count the samples of the symbol
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      count_q <= {COUNT_W{1'b0}};
      size_q  <= {FFT_SIZE_W{1'b0}};
      sym_q   <= {SYM_W{1'b0}};
      slot_q  <= {SLOT_W{1'b0}};
    end else if (clear) begin
      busy_q  <= 1'b0;
      count_q <= {COUNT_W{1'b0}};
      size_q  <= {FFT_SIZE_W{1'b0}};
      sym_q   <= {SYM_W{1'b0}};
      slot_q  <= {SLOT_W{1'b0}};
    end else begin
      if (start) begin
        size_q <= size_s1;
        sym_q  <= sym_s1;
        slot_q <= slot_s1;
      end
      if (take) begin
        busy_q  <= !at_last;
        count_q <= position + 1'b1;
      end else if (abort_s1) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Keep the even sample of a first-half pair
  always @(posedge clk) begin
    if (take && !second && !position[0]) hold_q <= data_s1;
  end

  // Pass second-half samples to the butterfly
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      real_s2  <= 1'b0;
      first_s2 <= 1'b0;
      last_s2  <= 1'b0;
      cut_s2   <= 1'b0;
    end else if (clear) begin
      real_s2  <= 1'b0;
      first_s2 <= 1'b0;
      last_s2  <= 1'b0;
      cut_s2   <= 1'b0;
    end else begin
      real_s2  <= take && second;
      first_s2 <= take && second && (half_position == {COUNT_W{1'b0}});
      last_s2  <= take && at_last;
      cut_s2   <= cut;
    end
  end

  always @(posedge clk) begin
    odd_s2 <= position[0];
    sample_s2 <= data_s1;
    index_s2 <= half_position[2+:INDEX_W];
    size_s2 <= size_now;
    sym_s2 <= start ? sym_s1 : sym_q;
    slot_s2 <= start ? slot_s1 : slot_q;
    if (real_s2 && !odd_s2) partner_q <= ram_rdata[CPLX_W+:CPLX_W];
  end

  // Radix-2 butterfly on x[n] and x[n + N/2]
  wire [CPLX_W-1:0] partner = odd_s2 ? partner_q : ram_rdata[0+:CPLX_W];
  wire signed [SUM_W-1:0] early_re = {partner[IQ_W-1], partner[0+:IQ_W]};
  wire signed [SUM_W-1:0] early_im = {partner[CPLX_W-1], partner[IQ_W+:IQ_W]};
  wire signed [SUM_W-1:0] late_re = {sample_s2[IQ_W-1], sample_s2[0+:IQ_W]};
  wire signed [SUM_W-1:0] late_im = {sample_s2[CPLX_W-1], sample_s2[IQ_W+:IQ_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      real_s3  <= 1'b0;
      first_s3 <= 1'b0;
      last_s3  <= 1'b0;
      cut_s3   <= 1'b0;
    end else if (clear) begin
      real_s3  <= 1'b0;
      first_s3 <= 1'b0;
      last_s3  <= 1'b0;
      cut_s3   <= 1'b0;
    end else begin
      real_s3  <= real_s2;
      first_s3 <= first_s2;
      last_s3  <= last_s2;
      cut_s3   <= cut_s2;
    end
  end

  always @(posedge clk) begin
    sum_re_s3 <= early_re + late_re;
    sum_im_s3 <= early_im + late_im;
    diff_re_s3 <= early_re - late_re;
    diff_im_s3 <= early_im - late_im;
    negate_s3 <= index_s2[0];
    index_s3 <= index_s2;
    size_s3 <= size_s2;
    sym_s3 <= sym_s2;
    slot_s3 <= slot_s2;
  end

  // Negate odd n; x[n] and x[n + N/2] share the sign
  wire signed [TOKEN_W-1:0] sum_re_wide = {sum_re_s3[SUM_W-1], sum_re_s3};
  wire signed [TOKEN_W-1:0] sum_im_wide = {sum_im_s3[SUM_W-1], sum_im_s3};
  wire signed [TOKEN_W-1:0] diff_re_wide = {diff_re_s3[SUM_W-1], diff_re_s3};
  wire signed [TOKEN_W-1:0] diff_im_wide = {diff_im_s3[SUM_W-1], diff_im_s3};

  // Zero tokens drain the paths and pad a cut symbol
  wire inject = !real_s3 && !feeding_q && (owed_q != {COUNT_W{1'b0}});
  wire [COUNT_W-1:0] owed_start = (size_s3 == FFT_SIZE_1024) ? 14'd4091 :
      (size_s3 == FFT_SIZE_2048) ? 14'd8187 : 14'd16379;
  wire [FFT_LOG2_MAX-1:0] index_wide = {1'b0, index_s3};
  wire [FFT_LOG2_MAX-1:0] angle = (size_s3 == FFT_SIZE_1024) ? index_wide << 2 :
      (size_s3 == FFT_SIZE_2048) ? index_wide << 1 : index_wide;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feeding_q <= 1'b0;
      owed_q <= {COUNT_W{1'b0}};
      token_size_q <= {FFT_SIZE_W{1'b0}};
      seq_q <= 1'b0;
      cut_q <= 1'b0;
      path_sym_q <= {SYM_W{1'b0}};
      path_slot_q <= {SLOT_W{1'b0}};
      valid_s4 <= 1'b0;
      first_s4 <= 1'b0;
    end else if (clear) begin
      feeding_q <= 1'b0;
      owed_q <= {COUNT_W{1'b0}};
      token_size_q <= {FFT_SIZE_W{1'b0}};
      seq_q <= 1'b0;
      cut_q <= 1'b0;
      path_sym_q <= {SYM_W{1'b0}};
      path_slot_q <= {SLOT_W{1'b0}};
      valid_s4 <= 1'b0;
      first_s4 <= 1'b0;
    end else begin
      if (real_s3 && first_s3) begin
        feeding_q <= 1'b1;
        owed_q <= owed_start;
        token_size_q <= size_s3;
        seq_q <= !seq_q;
        cut_q <= 1'b0;
        path_sym_q <= sym_s3;
        path_slot_q <= slot_s3;
      end else begin
        if (real_s3 || inject) owed_q <= owed_q - 1'b1;
        if (real_s3 && last_s3) feeding_q <= 1'b0;
        if (cut_s3) begin
          feeding_q <= 1'b0;
          cut_q <= 1'b1;
        end
      end
      valid_s4 <= real_s3 || inject;
      first_s4 <= real_s3 && first_s3;
    end
  end

  always @(posedge clk) begin
    size_s4  <= real_s3 ? size_s3 : token_size_q;
    angle_s4 <= real_s3 ? angle : {FFT_LOG2_MAX{1'b0}};
    if (real_s3) begin
      a_re_s4 <= negate_s3 ? -sum_re_wide : sum_re_wide;
      a_im_s4 <= negate_s3 ? -sum_im_wide : sum_im_wide;
      b_re_s4 <= negate_s3 ? -diff_re_wide : diff_re_wide;
      b_im_s4 <= negate_s3 ? -diff_im_wide : diff_im_wide;
    end else begin
      a_re_s4 <= {TOKEN_W{1'b0}};
      a_im_s4 <= {TOKEN_W{1'b0}};
      b_re_s4 <= {TOKEN_W{1'b0}};
      b_im_s4 <= {TOKEN_W{1'b0}};
    end
  end

  // Rotate the difference by W_N^n
  esm_fft_rotate #(
      .WIDTH(TOKEN_W)
  ) u_rotate (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(valid_s4),
      .in_first(first_s4),
      .in_size(size_s4),
      .in_exp(angle_s4),
      .in_re(b_re_s4),
      .in_im(b_im_s4),
      .out_valid(tok_valid),
      .out_first(tok_first),
      .out_size(tok_size),
      .out_re(b_re),
      .out_im(b_im)
  );

  // Delay the sum by the rotation latency
  always @(posedge clk) begin
    align_q[1] <= {a_im_s4, a_re_s4};
    for (stage = 2; stage <= ALIGN; stage = stage + 1) align_q[stage] <= align_q[stage-1];
  end

  assign a_re = align_q[ALIGN][0+:TOKEN_W];
  assign a_im = align_q[ALIGN][TOKEN_W+:TOKEN_W];
  assign path_seq = seq_q;
  assign path_cut = cut_q;
  assign path_sym = path_sym_q;
  assign path_slot = path_slot_q;

endmodule
