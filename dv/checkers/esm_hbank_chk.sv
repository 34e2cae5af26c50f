// H and factor bank reader checker

module esm_hbank_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic sch_re_valid,
    input logic [31:0] sch_re_tag,
    input logic [94:0] sch_re_ctl,
    input logic sch_pf_valid,
    input logic [31:0] sch_pf_tag,
    input logic cmb_gram_valid,
    input logic [4:0] cmb_gram_part,
    input logic [31:0] cmb_gram_tag,
    input logic cmb_re_valid,
    input logic [31:0] cmb_re_tag,
    input logic ldl_ready_start,
    input logic ldl_ready_bank,
    input logic [1:0] sinr_hbank_busy,
    input logic evt_sinr_drop,
    input logic [1:0] export_hbank_busy,
    input logic exp_rb_req,
    input logic exp_rb_req_bank,
    input logic [8:0] exp_rb_req_prb,
    input logic exp_rb_grant
);

  `include "esm_params.vh"
  `include "esm_tag.vh"

  wire [KIND_W-1:0] re_kind = sch_re_tag[TAG_KIND_LSB+:KIND_W];
  wire [KIND_W-1:0] pf_kind = sch_pf_tag[TAG_KIND_LSB+:KIND_W];
  wire [KIND_W-1:0] word_kind = cmb_re_tag[TAG_KIND_LSB+:KIND_W];
  wire re_hbank = sch_re_tag[TAG_HBANK_BIT];
  wire [SLOT_W-1:0] re_slot = sch_re_tag[TAG_SLOT_LSB+:SLOT_W];
  wire [PRB_W-1:0] re_prb = sch_re_tag[TAG_PRB_LSB+:PRB_W];

  // The estimator starts rewriting an H bank with the first RE of a last pilot symbol, and the
  // LDL^H engine starts rewriting a factor bank with the first Gram word of an occasion
  wire pilot_re = sch_re_valid && (re_kind == KIND_PILOT_LAST);
  wire h_start = pilot_re && (sch_re_ctl[RECTL_RE_LSB+:RE_W] == {RE_W{1'b0}});
  wire h_end = pilot_re && sch_re_ctl[RECTL_SYM_LAST_BIT];
  wire f_start = cmb_gram_valid && (cmb_gram_part == 5'd0) &&
      (cmb_gram_tag[TAG_PRB_LSB+:PRB_W] == {PRB_W{1'b0}});
  wire f_bank = cmb_gram_tag[TAG_HBANK_BIT];

  // Keep per bank the slot of the occasion it holds and the rewrite position
  logic [1:0] h_known_q;
  logic [SLOT_W-1:0] h_slot_q[2];
  logic [1:0] f_known_q;
  logic [SLOT_W-1:0] f_slot_q[2];
  logic [1:0] rewrite_q;
  logic [PRB_W-1:0] rewrite_prb_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || reg_dp_clear) begin
      h_known_q <= 2'b00;
      f_known_q <= 2'b00;
      rewrite_q <= 2'b00;
    end else begin
      if (h_start) begin
        h_known_q[re_hbank] <= 1'b1;
        h_slot_q[re_hbank] <= re_slot;
        rewrite_q[re_hbank] <= 1'b1;
      end
      if (pilot_re) rewrite_prb_q[re_hbank] <= re_prb;
      if (h_end) rewrite_q[re_hbank] <= 1'b0;
      if (f_start) begin
        f_known_q[f_bank] <= 1'b1;
        f_slot_q[f_bank] <= cmb_gram_tag[TAG_SLOT_LSB+:SLOT_W];
      end
    end
  end

  // A request the export raises in this cycle
  logic exp_waiting_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || reg_dp_clear) exp_waiting_q <= 1'b0;
    else exp_waiting_q <= exp_rb_req && !exp_rb_grant;
  end
  wire exp_new_req = exp_rb_req && !exp_waiting_q;

  // Count the cases the assertions below see
  int backlog_checked;
  int sinr_rewrites;
  int export_rewrites;
  int export_requests;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog_checked <= 0;
      sinr_rewrites <= 0;
      export_rewrites <= 0;
      export_requests <= 0;
    end else if (!reg_dp_clear) begin
      if (cmb_re_valid && word_kind == KIND_BACKLOG && f_known_q[cmb_re_tag[TAG_HBANK_BIT]])
        backlog_checked <= backlog_checked + 1;
      if (ldl_ready_start && sinr_hbank_busy[ldl_ready_bank]) sinr_rewrites <= sinr_rewrites + 1;
      if (h_start && export_hbank_busy[re_hbank]) export_rewrites <= export_rewrites + 1;
      if (exp_new_req && rewrite_q[exp_rb_req_bank]) export_requests <= export_requests + 1;
    end
  end

  final begin
    $display("esm_hbank_chk: %0d backlog words checked, %0d SINR and %0d export occasions rewritten while held, %0d export requests during a rewrite",
             backlog_checked, sinr_rewrites, export_rewrites, export_requests);
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reg_dp_clear);

  // Backlog reads only the occasion of its own slot, in the H bank and in the factor bank
  a_backlog_re_h :
  assert property (sch_re_valid && re_kind == KIND_BACKLOG && h_known_q[re_hbank] |->
      re_slot == h_slot_q[re_hbank]);

  a_backlog_pf_h :
  assert property (sch_pf_valid && pf_kind == KIND_BACKLOG && h_known_q[sch_pf_tag[TAG_HBANK_BIT]] |->
      sch_pf_tag[TAG_SLOT_LSB+:SLOT_W] == h_slot_q[sch_pf_tag[TAG_HBANK_BIT]]);

  a_backlog_pf_factor :
  assert property (sch_pf_valid && pf_kind == KIND_BACKLOG && f_known_q[sch_pf_tag[TAG_HBANK_BIT]] |->
      sch_pf_tag[TAG_SLOT_LSB+:SLOT_W] == f_slot_q[sch_pf_tag[TAG_HBANK_BIT]]);

  a_backlog_word_factor :
  assert property (cmb_re_valid && word_kind == KIND_BACKLOG && f_known_q[cmb_re_tag[TAG_HBANK_BIT]] |->
      cmb_re_tag[TAG_SLOT_LSB+:SLOT_W] == f_slot_q[cmb_re_tag[TAG_HBANK_BIT]]);

  // SINR still reading the bank when the LDL^H engine starts on it drops and counts the rest
  a_sinr_dropped :
  assert property (ldl_ready_start && sinr_hbank_busy[ldl_ready_bank] |=> evt_sinr_drop);

  // Export of the old occasion asks for no PRB that the rewrite has passed
  a_export_overtaken :
  assert property (exp_new_req && rewrite_q[exp_rb_req_bank] |->
      exp_rb_req_prb > rewrite_prb_q[exp_rb_req_bank]);

  c_export_overtaken :
  cover property (h_start && export_hbank_busy[re_hbank]);

  c_sinr_dropped :
  cover property (ldl_ready_start && sinr_hbank_busy[ldl_ready_bank]);

endmodule

bind esm_top esm_hbank_chk u_esm_hbank_chk (
    .clk(clk),
    .rst_n(rst_sync_n),
    .reg_dp_clear(reg_dp_clear),
    .sch_re_valid(sch_re_valid),
    .sch_re_tag(sch_re_tag),
    .sch_re_ctl(sch_re_ctl),
    .sch_pf_valid(sch_pf_valid),
    .sch_pf_tag(sch_pf_tag),
    .cmb_gram_valid(cmb_gram_valid),
    .cmb_gram_part(cmb_gram_part),
    .cmb_gram_tag(cmb_gram_tag),
    .cmb_re_valid(cmb_re_valid),
    .cmb_re_tag(cmb_re_tag),
    .ldl_ready_start(ldl_ready_start),
    .ldl_ready_bank(ldl_ready_bank),
    .sinr_hbank_busy(sinr_hbank_busy),
    .evt_sinr_drop(evt_sinr_drop),
    .export_hbank_busy(export_hbank_busy),
    .exp_rb_req(exp_rb_req),
    .exp_rb_req_bank(exp_rb_req_bank),
    .exp_rb_req_prb(exp_rb_req_prb),
    .exp_rb_grant(exp_rb_grant)
);
