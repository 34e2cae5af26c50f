// Detection solver with factor prefetch

module esm_det_solve (
    clk,
    rst_n,
    reg_dp_clear,
    flush,
    sch_pf_valid,
    sch_pf_tag,
    det_fac_rd_en,
    det_fac_rd_bank,
    det_fac_rd_prb,
    ldl_fac_valid,
    ldl_fac_idx,
    ldl_fac_word,
    cmb_re_valid,
    cmb_re_part,
    cmb_re_tag,
    cmb_re_lanes,
    cmb_re_exp,
    cmb_re_incomplete,
    sol_valid,
    sol_vec,
    sol_exp,
    sol_tag,
    sol_incomplete,
    sol_mask,
    sol_floored,
    drop_backlog_re,
    evt_no_factor
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  `include "esm_factor.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOT_IDX_W = 4;
  localparam integer SLOTS = 1 << SLOT_IDX_W;
  localparam integer ELEMENTS = NUM_LAYERS;
  localparam integer VAL_W = 32;
  localparam integer ELEM_W = 2 * VAL_W;
  localparam integer VEC_W = ELEMENTS * ELEM_W;
  localparam integer L_ENTRY_W = 2 * MANT_W;
  localparam integer L_WORD_W = FAC_L_PER_WORD * L_ENTRY_W;
  localparam integer L_W = FAC_L_WORDS * L_WORD_W;
  localparam integer DINV_W = NUM_LAYERS * FAC_DINV_ENTRY_W;
  localparam integer SHIFT_W = 6;
  localparam integer ENTRY_W = L_ENTRY_W + SHIFT_W;
  localparam integer COLUMNS = NUM_LAYERS - 1;
  localparam integer VEXP_W = 10;
  localparam integer XEXP_W = 11;
  localparam integer ZSHIFT_W = 7;
  localparam integer BITLEN_W = 5;
  localparam integer SIDE_W = SLOT_IDX_W + VEXP_W + TAG_W + 1;
  localparam integer SIDE_SLOT_LSB = 0;
  localparam integer SIDE_EXP_LSB = SLOT_IDX_W;
  localparam integer SIDE_TAG_LSB = SLOT_IDX_W + VEXP_W;
  localparam integer SIDE_INCOMPLETE_BIT = SLOT_IDX_W + VEXP_W + TAG_W;
  localparam integer STAGES = 2 * COLUMNS + 1;
  localparam integer PF_W = TAG_W + SLOT_IDX_W;
  localparam integer GROUPS = 4;
  localparam integer SCALE_BIAS = 23;
  localparam integer PEAK_BITS = 28;
  localparam integer PRE_W = VAL_W + 1;
  localparam signed [9:0] SCALE_BIAS_10 = SCALE_BIAS[9:0];
  localparam signed [10:0] SCALE_BIAS_11 = SCALE_BIAS[10:0];
  localparam signed [VEXP_W-1:0] PEAK_BITS_10 = PEAK_BITS[VEXP_W-1:0];
  localparam signed [VEXP_W-1:0] PRE_BITS_10 = PEAK_BITS_10 + 10'sd1;
  localparam signed [VEXP_W-1:0] ZSHIFT_LOW = -10'sd30;
  localparam [FAC_WORD_IDX_W-1:0] DINV_IDX = FAC_DINV_WORD[FAC_WORD_IDX_W-1:0];
  localparam [FAC_WORD_IDX_W-1:0] META_IDX = FAC_META_WORD[FAC_WORD_IDX_W-1:0];
  localparam integer SYMBOL_ID_W = KIND_W + SLOT_W + SYM_W;

  input clk;
  input rst_n;
  input reg_dp_clear;
  input flush;
  input sch_pf_valid;
  input [TAG_W-1:0] sch_pf_tag;
  output det_fac_rd_en;
  output det_fac_rd_bank;
  output [PRB_W-1:0] det_fac_rd_prb;
  input ldl_fac_valid;
  input [FAC_WORD_IDX_W-1:0] ldl_fac_idx;
  input [FAC_WORD_W-1:0] ldl_fac_word;
  input cmb_re_valid;
  input [LINK_PART_W-1:0] cmb_re_part;
  input [TAG_W-1:0] cmb_re_tag;
  input [CMB_LANES_W-1:0] cmb_re_lanes;
  input [EXP_W-1:0] cmb_re_exp;
  input cmb_re_incomplete;
  output sol_valid;
  output [VEC_W-1:0] sol_vec;
  output [XEXP_W-1:0] sol_exp;
  output [TAG_W-1:0] sol_tag;
  output sol_incomplete;
  output [NUM_LAYERS-1:0] sol_mask;
  output sol_floored;
  output drop_backlog_re;
  output evt_no_factor;

  // Column of a strictly lower entry, in column order
  function integer entry_index;
    input integer row;
    input integer column;
    integer c;
    begin
      entry_index = 0;
      for (c = 0; c < column; c = c + 1) entry_index = entry_index + (NUM_LAYERS - 1 - c);
      entry_index = entry_index + row - column - 1;
    end
  endfunction

  // Slot constants, the coefficients sit in the stages
  reg slot_valid_q[0:SLOTS-1];
  reg [NUM_LAYERS-1:0] slot_mask_q[0:SLOTS-1];
  reg slot_floored_q[0:SLOTS-1];
  reg slot_incomplete_q[0:SLOTS-1];
  reg signed [EXP_W-1:0] slot_dmax_q[0:SLOTS-1];

  // Prefetch requests
  reg rd_en_q;
  reg rd_bank_q;
  reg [PRB_W-1:0] rd_prb_q;
  reg [SLOT_IDX_W-1:0] next_slot_q;
  reg [SLOT_IDX_W-1:0] load_slot_q;

  wire pf_accept = sch_pf_valid && !flush;
  wire pf_full;
  wire pf_empty;
  wire [PF_W-1:0] pf_head;
  wire pf_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_q <= 1'b0;
      rd_bank_q <= 1'b0;
      rd_prb_q <= {PRB_W{1'b0}};
      next_slot_q <= {SLOT_IDX_W{1'b0}};
      load_slot_q <= {SLOT_IDX_W{1'b0}};
    end else if (reg_dp_clear) begin
      rd_en_q <= 1'b0;
      rd_bank_q <= 1'b0;
      rd_prb_q <= {PRB_W{1'b0}};
      next_slot_q <= {SLOT_IDX_W{1'b0}};
      load_slot_q <= {SLOT_IDX_W{1'b0}};
    end else begin
      rd_en_q <= pf_accept;
      if (pf_accept) begin
        rd_bank_q <= sch_pf_tag[TAG_HBANK_BIT];
        rd_prb_q <= sch_pf_tag[TAG_PRB_LSB+:PRB_W];
        load_slot_q <= next_slot_q;
        next_slot_q <= next_slot_q + 1'b1;
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The prefetch queue never holds more than three tags
  wire [2:0] pf_count;
  /* verilator lint_on UNUSEDSIGNAL */

  esm_det_regfifo #(
      .DEPTH(4),
      .WIDTH(PF_W)
  ) u_pf_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(reg_dp_clear),
      .push(pf_accept && !pf_full),
      .push_data({next_slot_q, sch_pf_tag}),
      .pop(pf_pop),
      .head_data(pf_head),
      .empty(pf_empty),
      .full(pf_full),
      .count(pf_count)
  );

  // Collect the L and D^-1 words of the record
  reg [L_W-1:0] gather_l_q;
  reg [DINV_W-1:0] gather_dinv_q;

  genvar word;
  generate
    for (word = 0; word < FAC_L_WORDS; word = word + 1) begin : g_gather
      localparam [FAC_WORD_IDX_W-1:0] WORD_IDX = word;
      always @(posedge clk) begin
        if (ldl_fac_valid && (ldl_fac_idx == WORD_IDX)) begin
          gather_l_q[word*L_WORD_W+:L_WORD_W] <= ldl_fac_word[L_WORD_W-1:0];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (ldl_fac_valid && (ldl_fac_idx == DINV_IDX)) gather_dinv_q <= ldl_fac_word[DINV_W-1:0];
  end

  // Limit a column shift to 0..63
  function [SHIFT_W-1:0] column_shift;
    input signed [EXP_W-1:0] exponent;
    begin
      if (exponent >= 0) column_shift = {SHIFT_W{1'b0}};
      else if (exponent <= -8'sd63) column_shift = {SHIFT_W{1'b1}};
      else column_shift = negate_low(exponent);
    end
  endfunction

  // Negate an exponent into a shift count
  /* verilator lint_off UNUSEDSIGNAL */
  function [SHIFT_W-1:0] negate_low;
    input signed [EXP_W-1:0] exponent;
    reg [EXP_W-1:0] negated;
    begin
      negated = -exponent;
      negate_low = negated[SHIFT_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Limit a scaling shift to 0..63
  function [SHIFT_W-1:0] scale_shift;
    input signed [EXP_W-1:0] dmax;
    input signed [EXP_W-1:0] exponent;
    reg signed [EXP_W+1:0] amount;
    begin
      amount = SCALE_BIAS_10 + {{2{dmax[EXP_W-1]}}, dmax} - {{2{exponent[EXP_W-1]}}, exponent};
      if (amount < 0) scale_shift = {SHIFT_W{1'b0}};
      else if (amount > 10'sd63) scale_shift = {SHIFT_W{1'b1}};
      else scale_shift = amount[SHIFT_W-1:0];
    end
  endfunction

  // Take the meta word and the first half of the exponent maximum
  reg meta_s1;
  reg meta_s2;
  reg meta_s3;
  reg write_s4;
  reg [NUM_LAYERS-1:0] meta_mask_q;
  reg meta_floored_q;
  reg meta_valid_q;
  reg meta_incomplete_q;
  reg [COLUMNS*SHIFT_W-1:0] cshift_q;
  reg signed [EXP_W-1:0] group_dmax_s1[0:GROUPS-1];
  reg signed [EXP_W-1:0] dmax_s2;
  reg [NUM_LAYERS*SHIFT_W-1:0] dshift_s3;
  reg signed [EXP_W-1:0] group_dmax[0:GROUPS-1];
  reg signed [EXP_W-1:0] total_dmax;
  reg signed [EXP_W-1:0] dinv_exp;

  wire meta_arrives = ldl_fac_valid && (ldl_fac_idx == META_IDX);
  wire [NUM_LAYERS-1:0] meta_mask = ldl_fac_word[FAC_MASK_LSB+:NUM_LAYERS];

  integer layer;
  integer group;
  integer column;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_s1  <= 1'b0;
      meta_s2  <= 1'b0;
      meta_s3  <= 1'b0;
      write_s4 <= 1'b0;
    end else if (reg_dp_clear) begin
      meta_s1  <= 1'b0;
      meta_s2  <= 1'b0;
      meta_s3  <= 1'b0;
      write_s4 <= 1'b0;
    end else begin
      meta_s1  <= meta_arrives;
      meta_s2  <= meta_s1;
      meta_s3  <= meta_s2;
      write_s4 <= meta_s3;
    end
  end

  always @(posedge clk) begin
    if (meta_arrives) begin
      meta_mask_q <= meta_mask;
      meta_floored_q <= |ldl_fac_word[FAC_FLOORED_LSB+:NUM_LAYERS];
      meta_valid_q <= ldl_fac_word[FAC_VALID_BIT];
      meta_incomplete_q <= ldl_fac_word[FAC_INCOMPLETE_BIT];
      for (column = 0; column < COLUMNS; column = column + 1) begin
        cshift_q[column*SHIFT_W+:SHIFT_W] <=
            column_shift(ldl_fac_word[FAC_COLEXP_LSB+column*EXP_W+:EXP_W]);
      end
      for (group = 0; group < GROUPS; group = group + 1) group_dmax_s1[group] <= group_dmax[group];
    end
  end

  // Find the largest reciprocal exponent of each group of four layers
  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_dmax[group] = EXP_EMPTY;
      for (layer = 4 * group; layer < 4 * group + 4; layer = layer + 1) begin
        dinv_exp = gather_dinv_q[layer*FAC_DINV_ENTRY_W+FAC_DINV_MANT_W+:EXP_W];
        if (meta_mask[layer] && (dinv_exp > group_dmax[group])) group_dmax[group] = dinv_exp;
      end
    end
  end

  // Finish the maximum, then the scaling shifts
  always @(*) begin
    total_dmax = group_dmax_s1[0];
    for (group = 1; group < GROUPS; group = group + 1) begin
      if (group_dmax_s1[group] > total_dmax) total_dmax = group_dmax_s1[group];
    end
  end

  always @(posedge clk) begin
    if (meta_s1) dmax_s2 <= total_dmax;
    if (meta_s2) begin
      for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin
        dshift_s3[layer*SHIFT_W+:SHIFT_W] <=
            scale_shift(dmax_s2, gather_dinv_q[layer*FAC_DINV_ENTRY_W+FAC_DINV_MANT_W+:EXP_W]);
      end
    end
  end

  // Write the slot constants and both halves of every stage's coefficients
  reg wr_en_q;
  reg [SLOT_IDX_W:0] wr_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q   <= 1'b0;
      wr_addr_q <= {(SLOT_IDX_W + 1) {1'b0}};
    end else if (reg_dp_clear) begin
      wr_en_q   <= 1'b0;
      wr_addr_q <= {(SLOT_IDX_W + 1) {1'b0}};
    end else begin
      wr_en_q <= meta_s3 || write_s4;
      if (meta_s3) wr_addr_q <= {load_slot_q, 1'b0};
      else if (write_s4) wr_addr_q <= {load_slot_q, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (meta_s3) begin
      slot_valid_q[load_slot_q] <= meta_valid_q;
      slot_mask_q[load_slot_q] <= meta_mask_q;
      slot_floored_q[load_slot_q] <= meta_floored_q;
      slot_incomplete_q[load_slot_q] <= meta_incomplete_q;
      slot_dmax_q[load_slot_q] <= dmax_s2;
    end
  end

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

  wire re_accept = cmb_re_valid && !flush;
  wire first_re = (cmb_re_tag[TAG_SC_LSB+:SC_IN_PRB_W] == {SC_IN_PRB_W{1'b0}});
  wire take_pf = re_accept && (cmb_re_part == {LINK_PART_W{1'b0}}) && first_re;
  wire pf_match = !pf_empty && (pf_head[TAG_W-1:0] == cmb_re_tag);
  assign pf_pop = take_pf && !pf_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part0_valid_q <= 1'b0;
      prb_found_q <= 1'b0;
      prb_slot_q <= {SLOT_IDX_W{1'b0}};
      slot_q <= {SLOT_IDX_W{1'b0}};
      found_q <= 1'b0;
    end else if (reg_dp_clear) begin
      part0_valid_q <= 1'b0;
      prb_found_q <= 1'b0;
      prb_slot_q <= {SLOT_IDX_W{1'b0}};
      slot_q <= {SLOT_IDX_W{1'b0}};
      found_q <= 1'b0;
    end else begin
      part0_valid_q <= re_accept && (cmb_re_part == {LINK_PART_W{1'b0}});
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

  wire pair_valid = part0_valid_q && re_accept && (cmb_re_part == 5'd1);
  wire slot_usable = found_q && slot_valid_q[slot_q];
  wire slot_active = (slot_mask_q[slot_q] != {NUM_LAYERS{1'b0}});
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
    mask_s1 <= slot_mask_q[slot_q];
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
  reg [SIDE_W-1:0] side_s5;
  reg [VEC_W-1:0] vec_s6;
  reg [SIDE_W-1:0] side_s6;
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
    side_s5 <= {incomplete_s4, tag_s4, exp_s4, slot_s4};
    side_s6 <= side_s5;
  end

  // Chain the forward, scaling and back stages
  wire stage_valid[0:STAGES];
  wire [SIDE_W-1:0] stage_side[0:STAGES];
  wire [VEC_W-1:0] stage_vec[0:STAGES];
  assign stage_valid[0] = valid_s6;
  assign stage_side[0]  = side_s6;
  assign stage_vec[0]   = vec_s6;

  genvar stage;
  genvar row;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam integer MODE = (stage < COLUMNS) ? 0 : (stage == COLUMNS) ? 2 : 1;
      localparam integer PIVOT = (stage < COLUMNS) ? stage : (stage == COLUMNS) ? 0 :
          (2 * COLUMNS + 1 - stage);
      wire [ELEMENTS*ENTRY_W-1:0] entries;

      // Each stage takes only its own column or row of the record
      for (row = 0; row < ELEMENTS; row = row + 1) begin : g_entry
        if (MODE == 2) begin : g_scale
          assign entries[row*ENTRY_W+:ENTRY_W] = {
            dshift_s3[row*SHIFT_W+:SHIFT_W],
            {MANT_W{1'b0}},
            gather_dinv_q[row*FAC_DINV_ENTRY_W+:FAC_DINV_MANT_W]
          };
        end else if ((MODE == 0) && (row > PIVOT)) begin : g_forward
          localparam integer ENTRY = entry_index(row, PIVOT);
          assign entries[row*ENTRY_W+:ENTRY_W] = {
            cshift_q[PIVOT*SHIFT_W+:SHIFT_W], gather_l_q[ENTRY*L_ENTRY_W+:L_ENTRY_W]
          };
        end else if ((MODE == 1) && (row < PIVOT)) begin : g_back
          localparam integer ENTRY = entry_index(PIVOT, row);
          assign entries[row*ENTRY_W+:ENTRY_W] = {
            cshift_q[row*SHIFT_W+:SHIFT_W], gather_l_q[ENTRY*L_ENTRY_W+:L_ENTRY_W]
          };
        end else begin : g_none
          assign entries[row*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
        end
      end

      esm_det_stage #(
          .PIVOT(PIVOT),
          .MODE(MODE),
          .SIDE_W(SIDE_W),
          .SLOT_IDX_W(SLOT_IDX_W)
      ) u_stage (
          .clk(clk),
          .rst_n(rst_n),
          .clear(reg_dp_clear),
          .in_valid(stage_valid[stage]),
          .in_side(stage_side[stage]),
          .in_vec(stage_vec[stage]),
          .wr_en(wr_en_q),
          .wr_addr(wr_addr_q),
          .wr_entries(entries),
          .out_valid(stage_valid[stage+1]),
          .out_side(stage_side[stage+1]),
          .out_vec(stage_vec[stage+1])
      );
    end
  endgenerate

  // Attach the PRB constants of the slot
  reg sol_valid_q;
  reg [VEC_W-1:0] sol_vec_q;
  reg signed [XEXP_W-1:0] sol_exp_q;
  reg [TAG_W-1:0] sol_tag_q;
  reg sol_incomplete_q;
  reg [NUM_LAYERS-1:0] sol_mask_q;
  reg sol_floored_q;

  wire [SIDE_W-1:0] last_side = stage_side[STAGES];
  wire [SLOT_IDX_W-1:0] last_slot = last_side[SIDE_SLOT_LSB+:SLOT_IDX_W];
  wire signed [VEXP_W-1:0] last_exp = last_side[SIDE_EXP_LSB+:VEXP_W];
  wire signed [EXP_W-1:0] last_dmax = slot_dmax_q[last_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sol_valid_q <= 1'b0;
    else if (reg_dp_clear) sol_valid_q <= 1'b0;
    else sol_valid_q <= stage_valid[STAGES];
  end

  always @(posedge clk) begin
    sol_vec_q <= stage_vec[STAGES];
    sol_exp_q <= {last_exp[VEXP_W-1], last_exp} + {{(XEXP_W - EXP_W) {last_dmax[EXP_W-1]}}, last_dmax}
        + SCALE_BIAS_11;
    sol_tag_q <= last_side[SIDE_TAG_LSB+:TAG_W];
    sol_incomplete_q <= last_side[SIDE_INCOMPLETE_BIT] || slot_incomplete_q[last_slot];
    sol_mask_q <= slot_mask_q[last_slot];
    sol_floored_q <= slot_floored_q[last_slot];
  end

  assign det_fac_rd_en = rd_en_q;
  assign det_fac_rd_bank = rd_bank_q;
  assign det_fac_rd_prb = rd_prb_q;
  assign sol_valid = sol_valid_q;
  assign sol_vec = sol_vec_q;
  assign sol_exp = sol_exp_q;
  assign sol_tag = sol_tag_q;
  assign sol_incomplete = sol_incomplete_q;
  assign sol_mask = sol_mask_q;
  assign sol_floored = sol_floored_q;
  assign drop_backlog_re = backlog_drop_q;
  assign evt_no_factor = no_factor_q;

endmodule
