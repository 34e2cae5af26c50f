// Detection input pairing and block exponent

module esm_det_align (
    clk,
    rst_n,
    reg_dp_clear,
    flush,
    cmb_re_valid,
    cmb_re_part,
    cmb_re_tag,
    cmb_re_lanes,
    cmb_re_exp,
    cmb_re_incomplete,
    pf_head,
    pf_empty,
    pf_pop,
    slot_valid,
    slot_mask,
    out_valid,
    out_vec,
    out_slot,
    out_exp,
    out_tag,
    out_incomplete,
    drop_backlog_re,
    evt_no_factor
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOT_IDX_W = 4;
  localparam integer SLOTS = 1 << SLOT_IDX_W;
  localparam integer ELEMENTS = NUM_LAYERS;
  localparam integer VAL_W = 32;
  localparam integer ELEM_W = 2 * VAL_W;
  localparam integer VEC_W = ELEMENTS * ELEM_W;
  localparam integer VEXP_W = 10;
  localparam integer ZSHIFT_W = 7;
  localparam integer BITLEN_W = 5;
  localparam integer PF_W = TAG_W + SLOT_IDX_W;
  localparam integer PEAK_BITS = 28;
  localparam integer PRE_W = VAL_W + 1;
  localparam signed [VEXP_W-1:0] PEAK_BITS_10 = PEAK_BITS[VEXP_W-1:0];
  localparam signed [VEXP_W-1:0] PRE_BITS_10 = PEAK_BITS_10 + 10'sd1;
  localparam signed [VEXP_W-1:0] ZSHIFT_LOW = -10'sd30;
  localparam integer SYMBOL_ID_W = KIND_W + SLOT_W + SYM_W;

  input clk;
  input rst_n;
  input reg_dp_clear;
  input flush;
  input cmb_re_valid;
  input [LINK_PART_W-1:0] cmb_re_part;
  input [TAG_W-1:0] cmb_re_tag;
  input [CMB_LANES_W-1:0] cmb_re_lanes;
  input [EXP_W-1:0] cmb_re_exp;
  input cmb_re_incomplete;
  input [PF_W-1:0] pf_head;
  input pf_empty;
  output pf_pop;
  input [SLOTS-1:0] slot_valid;
  input [SLOTS*NUM_LAYERS-1:0] slot_mask;
  output out_valid;
  output [VEC_W-1:0] out_vec;
  output [SLOT_IDX_W-1:0] out_slot;
  output [VEXP_W-1:0] out_exp;
  output [TAG_W-1:0] out_tag;
  output out_incomplete;
  output drop_backlog_re;
  output evt_no_factor;

  // Bit length of a combined lane magnitude
  function [BITLEN_W-1:0] bit_length;
    input [CMB_MANT_W-1:0] value;
    integer bit_index;
    begin
      bit_length = {BITLEN_W{1'b0}};
      for (bit_index = 0; bit_index < CMB_MANT_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) bit_length = bit_index[BITLEN_W-1:0] + 1'b1;
      end
    end
  endfunction

  // Pair the two words of an RE and find its slot
  reg part0_valid_q;
  reg [CMB_LANES_W-1:0] part0_lanes_q;
  reg signed [EXP_W-1:0] part0_exp_q;
  reg part0_incomplete_q;
  reg [SLOT_IDX_W-1:0] prb_slot_q;
  reg prb_found_q;
  reg [SLOT_IDX_W-1:0] slot_q;
  reg found_q;
  reg pf_pop_q;

  wire re_accept = cmb_re_valid && !flush;
  wire first_re = (cmb_re_tag[TAG_SC_LSB+:SC_IN_PRB_W] == {SC_IN_PRB_W{1'b0}});
  wire take_pf = re_accept && (cmb_re_part == {LINK_PART_W{1'b0}}) && first_re;
  wire pf_match = !pf_empty && (pf_head[TAG_W-1:0] == cmb_re_tag);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part0_valid_q <= 1'b0;
      prb_found_q <= 1'b0;
      prb_slot_q <= {SLOT_IDX_W{1'b0}};
      slot_q <= {SLOT_IDX_W{1'b0}};
      found_q <= 1'b0;
      pf_pop_q <= 1'b0;
    end else if (reg_dp_clear) begin
      part0_valid_q <= 1'b0;
      prb_found_q <= 1'b0;
      prb_slot_q <= {SLOT_IDX_W{1'b0}};
      slot_q <= {SLOT_IDX_W{1'b0}};
      found_q <= 1'b0;
      pf_pop_q <= 1'b0;
    end else begin
      part0_valid_q <= re_accept && (cmb_re_part == {LINK_PART_W{1'b0}});

      // Pop the prefetch queue one cycle after its head is taken, so that no input reaches the
      // pop. Part 1 of the RE fills that cycle, so the head is not taken again before the pop.
      pf_pop_q <= take_pf && !pf_empty;

      if (take_pf) begin
        prb_found_q <= pf_match;
        prb_slot_q <= pf_head[TAG_W+:SLOT_IDX_W];
        slot_q <= pf_head[TAG_W+:SLOT_IDX_W];
        found_q <= pf_match;
      end else if (re_accept && (cmb_re_part == {LINK_PART_W{1'b0}})) begin
        slot_q  <= prb_slot_q;
        found_q <= prb_found_q;
      end
    end
  end

  always @(posedge clk) begin
    part0_lanes_q <= cmb_re_lanes;
    part0_exp_q <= cmb_re_exp;
    part0_incomplete_q <= cmb_re_incomplete;
  end

  // Register both words with the drop decision
  reg valid_s1;
  reg [2*CMB_LANES_W-1:0] lanes_s1;
  reg signed [EXP_W-1:0] exp0_s1;
  reg signed [EXP_W-1:0] exp1_s1;
  reg [NUM_LAYERS-1:0] mask_s1;
  reg [TAG_W-1:0] tag_s1;
  reg incomplete_s1;
  reg [SLOT_IDX_W-1:0] slot_s1;
  reg no_factor_q;
  reg backlog_drop_q;
  reg counted_q;
  reg [SYMBOL_ID_W-1:0] counted_symbol_q;

  // Look up the flags of the slot
  wire lookup_valid = slot_valid[slot_q];
  wire [NUM_LAYERS-1:0] lookup_mask = slot_mask[slot_q*NUM_LAYERS+:NUM_LAYERS];

  wire pair_valid = part0_valid_q && re_accept && (cmb_re_part == 5'd1);
  wire slot_usable = found_q && lookup_valid;
  wire slot_active = (lookup_mask != {NUM_LAYERS{1'b0}});
  wire [SYMBOL_ID_W-1:0] pair_symbol = {
    cmb_re_tag[TAG_KIND_LSB+:KIND_W],
    cmb_re_tag[TAG_SLOT_LSB+:SLOT_W],
    cmb_re_tag[TAG_SYM_LSB+:SYM_W]
  };
  wire pair_no_factor = pair_valid && !slot_usable;
  wire pair_new_symbol = !(counted_q && (counted_symbol_q == pair_symbol));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      no_factor_q <= 1'b0;
      backlog_drop_q <= 1'b0;
      counted_q <= 1'b0;
      counted_symbol_q <= {SYMBOL_ID_W{1'b0}};
    end else if (reg_dp_clear) begin
      valid_s1 <= 1'b0;
      no_factor_q <= 1'b0;
      backlog_drop_q <= 1'b0;
      counted_q <= 1'b0;
      counted_symbol_q <= {SYMBOL_ID_W{1'b0}};
    end else begin
      valid_s1 <= pair_valid && slot_usable && slot_active;
      no_factor_q <= pair_no_factor && pair_new_symbol;
      backlog_drop_q <= pair_no_factor && (cmb_re_tag[TAG_KIND_LSB+:KIND_W] == KIND_BACKLOG);
      if (pair_no_factor) begin
        counted_q <= 1'b1;
        counted_symbol_q <= pair_symbol;
      end
    end
  end

  always @(posedge clk) begin
    lanes_s1 <= {cmb_re_lanes, part0_lanes_q};
    exp0_s1 <= part0_exp_q;
    exp1_s1 <= cmb_re_exp;
    mask_s1 <= lookup_mask;
    tag_s1 <= cmb_re_tag;
    incomplete_s1 <= part0_incomplete_q || cmb_re_incomplete;
    slot_s1 <= slot_q;
  end

  // Clear the lanes outside the mask and find the peak bits of each word
  reg valid_s2;
  reg valid_s3;
  reg valid_s4;
  reg valid_s5;
  reg valid_s6;
  reg [2*CMB_LANES_W-1:0] lanes_s2;
  reg [2*CMB_LANES_W-1:0] lanes_s3;
  reg [2*CMB_LANES_W-1:0] lanes_s4;
  reg [CMB_MANT_W-1:0] peak0_s2;
  reg [CMB_MANT_W-1:0] peak1_s2;
  reg signed [EXP_W-1:0] exp0_s2;
  reg signed [EXP_W-1:0] exp1_s2;
  reg signed [VEXP_W-1:0] top0_s3;
  reg signed [VEXP_W-1:0] top1_s3;
  reg signed [EXP_W-1:0] exp0_s3;
  reg signed [EXP_W-1:0] exp1_s3;
  reg signed [ZSHIFT_W-1:0] zshift0_s4;
  reg signed [ZSHIFT_W-1:0] zshift1_s4;
  reg signed [VEXP_W-1:0] exp_s4;
  reg incomplete_s2;
  reg incomplete_s3;
  reg [SLOT_IDX_W-1:0] slot_s2;
  reg [SLOT_IDX_W-1:0] slot_s3;
  reg [TAG_W-1:0] tag_s2;
  reg [TAG_W-1:0] tag_s3;
  reg [TAG_W-1:0] tag_s4;
  reg incomplete_s4;
  reg [SLOT_IDX_W-1:0] slot_s4;
  reg [2*ELEMENTS*PRE_W-1:0] pre_s5;
  reg [VEC_W-1:0] vec_s6;
  reg incomplete_s5;
  reg [TAG_W-1:0] tag_s5;
  reg [VEXP_W-1:0] exp_s5;
  reg [SLOT_IDX_W-1:0] slot_s5;
  reg incomplete_s6;
  reg [TAG_W-1:0] tag_s6;
  reg [VEXP_W-1:0] exp_s6;
  reg [SLOT_IDX_W-1:0] slot_s6;
  reg [2*CMB_LANES_W-1:0] masked_s1;
  reg [CMB_MANT_W-1:0] peak0;
  reg [CMB_MANT_W-1:0] peak1;
  reg [CMB_MANT_W-1:0] component;

  integer lane;
  always @(*) begin
    peak0 = {CMB_MANT_W{1'b0}};
    peak1 = {CMB_MANT_W{1'b0}};
    for (lane = 0; lane < 2 * ELEMENTS; lane = lane + 1) begin
      component = lanes_s1[lane*CMB_MANT_W+:CMB_MANT_W];
      masked_s1[lane*CMB_MANT_W+:CMB_MANT_W] = mask_s1[lane/2] ? component : {CMB_MANT_W{1'b0}};
      if (mask_s1[lane/2]) begin
        if (lane < 2 * LINK_LANES)
          peak0 = peak0 | (component ^ {CMB_MANT_W{component[CMB_MANT_W-1]}});
        else peak1 = peak1 | (component ^ {CMB_MANT_W{component[CMB_MANT_W-1]}});
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else if (reg_dp_clear) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
    end
  end

  always @(posedge clk) begin
    lanes_s2 <= masked_s1;
    peak0_s2 <= peak0;
    peak1_s2 <= peak1;
    exp0_s2 <= exp0_s1;
    exp1_s2 <= exp1_s1;
    incomplete_s2 <= incomplete_s1;
    slot_s2 <= slot_s1;
    tag_s2 <= tag_s1;
  end

  // Exponent of each word's peak bit
  always @(posedge clk) begin
    lanes_s3 <= lanes_s2;
    top0_s3 <= {{(VEXP_W - EXP_W) {exp0_s2[EXP_W-1]}}, exp0_s2}
        + {{(VEXP_W - BITLEN_W) {1'b0}}, bit_length(
        peak0_s2
    )};
    top1_s3 <= {{(VEXP_W - EXP_W) {exp1_s2[EXP_W-1]}}, exp1_s2}
        + {{(VEXP_W - BITLEN_W) {1'b0}}, bit_length(
        peak1_s2
    )};
    exp0_s3 <= exp0_s2;
    exp1_s3 <= exp1_s2;
    incomplete_s3 <= incomplete_s2;
    slot_s3 <= slot_s2;
    tag_s3 <= tag_s2;
  end

  // Choose the vector exponent and the shift of each word, one bit short of the final one
  wire signed [VEXP_W-1:0] top_s3 = (top0_s3 > top1_s3) ? top0_s3 : top1_s3;
  wire signed [VEXP_W-1:0] word0_shift = {{(VEXP_W - EXP_W) {exp0_s3[EXP_W-1]}}, exp0_s3}
      + PRE_BITS_10 - top_s3;
  wire signed [VEXP_W-1:0] word1_shift = {{(VEXP_W - EXP_W) {exp1_s3[EXP_W-1]}}, exp1_s3}
      + PRE_BITS_10 - top_s3;

  always @(posedge clk) begin
    lanes_s4 <= lanes_s3;
    zshift0_s4 <= (word0_shift < ZSHIFT_LOW) ? ZSHIFT_LOW[ZSHIFT_W-1:0] : word0_shift[ZSHIFT_W-1:0];
    zshift1_s4 <= (word1_shift < ZSHIFT_LOW) ? ZSHIFT_LOW[ZSHIFT_W-1:0] : word1_shift[ZSHIFT_W-1:0];
    exp_s4 <= top_s3 - PEAK_BITS_10;
    tag_s4 <= tag_s3;
    incomplete_s4 <= incomplete_s3;
    slot_s4 <= slot_s3;
  end

  // Shift every component to twice the solver format, then round off the extra bit
  genvar element;
  generate
    for (element = 0; element < 2 * ELEMENTS; element = element + 1) begin : g_align
      localparam integer PART = element / (2 * LINK_LANES);
      wire signed [ZSHIFT_W-1:0] amount = (PART == 0) ? zshift0_s4 : zshift1_s4;
      wire signed [CMB_MANT_W-1:0] mant = lanes_s4[element*CMB_MANT_W+:CMB_MANT_W];
      wire signed [PRE_W-1:0] wide = {{(PRE_W - CMB_MANT_W) {mant[CMB_MANT_W-1]}}, mant};
      wire [ZSHIFT_W-1:0] right_amount = -amount;
      wire signed [PRE_W-1:0] pre = pre_s5[element*PRE_W+:PRE_W];
      always @(posedge clk) begin
        if (amount < 0) pre_s5[element*PRE_W+:PRE_W] <= wide >>> right_amount;
        else pre_s5[element*PRE_W+:PRE_W] <= wide <<< amount;
        vec_s6[element*VAL_W+:VAL_W] <= pre[PRE_W-1:1] + {{(VAL_W - 1) {1'b0}}, pre[0]};
      end
    end
  endgenerate

  always @(posedge clk) begin
    incomplete_s5 <= incomplete_s4;
    tag_s5 <= tag_s4;
    exp_s5 <= exp_s4;
    slot_s5 <= slot_s4;
    incomplete_s6 <= incomplete_s5;
    tag_s6 <= tag_s5;
    exp_s6 <= exp_s5;
    slot_s6 <= slot_s5;
  end

  assign pf_pop = pf_pop_q;
  assign out_valid = valid_s6;
  assign out_vec = vec_s6;
  assign out_slot = slot_s6;
  assign out_exp = exp_s6;
  assign out_tag = tag_s6;
  assign out_incomplete = incomplete_s6;
  assign drop_backlog_re = backlog_drop_q;
  assign evt_no_factor = no_factor_q;

endmodule
