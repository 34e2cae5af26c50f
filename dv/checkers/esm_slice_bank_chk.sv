// Slice descriptor bank checker

module esm_slice_bank_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic dmp_pilot_valid,
    input logic [31:0] dmp_pilot_tag,
    input logic che_h_valid,
    input logic [31:0] che_h_tag,
    input logic [7:0] re_0,
    input logic [7:0] re_1,
    input logic [7:0] pilot_0,
    input logic [7:0] pilot_1
);

  `include "esm_tag.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reg_dp_clear);

  // The RE span covers the demapper and the pilot span the estimator, so the outputs alone never
  // open a bank
  a_pilot_in_span :
  assert property (dmp_pilot_valid |-> (dmp_pilot_tag[TAG_DBANK_BIT] ? re_1 : re_0) != 0);

  a_h_in_span :
  assert property (che_h_valid |-> (che_h_tag[TAG_DBANK_BIT] ? pilot_1 : pilot_0) != 0);

endmodule

bind esm_slice_bank esm_slice_bank_chk u_esm_slice_bank_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .dmp_pilot_valid(dmp_pilot_valid),
    .dmp_pilot_tag(dmp_pilot_tag),
    .che_h_valid(che_h_valid),
    .che_h_tag(che_h_tag),
    .re_0(re_q[0]),
    .re_1(re_q[1]),
    .pilot_0(pilot_q[0]),
    .pilot_1(pilot_q[1])
);
