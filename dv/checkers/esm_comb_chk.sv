// Combining network checker

module esm_comb_chk #(
    parameter int SLICE_COUNT = 16
) (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic [SLICE_COUNT*466-1:0] mf_link_all,
    input logic sch_cmb_valid,
    input logic [31:0] sch_cmb_tag,
    input logic [4:0] sch_cmb_part,
    input logic [15:0] sch_cmb_mask,
    input logic cmb_re_valid,
    input logic [4:0] cmb_re_part,
    input logic [31:0] cmb_re_tag,
    input logic [447:0] cmb_re_lanes,
    input logic signed [7:0] cmb_re_exp,
    input logic cmb_gram_valid,
    input logic [4:0] cmb_gram_part,
    input logic [31:0] cmb_gram_tag,
    input logic [447:0] cmb_gram_lanes,
    input logic signed [7:0] cmb_gram_exp,
    input logic [15:0] cmb_gram_mask,
    input logic evt_tag_err
);

  localparam int LAT = 10;
  localparam int LINK_W = 466;
  localparam int TAG_LSB = 392;
  localparam int VALID_BIT = 424;
  localparam int PART_LSB = 461;
  localparam int EXP_LSB = 384;

  // Count cycles since the last reset or clear
  logic [4:0] clean_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clean_q <= '0;
    else if (reg_dp_clear) clean_q <= '0;
    else if (clean_q < 5'd20) clean_q <= clean_q + 5'd1;
  end

  // Recompute the slice check and the largest contributing exponent
  logic disagree;
  logic any_contrib;
  logic signed [7:0] max_exp;
  always_comb begin
    disagree = 1'b0;
    any_contrib = 1'b0;
    max_exp = -8'sd128;
    for (int s = 0; s < SLICE_COUNT; s++) begin
      if (sch_cmb_valid) begin
        if (!mf_link_all[s*LINK_W+VALID_BIT]
            || mf_link_all[s*LINK_W+TAG_LSB+:32] != sch_cmb_tag
            || mf_link_all[s*LINK_W+PART_LSB+:5] != sch_cmb_part) begin
          disagree = 1'b1;
        end else begin
          any_contrib = 1'b1;
          if ($signed(mf_link_all[s*LINK_W+EXP_LSB+:8]) > max_exp)
            max_exp = $signed(mf_link_all[s*LINK_W+EXP_LSB+:8]);
        end
      end else if (mf_link_all[s*LINK_W+VALID_BIT]) begin
        disagree = 1'b1;
      end
    end
  end

  wire [2:0] kind = sch_cmb_tag[19:17];
  wire expect_re = sch_cmb_valid && (kind == 3'd0 || kind == 3'd1);
  wire expect_gram = sch_cmb_valid && (kind == 3'd5);
  wire settled = clean_q >= 5'(LAT);

  // Every expected word leaves exactly LAT cycles later, in order
  a_re_valid :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> cmb_re_valid == $past(
      expect_re, LAT
  ));

  a_gram_valid :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> cmb_gram_valid == $past(
      expect_gram, LAT
  ));

  a_re_tag :
  assert property (@(posedge clk) disable iff (!rst_n) settled && cmb_re_valid |->
      cmb_re_tag == $past(sch_cmb_tag, LAT) && cmb_re_part == $past(sch_cmb_part, LAT));

  a_gram_tag :
  assert property (@(posedge clk) disable iff (!rst_n) settled && cmb_gram_valid |->
      cmb_gram_tag == $past(sch_cmb_tag, LAT) && cmb_gram_part == $past(sch_cmb_part, LAT)
      && cmb_gram_mask == $past(sch_cmb_mask, LAT));

  a_quiet_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !settled |-> !cmb_re_valid
      && !cmb_gram_valid && !evt_tag_err);

  a_tag_err :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> evt_tag_err == $past(
      disagree, LAT
  ));

  // The tree keeps the largest contributing exponent and adds nothing to an empty word
  a_re_exp :
  assert property (@(posedge clk) disable iff (!rst_n) settled && cmb_re_valid |->
      cmb_re_exp == $past(max_exp, LAT));

  a_gram_exp :
  assert property (@(posedge clk) disable iff (!rst_n) settled && cmb_gram_valid |->
      cmb_gram_exp == $past(max_exp, LAT));

  a_re_empty :
  assert property (@(posedge clk) disable iff (!rst_n) settled && cmb_re_valid
      && !$past(any_contrib, LAT) |-> cmb_re_lanes == '0);

  a_gram_empty :
  assert property (@(posedge clk) disable iff (!rst_n) settled && cmb_gram_valid
      && !$past(any_contrib, LAT) |-> cmb_gram_lanes == '0);

  a_one_output :
  assert property (@(posedge clk) disable iff (!rst_n) !(cmb_re_valid && cmb_gram_valid));

endmodule

bind esm_comb esm_comb_chk #(
    .SLICE_COUNT(SLICE_COUNT)
) u_esm_comb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .mf_link_all(mf_link_all),
    .sch_cmb_valid(sch_cmb_valid),
    .sch_cmb_tag(sch_cmb_tag),
    .sch_cmb_part(sch_cmb_part),
    .sch_cmb_mask(sch_cmb_mask),
    .cmb_re_valid(cmb_re_valid),
    .cmb_re_part(cmb_re_part),
    .cmb_re_tag(cmb_re_tag),
    .cmb_re_lanes(cmb_re_lanes),
    .cmb_re_exp(cmb_re_exp),
    .cmb_gram_valid(cmb_gram_valid),
    .cmb_gram_part(cmb_gram_part),
    .cmb_gram_tag(cmb_gram_tag),
    .cmb_gram_lanes(cmb_gram_lanes),
    .cmb_gram_exp(cmb_gram_exp),
    .cmb_gram_mask(cmb_gram_mask),
    .evt_tag_err(evt_tag_err)
);
