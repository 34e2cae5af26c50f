// Detection engine

module esm_det (
    clk,
    rst_n,
    reg_dp_clear,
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
    m_layer_tdata,
    m_layer_tkeep,
    m_layer_tuser,
    m_layer_tlast,
    m_layer_tvalid,
    m_layer_tready,
    det_bl_credit,
    reg_flush_req,
    det_quiet,
    evt_live_drop,
    evt_no_factor,
    evt_out_sat
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  `include "esm_factor.vh"
  `include "esm_tuser.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer VEC_W = NUM_LAYERS * 64;
  localparam integer XEXP_W = 11;
  localparam integer QUEUE_W = 1 + LAYER_TUSER_W + NUM_LAYERS + LAYER_TDATA_W;
  localparam integer LIVE_DEPTH = LIVE_QUEUE_DEPTH + 1;
  localparam integer LIVE_COUNT_W = 8;
  localparam integer BACKLOG_COUNT_W = 8;
  localparam integer CREDIT_W = 3;
  localparam integer DATA_LSB = 0;
  localparam integer MASK_LSB = LAYER_TDATA_W;
  localparam integer USER_LSB = LAYER_TDATA_W + NUM_LAYERS;
  localparam integer LAST_BIT = QUEUE_W - 1;

  input clk;
  input rst_n;
  input reg_dp_clear;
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
  output [LAYER_TDATA_W-1:0] m_layer_tdata;
  output [LAYER_TKEEP_W-1:0] m_layer_tkeep;
  output [LAYER_TUSER_W-1:0] m_layer_tuser;
  output m_layer_tlast;
  output m_layer_tvalid;
  input m_layer_tready;
  output det_bl_credit;
  input reg_flush_req;
  output det_quiet;
  output evt_live_drop;
  output evt_no_factor;
  output evt_out_sat;

  wire sol_valid;
  wire [VEC_W-1:0] sol_vec;
  wire [XEXP_W-1:0] sol_exp;
  wire [TAG_W-1:0] sol_tag;
  wire sol_incomplete;
  wire [NUM_LAYERS-1:0] sol_mask;
  wire sol_floored;
  wire drop_backlog_re;
  wire live_push_request;
  wire backlog_push_request;
  wire live_push;
  wire backlog_push;
  wire live_pop;
  wire backlog_pop;
  wire [QUEUE_W-1:0] push_data;
  wire live_valid;
  wire [QUEUE_W-1:0] live_head;
  wire [LIVE_COUNT_W-1:0] live_count;
  wire backlog_valid;
  wire [QUEUE_W-1:0] backlog_head;
  wire [BACKLOG_COUNT_W-1:0] backlog_count;

  // Solve every RE against its factor
  esm_det_solve u_solve (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .flush(reg_flush_req),
      .sch_pf_valid(sch_pf_valid),
      .sch_pf_tag(sch_pf_tag),
      .det_fac_rd_en(det_fac_rd_en),
      .det_fac_rd_bank(det_fac_rd_bank),
      .det_fac_rd_prb(det_fac_rd_prb),
      .ldl_fac_valid(ldl_fac_valid),
      .ldl_fac_idx(ldl_fac_idx),
      .ldl_fac_word(ldl_fac_word),
      .cmb_re_valid(cmb_re_valid),
      .cmb_re_part(cmb_re_part),
      .cmb_re_tag(cmb_re_tag),
      .cmb_re_lanes(cmb_re_lanes),
      .cmb_re_exp(cmb_re_exp),
      .cmb_re_incomplete(cmb_re_incomplete),
      .sol_valid(sol_valid),
      .sol_vec(sol_vec),
      .sol_exp(sol_exp),
      .sol_tag(sol_tag),
      .sol_incomplete(sol_incomplete),
      .sol_mask(sol_mask),
      .sol_floored(sol_floored),
      .drop_backlog_re(drop_backlog_re),
      .evt_no_factor(evt_no_factor)
  );

  // Round per PRB and write the queues
  esm_det_output u_output (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .flush(reg_flush_req),
      .sol_valid(sol_valid),
      .sol_vec(sol_vec),
      .sol_exp(sol_exp),
      .sol_tag(sol_tag),
      .sol_incomplete(sol_incomplete),
      .sol_mask(sol_mask),
      .sol_floored(sol_floored),
      .live_count(live_count),
      .live_pop(live_pop),
      .live_push(live_push_request),
      .backlog_push(backlog_push_request),
      .push_data(push_data),
      .evt_live_drop(evt_live_drop),
      .evt_out_sat(evt_out_sat)
  );

  // Arbitrate at packet boundaries, live first
  // The stream sees the flush one cycle late, so that no input reaches TVALID. The clear needs no
  // gate, because the stream is quiet before it rises and the clear empties every source of a beat.
  reg flush_q;
  reg select_backlog_q;
  reg open_q;
  reg hold_q;
  reg null_q;
  reg quiet_q;
  reg [LAYER_TUSER_W-1:0] last_user_q;

  wire locked = open_q || hold_q;
  wire select_backlog = locked ? select_backlog_q : (!live_valid && backlog_valid);
  wire head_valid = select_backlog ? backlog_valid : live_valid;
  wire [QUEUE_W-1:0] head = select_backlog ? backlog_head : live_head;
  wire present_beat = head_valid && (!flush_q || hold_q) && !null_q;
  wire present_null = null_q;
  wire beat_taken = present_beat && m_layer_tready;
  wire null_taken = present_null && m_layer_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
      select_backlog_q <= 1'b0;
      open_q <= 1'b0;
      hold_q <= 1'b0;
      null_q <= 1'b0;
      quiet_q <= 1'b0;
      last_user_q <= {LAYER_TUSER_W{1'b0}};
    end else if (reg_dp_clear) begin
      flush_q <= 1'b0;
      select_backlog_q <= 1'b0;
      open_q <= 1'b0;
      hold_q <= 1'b0;
      null_q <= 1'b0;
      quiet_q <= 1'b0;
      last_user_q <= {LAYER_TUSER_W{1'b0}};
    end else begin
      flush_q <= reg_flush_req;
      select_backlog_q <= select_backlog;
      hold_q <= present_beat && !m_layer_tready;
      if (beat_taken) begin
        open_q <= !head[LAST_BIT];
        last_user_q <= head[USER_LSB+:LAYER_TUSER_W];
      end

      // Close an open packet once the pending beat is gone
      if (flush_q && !quiet_q) begin
        if (null_taken) begin
          null_q  <= 1'b0;
          open_q  <= 1'b0;
          quiet_q <= 1'b1;
        end else if (!null_q && !hold_q && !(present_beat && !m_layer_tready)) begin
          if (open_q && !(beat_taken && head[LAST_BIT])) null_q <= 1'b1;
          else if (!beat_taken || head[LAST_BIT]) quiet_q <= 1'b1;
        end
      end
    end
  end

  assign live_pop = beat_taken && !select_backlog;
  assign backlog_pop = beat_taken && select_backlog;

  // Hold back the queue writes while the flush is high
  // The gate sits here rather than in the output unit, so that the unit has no path from an
  // input to an output. The output unit ignores its write data during the flush.
  assign live_push = live_push_request && !reg_flush_req;
  assign backlog_push = backlog_push_request && !reg_flush_req;

  // Output queues
  esm_det_queue #(
      .DEPTH  (LIVE_DEPTH),
      .WIDTH  (QUEUE_W),
      .COUNT_W(LIVE_COUNT_W)
  ) u_live_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(reg_dp_clear),
      .push(live_push),
      .push_data(push_data),
      .pop(live_pop),
      .head_valid(live_valid),
      .head_data(live_head),
      .count(live_count)
  );

  esm_det_queue #(
      .DEPTH  (BACKLOG_QUEUE_DEPTH),
      .WIDTH  (QUEUE_W),
      .COUNT_W(BACKLOG_COUNT_W)
  ) u_backlog_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(reg_dp_clear),
      .push(backlog_push),
      .push_data(push_data),
      .pop(backlog_pop),
      .head_valid(backlog_valid),
      .head_data(backlog_head),
      .count(backlog_count)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // The scheduler's credits bound the backlog queue, and the checker watches the count
  wire [BACKLOG_COUNT_W-1:0] unused_backlog_count = backlog_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Return one credit per cycle for popped and dropped backlog beats
  reg [CREDIT_W-1:0] credit_pending_q;
  reg credit_q;
  wire [CREDIT_W-1:0] credit_total = credit_pending_q + {{(CREDIT_W - 1) {1'b0}}, backlog_pop}
      + {{(CREDIT_W - 1) {1'b0}}, drop_backlog_re};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_pending_q <= {CREDIT_W{1'b0}};
      credit_q <= 1'b0;
    end else if (reg_dp_clear) begin
      credit_pending_q <= {CREDIT_W{1'b0}};
      credit_q <= 1'b0;
    end else if (credit_total != {CREDIT_W{1'b0}}) begin
      credit_pending_q <= credit_total - 1'b1;
      credit_q <= 1'b1;
    end else begin
      credit_q <= 1'b0;
    end
  end

  // Drive the stream
  wire [LAYER_TUSER_W-1:0] null_user = last_user_q | ({{(LAYER_TUSER_W - 1) {1'b0}}, 1'b1} << LTU_FLUSH_BIT);
  // Select the beat by the registered null flag alone, so that no input reaches the beat fields
  wire [NUM_LAYERS-1:0] keep_mask = null_q ? {NUM_LAYERS{1'b0}} : head[MASK_LSB+:NUM_LAYERS];
  genvar layer;
  generate
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin : g_keep
      assign m_layer_tkeep[4*layer+:4] = {4{keep_mask[layer]}};
    end
  endgenerate

  assign m_layer_tvalid = present_beat || present_null;
  assign m_layer_tdata = null_q ? {LAYER_TDATA_W{1'b0}} : head[DATA_LSB+:LAYER_TDATA_W];
  assign m_layer_tuser = null_q ? null_user : head[USER_LSB+:LAYER_TUSER_W];
  assign m_layer_tlast = null_q ? 1'b1 : head[LAST_BIT];
  assign det_bl_credit = credit_q;
  assign det_quiet = quiet_q;

endmodule
