// Channel export

module esm_export (
    clk,
    rst_n,
    reg_dp_clear,
    reg_flush_req,
    reg_exp_enable,
    reg_exp_base,
    reg_exp_regions,
    reg_exp_size,
    reg_exp_exp_base,
    sch_re_valid,
    sch_re_tag,
    sch_re_ctl,
    exp_rb_req,
    exp_rb_req_bank,
    exp_rb_req_prb,
    exp_rb_grant,
    rb_rsp_valid,
    rb_rsp_kind,
    rb_rsp_slice,
    rb_rsp_word,
    rb_rsp_data,
    rb_rsp_exp,
    rb_rsp_ok,
    rb_rsp_last,
    exp_cor_rd_en,
    exp_cor_rd_buf,
    exp_cor_rd_sb,
    exp_cor_rd_ant,
    cal_cor_rd_data,
    cal_cor_buf,
    cal_cor_solved,
    cal_cor_sb_prbs,
    exp_cor_lock,
    exp_cor_lock_buf,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    exp_pos_prb,
    exp_pos_region,
    exp_busy,
    exp_quiet,
    evt_export_abort,
    export_hbank_busy,
    evt_export_err
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_option.vh"
  `include "esm_tag.vh"
  `include "esm_desc.vh"
  `include "esm_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNT_W = PRB_W + 1;

  input clk;
  input rst_n;
  input reg_dp_clear;
  input reg_flush_req;
  input reg_exp_enable;
  input [EXP_ADDR_W-1:0] reg_exp_base;
  input [REG_EXPORT_REGIONS_W-1:0] reg_exp_regions;
  input [REG_EXPORT_SIZE_W-1:0] reg_exp_size;
  input [EXP_ADDR_W-1:0] reg_exp_exp_base;
  input sch_re_valid;
  input [TAG_W-1:0] sch_re_tag;
  input [RECTL_W-1:0] sch_re_ctl;
  output exp_rb_req;
  output exp_rb_req_bank;
  output [PRB_W-1:0] exp_rb_req_prb;
  input exp_rb_grant;
  input rb_rsp_valid;
  input [RB_KIND_W-1:0] rb_rsp_kind;
  input [SLICE_W-1:0] rb_rsp_slice;
  input [RB_WORDS_W-1:0] rb_rsp_word;
  input [RB_DATA_W-1:0] rb_rsp_data;
  input [EXP_W-1:0] rb_rsp_exp;
  input rb_rsp_ok;
  input rb_rsp_last;
  output exp_cor_rd_en;
  output exp_cor_rd_buf;
  output [CAL_SB_W-1:0] exp_cor_rd_sb;
  output [ANT_W-1:0] exp_cor_rd_ant;
  input [COR_W-1:0] cal_cor_rd_data;
  input cal_cor_buf;
  input cal_cor_solved;
  input [DESC_SB_PRBS_W-1:0] cal_cor_sb_prbs;
  output exp_cor_lock;
  output exp_cor_lock_buf;
  output [EXP_ADDR_W-1:0] m_axi_awaddr;
  output [EXP_AXI_LEN_W-1:0] m_axi_awlen;
  output [EXP_AXI_SIZE_W-1:0] m_axi_awsize;
  output [EXP_AXI_BURST_W-1:0] m_axi_awburst;
  output [EXP_AXI_CACHE_W-1:0] m_axi_awcache;
  output [EXP_AXI_PROT_W-1:0] m_axi_awprot;
  output m_axi_awvalid;
  input m_axi_awready;
  output [RB_DATA_W-1:0] m_axi_wdata;
  output [EXP_STRB_W-1:0] m_axi_wstrb;
  output m_axi_wlast;
  output m_axi_wvalid;
  input m_axi_wready;
  input [EXP_AXI_RESP_W-1:0] m_axi_bresp;
  input m_axi_bvalid;
  output m_axi_bready;
  output [PRB_W-1:0] exp_pos_prb;
  output [REG_EXPORT_REGIONS_W-1:0] exp_pos_region;
  output exp_busy;
  output exp_quiet;
  output evt_export_abort;
  output [H_BANKS-1:0] export_hbank_busy;
  output evt_export_err;

  wire occ_ready;
  wire [SLOT_W-1:0] occ_slot;
  wire occ_index;
  wire occ_hbank;
  wire [COUNT_W-1:0] occ_prbs;
  wire occ_take;
  wire run_start;
  wire run_hbank;
  wire ovt_seen;
  wire [PRB_W-1:0] ovt_prb;
  wire drop_valid;
  wire [COUNT_W-1:0] drop_prbs;
  wire buf_room;
  wire rx_pop;
  wire rx_discard;
  wire [CAL_SB_W-1:0] rx_subband;
  wire keep_valid;
  wire [EXP_ADDR_W-1:0] keep_rec_addr;
  wire [EXP_ADDR_W-1:0] keep_ent_addr;
  wire [SLOT_W-1:0] rx_slot;
  wire rx_index;
  wire rx_hbank;
  wire rx_cal;
  wire [EXP_SEQ_W-1:0] rx_seq;
  wire req_quiet;
  wire beat_valid;
  wire [RB_DATA_W-1:0] beat_data;
  wire entry_valid;
  wire [RB_DATA_W-1:0] entry_data;
  wire axi_quiet;
  reg quiet_q;

  // Report the H banks of the running and the waiting occasion
  assign export_hbank_busy[0] = exp_busy && !run_hbank || occ_ready && !occ_hbank;
  assign export_hbank_busy[1] = exp_busy && run_hbank || occ_ready && occ_hbank;

  esm_export_occ u_occ (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .reg_flush_req(reg_flush_req),
      .reg_exp_enable(reg_exp_enable),
      .reg_exp_size(reg_exp_size),
      .sch_re_valid(sch_re_valid),
      .sch_re_tag(sch_re_tag),
      .sch_re_ctl(sch_re_ctl),
      .occ_take(occ_take),
      .occ_ready(occ_ready),
      .occ_slot(occ_slot),
      .occ_index(occ_index),
      .occ_hbank(occ_hbank),
      .occ_prbs(occ_prbs),
      .run_start(run_start),
      .run_hbank(run_hbank),
      .ovt_seen(ovt_seen),
      .ovt_prb(ovt_prb),
      .drop_valid(drop_valid),
      .drop_prbs(drop_prbs)
  );

  esm_export_req u_req (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .reg_flush_req(reg_flush_req),
      .reg_exp_enable(reg_exp_enable),
      .reg_exp_base(reg_exp_base),
      .reg_exp_regions(reg_exp_regions),
      .reg_exp_size(reg_exp_size),
      .reg_exp_exp_base(reg_exp_exp_base),
      .occ_ready(occ_ready),
      .occ_slot(occ_slot),
      .occ_index(occ_index),
      .occ_hbank(occ_hbank),
      .occ_prbs(occ_prbs),
      .occ_take(occ_take),
      .run_start(run_start),
      .run_hbank(run_hbank),
      .ovt_seen(ovt_seen),
      .ovt_prb(ovt_prb),
      .drop_valid(drop_valid),
      .drop_prbs(drop_prbs),
      .cal_cor_buf(cal_cor_buf),
      .cal_cor_solved(cal_cor_solved),
      .cal_cor_sb_prbs(cal_cor_sb_prbs),
      .exp_cor_lock(exp_cor_lock),
      .exp_cor_lock_buf(exp_cor_lock_buf),
      .exp_rb_req(exp_rb_req),
      .exp_rb_req_bank(exp_rb_req_bank),
      .exp_rb_req_prb(exp_rb_req_prb),
      .exp_rb_grant(exp_rb_grant),
      .buf_room(buf_room),
      .rx_pop(rx_pop),
      .rx_discard(rx_discard),
      .rx_subband(rx_subband),
      .rx_slot(rx_slot),
      .rx_index(rx_index),
      .rx_hbank(rx_hbank),
      .rx_cal(rx_cal),
      .rx_seq(rx_seq),
      .keep_valid(keep_valid),
      .keep_rec_addr(keep_rec_addr),
      .keep_ent_addr(keep_ent_addr),
      .exp_pos_prb(exp_pos_prb),
      .exp_pos_region(exp_pos_region),
      .exp_busy(exp_busy),
      .req_quiet(req_quiet),
      .evt_export_abort(evt_export_abort)
  );

  esm_export_cor u_cor (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .rb_rsp_valid(rb_rsp_valid),
      .rb_rsp_kind(rb_rsp_kind),
      .rb_rsp_slice(rb_rsp_slice),
      .rb_rsp_word(rb_rsp_word),
      .rb_rsp_data(rb_rsp_data),
      .rb_rsp_exp(rb_rsp_exp),
      .rb_rsp_last(rb_rsp_last),
      .rx_discard(rx_discard),
      .rx_subband(rx_subband),
      .rx_pop(rx_pop),
      .rx_slot(rx_slot),
      .rx_index(rx_index),
      .rx_hbank(rx_hbank),
      .rx_cal(rx_cal),
      .rx_seq(rx_seq),
      .lock_buf(exp_cor_lock_buf),
      .exp_cor_rd_en(exp_cor_rd_en),
      .exp_cor_rd_buf(exp_cor_rd_buf),
      .exp_cor_rd_sb(exp_cor_rd_sb),
      .exp_cor_rd_ant(exp_cor_rd_ant),
      .cal_cor_rd_data(cal_cor_rd_data),
      .beat_valid(beat_valid),
      .beat_data(beat_data),
      .entry_valid(entry_valid),
      .entry_data(entry_data)
  );

  esm_export_axi u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .reg_flush_req(reg_flush_req),
      .keep_valid(keep_valid),
      .keep_rec_addr(keep_rec_addr),
      .keep_ent_addr(keep_ent_addr),
      .beat_valid(beat_valid),
      .beat_data(beat_data),
      .entry_valid(entry_valid),
      .entry_data(entry_data),
      .buf_room(buf_room),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .axi_quiet(axi_quiet),
      .evt_export_err(evt_export_err)
  );

  // Report quiet once the flush has emptied both sides
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= 1'b0;
    end else if (reg_dp_clear) begin
      quiet_q <= 1'b0;
    end else begin
      quiet_q <= reg_flush_req && req_quiet && axi_quiet;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The ok flag of H words carries nothing the record holds
  wire unused_ok = rb_rsp_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  assign exp_quiet = quiet_q;

endmodule
