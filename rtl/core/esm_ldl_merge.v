// LDL^H result bus merge

module esm_ldl_merge #(
    parameter INPUTS   = 6,
    parameter ENGINE_W = 6
) (
    in_req_valid,
    in_req_pivot,
    in_req_engine,
    in_out_valid,
    in_out_idx,
    in_out_word,
    in_out_prb,
    in_out_hbank,
    in_out_floored,
    in_extra_en,
    in_out_extra,
    req_valid,
    req_pivot,
    req_engine,
    out_valid,
    out_idx,
    out_word,
    out_prb,
    out_hbank,
    out_floored,
    out_extra
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_factor.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [INPUTS-1:0] in_req_valid;
  input wire [INPUTS*LDL_PIVOT_W-1:0] in_req_pivot;
  input wire [INPUTS*ENGINE_W-1:0] in_req_engine;
  input wire [INPUTS-1:0] in_out_valid;
  input wire [INPUTS*FAC_WORD_IDX_W-1:0] in_out_idx;
  input wire [INPUTS*FAC_WORD_W-1:0] in_out_word;
  input wire [INPUTS*PRB_W-1:0] in_out_prb;
  input wire [INPUTS-1:0] in_out_hbank;
  input wire [INPUTS-1:0] in_out_floored;
  input wire [INPUTS-1:0] in_extra_en;
  input wire [INPUTS*FAC_EXTRA_W-1:0] in_out_extra;
  output wire req_valid;
  output reg [LDL_PIVOT_W-1:0] req_pivot;
  output reg [ENGINE_W-1:0] req_engine;
  output wire out_valid;
  output reg [FAC_WORD_IDX_W-1:0] out_idx;
  output reg [FAC_WORD_W-1:0] out_word;
  output reg [PRB_W-1:0] out_prb;
  output wire out_hbank;
  output wire out_floored;
  output reg [FAC_EXTRA_W-1:0] out_extra;

  // OR the buses, which are zero while idle
  // An engine number counts only with its request, and extra fields only
  // where their enable is set.
  integer source;

  always @(*) begin
    req_pivot  = {LDL_PIVOT_W{1'b0}};
    req_engine = {ENGINE_W{1'b0}};
    out_idx    = {FAC_WORD_IDX_W{1'b0}};
    out_word   = {FAC_WORD_W{1'b0}};
    out_prb    = {PRB_W{1'b0}};
    out_extra  = {FAC_EXTRA_W{1'b0}};
    for (source = 0; source < INPUTS; source = source + 1) begin
      req_pivot = req_pivot | in_req_pivot[source*LDL_PIVOT_W+:LDL_PIVOT_W];
      if (in_req_valid[source]) begin
        req_engine = req_engine | in_req_engine[source*ENGINE_W+:ENGINE_W];
      end
      out_idx  = out_idx | in_out_idx[source*FAC_WORD_IDX_W+:FAC_WORD_IDX_W];
      out_word = out_word | in_out_word[source*FAC_WORD_W+:FAC_WORD_W];
      out_prb  = out_prb | in_out_prb[source*PRB_W+:PRB_W];
      if (in_extra_en[source]) begin
        out_extra = out_extra | in_out_extra[source*FAC_EXTRA_W+:FAC_EXTRA_W];
      end
    end
  end

  assign req_valid   = |in_req_valid;
  assign out_valid   = |in_out_valid;
  assign out_hbank   = |in_out_hbank;
  assign out_floored = |in_out_floored;

endmodule
