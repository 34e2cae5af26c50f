// SINR factor read order proof harness

module sinr_order_formal (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic reg_flush_req,
    input logic ldl_ready_start,
    input logic ldl_ready_bank,
    input logic [9:0] ldl_ready_count,
    input logic ldl_sinr_rd_ready,
    input logic ldl_sinr_valid,
    input logic [3:0] ldl_sinr_idx,
    input logic [511:0] ldl_sinr_word,
    input logic m_sinr_tready
);

  localparam logic [3:0] LAST_WORD = 4'd13;

  logic sinr_fac_rd_valid;
  logic sinr_fac_rd_bank;
  logic [8:0] sinr_fac_rd_prb;
  logic [3:0] sinr_fac_rd_idx;
  logic [255:0] m_sinr_tdata;
  logic [31:0] m_sinr_tkeep;
  logic [36:0] m_sinr_tuser;
  logic m_sinr_tlast;
  logic m_sinr_tvalid;
  logic sinr_quiet;
  logic evt_sinr_drop;
  logic [1:0] sinr_hbank_busy;

  esm_sinr #(
      .ENGINES (3),
      .ENGINE_W(2)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .reg_flush_req(reg_flush_req),
      .ldl_ready_start(ldl_ready_start),
      .ldl_ready_bank(ldl_ready_bank),
      .ldl_ready_count(ldl_ready_count),
      .sinr_fac_rd_valid(sinr_fac_rd_valid),
      .sinr_fac_rd_bank(sinr_fac_rd_bank),
      .sinr_fac_rd_prb(sinr_fac_rd_prb),
      .sinr_fac_rd_idx(sinr_fac_rd_idx),
      .ldl_sinr_rd_ready(ldl_sinr_rd_ready),
      .ldl_sinr_valid(ldl_sinr_valid),
      .ldl_sinr_idx(ldl_sinr_idx),
      .ldl_sinr_word(ldl_sinr_word),
      .m_sinr_tdata(m_sinr_tdata),
      .m_sinr_tkeep(m_sinr_tkeep),
      .m_sinr_tuser(m_sinr_tuser),
      .m_sinr_tlast(m_sinr_tlast),
      .m_sinr_tvalid(m_sinr_tvalid),
      .m_sinr_tready(m_sinr_tready),
      .sinr_quiet(sinr_quiet),
      .evt_sinr_drop(evt_sinr_drop),
      .sinr_hbank_busy(sinr_hbank_busy)
  );

  // Start in reset, then keep the hard reset released
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb begin
    if (first_q) assume (!rst_n);
    else assume (rst_n);
  end

  // The request of the cycle before, and whether it was granted
  logic prev_idx_valid_q;
  logic prev_grant_q;
  logic prev_start_q;
  logic [3:0] prev_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_idx_valid_q <= 1'b0;
      prev_grant_q <= 1'b0;
      prev_start_q <= 1'b0;
      prev_idx_q <= 4'd0;
    end else begin
      prev_idx_valid_q <= !reg_dp_clear;
      prev_grant_q <= sinr_fac_rd_valid && ldl_sinr_rd_ready;
      prev_start_q <= ldl_ready_start;
      prev_idx_q <= sinr_fac_rd_idx;
    end
  end

  // Next word after the request of the cycle before: the following one
  // after a grant, word 0 after word 13, else the same one
  wire [3:0] next_idx = !prev_grant_q ? prev_idx_q : (prev_idx_q == LAST_WORD) ? 4'd0 : prev_idx_q + 4'd1;
  wire order_kept = sinr_fac_rd_idx == next_idx || (prev_start_q && sinr_fac_rd_idx == 4'd0);
  wire order_checked = rst_n && !reg_dp_clear && prev_idx_valid_q && sinr_fac_rd_valid;

  // A request asks for the word that the factor RAM expects
  assert_order :
  assert property (@(posedge clk) !order_checked || order_kept);

  // Reach a checked request of word 13 after a grant, a held request, and the
  // grant of a PRB's last word
  cover_last :
  cover property (@(posedge clk) order_checked && prev_grant_q && sinr_fac_rd_idx == LAST_WORD);

  cover_held :
  cover property (@(posedge clk) order_checked && !prev_grant_q && sinr_fac_rd_idx != 4'd0);

  cover_wrap :
  cover property (@(posedge clk) rst_n && prev_grant_q && prev_idx_q == LAST_WORD);

endmodule
