// Layer mask checker

module esm_mask_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic pair_valid,
    input logic slot_usable,
    input logic [15:0] factor_mask,
    input logic [15:0] entry_mask,
    input logic [31:0] tag
);

  int compared;

  // Count the data REs that were compared, for the end-of-test report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) compared <= 0;
    else if (pair_valid && slot_usable && !reg_dp_clear) compared <= compared + 1;
  end

  // A data RE with a factor carries the factor's mask in its own descriptor bank too, because
  // the commit checks refuse a slot without an occasion whose table differs
  a_mask_matches_factor :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      pair_valid && slot_usable |-> entry_mask == factor_mask)
  else
    $error(
        "data RE tag %h: PRB table mask %h of its descriptor bank differs from factor mask %h",
        tag,
        entry_mask,
        factor_mask
    );

  final $display("esm_mask_chk: %0d data REs compared with their factor mask", compared);

endmodule

bind esm_top esm_mask_chk u_esm_mask_chk (
    .clk(clk),
    .rst_n(rst_sync_n),
    .reg_dp_clear(reg_dp_clear),
    .pair_valid(u_det.u_solve.u_align.pair_valid),
    .slot_usable(u_det.u_solve.u_align.slot_usable),
    .factor_mask(u_det.u_solve.u_align.lookup_mask),
    .entry_mask(cmb_gram_mask),
    .tag(cmb_re_tag)
);
