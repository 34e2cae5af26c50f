// Detection factor prefetch and slots

module esm_det_factor (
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
    pf_pop,
    pf_head,
    pf_empty,
    record_l,
    record_recip,
    column_shifts,
    scale_shifts,
    coef_wr_en,
    coef_wr_addr,
    slot_valid,
    slot_mask,
    slot_floored,
    slot_incomplete,
    slot_dmax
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
  localparam integer L_ENTRY_W = 2 * MANT_W;
  localparam integer L_WORD_W = FAC_L_PER_WORD * L_ENTRY_W;
  localparam integer L_W = FAC_L_WORDS * L_WORD_W;
  localparam integer DINV_W = NUM_LAYERS * FAC_DINV_ENTRY_W;
  localparam integer RECIP_W = NUM_LAYERS * FAC_DINV_MANT_W;
  localparam integer SHIFT_W = 6;
  localparam integer COLUMNS = NUM_LAYERS - 1;
  localparam integer PF_W = TAG_W + SLOT_IDX_W;
  localparam integer GROUPS = 4;
  localparam integer SCALE_BIAS = 23;
  localparam signed [9:0] SCALE_BIAS_10 = SCALE_BIAS[9:0];
  localparam [FAC_WORD_IDX_W-1:0] DINV_IDX = FAC_DINV_WORD[FAC_WORD_IDX_W-1:0];
  localparam [FAC_WORD_IDX_W-1:0] META_IDX = FAC_META_WORD[FAC_WORD_IDX_W-1:0];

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
  input pf_pop;
  output [PF_W-1:0] pf_head;
  output pf_empty;
  output [L_W-1:0] record_l;
  output [RECIP_W-1:0] record_recip;
  output [COLUMNS*SHIFT_W-1:0] column_shifts;
  output [NUM_LAYERS*SHIFT_W-1:0] scale_shifts;
  output coef_wr_en;
  output [SLOT_IDX_W:0] coef_wr_addr;
  output [SLOTS-1:0] slot_valid;
  output [SLOTS*NUM_LAYERS-1:0] slot_mask;
  output [SLOTS-1:0] slot_floored;
  output [SLOTS-1:0] slot_incomplete;
  output [SLOTS*EXP_W-1:0] slot_dmax;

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
  genvar entry;
  generate
    for (word = 0; word < FAC_L_WORDS; word = word + 1) begin : g_gather
      localparam [FAC_WORD_IDX_W-1:0] WORD_IDX = word;
      always @(posedge clk) begin
        if (ldl_fac_valid && (ldl_fac_idx == WORD_IDX)) begin
          gather_l_q[word*L_WORD_W+:L_WORD_W] <= ldl_fac_word[L_WORD_W-1:0];
        end
      end
    end
    for (entry = 0; entry < NUM_LAYERS; entry = entry + 1) begin : g_recip
      assign record_recip[entry*FAC_DINV_MANT_W+:FAC_DINV_MANT_W] =
          gather_dinv_q[entry*FAC_DINV_ENTRY_W+:FAC_DINV_MANT_W];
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

  // Clear the slot valid flags at reset, so that a lookup never reads an unknown flag
  integer slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        slot_valid_q[slot] <= 1'b0;
      end
    end else if (meta_s3) begin
      slot_valid_q[load_slot_q] <= meta_valid_q;
    end
  end

  always @(posedge clk) begin
    if (meta_s3) begin
      slot_mask_q[load_slot_q] <= meta_mask_q;
      slot_floored_q[load_slot_q] <= meta_floored_q;
      slot_incomplete_q[load_slot_q] <= meta_incomplete_q;
      slot_dmax_q[load_slot_q] <= dmax_s2;
    end
  end

  assign det_fac_rd_en = rd_en_q;
  assign det_fac_rd_bank = rd_bank_q;
  assign det_fac_rd_prb = rd_prb_q;
  assign record_l = gather_l_q;
  assign column_shifts = cshift_q;
  assign scale_shifts = dshift_s3;
  assign coef_wr_en = wr_en_q;
  assign coef_wr_addr = wr_addr_q;

  // Export the slot registers whole
  // Each reader selects its slot behind its own register, so that no slot index passes through
  // this unit to an output.
  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_slot
      assign slot_valid[slot_index] = slot_valid_q[slot_index];
      assign slot_mask[slot_index*NUM_LAYERS+:NUM_LAYERS] = slot_mask_q[slot_index];
      assign slot_floored[slot_index] = slot_floored_q[slot_index];
      assign slot_incomplete[slot_index] = slot_incomplete_q[slot_index];
      assign slot_dmax[slot_index*EXP_W+:EXP_W] = slot_dmax_q[slot_index];
    end
  endgenerate

endmodule
