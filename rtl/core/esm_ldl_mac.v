// LDL^H engine multiply-accumulate path

module esm_ldl_mac (
    clk,
    rst_n,
    reg_dp_clear,
    read_valid_a,
    read_lmul_a,
    read_first_a,
    read_zero_a,
    read_last_a,
    read_row_a,
    read_inner_a,
    lane_a,
    l_word_a,
    l_slot_a,
    part_word_q,
    part_word_data_q,
    matrix_rdata,
    w_rdata,
    l_rdata,
    recip_q,
    bitlens,
    column_q,
    lmul_s8,
    lval_re_s8,
    lval_im_s8,
    acc_done_q,
    acc_pivot_q,
    acc_row_q,
    acc_re_q,
    acc_im_q
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_link.vh"
  `include "esm_factor.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;
  input wire read_valid_a;
  input wire read_lmul_a;
  input wire read_first_a;
  input wire read_zero_a;
  input wire read_last_a;
  input wire [LAYER_W-1:0] read_row_a;
  input wire [LAYER_W-1:0] read_inner_a;
  input wire [LANE_IDX_W-1:0] lane_a;
  input wire [FAC_WORD_IDX_W-1:0] l_word_a;
  input wire [FAC_L_SLOT_W-1:0] l_slot_a;
  input wire [FAC_WORD_IDX_W-1:0] part_word_q;
  input wire [FAC_L_WORD_W-1:0] part_word_data_q;
  input wire [LDL_LOAD_W-1:0] matrix_rdata;
  input wire [LDL_ENTRY_CPLX_W-1:0] w_rdata;
  input wire [FAC_L_WORD_W-1:0] l_rdata;
  input wire [FAC_DINV_MANT_W-1:0] recip_q;
  input wire [NUM_LAYERS*LDL_BITLEN_W-1:0] bitlens;
  input wire [LAYER_W-1:0] column_q;
  output wire lmul_s8;
  output reg signed [MANT_W-1:0] lval_re_s8;
  output reg signed [MANT_W-1:0] lval_im_s8;
  output reg acc_done_q;
  output reg acc_pivot_q;
  output reg [LAYER_W-1:0] acc_row_q;
  output reg signed [LDL_ACC_W-1:0] acc_re_q;
  output reg signed [LDL_ACC_W-1:0] acc_im_q;

  localparam integer ENTRY_W = FAC_L_ENTRY_W;
  localparam integer W_ENTRY_W = LDL_ENTRY_CPLX_W;
  localparam integer B_W = FAC_DINV_MANT_W + 1;
  localparam integer PRODUCT_W = LDL_ENTRY_W + B_W + 1;
  localparam integer TERM_W = 28;
  localparam signed [LDL_ACC_W-1:0] TERM_MAX = (1 << (TERM_W - 1)) - 1;
  localparam signed [LDL_ACC_W-1:0] TERM_MIN = -(1 << (TERM_W - 1));
  localparam integer HALF_W = 43;
  localparam signed [HALF_W-1:0] L_MAX = (1 << (MANT_W - 1)) - 1;
  localparam signed [HALF_W-1:0] L_MIN = -(1 << (MANT_W - 1));
  localparam signed [HALF_W-1:0] TERM_MAX_WIDE = (1 << (TERM_W - 1)) - 1;
  localparam signed [HALF_W-1:0] TERM_MIN_WIDE = -(1 << (TERM_W - 1));
  localparam integer HALF_SPLIT = 22;
  localparam integer ACC_W = LDL_ACC_W;
  localparam integer ACC_HALF_W = 16;

  // Entry of a record word, slots 0 to 9
  // A slot past the last takes the last entry
  function [ENTRY_W-1:0] word_entry;
    input [FAC_L_WORD_W-1:0] word;
    input [FAC_L_SLOT_W-1:0] slot;
    integer index;
    begin
      word_entry = word[(FAC_L_PER_WORD-1)*ENTRY_W+:ENTRY_W];
      for (index = 0; index < FAC_L_PER_WORD - 1; index = index + 1) begin
        if (slot == index[FAC_L_SLOT_W-1:0]) word_entry = word[index*ENTRY_W+:ENTRY_W];
      end
    end
  endfunction

  // Issue pipeline tags
  localparam integer TAG_STAGES = 8;
  localparam integer ZERO_STAGES = 7;
  localparam integer ROW_STAGES = 10;
  localparam integer INNER_STAGES = 5;
  reg [TAG_STAGES-1:0] slot_valid_q;
  reg [TAG_STAGES-1:0] slot_lmul_q;
  reg [TAG_STAGES-1:0] slot_first_q;
  reg [ZERO_STAGES-1:0] slot_zero_q;
  reg [TAG_STAGES-1:0] slot_last_q;
  reg [LAYER_W-1:0] slot_row_q[1:ROW_STAGES];
  reg [LAYER_W-1:0] slot_inner_q[1:INNER_STAGES];
  reg bypass_s1;
  reg [ENTRY_W-1:0] bypass_entry_s1;
  reg [FAC_L_SLOT_W-1:0] entry_slot_s1;
  reg [LANE_IDX_W-1:0] lane_s1;
  reg [W_ENTRY_W-1:0] matrix_s2;
  reg [W_ENTRY_W-1:0] matrix_s3;
  reg [W_ENTRY_W-1:0] matrix_s4;
  reg [W_ENTRY_W-1:0] matrix_s5;
  reg [W_ENTRY_W-1:0] matrix_s6;
  reg [W_ENTRY_W-1:0] matrix_s7;
  reg [W_ENTRY_W-1:0] matrix_s8;
  (* keep *) reg [LDL_BITLEN_W-1:0] shift_re_low_s6;
  (* keep *) reg [LDL_BITLEN_W-1:0] shift_re_high_s6;
  (* keep *) reg [LDL_BITLEN_W-1:0] shift_im_low_s6;
  (* keep *) reg [LDL_BITLEN_W-1:0] shift_im_high_s6;
  reg signed [HALF_W-1:0] half_re_s7;
  reg signed [HALF_W-1:0] half_im_s7;
  reg signed [TERM_W-1:0] term_re_s8;
  reg signed [TERM_W-1:0] term_im_s8;
  reg [2*ACC_W-1:0] pair_re_s9;
  reg [2*ACC_W-1:0] pair_im_s9;
  reg [ACC_HALF_W:0] low_re_s10;
  reg [ACC_HALF_W:0] low_im_s10;
  reg [2*ACC_HALF_W-1:0] high_re_s10;
  reg [2*ACC_HALF_W-1:0] high_im_s10;
  reg done_s9;
  reg done_s10;

  // Move the slot tags down the pipeline
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= {TAG_STAGES{1'b0}};
    end else if (reg_dp_clear) begin
      slot_valid_q <= {TAG_STAGES{1'b0}};
    end else begin
      slot_valid_q <= {slot_valid_q[TAG_STAGES-2:0], read_valid_a};
    end
  end

  always @(posedge clk) begin
    slot_lmul_q <= {slot_lmul_q[TAG_STAGES-2:0], read_lmul_a};
    slot_first_q <= {slot_first_q[TAG_STAGES-2:0], read_first_a};
    slot_zero_q <= {slot_zero_q[ZERO_STAGES-2:0], read_zero_a};
    slot_last_q <= {slot_last_q[TAG_STAGES-2:0], read_last_a};
    slot_row_q[1] <= read_row_a;
    slot_inner_q[1] <= read_inner_a;
    for (stage = 2; stage <= ROW_STAGES; stage = stage + 1) begin
      slot_row_q[stage] <= slot_row_q[stage-1];
    end
    for (stage = 2; stage <= INNER_STAGES; stage = stage + 1) begin
      slot_inner_q[stage] <= slot_inner_q[stage-1];
    end
  end

  // Read the L operand from the open record word when it is not written yet
  always @(posedge clk) begin
    bypass_s1       <= (l_word_a == part_word_q);
    bypass_entry_s1 <= word_entry(part_word_data_q, l_slot_a);
    entry_slot_s1   <= l_slot_a;
    lane_s1         <= lane_a;
  end

  // Multiply
  wire [ENTRY_W-1:0] l_entry_s1 = bypass_s1 ? bypass_entry_s1 : word_entry(l_rdata, entry_slot_s1);
  wire column_zero_s1 = slot_zero_q[0];
  wire signed [B_W-1:0] b_re_s1 = slot_lmul_q[0] ? {1'b0, recip_q} :
      (column_zero_s1 ? {B_W{1'b0}} : {l_entry_s1[MANT_W-1], l_entry_s1[MANT_W-1:0]});
  wire signed [B_W-1:0] b_im_s1 = (slot_lmul_q[0] || column_zero_s1) ? {B_W{1'b0}} :
      {l_entry_s1[ENTRY_W-1], l_entry_s1[ENTRY_W-1:MANT_W]};

  // The multiplier registers the operands after the RAM reads and selects
  wire signed [PRODUCT_W-1:0] product_re_s6;
  wire signed [PRODUCT_W-1:0] product_im_s6;

  esm_ldl_cmul u_cmul (
      .clk(clk),
      .in_conj(!slot_lmul_q[0]),
      .in_a_re(w_rdata[LDL_ENTRY_W-1:0]),
      .in_a_im(w_rdata[W_ENTRY_W-1:LDL_ENTRY_W]),
      .in_b_re(b_re_s1),
      .in_b_im(b_im_s1),
      .out_re(product_re_s6),
      .out_im(product_im_s6)
  );

  // Carry the matrix entry to the accumulator
  // The entry is zeroed here, a stage before the accumulator, to keep the
  // first-slot select off the add-in path.
  always @(posedge clk) begin
    matrix_s2 <= matrix_rdata[lane_s1*W_ENTRY_W+:W_ENTRY_W];
    matrix_s3 <= matrix_s2;
    matrix_s4 <= matrix_s3;
    matrix_s5 <= matrix_s4;
    matrix_s6 <= matrix_s5;
    matrix_s7 <= matrix_s6;
    matrix_s8 <= slot_first_q[6] ? matrix_s7 : {W_ENTRY_W{1'b0}};
  end

  // Pick the rounding shift of the product a cycle ahead
  // Only floor(p / 2) is needed for a term
  wire [LDL_BITLEN_W-1:0] shift_bitlen = bitlens[slot_inner_q[INNER_STAGES]*LDL_BITLEN_W+:LDL_BITLEN_W];
  wire [LDL_BITLEN_W-1:0] term_shift = 5'd10 + {1'b0, shift_bitlen[LDL_BITLEN_W-1:1]};
  wire [LDL_BITLEN_W-1:0] lmul_shift = 5'd13 + {1'b0, shift_bitlen[LDL_BITLEN_W-1:1]} +
      {{(LDL_BITLEN_W - 1) {1'b0}}, shift_bitlen[0]};

  // Round in two steps: shift by one bit less, then add one and halve.
  // The shift is at least 10, so the halved product fits HALF_W bits.
  // Each half of each component has its own copy of the shift, kept apart
  // from the others, to keep the fan-out of the shift registers small.
  wire [LDL_BITLEN_W-1:0] half_shift = (slot_lmul_q[4] ? lmul_shift : term_shift) - 1'b1;

  always @(posedge clk) begin
    shift_re_low_s6  <= half_shift;
    shift_re_high_s6 <= half_shift;
    shift_im_low_s6  <= half_shift;
    shift_im_high_s6 <= half_shift;
  end

  // Bits below the shift are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] half_re_low = product_re_s6 >>> shift_re_low_s6;
  wire signed [PRODUCT_W-1:0] half_re_high = product_re_s6 >>> shift_re_high_s6;
  wire signed [PRODUCT_W-1:0] half_im_low = product_im_s6 >>> shift_im_low_s6;
  wire signed [PRODUCT_W-1:0] half_im_high = product_im_s6 >>> shift_im_high_s6;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    half_re_s7 <= {half_re_high[HALF_W-1:HALF_SPLIT], half_re_low[HALF_SPLIT-1:0]};
    half_im_s7 <= {half_im_high[HALF_W-1:HALF_SPLIT], half_im_low[HALF_SPLIT-1:0]};
  end

  // Only the halved sum is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  HALF_W:0] sum_re_s7 = {half_re_s7[HALF_W-1], half_re_s7} + {{HALF_W{1'b0}}, 1'b1};
  wire signed [  HALF_W:0] sum_im_s7 = {half_im_s7[HALF_W-1], half_im_s7} + {{HALF_W{1'b0}}, 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [HALF_W-1:0] rounded_re_n = sum_re_s7[HALF_W:1];
  wire signed [HALF_W-1:0] rounded_im_n = sum_im_s7[HALF_W:1];

  always @(posedge clk) begin
    term_re_s8 <= slot_zero_q[6] ? {TERM_W{1'b0}} : (rounded_re_n > TERM_MAX_WIDE) ?
        TERM_MAX[TERM_W-1:0] : (rounded_re_n < TERM_MIN_WIDE) ? TERM_MIN[TERM_W-1:0] :
        rounded_re_n[TERM_W-1:0];
    term_im_s8 <= slot_zero_q[6] ? {TERM_W{1'b0}} : (rounded_im_n > TERM_MAX_WIDE) ?
        TERM_MAX[TERM_W-1:0] : (rounded_im_n < TERM_MIN_WIDE) ? TERM_MIN[TERM_W-1:0] :
        rounded_im_n[TERM_W-1:0];
    lval_re_s8 <= (rounded_re_n > L_MAX) ? L_MAX[MANT_W-1:0] :
        (rounded_re_n < L_MIN) ? L_MIN[MANT_W-1:0] : rounded_re_n[MANT_W-1:0];
    lval_im_s8 <= (rounded_im_n > L_MAX) ? L_MAX[MANT_W-1:0] :
        (rounded_im_n < L_MIN) ? L_MIN[MANT_W-1:0] : rounded_im_n[MANT_W-1:0];
  end

  // Reduce three rows to two with full adders, modulo 2^ACC_W
  function [2*ACC_W-1:0] compress;
    input [ACC_W-1:0] x;
    input [ACC_W-1:0] y;
    input [ACC_W-1:0] z;
    begin
      compress = {((x & y) | (x & z) | (y & z)) << 1, x ^ y ^ z};
    end
  endfunction

  // Accumulate as a sum and a carry row: the kept pair plus the matrix entry
  // minus the term, the term inverted and its one put in the free carry bit
  wire dot_s8 = slot_valid_q[7] && !slot_lmul_q[7];
  assign lmul_s8 = slot_valid_q[7] && slot_lmul_q[7];
  wire [2*ACC_W-1:0] kept_re = slot_first_q[7] ? {(2 * ACC_W) {1'b0}} : pair_re_s9;
  wire [2*ACC_W-1:0] kept_im = slot_first_q[7] ? {(2 * ACC_W) {1'b0}} : pair_im_s9;
  wire [ACC_W-1:0] matrix_re_s8 = {
    {(ACC_W - LDL_ENTRY_W) {matrix_s8[LDL_ENTRY_W-1]}}, matrix_s8[LDL_ENTRY_W-1:0]
  };
  wire [ACC_W-1:0] matrix_im_s8 = {
    {(ACC_W - LDL_ENTRY_W) {matrix_s8[W_ENTRY_W-1]}}, matrix_s8[W_ENTRY_W-1:LDL_ENTRY_W]
  };
  wire [ACC_W-1:0] term_re_inverted = ~{{(ACC_W - TERM_W) {term_re_s8[TERM_W-1]}}, term_re_s8};
  wire [ACC_W-1:0] term_im_inverted = ~{{(ACC_W - TERM_W) {term_im_s8[TERM_W-1]}}, term_im_s8};
  wire [2*ACC_W-1:0] add_re = compress(kept_re[0+:ACC_W], kept_re[ACC_W+:ACC_W], matrix_re_s8);
  wire [2*ACC_W-1:0] add_im = compress(kept_im[0+:ACC_W], kept_im[ACC_W+:ACC_W], matrix_im_s8);
  wire [2*ACC_W-1:0] next_re = compress(add_re[0+:ACC_W], add_re[ACC_W+:ACC_W], term_re_inverted);
  wire [2*ACC_W-1:0] next_im = compress(add_im[0+:ACC_W], add_im[ACC_W+:ACC_W], term_im_inverted);

  always @(posedge clk) begin
    if (dot_s8) begin
      pair_re_s9 <= next_re | {{(ACC_W - 1) {1'b0}}, 1'b1, {ACC_W{1'b0}}};
      pair_im_s9 <= next_im | {{(ACC_W - 1) {1'b0}}, 1'b1, {ACC_W{1'b0}}};
    end
  end

  // Add the two rows, the low half first
  always @(posedge clk) begin
    low_re_s10 <= {1'b0, pair_re_s9[0+:ACC_HALF_W]} + {1'b0, pair_re_s9[ACC_W+:ACC_HALF_W]};
    low_im_s10 <= {1'b0, pair_im_s9[0+:ACC_HALF_W]} + {1'b0, pair_im_s9[ACC_W+:ACC_HALF_W]};
    high_re_s10 <= {pair_re_s9[ACC_W+ACC_HALF_W+:ACC_HALF_W], pair_re_s9[ACC_HALF_W+:ACC_HALF_W]};
    high_im_s10 <= {pair_im_s9[ACC_W+ACC_HALF_W+:ACC_HALF_W], pair_im_s9[ACC_HALF_W+:ACC_HALF_W]};
    acc_re_q <= {
      high_re_s10[0+:ACC_HALF_W] + high_re_s10[ACC_HALF_W+:ACC_HALF_W] +
          {{(ACC_HALF_W - 1) {1'b0}}, low_re_s10[ACC_HALF_W]},
      low_re_s10[ACC_HALF_W-1:0]
    };
    acc_im_q <= {
      high_im_s10[0+:ACC_HALF_W] + high_im_s10[ACC_HALF_W+:ACC_HALF_W] +
          {{(ACC_HALF_W - 1) {1'b0}}, low_im_s10[ACC_HALF_W]},
      low_im_s10[ACC_HALF_W-1:0]
    };
    acc_pivot_q <= (slot_row_q[ROW_STAGES] == column_q);
    acc_row_q <= slot_row_q[ROW_STAGES];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s9    <= 1'b0;
      done_s10   <= 1'b0;
      acc_done_q <= 1'b0;
    end else if (reg_dp_clear) begin
      done_s9    <= 1'b0;
      done_s10   <= 1'b0;
      acc_done_q <= 1'b0;
    end else begin
      done_s9    <= dot_s8 && slot_last_q[7];
      done_s10   <= done_s9;
      acc_done_q <= done_s10;
    end
  end

endmodule
