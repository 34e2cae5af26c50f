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

  localparam integer SLOTS = 10;
  localparam integer SLOT_IDX_W = 4;
  localparam integer ELEMENTS = NUM_LAYERS;
  localparam integer VAL_W = 32;
  localparam integer ELEM_W = 2 * VAL_W;
  localparam integer VEC_W = ELEMENTS * ELEM_W;
  localparam integer L_ENTRY_W = 2 * MANT_W;
  localparam integer L_WORD_W = FAC_L_PER_WORD * L_ENTRY_W;
  localparam integer L_W = FAC_L_WORDS * L_WORD_W;
  localparam integer STAGE_HALF_W = 25;
  localparam integer STAGE_COEF_W = 2 * STAGE_HALF_W;
  localparam integer SHIFT_W = 6;
  localparam integer COLUMNS = NUM_LAYERS - 1;
  localparam integer VEXP_W = 10;
  localparam integer XEXP_W = 11;
  localparam integer SIDE_W = SLOT_IDX_W + VEXP_W + TAG_W + 1;
  localparam integer SIDE_SLOT_LSB = 0;
  localparam integer SIDE_EXP_LSB = SLOT_IDX_W;
  localparam integer SIDE_TAG_LSB = SLOT_IDX_W + VEXP_W;
  localparam integer SIDE_INCOMPLETE_BIT = SLOT_IDX_W + VEXP_W + TAG_W;
  localparam integer STAGES = 2 * COLUMNS + 1;
  localparam integer PF_W = TAG_W + SLOT_IDX_W;
  localparam [SLOT_IDX_W-1:0] LAST_SLOT = SLOTS[SLOT_IDX_W-1:0] - 1'b1;
  localparam integer SCALE_BIAS = 23;
  localparam integer INPUT_FRACTION_BITS = 5;
  localparam signed [9:0] INPUT_FRACTION = INPUT_FRACTION_BITS[9:0];
  localparam signed [9:0] SCALE_BIAS_10 = SCALE_BIAS[9:0];
  localparam signed [10:0] SCALE_BIAS_11 = SCALE_BIAS[10:0];
  localparam [FAC_WORD_IDX_W-1:0] L_WORDS_IDX = FAC_L_WORDS[FAC_WORD_IDX_W-1:0];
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
  input [LANES_W-1:0] cmb_re_lanes;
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

  // Factor ring
  reg [L_W-1:0] ring_l[0:SLOTS-1];
  reg [NUM_LAYERS*FAC_DINV_ENTRY_W-1:0] ring_dinv[0:SLOTS-1];
  reg [COLUMNS*SHIFT_W-1:0] ring_cshift[0:SLOTS-1];
  reg [NUM_LAYERS*SHIFT_W-1:0] ring_dshift[0:SLOTS-1];
  reg signed [EXP_W-1:0] ring_dmax[0:SLOTS-1];
  reg [NUM_LAYERS-1:0] ring_mask[0:SLOTS-1];
  reg ring_floored[0:SLOTS-1];
  reg ring_valid[0:SLOTS-1];
  reg ring_incomplete[0:SLOTS-1];

  // Prefetch requests
  reg signed [EXP_W-1:0] dmax_value;
  reg signed [EXP_W-1:0] dinv_exp;
  reg rd_en_q;
  reg rd_bank_q;
  reg [PRB_W-1:0] rd_prb_q;
  reg [SLOT_IDX_W-1:0] next_slot_q;
  reg [SLOT_IDX_W-1:0] load_slot_q;
  reg finalize_s1;
  reg finalize_s2;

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
        next_slot_q <= (next_slot_q == LAST_SLOT) ? {SLOT_IDX_W{1'b0}} : next_slot_q + 1'b1;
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


  // Store the factor words in the load slot
  integer layer;
  integer column;
  always @(posedge clk) begin
    if (ldl_fac_valid) begin
      if (ldl_fac_idx < L_WORDS_IDX) begin
        ring_l[load_slot_q][ldl_fac_idx*L_WORD_W+:L_WORD_W] <= ldl_fac_word[L_WORD_W-1:0];
      end
      if (ldl_fac_idx == DINV_IDX) begin
        ring_dinv[load_slot_q] <= ldl_fac_word[NUM_LAYERS*FAC_DINV_ENTRY_W-1:0];
      end
      if (ldl_fac_idx == META_IDX) begin
        ring_mask[load_slot_q] <= ldl_fac_word[FAC_MASK_LSB+:NUM_LAYERS];
        ring_floored[load_slot_q] <= |ldl_fac_word[FAC_FLOORED_LSB+:NUM_LAYERS];
        ring_valid[load_slot_q] <= ldl_fac_word[FAC_VALID_BIT];
        ring_incomplete[load_slot_q] <= ldl_fac_word[FAC_INCOMPLETE_BIT];
        for (column = 0; column < COLUMNS; column = column + 1) begin
          ring_cshift[load_slot_q][column*SHIFT_W+:SHIFT_W] <=
              column_shift(ldl_fac_word[FAC_COLEXP_LSB+column*EXP_W+:EXP_W]);
        end
      end
    end
    if (finalize_s1) ring_dmax[load_slot_q] <= dmax_value;
    if (finalize_s2) begin
      for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin
        ring_dshift[load_slot_q][layer*SHIFT_W+:SHIFT_W] <= scale_shift(
            ring_dmax[load_slot_q],
            ring_dinv[load_slot_q][layer*FAC_DINV_ENTRY_W+FAC_DINV_MANT_W+:EXP_W]
        );
      end
    end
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

  // Find the largest reciprocal exponent over the mask
  always @(*) begin
    dmax_value = EXP_EMPTY;
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin
      dinv_exp = ring_dinv[load_slot_q][layer*FAC_DINV_ENTRY_W+FAC_DINV_MANT_W+:EXP_W];
      if (ring_mask[load_slot_q][layer] && (dinv_exp > dmax_value)) dmax_value = dinv_exp;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finalize_s1 <= 1'b0;
      finalize_s2 <= 1'b0;
    end else begin
      finalize_s1 <= ldl_fac_valid && (ldl_fac_idx == META_IDX);
      finalize_s2 <= finalize_s1;
    end
  end

  // Pair the two words of an RE and find its slot
  reg part0_valid_q;
  reg [LANES_W-1:0] part0_lanes_q;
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
  reg [2*LANES_W-1:0] lanes_s1;
  reg signed [EXP_W-1:0] exp0_s1;
  reg signed [EXP_W-1:0] exp1_s1;
  reg [TAG_W-1:0] tag_s1;
  reg incomplete_s1;
  reg [SLOT_IDX_W-1:0] slot_s1;
  reg no_factor_q;
  reg backlog_drop_q;
  reg counted_q;
  reg [SYMBOL_ID_W-1:0] counted_symbol_q;

  wire pair_valid = part0_valid_q && re_accept && (cmb_re_part == 5'd1);
  wire slot_usable = found_q && ring_valid[slot_q];
  wire slot_active = (ring_mask[slot_q] != {NUM_LAYERS{1'b0}});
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
    tag_s1 <= cmb_re_tag;
    incomplete_s1 <= part0_incomplete_q || cmb_re_incomplete;
    slot_s1 <= slot_q;
  end

  // Find the common exponent of the two words
  reg valid_s2;
  reg [2*LANES_W-1:0] lanes_s2;
  reg [4:0] shift0_s2;
  reg [4:0] shift1_s2;
  reg signed [VEXP_W-1:0] exp_s2;
  reg [TAG_W-1:0] tag_s2;
  reg incomplete_s2;
  reg [SLOT_IDX_W-1:0] slot_s2;

  wire signed [EXP_W-1:0] max_exp_s1 = (exp0_s1 > exp1_s1) ? exp0_s1 : exp1_s1;
  wire signed [EXP_W:0] diff0_s1 = {max_exp_s1[EXP_W-1], max_exp_s1} - {exp0_s1[EXP_W-1], exp0_s1};
  wire signed [EXP_W:0] diff1_s1 = {max_exp_s1[EXP_W-1], max_exp_s1} - {exp1_s1[EXP_W-1], exp1_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else if (reg_dp_clear) valid_s2 <= 1'b0;
    else valid_s2 <= valid_s1;
  end

  always @(posedge clk) begin
    lanes_s2 <= lanes_s1;
    shift0_s2 <= (diff0_s1 >= 9'sd24) ? 5'd24 : diff0_s1[4:0];
    shift1_s2 <= (diff1_s1 >= 9'sd24) ? 5'd24 : diff1_s1[4:0];
    exp_s2 <= {{(VEXP_W - EXP_W) {max_exp_s1[EXP_W-1]}}, max_exp_s1} - INPUT_FRACTION;
    tag_s2 <= tag_s1;
    incomplete_s2 <= incomplete_s1;
    slot_s2 <= slot_s1;
  end

  // Align and widen into the solver format
  reg valid_s3;
  reg [VEC_W-1:0] vec_s3;
  reg [SIDE_W-1:0] side_s3;
  genvar element;
  generate
    for (element = 0; element < 2 * ELEMENTS; element = element + 1) begin : g_align
      localparam integer PART = element / (2 * LINK_LANES);
      wire signed [MANT_W-1:0] mant = lanes_s2[element*MANT_W+:MANT_W];
      wire signed [MANT_W-1:0] aligned = mant >>> ((PART == 0) ? shift0_s2 : shift1_s2);
      always @(posedge clk) begin
        vec_s3[element*VAL_W+:VAL_W] <= {
          {(VAL_W - MANT_W - INPUT_FRACTION_BITS) {aligned[MANT_W-1]}},
          aligned,
          {INPUT_FRACTION_BITS{1'b0}}
        };
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else if (reg_dp_clear) valid_s3 <= 1'b0;
    else valid_s3 <= valid_s2;
  end

  always @(posedge clk) begin
    side_s3 <= {incomplete_s2, tag_s2, exp_s2, slot_s2};
  end

  // Chain the forward, scaling and back stages
  wire stage_valid[0:STAGES];
  wire [SIDE_W-1:0] stage_side[0:STAGES];
  wire [VEC_W-1:0] stage_vec[0:STAGES];
  assign stage_valid[0] = valid_s3;
  assign stage_side[0]  = side_s3;
  assign stage_vec[0]   = vec_s3;

  genvar stage;
  genvar row;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam integer MODE = (stage < COLUMNS) ? 0 : (stage == COLUMNS) ? 2 : 1;
      localparam integer PIVOT = (stage < COLUMNS) ? stage : (stage == COLUMNS) ? 0 :
          (2 * COLUMNS + 1 - stage);
      wire [SLOT_IDX_W-1:0] slot = stage_side[stage][SIDE_SLOT_LSB+:SLOT_IDX_W];
      // Each stage takes only its own column or row of the slot
      /* verilator lint_off UNUSEDSIGNAL */
      wire [L_W-1:0] factor_l = ring_l[slot];
      wire [COLUMNS*SHIFT_W-1:0] cshift = ring_cshift[slot];
      wire [NUM_LAYERS*FAC_DINV_ENTRY_W-1:0] dinv = ring_dinv[slot];
      wire [NUM_LAYERS*SHIFT_W-1:0] dshift = ring_dshift[slot];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ELEMENTS*STAGE_COEF_W-1:0] coef;
      wire [ELEMENTS*SHIFT_W-1:0] shift;

      for (row = 0; row < ELEMENTS; row = row + 1) begin : g_coef
        if (MODE == 2) begin : g_scale
          assign coef[row*STAGE_COEF_W+:STAGE_COEF_W] = {
            {STAGE_HALF_W{1'b0}}, 1'b0, dinv[row*FAC_DINV_ENTRY_W+:FAC_DINV_MANT_W]
          };
          assign shift[row*SHIFT_W+:SHIFT_W] = dshift[row*SHIFT_W+:SHIFT_W];
        end else if ((MODE == 0) && (row > PIVOT)) begin : g_forward
          localparam integer ENTRY = entry_index(row, PIVOT);
          wire [L_ENTRY_W-1:0] value = factor_l[ENTRY*L_ENTRY_W+:L_ENTRY_W];
          assign coef[row*STAGE_COEF_W+:STAGE_COEF_W] = {
            value[L_ENTRY_W-1], value[L_ENTRY_W-1:MANT_W], value[MANT_W-1], value[MANT_W-1:0]
          };
          assign shift[row*SHIFT_W+:SHIFT_W] = cshift[PIVOT*SHIFT_W+:SHIFT_W];
        end else if ((MODE == 1) && (row < PIVOT)) begin : g_back
          localparam integer ENTRY = entry_index(PIVOT, row);
          wire [L_ENTRY_W-1:0] value = factor_l[ENTRY*L_ENTRY_W+:L_ENTRY_W];
          assign coef[row*STAGE_COEF_W+:STAGE_COEF_W] = {
            value[L_ENTRY_W-1], value[L_ENTRY_W-1:MANT_W], value[MANT_W-1], value[MANT_W-1:0]
          };
          assign shift[row*SHIFT_W+:SHIFT_W] = cshift[row*SHIFT_W+:SHIFT_W];
        end else begin : g_none
          assign coef[row*STAGE_COEF_W+:STAGE_COEF_W] = {STAGE_COEF_W{1'b0}};
          assign shift[row*SHIFT_W+:SHIFT_W] = {SHIFT_W{1'b0}};
        end
      end

      esm_det_stage #(
          .PIVOT (PIVOT),
          .MODE  (MODE),
          .SIDE_W(SIDE_W)
      ) u_stage (
          .clk(clk),
          .rst_n(rst_n),
          .clear(reg_dp_clear),
          .in_valid(stage_valid[stage]),
          .in_side(stage_side[stage]),
          .in_vec(stage_vec[stage]),
          .coef(coef),
          .shift(shift),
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
  wire signed [EXP_W-1:0] last_dmax = ring_dmax[last_slot];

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
    sol_incomplete_q <= last_side[SIDE_INCOMPLETE_BIT] || ring_incomplete[last_slot];
    sol_mask_q <= ring_mask[last_slot];
    sol_floored_q <= ring_floored[last_slot];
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
