// SINR engine group

module esm_sinr_group #(
    parameter ENGINE_W = 6,
    parameter GROUP_SHIFT = 3,
    parameter FIRST = 0,
    parameter COUNT = 8
) (
    clk,
    rst_n,
    reg_dp_clear,
    dispatch,
    dispatch_close,
    dispatch_prb,
    in_ptr,
    load_valid,
    load_engine,
    load_idx,
    load_word,
    feeding,
    out_ptr,
    feed_layer,
    view_ptr,
    q_ptr,
    job_hit,
    cancel_hit,
    load_hit,
    take_hit,
    done,
    res_close,
    res_prb,
    res_mask,
    res_floored,
    res_slot,
    res_occasion,
    res_nprb,
    res_q
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_factor.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;
  input wire dispatch;
  input wire dispatch_close;
  input wire [PRB_W-1:0] dispatch_prb;
  input wire [ENGINE_W-1:0] in_ptr;
  input wire load_valid;
  input wire [ENGINE_W-1:0] load_engine;
  input wire [FAC_WORD_IDX_W-1:0] load_idx;
  input wire [FAC_WORD_W-1:0] load_word;
  input wire feeding;
  input wire [ENGINE_W-1:0] out_ptr;
  input wire [LAYER_W-1:0] feed_layer;
  input wire [ENGINE_W-1:0] view_ptr;
  input wire [ENGINE_W-1:0] q_ptr;
  input wire [COUNT-1:0] job_hit;
  input wire [COUNT-1:0] cancel_hit;
  input wire [COUNT-1:0] load_hit;
  input wire [COUNT-1:0] take_hit;
  output reg done;
  output reg res_close;
  output reg [PRB_W-1:0] res_prb;
  output reg [NUM_LAYERS-1:0] res_mask;
  output reg [NUM_LAYERS-1:0] res_floored;
  output reg [SLOT_W-1:0] res_slot;
  output reg res_occasion;
  output reg [PRB_W-1:0] res_nprb;
  output reg [SINR_Q_W-1:0] res_q;

  localparam integer GROUP_NUMBER = FIRST >> GROUP_SHIFT;
  localparam [ENGINE_W-1:0] GROUP_INDEX = GROUP_NUMBER[ENGINE_W-1:0];
  localparam integer Q_W = SINR_Q_W;

  // Hold the job, word and layer fields of the group's own engines, so that
  // no two groups share a register
  wire job_here = dispatch && ((in_ptr >> GROUP_SHIFT) == GROUP_INDEX);
  wire load_here = load_valid && ((load_engine >> GROUP_SHIFT) == GROUP_INDEX);
  wire feed_here = feeding && ((out_ptr >> GROUP_SHIFT) == GROUP_INDEX);
  reg close_q;
  reg [PRB_W-1:0] prb_q;
  reg [FAC_WORD_IDX_W-1:0] idx_q;
  reg [FAC_WORD_W-1:0] word_q;
  reg [LAYER_W-1:0] layer_q;

  always @(posedge clk) begin
    if (job_here) begin
      close_q <= dispatch_close;
      prb_q   <= dispatch_prb;
    end
    if (load_here) begin
      idx_q  <= load_idx;
      word_q <= load_word;
    end
    if (feed_here) layer_q <= feed_layer;
  end

  // Engines
  wire [COUNT-1:0] engine_done;
  wire [COUNT-1:0] engine_close;
  wire [COUNT*PRB_W-1:0] engine_prb;
  wire [COUNT*NUM_LAYERS-1:0] engine_mask;
  wire [COUNT*NUM_LAYERS-1:0] engine_floored;
  wire [COUNT*SLOT_W-1:0] engine_slot;
  wire [COUNT-1:0] engine_occasion;
  wire [COUNT*PRB_W-1:0] engine_nprb;
  wire [COUNT*Q_W-1:0] engine_q;
  genvar member;

  generate
    for (member = 0; member < COUNT; member = member + 1) begin : g_member
      esm_sinr_engine u_engine (
          .clk(clk),
          .rst_n(rst_n),
          .reg_dp_clear(reg_dp_clear),
          .job_valid(job_hit[member]),
          .job_close(close_q),
          .job_prb(prb_q),
          .job_cancel(cancel_hit[member]),
          .load_valid(load_hit[member]),
          .load_idx(idx_q),
          .load_word(word_q),
          .take(take_hit[member]),
          .sel_layer(layer_q),
          /* verilator lint_off PINCONNECTEMPTY */
          // The reader keeps its own record of busy engines
          .idle(),
          /* verilator lint_on PINCONNECTEMPTY */
          .done(engine_done[member]),
          .res_close(engine_close[member]),
          .res_prb(engine_prb[member*PRB_W+:PRB_W]),
          .res_mask(engine_mask[member*NUM_LAYERS+:NUM_LAYERS]),
          .res_floored(engine_floored[member*NUM_LAYERS+:NUM_LAYERS]),
          .res_slot(engine_slot[member*SLOT_W+:SLOT_W]),
          .res_occasion(engine_occasion[member]),
          .res_nprb(engine_nprb[member*PRB_W+:PRB_W]),
          .res_q(engine_q[member*Q_W+:Q_W])
      );
    end
  endgenerate

  // Select the result of the collector's engine, and q one cycle later
  integer source;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else if (reg_dp_clear) begin
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      for (source = 0; source < COUNT; source = source + 1) begin
        if (view_ptr == FIRST[ENGINE_W-1:0] + source[ENGINE_W-1:0]) done <= engine_done[source];
      end
    end
  end

  // Reset the close flag, which leaves the group as a control output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_close <= 1'b0;
    end else begin
      for (source = 0; source < COUNT; source = source + 1) begin
        if (view_ptr == FIRST[ENGINE_W-1:0] + source[ENGINE_W-1:0]) res_close <= engine_close[source];
      end
    end
  end

  always @(posedge clk) begin
    for (source = 0; source < COUNT; source = source + 1) begin
      if (view_ptr == FIRST[ENGINE_W-1:0] + source[ENGINE_W-1:0]) begin
        res_prb      <= engine_prb[source*PRB_W+:PRB_W];
        res_mask     <= engine_mask[source*NUM_LAYERS+:NUM_LAYERS];
        res_floored  <= engine_floored[source*NUM_LAYERS+:NUM_LAYERS];
        res_slot     <= engine_slot[source*SLOT_W+:SLOT_W];
        res_occasion <= engine_occasion[source];
        res_nprb     <= engine_nprb[source*PRB_W+:PRB_W];
      end
      if (q_ptr == FIRST[ENGINE_W-1:0] + source[ENGINE_W-1:0]) res_q <= engine_q[source*Q_W+:Q_W];
    end
  end

endmodule
