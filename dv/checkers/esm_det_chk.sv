// Detection engine checker

module esm_det_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic [511:0] m_layer_tdata,
    input logic [63:0] m_layer_tkeep,
    input logic [39:0] m_layer_tuser,
    input logic m_layer_tlast,
    input logic m_layer_tvalid,
    input logic m_layer_tready,
    input logic det_quiet,
    input logic det_fac_rd_en,
    input logic sch_pf_valid,
    input logic cmb_re_valid,
    input logic [4:0] cmb_re_part,
    input logic [31:0] cmb_re_tag,
    input logic live_push,
    input logic backlog_push,
    input logic [568:0] push_data,
    input logic [7:0] live_count,
    input logic [7:0] backlog_count,
    input logic select_backlog,
    input logic open_q
);

  `include "esm_params.vh"

  localparam int MASK_LSB = 512;

  // AXI4-Stream: a presented beat stays until it is taken
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      m_layer_tvalid && !m_layer_tready |=> m_layer_tvalid);

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      m_layer_tvalid && !m_layer_tready |=> $stable(m_layer_tdata) && $stable(m_layer_tkeep)
      && $stable(m_layer_tuser) && $stable(m_layer_tlast));

  // The stream sees neither the flush nor the clear before its registers do. It is idle in the
  // first clear cycle only because the reset sequence waits for det_quiet.
  a_clear_after_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(reg_dp_clear) |-> det_quiet);

  a_no_beat_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) reg_dp_clear |-> !m_layer_tvalid);

  a_quiet_idle :
  assert property (@(posedge clk) disable iff (!rst_n) det_quiet |-> !m_layer_tvalid);

  a_null_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_layer_tvalid && m_layer_tkeep == '0 |-> m_layer_tlast && (m_layer_tuser[37] || m_layer_tuser[38]));

  // Queue limits: live beats up to the live depth, the null beat in the spare entry
  a_live_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_push && push_data[MASK_LSB+:16] != '0 |-> live_count < 8'(LIVE_QUEUE_DEPTH));

  a_live_spare :
  assert property (@(posedge clk) disable iff (!rst_n) live_push |-> live_count < 8'(LIVE_QUEUE_DEPTH + 1));

  a_backlog_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      backlog_push |-> backlog_count < 8'(BACKLOG_QUEUE_DEPTH));

  a_one_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !(live_push && backlog_push));

  // The arbiter keeps its queue while a packet is open
  a_packet_source :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      open_q |-> select_backlog == $past(select_backlog));

  // One factor read per PRB period
  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) det_fac_rd_en |=> !det_fac_rd_en [* 23]);

  // Factor slots are reused 16 prefetches later, which needs prefetches 24 cycles apart
  a_prefetch_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      sch_pf_valid |=> !sch_pf_valid [* 23]);

  // Part 1 of an RE follows its part 0 in the next cycle with the same tag
  a_part1_follows :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      cmb_re_valid && cmb_re_part == 5'd0 |=> cmb_re_valid && cmb_re_part == 5'd1
      && cmb_re_tag == $past(cmb_re_tag));

  a_part0_precedes :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      cmb_re_valid && cmb_re_part == 5'd1 |-> $past(cmb_re_valid && cmb_re_part == 5'd0));

  a_part_range :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      cmb_re_valid |-> cmb_re_part <= 5'd1);

endmodule

bind esm_det esm_det_chk u_esm_det_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .m_layer_tdata(m_layer_tdata),
    .m_layer_tkeep(m_layer_tkeep),
    .m_layer_tuser(m_layer_tuser),
    .m_layer_tlast(m_layer_tlast),
    .m_layer_tvalid(m_layer_tvalid),
    .m_layer_tready(m_layer_tready),
    .det_quiet(det_quiet),
    .det_fac_rd_en(det_fac_rd_en),
    .sch_pf_valid(sch_pf_valid),
    .cmb_re_valid(cmb_re_valid),
    .cmb_re_part(cmb_re_part),
    .cmb_re_tag(cmb_re_tag),
    .live_push(live_push),
    .backlog_push(backlog_push),
    .push_data(push_data),
    .live_count(live_count),
    .backlog_count(backlog_count),
    .select_backlog(select_backlog),
    .open_q(open_q)
);
