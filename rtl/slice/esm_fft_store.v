// FFT reorder store and exponents

module esm_fft_store #(
    parameter IN_WIDTH = 29
) (
    clk,
    rst_n,
    clear,
    in_valid,
    in_first,
    in_size,
    even_re,
    even_im,
    odd_re,
    odd_im,
    path_seq,
    path_cut,
    path_sym,
    path_slot,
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
  input wire clear;
  input wire in_valid;
  input wire in_first;
  input wire [FFT_SIZE_W-1:0] in_size;
  input signed [IN_WIDTH-1:0] even_re;
  input signed [IN_WIDTH-1:0] even_im;
  input signed [IN_WIDTH-1:0] odd_re;
  input signed [IN_WIDTH-1:0] odd_im;
  input wire path_seq;
  input wire path_cut;
  input wire [SYM_W-1:0] path_sym;
  input wire [SLOT_W-1:0] path_slot;
  input wire dmp_rd_en;
  input wire [BIN_W-1:0] dmp_rd_bin;
  output wire [ANT_PER_SLICE*2*FFT_STORE_W-1:0] fft_rd_data;
  output wire [ANT_PER_SLICE*FFT_EXP_W-1:0] fft_rd_exp;
  output wire [SYM_W-1:0] fft_rd_sym;
  output wire [SLOT_W-1:0] fft_rd_slot;
  output wire fft_rd_ok;

  localparam integer COUNT_W = FFT_LOG2_MAX + 2;
  localparam integer INDEX_W = FFT_LOG2_MAX - 1;
  localparam integer ROUND_W = IN_WIDTH - 3;
  localparam integer LANE_W = 2 * FFT_STORE_W;
  localparam integer WORD_W = ANT_PER_SLICE * LANE_W;
  localparam integer BANK_DEPTH = FFT_N_MAX / 2;
  localparam signed [ROUND_W-1:0] STORE_MAX = (1 <<< (FFT_STORE_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] STORE_MIN = -(1 <<< (FFT_STORE_W - 1));

  // Write session of one symbol
  reg session_q;
  reg seq_q;
  reg kill_q;
  reg [COUNT_W-1:0] count_q;
  reg [FFT_SIZE_W-1:0] size_q;
  reg [SYM_W-1:0] sym_q;
  reg [SLOT_W-1:0] slot_q;

  // Write pipeline
  reg write_s1;
  reg last_s1;
  reg [1:0] lane_s1;
  reg [INDEX_W-1:0] addr_s1;
  reg signed [ROUND_W-1:0] even_re_s1;
  reg signed [ROUND_W-1:0] even_im_s1;
  reg signed [ROUND_W-1:0] odd_re_s1;
  reg signed [ROUND_W-1:0] odd_im_s1;
  reg write_s2;
  reg last_s2;
  reg [1:0] lane_s2;
  reg [INDEX_W-1:0] addr_s2;
  reg signed [FFT_STORE_W-1:0] even_re_s2;
  reg signed [FFT_STORE_W-1:0] even_im_s2;
  reg signed [FFT_STORE_W-1:0] odd_re_s2;
  reg signed [FFT_STORE_W-1:0] odd_im_s2;
  reg [3*LANE_W-1:0] even_lanes_q;
  reg [3*LANE_W-1:0] odd_lanes_q;
  reg bank_write_s3;
  reg [INDEX_W-1:0] bank_addr_s3;
  reg [WORD_W-1:0] even_word_s3;
  reg [WORD_W-1:0] odd_word_s3;
  reg peak_s3;
  reg last_s3;
  reg [1:0] lane_s3;
  reg [FFT_STORE_W-1:0] mag_s3;
  reg [FFT_STORE_W-1:0] peak_q[0:ANT_PER_SLICE-1];
  reg last_s4;

  // Status of the held symbol
  reg ok_q;
  reg [ANT_PER_SLICE*FFT_EXP_W-1:0] exp_q;
  reg [SYM_W-1:0] rd_sym_q;
  reg [SLOT_W-1:0] rd_slot_q;

  // Read port
  reg read_s1;
  reg bank_s1;
  reg [WORD_W-1:0] read_s2;

  integer lane;
  integer antenna;

  // Position of the output token in the symbol
  wire starting = in_valid && in_first;
  wire [COUNT_W-1:0] position = in_first ? {COUNT_W{1'b0}} : count_q;
  wire [FFT_SIZE_W-1:0] size_now = starting ? in_size : size_q;
  wire [COUNT_W-1:0] two_n = (size_now == FFT_SIZE_1024) ? 14'd2048 :
      (size_now == FFT_SIZE_2048) ? 14'd4096 : 14'd8192;
  wire in_symbol = (starting || session_q) && (position < two_n);
  wire killed = starting ? path_cut : kill_q || (path_cut && (path_seq == seq_q));
  wire write_token = in_valid && in_symbol && !killed;
  wire last_token = position == two_n - 1'b1;

  // Bin index: bit-reverse the m = log2 N - 1 bits of the path position
  wire [INDEX_W-1:0] path_index = position[2+:INDEX_W];
  reg [INDEX_W-1:0] reversed;
  integer index_bit;
  always @(*) begin
    for (index_bit = 0; index_bit < INDEX_W; index_bit = index_bit + 1)
    reversed[index_bit] = path_index[INDEX_W-1-index_bit];
  end
  wire [INDEX_W-1:0] bin_addr = (size_now == FFT_SIZE_1024) ? reversed >> 2 :
      (size_now == FFT_SIZE_2048) ? reversed >> 1 : reversed;

  // Rounding constant 2^(shift-1), shift = log2 N - 7
  wire signed [IN_WIDTH-1:0] half_lsb = (size_now == FFT_SIZE_1024) ? 29'sd4 :
      (size_now == FFT_SIZE_2048) ? 29'sd8 : 29'sd16;

  // Only the bits below the bound are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [IN_WIDTH-1:0] even_re_bias = even_re + half_lsb;
  wire signed [IN_WIDTH-1:0] even_im_bias = even_im + half_lsb;
  wire signed [IN_WIDTH-1:0] odd_re_bias = odd_re + half_lsb;
  wire signed [IN_WIDTH-1:0] odd_im_bias = odd_im + half_lsb;
  /* verilator lint_on UNUSEDSIGNAL */

  // Track the write session
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_q <= 1'b0;
      seq_q <= 1'b0;
      kill_q <= 1'b0;
      count_q <= {COUNT_W{1'b0}};
      size_q <= {FFT_SIZE_W{1'b0}};
      sym_q <= {SYM_W{1'b0}};
      slot_q <= {SLOT_W{1'b0}};
    end else if (clear) begin
      session_q <= 1'b0;
      seq_q <= 1'b0;
      kill_q <= 1'b0;
      count_q <= {COUNT_W{1'b0}};
      size_q <= {FFT_SIZE_W{1'b0}};
      sym_q <= {SYM_W{1'b0}};
      slot_q <= {SLOT_W{1'b0}};
    end else begin
      if (starting) begin
        seq_q  <= path_seq;
        size_q <= in_size;
        sym_q  <= path_sym;
        slot_q <= path_slot;
      end
      kill_q <= killed;
      if (in_valid) begin
        count_q   <= position + 1'b1;
        session_q <= in_symbol && !last_token;
      end
    end
  end

  // Scale and saturate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_s1 <= 1'b0;
      last_s1  <= 1'b0;
      write_s2 <= 1'b0;
      last_s2  <= 1'b0;
    end else if (clear) begin
      write_s1 <= 1'b0;
      last_s1  <= 1'b0;
      write_s2 <= 1'b0;
      last_s2  <= 1'b0;
    end else begin
      write_s1 <= write_token;
      last_s1  <= write_token && last_token;
      write_s2 <= write_s1;
      last_s2  <= last_s1;
    end
  end

  always @(posedge clk) begin
    lane_s1 <= position[1:0];
    addr_s1 <= bin_addr;
    case (size_now)
      FFT_SIZE_1024: begin
        even_re_s1 <= even_re_bias[3+:ROUND_W];
        even_im_s1 <= even_im_bias[3+:ROUND_W];
        odd_re_s1  <= odd_re_bias[3+:ROUND_W];
        odd_im_s1  <= odd_im_bias[3+:ROUND_W];
      end
      FFT_SIZE_2048: begin
        even_re_s1 <= {even_re_bias[IN_WIDTH-1], even_re_bias[4+:ROUND_W-1]};
        even_im_s1 <= {even_im_bias[IN_WIDTH-1], even_im_bias[4+:ROUND_W-1]};
        odd_re_s1  <= {odd_re_bias[IN_WIDTH-1], odd_re_bias[4+:ROUND_W-1]};
        odd_im_s1  <= {odd_im_bias[IN_WIDTH-1], odd_im_bias[4+:ROUND_W-1]};
      end
      default: begin
        even_re_s1 <= {{2{even_re_bias[IN_WIDTH-1]}}, even_re_bias[5+:ROUND_W-2]};
        even_im_s1 <= {{2{even_im_bias[IN_WIDTH-1]}}, even_im_bias[5+:ROUND_W-2]};
        odd_re_s1  <= {{2{odd_re_bias[IN_WIDTH-1]}}, odd_re_bias[5+:ROUND_W-2]};
        odd_im_s1  <= {{2{odd_im_bias[IN_WIDTH-1]}}, odd_im_bias[5+:ROUND_W-2]};
      end
    endcase
  end

  function [FFT_STORE_W-1:0] saturate;
    input signed [ROUND_W-1:0] value;
    begin
      if (value > STORE_MAX) saturate = STORE_MAX[FFT_STORE_W-1:0];
      else if (value < STORE_MIN) saturate = STORE_MIN[FFT_STORE_W-1:0];
      else saturate = value[FFT_STORE_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    lane_s2 <= lane_s1;
    addr_s2 <= addr_s1;
    even_re_s2 <= saturate(even_re_s1);
    even_im_s2 <= saturate(even_im_s1);
    odd_re_s2 <= saturate(odd_re_s1);
    odd_im_s2 <= saturate(odd_im_s1);
  end

  // Assemble the four antennas of a bin and write both banks
  wire [LANE_W-1:0] even_lane = {even_im_s2, even_re_s2};
  wire [LANE_W-1:0] odd_lane = {odd_im_s2, odd_re_s2};

  function [FFT_STORE_W-1:0] magnitude;
    input signed [FFT_STORE_W-1:0] value;
    begin
      magnitude = value[FFT_STORE_W-1] ? -value : value;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_write_s3 <= 1'b0;
      peak_s3 <= 1'b0;
      last_s3 <= 1'b0;
      last_s4 <= 1'b0;
    end else if (clear) begin
      bank_write_s3 <= 1'b0;
      peak_s3 <= 1'b0;
      last_s3 <= 1'b0;
      last_s4 <= 1'b0;
    end else begin
      bank_write_s3 <= write_s2 && (lane_s2 == 2'd3);
      peak_s3 <= write_s2;
      last_s3 <= last_s2;
      last_s4 <= last_s3;
    end
  end

  always @(posedge clk) begin
    if (write_s2) begin
      case (lane_s2)
        2'd0: begin
          even_lanes_q[0+:LANE_W] <= even_lane;
          odd_lanes_q[0+:LANE_W]  <= odd_lane;
        end
        2'd1: begin
          even_lanes_q[LANE_W+:LANE_W] <= even_lane;
          odd_lanes_q[LANE_W+:LANE_W]  <= odd_lane;
        end
        2'd2: begin
          even_lanes_q[2*LANE_W+:LANE_W] <= even_lane;
          odd_lanes_q[2*LANE_W+:LANE_W]  <= odd_lane;
        end
        default: begin
          even_word_s3 <= {even_lane, even_lanes_q};
          odd_word_s3  <= {odd_lane, odd_lanes_q};
        end
      endcase
    end
    bank_addr_s3 <= addr_s2;
    lane_s3 <= lane_s2;
    mag_s3 <= magnitude(
        even_re_s2
    ) | magnitude(
        even_im_s2
    ) | magnitude(
        odd_re_s2
    ) | magnitude(
        odd_im_s2
    );
  end

  // OR the magnitudes per antenna; clear at the start of a session
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (lane = 0; lane < ANT_PER_SLICE; lane = lane + 1) peak_q[lane] <= {FFT_STORE_W{1'b0}};
    end else if (clear || starting) begin
      for (lane = 0; lane < ANT_PER_SLICE; lane = lane + 1) peak_q[lane] <= {FFT_STORE_W{1'b0}};
    end else if (peak_s3) begin
      peak_q[lane_s3] <= peak_q[lane_s3] | mag_s3;
    end
  end

  // Smallest e with peak < 2^(15+e), from the highest set bit
  function [FFT_EXP_W-1:0] exponent;
    input [FFT_STORE_W-1:0] peak;
    integer shift;
    begin
      exponent = {FFT_EXP_W{1'b0}};
      for (shift = 1; shift <= FFT_STORE_W - IQ_W + 1; shift = shift + 1) begin
        if (peak[IQ_W-2+shift]) exponent = shift[FFT_EXP_W-1:0];
      end
    end
  endfunction

  // Status: ok drops when a write starts and rises when it ends
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_q <= 1'b0;
      exp_q <= {(ANT_PER_SLICE * FFT_EXP_W) {1'b0}};
      rd_sym_q <= {SYM_W{1'b0}};
      rd_slot_q <= {SLOT_W{1'b0}};
    end else if (clear) begin
      ok_q <= 1'b0;
      exp_q <= {(ANT_PER_SLICE * FFT_EXP_W) {1'b0}};
      rd_sym_q <= {SYM_W{1'b0}};
      rd_slot_q <= {SLOT_W{1'b0}};
    end else if (last_s4) begin
      ok_q <= 1'b1;
      for (antenna = 0; antenna < ANT_PER_SLICE; antenna = antenna + 1)
      exp_q[antenna*FFT_EXP_W+:FFT_EXP_W] <= exponent(peak_q[antenna]);
      rd_sym_q  <= sym_q;
      rd_slot_q <= slot_q;
    end else if (write_token && starting) begin
      ok_q <= 1'b0;
    end
  end

  // Reorder banks; a write wins over a read of the same bank
  wire even_read = dmp_rd_en && !dmp_rd_bin[0];
  wire odd_read = dmp_rd_en && dmp_rd_bin[0];
  wire [WORD_W-1:0] even_rdata;
  wire [WORD_W-1:0] odd_rdata;

  esm_ram_sp #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(WORD_W)
  ) u_even (
      .clk(clk),
      .ce(bank_write_s3 || even_read),
      .we(bank_write_s3),
      .addr(bank_write_s3 ? bank_addr_s3 : dmp_rd_bin[BIN_W-1:1]),
      .wdata(even_word_s3),
      .rdata(even_rdata)
  );

  esm_ram_sp #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(WORD_W)
  ) u_odd (
      .clk(clk),
      .ce(bank_write_s3 || odd_read),
      .we(bank_write_s3),
      .addr(bank_write_s3 ? bank_addr_s3 : dmp_rd_bin[BIN_W-1:1]),
      .wdata(odd_word_s3),
      .rdata(odd_rdata)
  );

  // Read port, two cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
      bank_s1 <= 1'b0;
    end else if (clear) begin
      read_s1 <= 1'b0;
      bank_s1 <= 1'b0;
    end else begin
      read_s1 <= dmp_rd_en;
      bank_s1 <= dmp_rd_bin[0];
    end
  end

  always @(posedge clk) begin
    if (read_s1) read_s2 <= bank_s1 ? odd_rdata : even_rdata;
  end

  assign fft_rd_data = read_s2;
  assign fft_rd_exp  = exp_q;
  assign fft_rd_sym  = rd_sym_q;
  assign fft_rd_slot = rd_slot_q;
  assign fft_rd_ok   = ok_q;

endmodule
