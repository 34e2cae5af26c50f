// Detection input pairing checker

module esm_det_align_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic take_pf,
    input logic pf_empty,
    input logic pf_pop
);

  // The prefetch queue pops a cycle after its head is taken, so the head must not be taken again
  // in that cycle
  a_pop_before_take :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear) pf_pop |-> !take_pf);

  a_pop_follows_take :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      pf_pop |-> $past(take_pf && !pf_empty));

endmodule

bind esm_det_align esm_det_align_chk u_esm_det_align_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .take_pf(take_pf),
    .pf_empty(pf_empty),
    .pf_pop(pf_pop)
);
