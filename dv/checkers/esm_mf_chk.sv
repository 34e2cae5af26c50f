// Matched filter checker

module esm_mf_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic dmp_data_valid,
    input logic che_h_valid,
    input logic [2:0] che_h_idx,
    input logic mf_h_rd_en,
    input logic che_hrd_valid,
    input logic [2:0] che_hrd_idx,
    input logic re_pending,
    input logic gram_busy,
    input logic link_valid,
    input logic [4:0] gram_part
);

  // Data REs come at most every second cycle
  a_data_rate :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      dmp_data_valid |=> !dmp_data_valid);

  // The multipliers are never claimed by an RE and the Gram in one cycle
  a_one_claim :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear) !(re_pending && gram_busy));

  // Gram words arrive in order
  a_h_word_order :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      che_h_valid && che_h_idx != 3'd7 |=> che_h_valid && che_h_idx == $past(che_h_idx) + 3'd1);

  // One H RAM read at a time, eight words each
  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      mf_h_rd_en |=> !mf_h_rd_en [* 7]);

  a_read_words :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      che_hrd_valid && che_hrd_idx != 3'd7 |=> che_hrd_valid && che_hrd_idx == $past(che_hrd_idx) + 3'd1);

  // Every RE gives two link words
  a_re_two_parts :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      dmp_data_valid |-> ##8 link_valid ##1 link_valid);

  // The Gram row and column tables are read only at parts 0 to 16
  a_gram_part_range :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      gram_busy |-> gram_part < 5'd17);

endmodule

bind esm_mf esm_mf_chk u_esm_mf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .dmp_data_valid(dmp_data_valid),
    .che_h_valid(che_h_valid),
    .che_h_idx(che_h_idx),
    .mf_h_rd_en(mf_h_rd_en),
    .che_hrd_valid(che_hrd_valid),
    .che_hrd_idx(che_hrd_idx),
    .re_pending(re_valid_s1),
    .gram_busy(gram_busy_q),
    .link_valid(mf_link[424]),
    .gram_part(gram_part_q)
);
