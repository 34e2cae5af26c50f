// FFT radix-2^2 SDF path

module esm_fft_path #(
    parameter IN_WIDTH = 18,
    parameter STAGES   = 11
) (
    input clk,
    input rst_n,
    input clear,
    input in_valid,
    input in_first,
    input [1:0] in_size,
    input signed [IN_WIDTH-1:0] in_re,
    input signed [IN_WIDTH-1:0] in_im,
    output out_valid,
    output out_first,
    output [1:0] out_size,
    output signed [IN_WIDTH+STAGES-1:0] out_re,
    output signed [IN_WIDTH+STAGES-1:0] out_im
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MAX_W = IN_WIDTH + STAGES;

  // Token bus between the steps, index 0 is the path input
  wire [STAGES:0] link_valid;
  wire [STAGES:0] link_first;
  wire [1:0] link_size[0:STAGES];
  wire signed [MAX_W-1:0] link_re[0:STAGES];
  wire signed [MAX_W-1:0] link_im[0:STAGES];

  assign link_valid[0] = in_valid;
  assign link_first[0] = in_first;
  assign link_size[0] = in_size;
  assign link_re[0] = {{STAGES{in_re[IN_WIDTH-1]}}, in_re};
  assign link_im[0] = {{STAGES{in_im[IN_WIDTH-1]}}, in_im};

  genvar i;
  generate
    for (i = 1; i <= STAGES; i = i + 1) begin : g_stage
      localparam integer DELAY = 1 << (STAGES - i);
      localparam integer W_IN = IN_WIDTH + i - 1;
      localparam integer W_OUT = IN_WIDTH + i;
      localparam integer ACTIVE_SIZE = (i == 1) ? 2 : (i == 2) ? 1 : 0;
      localparam integer TRIVIAL = (i % 2 == 0) ? 1 : 0;
      localparam integer HAS_ROTATE = (i % 2 == 1 && i < STAGES) ? 1 : 0;

      wire bf_valid;
      wire bf_first;
      wire [1:0] bf_size;
      wire signed [W_OUT-1:0] bf_re;
      wire signed [W_OUT-1:0] bf_im;
      wire step_valid;
      wire step_first;
      wire [1:0] step_size;
      wire signed [W_OUT-1:0] step_re;
      wire signed [W_OUT-1:0] step_im;

      // Upper bits of the link carry only sign extension
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [MAX_W-1:0] feed_re = link_re[i-1];
      wire signed [MAX_W-1:0] feed_im = link_im[i-1];
      /* verilator lint_on UNUSEDSIGNAL */

      esm_fft_stage #(
          .DELAY(DELAY),
          .IN_WIDTH(W_IN),
          .ACTIVE_SIZE(ACTIVE_SIZE),
          .TRIVIAL(TRIVIAL)
      ) u_stage (
          .clk(clk),
          .rst_n(rst_n),
          .clear(clear),
          .in_valid(link_valid[i-1]),
          .in_first(link_first[i-1]),
          .in_size(link_size[i-1]),
          .in_re(feed_re[W_IN-1:0]),
          .in_im(feed_im[W_IN-1:0]),
          .out_valid(bf_valid),
          .out_first(bf_first),
          .out_size(bf_size),
          .out_re(bf_re),
          .out_im(bf_im)
      );

      if (HAS_ROTATE != 0) begin : g_rotate
        localparam integer LOG_E = STAGES - i;
        localparam integer COUNT_W = LOG_E + 4;
        localparam integer SCALE = FFT_LOG2_MAX - LOG_E - 2;

        reg [COUNT_W-1:0] count_q;
        wire [COUNT_W-1:0] position = bf_first ? {COUNT_W{1'b0}} : count_q;
        wire [LOG_E-1:0] r1 = position[2+:LOG_E];
        wire r2 = position[LOG_E+2];
        wire pair = (i == 1) ? 1'b0 : (i == 3) ? (bf_size != FFT_SIZE_1024) : 1'b1;
        wire h = pair && position[LOG_E+3];
        wire active = (i == 1) ? (bf_size >= FFT_SIZE_4096) : 1'b1;
        wire [FFT_LOG2_MAX-1:0] r1_wide = {{(FFT_LOG2_MAX - LOG_E) {1'b0}}, r1};
        wire [FFT_LOG2_MAX-1:0] product = (h ? r1_wide : {FFT_LOG2_MAX{1'b0}}) +
            (r2 ? {r1_wide[FFT_LOG2_MAX-2:0], 1'b0} : {FFT_LOG2_MAX{1'b0}});
        wire [FFT_LOG2_MAX-1:0] angle = active ? product << SCALE : {FFT_LOG2_MAX{1'b0}};

        // Position of the token in its block of 4E samples
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) count_q <= {COUNT_W{1'b0}};
          else if (clear) count_q <= {COUNT_W{1'b0}};
          else if (bf_valid) count_q <= position + 1'b1;
        end

        esm_fft_rotate #(
            .WIDTH(W_OUT)
        ) u_rotate (
            .clk(clk),
            .rst_n(rst_n),
            .clear(clear),
            .in_valid(bf_valid),
            .in_first(bf_first),
            .in_size(bf_size),
            .in_exp(angle),
            .in_re(bf_re),
            .in_im(bf_im),
            .out_valid(step_valid),
            .out_first(step_first),
            .out_size(step_size),
            .out_re(step_re),
            .out_im(step_im)
        );
      end else begin : g_direct
        assign step_valid = bf_valid;
        assign step_first = bf_first;
        assign step_size = bf_size;
        assign step_re = bf_re;
        assign step_im = bf_im;
      end

      assign link_valid[i] = step_valid;
      assign link_first[i] = step_first;
      assign link_size[i]  = step_size;
      if (W_OUT < MAX_W) begin : g_extend
        assign link_re[i] = {{(MAX_W - W_OUT) {step_re[W_OUT-1]}}, step_re};
        assign link_im[i] = {{(MAX_W - W_OUT) {step_im[W_OUT-1]}}, step_im};
      end else begin : g_full
        assign link_re[i] = step_re;
        assign link_im[i] = step_im;
      end
    end
  endgenerate

  assign out_valid = link_valid[STAGES];
  assign out_first = link_first[STAGES];
  assign out_size = link_size[STAGES];
  assign out_re = link_re[STAGES];
  assign out_im = link_im[STAGES];

endmodule
