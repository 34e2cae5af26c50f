// Slot scheduler checker

module esm_sched_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic sch_re_valid,
    input logic [31:0] sch_re_tag,
    input logic [94:0] sch_re_ctl,
    input logic sch_pf_valid,
    input logic [31:0] sch_pf_tag,
    input logic sch_prb_rd_en,
    input logic sch_pilot_rd_en,
    input logic re_due,
    input logic gram_due,
    input logic re_full,
    input logic gram_full,
    input logic record_full,
    input logic window_active,
    input logic [8:0] credit
);

  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_timing.vh"

  wire [KIND_W-1:0] re_kind = sch_re_tag[TAG_KIND_LSB+:KIND_W];
  wire [KIND_W-1:0] pf_kind = sch_pf_tag[TAG_KIND_LSB+:KIND_W];
  wire backlog_issue = sch_re_valid && re_kind == KIND_BACKLOG;
  wire window_open = sch_re_valid && re_kind != KIND_BACKLOG && sch_re_ctl[RECTL_RE_LSB+:RE_W] == 0;
  wire window_close = sch_re_valid && sch_re_ctl[RECTL_SYM_LAST_BIT] &&
      (re_kind == KIND_PILOT_LAST || re_kind == KIND_CAL);

  // Track link claims and backlog distances
  int re_claim;
  int gram_claim;
  int since_backlog;
  int since_guarded;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || reg_dp_clear) begin
      re_claim <= 0;
      gram_claim <= 0;
      since_backlog <= 1 << 20;
      since_guarded <= 1 << 20;
    end else begin
      re_claim <= re_due ? 2 : (re_claim > 0 ? re_claim - 1 : 0);
      gram_claim <= gram_due ? GRAM_CYCLES : (gram_claim > 0 ? gram_claim - 1 : 0);
      since_backlog <= backlog_issue ? 0 : since_backlog + 1;
      since_guarded <= window_close ? 0 : since_guarded + 1;
    end
  end

  // Link claimed once per cycle
  a_link_once :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      !((re_due || re_claim > 1) && (gram_due || gram_claim > 1)))
  else $error("RE and Gram words expected on the link in one cycle");

  a_re_words_apart :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      !(re_due && re_claim > 1));

  a_gram_words_apart :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      !(gram_due && gram_claim > 1));

  // RE issue spacing
  a_re_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      sch_re_valid |=> !sch_re_valid)
  else $error("RE issued in two consecutive cycles");

  // Table reads at most one cycle in two
  a_prb_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      sch_prb_rd_en |=> !sch_prb_rd_en);

  a_pilot_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      sch_pilot_rd_en |=> !sch_pilot_rd_en);

  // Backlog stays out of windows
  a_backlog_outside_window :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      backlog_issue |-> !window_active)
  else $error("backlog RE issued inside a window");

  a_backlog_stop_lead :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      window_open |-> since_backlog >= PRB_PERIOD + LAT_PREFETCH)
  else $error("window opened %0d cycles after a backlog RE", since_backlog);

  a_backlog_guard :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      backlog_issue |-> since_guarded >= BACKLOG_GUARD)
  else $error("backlog RE within the guard of a pilot or calibration window");

  // Prefetch only for data PRBs
  a_prefetch_kind :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      sch_pf_valid |-> (pf_kind == KIND_LIVE || pf_kind == KIND_BACKLOG));

  // Credits and queues
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      int'(credit) <= BACKLOG_QUEUE_DEPTH);

  a_queues_not_full :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      !re_full && !gram_full && !record_full);

endmodule

bind esm_sched esm_sched_chk u_esm_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .sch_re_valid(sch_re_valid),
    .sch_re_tag(sch_re_tag),
    .sch_re_ctl(sch_re_ctl),
    .sch_pf_valid(sch_pf_valid),
    .sch_pf_tag(sch_pf_tag),
    .sch_prb_rd_en(sch_prb_rd_en),
    .sch_pilot_rd_en(sch_pilot_rd_en),
    .re_due(re_due),
    .gram_due(gram_due),
    .re_full(re_full),
    .gram_full(gram_full),
    .record_full(record_full),
    .window_active(window_active),
    .credit(credit)
);
