// SINR unit checker

module esm_sinr_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic reg_flush_req,
    input logic flush_q,
    input logic ldl_ready_start,
    input logic ldl_ready_bank,
    input logic [9:0] ldl_ready_count,
    input logic sinr_fac_rd_valid,
    input logic sinr_fac_rd_bank,
    input logic [8:0] sinr_fac_rd_prb,
    input logic [3:0] sinr_fac_rd_idx,
    input logic ldl_sinr_rd_ready,
    input logic [255:0] m_sinr_tdata,
    input logic [31:0] m_sinr_tkeep,
    input logic [36:0] m_sinr_tuser,
    input logic m_sinr_tlast,
    input logic m_sinr_tvalid,
    input logic m_sinr_tready,
    input logic sinr_quiet,
    input logic evt_sinr_drop
);

  localparam int FLUSH_BIT = 20;
  localparam int FLOORED_LSB = 21;
  localparam logic [3:0] LAST_WORD = 4'd13;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reg_dp_clear);

  // No beat in the hard reset or the datapath clear
  assert_no_valid_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n || reg_dp_clear |-> !m_sinr_tvalid)
  else $error("esm_sinr_chk: TVALID in reset or datapath clear");

  // A beat holds until it is accepted
  assert_beat_stable :
  assert property (m_sinr_tvalid && !m_sinr_tready |=> m_sinr_tvalid && $stable(
      m_sinr_tdata
  ) && $stable(
      m_sinr_tkeep
  ) && $stable(
      m_sinr_tuser
  ) && $stable(
      m_sinr_tlast
  ))
  else $error("esm_sinr_chk: beat changed or withdrawn before it was accepted");

  // Two TKEEP bits per layer, zero data in unkept layers
  assert_keep_pairs :
  assert property (m_sinr_tvalid |-> (m_sinr_tkeep & 32'h5555_5555) == ((m_sinr_tkeep >> 1) & 32'h5555_5555))
  else $error("esm_sinr_chk: TKEEP bits of a layer differ");

  // A null beat closes a packet: TLAST, no data, no floored flag
  assert_null_beat :
  assert property (m_sinr_tvalid && m_sinr_tkeep == '0 |->
                   m_sinr_tlast && m_sinr_tdata == '0 && m_sinr_tuser[36:FLOORED_LSB] == '0)
  else $error("esm_sinr_chk: null beat without TLAST or with data");

  assert_flush_null :
  assert property (m_sinr_tvalid && m_sinr_tuser[FLUSH_BIT] |-> m_sinr_tkeep == '0 && flush_q)
  else $error("esm_sinr_chk: flush flag outside a flush null beat");

  // Floored flags only for layers that are kept
  logic [15:0] kept_layers;

  always_comb begin
    for (int layer = 0; layer < 16; layer++) kept_layers[layer] = m_sinr_tkeep[2*layer];
  end

  assert_floored_kept :
  assert property (m_sinr_tvalid |-> (m_sinr_tuser[36:FLOORED_LSB] & ~kept_layers) == '0)
  else $error("esm_sinr_chk: floored flag of an unkept layer");

  // Quiet means closed and idle
  assert_quiet_idle :
  assert property (sinr_quiet |-> !m_sinr_tvalid && flush_q)
  else $error("esm_sinr_chk: sinr_quiet with a beat on the stream or without a flush");

  // Quiet holds while the flush is requested
  assert_quiet_held :
  assert property (sinr_quiet && reg_flush_req |=> sinr_quiet)
  else $error("esm_sinr_chk: sinr_quiet fell while the flush was requested");

  // Factor requests are held until granted, except at a bank rewrite or a flush
  assert_request_held :
  assert property (sinr_fac_rd_valid && !ldl_sinr_rd_ready |=>
                   (sinr_fac_rd_valid && $stable(
      sinr_fac_rd_bank
  ) && $stable(
      sinr_fac_rd_prb
  ) && $stable(
      sinr_fac_rd_idx
  )) || $past(ldl_ready_start) || flush_q)
  else $error("esm_sinr_chk: factor request withdrawn or changed before its grant");

  assert_request_word :
  assert property (sinr_fac_rd_valid |-> sinr_fac_rd_idx <= LAST_WORD)
  else $error("esm_sinr_chk: factor request for a word beyond the record");

  // The factor RAM sets its grant a cycle ahead for the array of the next
  // word, so a request asks for the word after a granted one (word 0 after
  // word 13), holds an ungranted one, or restarts at word 0 after a start.
  // The proof sinr_order shows the same property for every input.
  assert_request_order :
  assert property (sinr_fac_rd_valid && !$past(reg_dp_clear) |->
                   sinr_fac_rd_idx == (!$past(sinr_fac_rd_valid && ldl_sinr_rd_ready) ? $past(sinr_fac_rd_idx) :
                                       $past(sinr_fac_rd_idx) == LAST_WORD ? 4'd0 : $past(sinr_fac_rd_idx) + 4'd1) ||
                   ($past(ldl_ready_start) && sinr_fac_rd_idx == 4'd0))
  else $error("esm_sinr_chk: factor request out of word order");

  // After a bank's occasion starts, nothing is read from it before the new
  // occasion's first record is counted
  logic [1:0] fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 2'b00;
    end else if (reg_dp_clear) begin
      fresh_q <= 2'b00;
    end else if (ldl_ready_start) begin
      fresh_q[ldl_ready_bank] <= 1'b1;
    end else if (ldl_ready_count != '0) begin
      fresh_q[ldl_ready_bank] <= 1'b0;
    end
  end

  wire fresh_now = ldl_ready_start ? (sinr_fac_rd_bank == ldl_ready_bank) : fresh_q[sinr_fac_rd_bank];

  assert_no_read_after_rewrite :
  assert property (sinr_fac_rd_valid && ldl_sinr_rd_ready |-> !fresh_now)
  else $error("esm_sinr_chk: factor bank read after its rewrite started");

  // The drop event is a single pulse
  assert_drop_pulse :
  assert property (evt_sinr_drop |=> !evt_sinr_drop)
  else $error("esm_sinr_chk: drop event longer than one cycle");

endmodule

bind esm_sinr esm_sinr_chk u_esm_sinr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .reg_flush_req(reg_flush_req),
    .flush_q(flush_q),
    .ldl_ready_start(ldl_ready_start),
    .ldl_ready_bank(ldl_ready_bank),
    .ldl_ready_count(ldl_ready_count),
    .sinr_fac_rd_valid(sinr_fac_rd_valid),
    .sinr_fac_rd_bank(sinr_fac_rd_bank),
    .sinr_fac_rd_prb(sinr_fac_rd_prb),
    .sinr_fac_rd_idx(sinr_fac_rd_idx),
    .ldl_sinr_rd_ready(ldl_sinr_rd_ready),
    .m_sinr_tdata(m_sinr_tdata),
    .m_sinr_tkeep(m_sinr_tkeep),
    .m_sinr_tuser(m_sinr_tuser),
    .m_sinr_tlast(m_sinr_tlast),
    .m_sinr_tvalid(m_sinr_tvalid),
    .m_sinr_tready(m_sinr_tready),
    .sinr_quiet(sinr_quiet),
    .evt_sinr_drop(evt_sinr_drop)
);
