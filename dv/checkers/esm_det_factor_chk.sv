// Detection factor prefetch checker

module esm_det_factor_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic pf_accept,
    input logic pf_full,
    input logic pf_pop,
    input logic pf_empty
);

  // The prefetch queue keeps every prefetch, also while a taken head waits for its pop
  a_prefetch_kept :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear) pf_accept |-> !pf_full);

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear) pf_pop |-> !pf_empty);

endmodule

bind esm_det_factor esm_det_factor_chk u_esm_det_factor_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .pf_accept(pf_accept),
    .pf_full(pf_full),
    .pf_pop(pf_pop),
    .pf_empty(pf_empty)
);
