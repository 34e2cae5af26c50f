// Estimator smoothed values buffer and H words

module esm_chest_out (
    clk,
    rst_n,
    reg_dp_clear,
    prb_start,
    prb_half,
    valid_at7,
    layer_at7,
    half_at7,
    hs_s7,
    occ_exp,
    counted_q,
    rec_ok_q,
    rec_tag_q,
    rec_peak_empty_q,
    rec_exp_q,
    rec_noise_zero_q,
    rec_noise_mant_q,
    rec_noise_exp_q,
    out_valid,
    out_idx,
    out_word,
    out_exp,
    out_tag,
    out_noise_mant,
    out_noise_exp,
    out_noise_cnt
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer X_W = 6;
  localparam integer HS_W = 28;
  localparam integer WIDE_W = HS_W + 16;
  localparam integer OUT_START = 37;

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;

  // PRB to smooth and the parity of its slot
  input wire prb_start;
  input wire prb_half;

  // Smoothed values of a layer
  input wire valid_at7;
  input wire [LAYER_W-1:0] layer_at7;
  input wire half_at7;
  input wire [ANT_PER_SLICE*2*HS_W-1:0] hs_s7;

  // Occasion exponents and counted antennas
  input wire [ANT_PER_SLICE*X_W-1:0] occ_exp;
  input wire [ANT_PER_SLICE-1:0] counted_q;

  // Records of the two PRB parities
  input wire [1:0] rec_ok_q;
  input wire [2*TAG_W-1:0] rec_tag_q;
  input wire [1:0] rec_peak_empty_q;
  input wire [2*EXP_W-1:0] rec_exp_q;
  input wire [1:0] rec_noise_zero_q;
  input wire [2*MANT_W-1:0] rec_noise_mant_q;
  input wire [2*EXP_W-1:0] rec_noise_exp_q;

  // H words
  output reg out_valid;
  output reg [2:0] out_idx;
  output reg [LINK_LANES*CPLX_W-1:0] out_word;
  output reg [EXP_W-1:0] out_exp;
  output reg [TAG_W-1:0] out_tag;
  output reg [MANT_W-1:0] out_noise_mant;
  output reg [EXP_W-1:0] out_noise_exp;
  output reg [NOISE_CNT_W-1:0] out_noise_cnt;

  genvar ant;
  genvar part;
  genvar bank;
  genvar layer;

  // Saturate to 16 bits
  function [IQ_W-1:0] sat16;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > $signed({{(WIDE_W - IQ_W + 1) {1'b0}}, {(IQ_W - 1) {1'b1}}}))
        sat16 = {1'b0, {(IQ_W - 1) {1'b1}}};
      else if (value < $signed({{(WIDE_W - IQ_W + 1) {1'b1}}, {(IQ_W - 1) {1'b0}}}))
        sat16 = {1'b1, {(IQ_W - 1) {1'b0}}};
      else sat16 = value[IQ_W-1:0];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Smoothed values store
  // ---------------------------------------------------------------------------
  // A word of a store bank holds one antenna of four consecutive layers, so that
  // the two banks give the eight layers of an H word in one read. Layers 4q to
  // 4q+3 are collected in group register q%2 and written to bank q%2, one antenna
  // per cycle, in the four cycles after layer 4q+3.
  localparam integer LAYER_BITS = ANT_PER_SLICE * 2 * HS_W;
  localparam integer GROUP_LAYERS = 4;
  localparam integer ANT_BITS = 2 * HS_W;
  localparam integer STORE_W = GROUP_LAYERS * ANT_BITS;
  localparam integer STORE_BANKS = 2;

  // Both banks are declared with the 32 words of a register-file macro, so that
  // the wrapper places them in macros rather than flops. Words 16 to 31 are never
  // addressed.
  localparam integer STORE_DEPTH = 32;

  reg [GROUP_LAYERS*LAYER_BITS-1:0] group_q[0:STORE_BANKS-1];
  reg store_run_q;
  reg [1:0] store_ant_q;
  reg store_bank_q;
  reg store_high_q;
  reg store_half_q;
  wire group_done = valid_at7 && layer_at7[1:0] == 2'd3;

  // Collect the layers of a group
  always @(posedge clk) begin
    if (valid_at7) group_q[layer_at7[2]][layer_at7[1:0]*LAYER_BITS+:LAYER_BITS] <= hs_s7;
  end

  // Write a finished group to its bank, one antenna per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_run_q  <= 1'b0;
      store_ant_q  <= 2'd0;
      store_bank_q <= 1'b0;
      store_high_q <= 1'b0;
      store_half_q <= 1'b0;
    end else if (reg_dp_clear) begin
      store_run_q <= 1'b0;
      store_ant_q <= 2'd0;
    end else if (group_done) begin
      store_run_q  <= 1'b1;
      store_ant_q  <= 2'd0;
      store_bank_q <= layer_at7[2];
      store_high_q <= layer_at7[3];
      store_half_q <= half_at7;
    end else if (store_run_q) begin
      if (store_ant_q == 2'd3) store_run_q <= 1'b0;
      store_ant_q <= store_ant_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Output words
  // ---------------------------------------------------------------------------
  reg [OUT_START-1:0] out_start_q;
  reg [OUT_START-1:0] out_half_q;
  reg out_run_q;
  reg [2:0] out_word_q;
  reg out_buf_q;

  // Start the word sequencer three cycles ahead of word 0 on the port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_start_q <= {OUT_START{1'b0}};
      out_run_q   <= 1'b0;
      out_word_q  <= 3'd0;
      out_buf_q   <= 1'b0;
    end else if (reg_dp_clear) begin
      out_start_q <= {OUT_START{1'b0}};
      out_run_q   <= 1'b0;
      out_word_q  <= 3'd0;
    end else begin
      out_start_q <= {out_start_q[OUT_START-2:0], prb_start};
      if (out_start_q[OUT_START-3]) begin
        out_run_q  <= 1'b1;
        out_word_q <= 3'd0;
        out_buf_q  <= out_half_q[OUT_START-3];
      end else if (out_run_q) begin
        if (out_word_q == 3'd7) out_run_q <= 1'b0;
        out_word_q <= out_word_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    out_half_q <= {out_half_q[OUT_START-2:0], prb_half};
  end

  // Pick the sixteen smoothed values of the word and their shift to the PRB exponent
  wire signed [X_W-1:0] occ_x[0:ANT_PER_SLICE-1];
  wire [1:0] word_ant = out_word_q[2:1];
  wire signed [EXP_W-1:0] word_exp = rec_exp_q[out_buf_q*EXP_W+:EXP_W];
  wire signed [X_W-1:0] word_x = occ_x[word_ant];
  /* verilator lint_off UNUSEDSIGNAL */
  // The shift lies in 1 to 44, so its top bits are always zero
  wire signed [EXP_W-1:0] word_shift = word_exp - {{(EXP_W - X_W) {word_x[X_W-1]}}, word_x} +
      8'sd17;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*LINK_LANES*HS_W-1:0] value_o1;
  reg [5:0] shift_o1;
  reg [2:0] out_word_o1;
  reg out_buf_o1;
  reg signed [WIDE_W-1:0] wide_o2[0:2*LINK_LANES-1];
  reg [2:0] out_word_o2;
  reg out_buf_o2;
  reg out_valid_o1;
  reg out_valid_o2;

  generate
    for (ant = 0; ant < ANT_PER_SLICE; ant = ant + 1) begin : g_x
      assign occ_x[ant] = occ_exp[ant*X_W+:X_W];
    end

    // Read the eight layers of the word from both banks, layers 4 to 7 from bank 1
    for (bank = 0; bank < STORE_BANKS; bank = bank + 1) begin : g_store
      wire [STORE_W-1:0] bank_wdata;

      for (layer = 0; layer < GROUP_LAYERS; layer = layer + 1) begin : g_layer
        assign bank_wdata[layer*ANT_BITS+:ANT_BITS] =
            group_q[bank][layer*LAYER_BITS+store_ant_q*ANT_BITS+:ANT_BITS];
      end

      esm_ram_1r1w #(
          .DEPTH(STORE_DEPTH),
          .WIDTH(STORE_W)
      ) u_store (
          .clk  (clk),
          .ren  (out_run_q),
          .raddr({1'b0, out_buf_q, word_ant, out_word_q[0]}),
          .rdata(value_o1[bank*STORE_W+:STORE_W]),
          .wen  (store_run_q && store_bank_q == bank),
          .waddr({1'b0, store_half_q, store_ant_q, store_high_q}),
          .wdata(bank_wdata)
      );
    end

    for (part = 0; part < 2 * LINK_LANES; part = part + 1) begin : g_pick
      always @(posedge clk) begin
        wide_o2[part] <= $signed({value_o1[part*HS_W+:HS_W], 16'd0}) >>> shift_o1;
      end
    end
  endgenerate

  always @(posedge clk) begin
    shift_o1 <= word_shift[5:0];
    out_word_o1 <= out_word_q;
    out_buf_o1 <= out_buf_q;
    out_word_o2 <= out_word_o1;
    out_buf_o2 <= out_buf_o1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_o1 <= 1'b0;
      out_valid_o2 <= 1'b0;
      out_valid <= 1'b0;
    end else if (reg_dp_clear) begin
      out_valid_o1 <= 1'b0;
      out_valid_o2 <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      out_valid_o1 <= out_run_q;
      out_valid_o2 <= out_valid_o1;
      out_valid <= out_valid_o2;
    end
  end

  // Round, saturate and apply the empty and ok rules
  wire prb_zero = !rec_ok_q[out_buf_o2] || rec_peak_empty_q[out_buf_o2];
  wire noise_zero = !rec_ok_q[out_buf_o2] || rec_noise_zero_q[out_buf_o2];
  integer lane_index;

  always @(posedge clk) begin
    for (lane_index = 0; lane_index < 2 * LINK_LANES; lane_index = lane_index + 1) begin
      out_word[lane_index*IQ_W+:IQ_W] <= prb_zero ? {IQ_W{1'b0}} :
          sat16((wide_o2[lane_index] + $signed({{(WIDE_W - 1) {1'b0}}, 1'b1})) >>> 1);
    end
    out_idx <= out_word_o2;
    out_exp <= prb_zero ? EXP_EMPTY : rec_exp_q[out_buf_o2*EXP_W+:EXP_W];
    out_tag <= rec_tag_q[out_buf_o2*TAG_W+:TAG_W];
    out_noise_mant <= noise_zero ? {MANT_W{1'b0}} : rec_noise_mant_q[out_buf_o2*MANT_W+:MANT_W];
    out_noise_exp <= noise_zero ? EXP_EMPTY : rec_noise_exp_q[out_buf_o2*EXP_W+:EXP_W];
    out_noise_cnt <= rec_ok_q[out_buf_o2] ?
        {2'b00, counted_q[0]} + {2'b00, counted_q[1]} + {2'b00, counted_q[2]} + {2'b00, counted_q[3]} :
        {NOISE_CNT_W{1'b0}};
  end

endmodule
