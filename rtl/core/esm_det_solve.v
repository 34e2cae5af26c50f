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
  localparam integer RECIP_W = NUM_LAYERS * FAC_DINV_MANT_W;
  localparam integer SHIFT_W = 6;
  localparam integer ENTRY_W = L_ENTRY_W + SHIFT_W;
  localparam integer COLUMNS = NUM_LAYERS - 1;
  localparam integer VEXP_W = 10;
  localparam integer XEXP_W = 11;
  localparam integer STAGES = 2 * COLUMNS + 1;
  localparam integer STAGE_CYCLES = 8;
  localparam integer DELAY_MIN_STAGES = 4;
  localparam integer ROW_DELAY_DEPTH = 128;
  localparam integer TAG_DELAY_W = 1 + TAG_W + VEXP_W;
  localparam integer TAG_DELAY_DEPTH = 256;
  localparam integer PF_W = TAG_W + SLOT_IDX_W;
  localparam integer SCALE_BIAS = 23;
  localparam signed [10:0] SCALE_BIAS_11 = SCALE_BIAS[10:0];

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

  // Position of a strictly lower entry, in column order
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

  // Forward pass rows that wait in a delay line from their pivot stage to the scaling
  function integer forward_delayed;
    input integer row;
    begin
      forward_delayed = (COLUMNS - row >= DELAY_MIN_STAGES) ? 1 : 0;
    end
  endfunction

  // Back pass rows that wait in a delay line from their pivot stage to the solution
  function integer back_delayed;
    input integer row;
    begin
      back_delayed = (row >= DELAY_MIN_STAGES) ? 1 : 0;
    end
  endfunction

  // Rows that a stage passes on, all but those in a delay line
  function integer pass_mask;
    input integer stage;
    integer row;
    reg in_forward;
    reg in_back;
    begin
      pass_mask = 0;
      for (row = 0; row < ELEMENTS; row = row + 1) begin
        in_forward = (forward_delayed(row) != 0) && (stage >= row) && (stage < COLUMNS);
        in_back = (back_delayed(row) != 0) && (stage >= STAGES - row);
        if (!in_forward && !in_back) pass_mask = pass_mask | (1 << row);
      end
    end
  endfunction

  // Links between the steps
  wire pf_pop;
  wire [PF_W-1:0] pf_head;
  wire pf_empty;
  wire [L_W-1:0] record_l;
  wire [RECIP_W-1:0] record_recip;
  wire [COLUMNS*SHIFT_W-1:0] column_shifts;
  wire [NUM_LAYERS*SHIFT_W-1:0] scale_shifts;
  wire coef_wr_en;
  wire [SLOT_IDX_W:0] coef_wr_addr;
  wire [SLOTS-1:0] slot_valid;
  wire [SLOTS*NUM_LAYERS-1:0] slot_mask;
  wire [SLOTS-1:0] slot_floored;
  wire [SLOTS-1:0] slot_incomplete;
  wire [SLOTS*EXP_W-1:0] slot_dmax;
  wire valid_s6;
  wire [VEC_W-1:0] vec_s6;
  wire [SLOT_IDX_W-1:0] slot_s6;
  wire [VEXP_W-1:0] exp_s6;
  wire [TAG_W-1:0] tag_s6;
  wire incomplete_s6;

  // Prefetch the factors into the slots
  esm_det_factor u_factor (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .flush(flush),
      .sch_pf_valid(sch_pf_valid),
      .sch_pf_tag(sch_pf_tag),
      .det_fac_rd_en(det_fac_rd_en),
      .det_fac_rd_bank(det_fac_rd_bank),
      .det_fac_rd_prb(det_fac_rd_prb),
      .ldl_fac_valid(ldl_fac_valid),
      .ldl_fac_idx(ldl_fac_idx),
      .ldl_fac_word(ldl_fac_word),
      .pf_pop(pf_pop),
      .pf_head(pf_head),
      .pf_empty(pf_empty),
      .record_l(record_l),
      .record_recip(record_recip),
      .column_shifts(column_shifts),
      .scale_shifts(scale_shifts),
      .coef_wr_en(coef_wr_en),
      .coef_wr_addr(coef_wr_addr),
      .slot_valid(slot_valid),
      .slot_mask(slot_mask),
      .slot_floored(slot_floored),
      .slot_incomplete(slot_incomplete),
      .slot_dmax(slot_dmax)
  );

  // Pair the RE words and bring them to the block exponent
  esm_det_align u_align (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .flush(flush),
      .cmb_re_valid(cmb_re_valid),
      .cmb_re_part(cmb_re_part),
      .cmb_re_tag(cmb_re_tag),
      .cmb_re_lanes(cmb_re_lanes),
      .cmb_re_exp(cmb_re_exp),
      .cmb_re_incomplete(cmb_re_incomplete),
      .pf_head(pf_head),
      .pf_empty(pf_empty),
      .pf_pop(pf_pop),
      .slot_valid(slot_valid),
      .slot_mask(slot_mask),
      .out_valid(valid_s6),
      .out_vec(vec_s6),
      .out_slot(slot_s6),
      .out_exp(exp_s6),
      .out_tag(tag_s6),
      .out_incomplete(incomplete_s6),
      .drop_backlog_re(drop_backlog_re),
      .evt_no_factor(evt_no_factor)
  );

  // Chain the forward, scaling and back stages, each with its coefficients
  wire stage_valid[0:STAGES];
  wire [SLOT_IDX_W-1:0] stage_slot[0:STAGES];
  // Rows that a delay line carries are zero at the stage outputs
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VEC_W-1:0] stage_vec[0:STAGES];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VEC_W-1:0] stage_in[0:STAGES-1];
  wire [VEC_W-1:0] solved_vec;
  wire [ELEM_W-1:0] forward_out[0:ELEMENTS-1];
  wire [ELEM_W-1:0] back_out[0:ELEMENTS-1];
  assign stage_valid[0] = valid_s6;
  assign stage_slot[0]  = slot_s6;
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
            scale_shifts[row*SHIFT_W+:SHIFT_W],
            {MANT_W{1'b0}},
            record_recip[row*FAC_DINV_MANT_W+:FAC_DINV_MANT_W]
          };
        end else if ((MODE == 0) && (row > PIVOT)) begin : g_forward
          localparam integer ENTRY = entry_index(row, PIVOT);
          assign entries[row*ENTRY_W+:ENTRY_W] = {
            column_shifts[PIVOT*SHIFT_W+:SHIFT_W], record_l[ENTRY*L_ENTRY_W+:L_ENTRY_W]
          };
        end else if ((MODE == 1) && (row < PIVOT)) begin : g_back
          localparam integer ENTRY = entry_index(PIVOT, row);
          assign entries[row*ENTRY_W+:ENTRY_W] = {
            column_shifts[row*SHIFT_W+:SHIFT_W], record_l[ENTRY*L_ENTRY_W+:L_ENTRY_W]
          };
        end else begin : g_none
          assign entries[row*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
        end
      end

      // Take the rows of a forward delay line back at the scaling stage
      for (row = 0; row < ELEMENTS; row = row + 1) begin : g_in
        if ((stage == COLUMNS) && (forward_delayed(row) != 0)) begin : g_delayed
          assign stage_in[stage][row*ELEM_W+:ELEM_W] = forward_out[row];
        end else begin : g_chained
          assign stage_in[stage][row*ELEM_W+:ELEM_W] = stage_vec[stage][row*ELEM_W+:ELEM_W];
        end
      end

      esm_det_stage #(
          .PIVOT(PIVOT),
          .MODE(MODE),
          .SIDE_W(SLOT_IDX_W),
          .SLOT_IDX_W(SLOT_IDX_W),
          .PASS(pass_mask(stage))
      ) u_stage (
          .clk(clk),
          .rst_n(rst_n),
          .clear(reg_dp_clear),
          .in_valid(stage_valid[stage]),
          .in_side(stage_slot[stage]),
          .in_vec(stage_in[stage]),
          .wr_en(coef_wr_en),
          .wr_addr(coef_wr_addr),
          .wr_entries(entries),
          .out_valid(stage_valid[stage+1]),
          .out_side(stage_slot[stage+1]),
          .out_vec(stage_vec[stage+1])
      );
    end

    // Carry each row that waits for four stages or more in a RAM delay line, from the input of
    // the stage where it is last read to the input of the next stage that reads it
    for (row = 0; row < ELEMENTS; row = row + 1) begin : g_delay
      if (forward_delayed(row) != 0) begin : g_forward
        esm_det_delay #(
            .DELAY(STAGE_CYCLES * (COLUMNS - row)),
            .WIDTH(ELEM_W),
            .DEPTH(ROW_DELAY_DEPTH),
            .START(row)
        ) u_delay (
            .clk(clk),
            .rst_n(rst_n),
            .clear(reg_dp_clear),
            .in_data(stage_in[row][row*ELEM_W+:ELEM_W]),
            .out_data(forward_out[row])
        );
      end else begin : g_no_forward
        assign forward_out[row] = {ELEM_W{1'b0}};
      end

      if (back_delayed(row) != 0) begin : g_back
        esm_det_delay #(
            .DELAY(STAGE_CYCLES * row),
            .WIDTH(ELEM_W),
            .DEPTH(ROW_DELAY_DEPTH),
            .START(ELEMENTS + row)
        ) u_delay (
            .clk(clk),
            .rst_n(rst_n),
            .clear(reg_dp_clear),
            .in_data(stage_in[STAGES-row][row*ELEM_W+:ELEM_W]),
            .out_data(back_out[row])
        );
        assign solved_vec[row*ELEM_W+:ELEM_W] = back_out[row];
      end else begin : g_no_back
        assign back_out[row] = {ELEM_W{1'b0}};
        assign solved_vec[row*ELEM_W+:ELEM_W] = stage_vec[STAGES][row*ELEM_W+:ELEM_W];
      end
    end
  endgenerate

  // Carry the tag and exponent of each RE past the stages
  wire [TAG_DELAY_W-1:0] tag_delayed;

  esm_det_delay #(
      .DELAY(STAGE_CYCLES * STAGES),
      .WIDTH(TAG_DELAY_W),
      .DEPTH(TAG_DELAY_DEPTH),
      .START(2 * ELEMENTS)
  ) u_tag_delay (
      .clk(clk),
      .rst_n(rst_n),
      .clear(reg_dp_clear),
      .in_data({incomplete_s6, tag_s6, exp_s6}),
      .out_data(tag_delayed)
  );

  // Attach the PRB constants of the slot
  reg sol_valid_q;
  reg [VEC_W-1:0] sol_vec_q;
  reg signed [XEXP_W-1:0] sol_exp_q;
  reg [TAG_W-1:0] sol_tag_q;
  reg sol_incomplete_q;
  reg [NUM_LAYERS-1:0] sol_mask_q;
  reg sol_floored_q;

  wire signed [VEXP_W-1:0] last_exp = tag_delayed[VEXP_W-1:0];
  wire [SLOT_IDX_W-1:0] last_slot = stage_slot[STAGES];
  wire signed [EXP_W-1:0] last_dmax = slot_dmax[last_slot*EXP_W+:EXP_W];
  wire last_incomplete = slot_incomplete[last_slot];
  wire [NUM_LAYERS-1:0] last_mask = slot_mask[last_slot*NUM_LAYERS+:NUM_LAYERS];
  wire last_floored = slot_floored[last_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sol_valid_q <= 1'b0;
    else if (reg_dp_clear) sol_valid_q <= 1'b0;
    else sol_valid_q <= stage_valid[STAGES];
  end

  always @(posedge clk) begin
    sol_vec_q <= solved_vec;
    sol_exp_q <= {last_exp[VEXP_W-1], last_exp} + {{(XEXP_W - EXP_W) {last_dmax[EXP_W-1]}}, last_dmax}
        + SCALE_BIAS_11;
    sol_tag_q <= tag_delayed[VEXP_W+:TAG_W];
    sol_incomplete_q <= tag_delayed[TAG_DELAY_W-1] || last_incomplete;
    sol_mask_q <= last_mask;
    sol_floored_q <= last_floored;
  end

  assign sol_valid = sol_valid_q;
  assign sol_vec = sol_vec_q;
  assign sol_exp = sol_exp_q;
  assign sol_tag = sol_tag_q;
  assign sol_incomplete = sol_incomplete_q;
  assign sol_mask = sol_mask_q;
  assign sol_floored = sol_floored_q;

endmodule
