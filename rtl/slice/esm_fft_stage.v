// FFT path butterfly stage

module esm_fft_stage #(
    parameter DELAY = 1024,
    parameter IN_WIDTH = 18,
    parameter ACTIVE_SIZE = 0,
    parameter TRIVIAL = 0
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
    output signed [IN_WIDTH:0] out_re,
    output signed [IN_WIDTH:0] out_im
);

  localparam integer OUT_WIDTH = IN_WIDTH + 1;
  localparam integer LINE = 4 * DELAY;
  localparam integer COUNT_W = $clog2(2 * LINE);
  localparam integer SAMPLE_W = 2 * OUT_WIDTH;
  localparam [COUNT_W-1:0] BLOCK_HALF = LINE[COUNT_W-1:0];

  // Lines up to 256 tokens use one sample per word in a register file, longer
  // ones two samples per single-port word. The register file is a macro from
  // 32 tokens up, shorter lines stay in registers.
  localparam integer PAIR_DELAY_MAX = 64;
  localparam [1:0] ACTIVE_CODE = ACTIVE_SIZE[1:0];

  reg [COUNT_W-1:0] count_q;
  reg armed_q;
  reg valid_s1;
  reg first_s1;
  reg [1:0] size_s1;
  reg signed [OUT_WIDTH-1:0] re_s1;
  reg signed [OUT_WIDTH-1:0] im_s1;

  wire active;
  wire token = in_valid && active;
  wire [COUNT_W-1:0] position = in_first ? {COUNT_W{1'b0}} : count_q;
  wire butterfly = position[COUNT_W-1];
  wire rotate = (TRIVIAL != 0) && !butterfly && position[COUNT_W-2];
  wire emit_first = token && armed_q && (position == BLOCK_HALF);
  wire [SAMPLE_W-1:0] delayed;

  // Stage in use at the size of the token
  generate
    if (ACTIVE_SIZE == 0) begin : g_always
      assign active = 1'b1;
    end else begin : g_sized
      assign active = in_size >= ACTIVE_CODE;
    end
  endgenerate

  // Delayed sample and the input at the output width
  wire signed [OUT_WIDTH-1:0] delayed_re = delayed[0+:OUT_WIDTH];
  wire signed [OUT_WIDTH-1:0] delayed_im = delayed[OUT_WIDTH+:OUT_WIDTH];
  wire signed [OUT_WIDTH-1:0] wide_re = {in_re[IN_WIDTH-1], in_re};
  wire signed [OUT_WIDTH-1:0] wide_im = {in_im[IN_WIDTH-1], in_im};

  // Butterfly and delay line input
  wire signed [OUT_WIDTH-1:0] sum_re = delayed_re + wide_re;
  wire signed [OUT_WIDTH-1:0] sum_im = delayed_im + wide_im;
  wire signed [OUT_WIDTH-1:0] diff_re = delayed_re - wide_re;
  wire signed [OUT_WIDTH-1:0] diff_im = delayed_im - wide_im;
  wire signed [OUT_WIDTH-1:0] turned_im = -delayed_re;
  wire [SAMPLE_W-1:0] line_in = butterfly ? {diff_im, diff_re} : {wide_im, wide_re};

  // Block position and first flag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {COUNT_W{1'b0}};
      armed_q <= 1'b0;
    end else if (clear) begin
      count_q <= {COUNT_W{1'b0}};
      armed_q <= 1'b0;
    end else if (token) begin
      count_q <= position + 1'b1;
      armed_q <= in_first || (armed_q && !emit_first);
    end
  end

  // Delay the line input by LINE tokens
  generate
    if (DELAY > PAIR_DELAY_MAX) begin : g_pair
      localparam integer WORDS = 2 * DELAY;
      localparam integer PAIR_ADDR_W = $clog2(WORDS);
      localparam integer LAST_WORD_INT = WORDS - 1;
      localparam [PAIR_ADDR_W-1:0] LAST_WORD = LAST_WORD_INT[PAIR_ADDR_W-1:0];

      reg odd_q;
      reg [PAIR_ADDR_W-1:0] pointer_q;
      reg [SAMPLE_W-1:0] hold_q;
      reg [2*SAMPLE_W-1:0] line_word_q;
      wire [2*SAMPLE_W-1:0] line_rdata;
      wire [PAIR_ADDR_W-1:0] next_pointer = (pointer_q == LAST_WORD) ? {PAIR_ADDR_W{1'b0}} :
          pointer_q + 1'b1;

      // Alternate even and odd tokens and step the word pointer
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          odd_q <= 1'b0;
          pointer_q <= {PAIR_ADDR_W{1'b0}};
        end else if (clear) begin
          odd_q <= 1'b0;
          pointer_q <= {PAIR_ADDR_W{1'b0}};
        end else if (token) begin
          odd_q <= !odd_q;
          if (odd_q) pointer_q <= next_pointer;
        end
      end

      // Keep the even sample for the pair write and take the prefetched word
      always @(posedge clk) begin
        if (token && !odd_q) hold_q <= line_in;
        if (token && odd_q) line_word_q <= line_rdata;
      end

      // Read the next pair on even tokens, write this pair on odd tokens
      esm_ram_sp #(
          .DEPTH(WORDS),
          .WIDTH(2 * SAMPLE_W)
      ) u_line (
          .clk(clk),
          .ce(token),
          .we(odd_q),
          .addr(odd_q ? pointer_q : next_pointer),
          .wdata({line_in, hold_q}),
          .rdata(line_rdata)
      );

      assign delayed = odd_q ? line_word_q[SAMPLE_W+:SAMPLE_W] : line_word_q[0+:SAMPLE_W];
    end else begin : g_single
      localparam integer LINE_ADDR_W = $clog2(LINE);
      localparam integer LINE_FLOP_MAX_BITS = 1024;

      reg  [LINE_ADDR_W-1:0] slot_q;
      wire [LINE_ADDR_W-1:0] next_slot = slot_q + 1'b1;

      // Step the slot with every token
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_q <= {LINE_ADDR_W{1'b0}};
        end else if (clear) begin
          slot_q <= {LINE_ADDR_W{1'b0}};
        end else if (token) begin
          slot_q <= next_slot;
        end
      end

      // Write this token's slot and read the next one, which the next token uses.
      // The read data holds between tokens, so tokens may come in any cycle.
      esm_ram_1r1w #(
          .DEPTH(LINE),
          .WIDTH(SAMPLE_W),
          .FLOP_MAX_BITS(LINE_FLOP_MAX_BITS)
      ) u_line (
          .clk  (clk),
          .ren  (token),
          .raddr(next_slot),
          .rdata(delayed),
          .wen  (token),
          .waddr(slot_q),
          .wdata(line_in)
      );
    end
  endgenerate

  // Output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
    end else if (clear) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      first_s1 <= active ? emit_first : in_valid && in_first;
    end
  end

  always @(posedge clk) begin
    size_s1 <= in_size;
    if (!active) begin
      re_s1 <= wide_re;
      im_s1 <= wide_im;
    end else if (butterfly) begin
      re_s1 <= sum_re;
      im_s1 <= sum_im;
    end else if (rotate) begin
      re_s1 <= delayed_im;
      im_s1 <= turned_im;
    end else begin
      re_s1 <= delayed_re;
      im_s1 <= delayed_im;
    end
  end

  assign out_valid = valid_s1;
  assign out_first = first_s1;
  assign out_size = size_s1;
  assign out_re = re_s1;
  assign out_im = im_s1;

endmodule
