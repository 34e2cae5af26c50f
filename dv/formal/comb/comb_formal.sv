// Combining network tag order proof harness

module comb_formal (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic [4*466-1:0] mf_link_all,
    input logic sch_cmb_valid,
    input logic [31:0] sch_cmb_tag,
    input logic [4:0] sch_cmb_part,
    input logic [15:0] sch_cmb_mask
);

  localparam int SLICES = 4;
  localparam int LAT = 10;
  localparam int LINK_W = 466;

  logic cmb_re_valid;
  logic [4:0] cmb_re_part;
  logic [31:0] cmb_re_tag;
  logic [447:0] cmb_re_lanes;
  logic [7:0] cmb_re_exp;
  logic cmb_re_incomplete;
  logic cmb_gram_valid;
  logic [4:0] cmb_gram_part;
  logic [31:0] cmb_gram_tag;
  logic [447:0] cmb_gram_lanes;
  logic [7:0] cmb_gram_exp;
  logic cmb_gram_incomplete;
  logic [15:0] cmb_gram_mask;
  logic [23:0] cmb_noise_mant;
  logic [7:0] cmb_noise_exp;
  logic [6:0] cmb_noise_cnt;
  logic evt_tag_err;
  logic evt_incomplete;

  esm_comb #(
      .SLICE_COUNT(SLICES)
  ) u_dut (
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
      .cmb_re_incomplete(cmb_re_incomplete),
      .cmb_gram_valid(cmb_gram_valid),
      .cmb_gram_part(cmb_gram_part),
      .cmb_gram_tag(cmb_gram_tag),
      .cmb_gram_lanes(cmb_gram_lanes),
      .cmb_gram_exp(cmb_gram_exp),
      .cmb_gram_incomplete(cmb_gram_incomplete),
      .cmb_gram_mask(cmb_gram_mask),
      .cmb_noise_mant(cmb_noise_mant),
      .cmb_noise_exp(cmb_noise_exp),
      .cmb_noise_cnt(cmb_noise_cnt),
      .evt_tag_err(evt_tag_err),
      .evt_incomplete(evt_incomplete)
  );

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // Recompute the slice check and the largest contributing exponent
  logic disagree;
  logic signed [7:0] max_exp;
  always_comb begin
    disagree = 1'b0;
    max_exp = -8'sd128;
    for (int s = 0; s < SLICES; s++) begin
      if (sch_cmb_valid) begin
        if (!mf_link_all[s*LINK_W+424] || mf_link_all[s*LINK_W+392+:32] != sch_cmb_tag
            || mf_link_all[s*LINK_W+461+:5] != sch_cmb_part) begin
          disagree = 1'b1;
        end else if ($signed(mf_link_all[s*LINK_W+384+:8]) > max_exp) begin
          max_exp = $signed(mf_link_all[s*LINK_W+384+:8]);
        end
      end else if (mf_link_all[s*LINK_W+424]) begin
        disagree = 1'b1;
      end
    end
  end

  wire [2:0] kind = sch_cmb_tag[19:17];
  wire expect_re = sch_cmb_valid && (kind == 3'd0 || kind == 3'd1);
  wire expect_gram = sch_cmb_valid && (kind == 3'd5);

  // Keep the expectation history
  logic [LAT-1:0] hist_re;
  logic [LAT-1:0] hist_gram;
  logic [LAT-1:0] hist_disagree;
  logic [31:0] hist_tag[LAT];
  logic [4:0] hist_part[LAT];
  logic [15:0] hist_mask[LAT];
  logic [7:0] hist_exp[LAT];
  logic [4:0] clean_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clean_q <= '0;
    else if (reg_dp_clear) clean_q <= '0;
    else if (clean_q < 5'd20) clean_q <= clean_q + 5'd1;
  end

  always_ff @(posedge clk) begin
    hist_re <= {hist_re[LAT-2:0], expect_re};
    hist_gram <= {hist_gram[LAT-2:0], expect_gram};
    hist_disagree <= {hist_disagree[LAT-2:0], disagree};
    hist_tag[0] <= sch_cmb_tag;
    hist_part[0] <= sch_cmb_part;
    hist_mask[0] <= sch_cmb_mask;
    hist_exp[0] <= max_exp;
    for (int i = 1; i < LAT; i++) begin
      hist_tag[i] <= hist_tag[i-1];
      hist_part[i] <= hist_part[i-1];
      hist_mask[i] <= hist_mask[i-1];
      hist_exp[i] <= hist_exp[i-1];
    end
  end

  wire settled = rst_n && !first_q && clean_q >= 5'd10;

  // Each expected word leaves once, LAT cycles later, with its own tag
  always_comb begin
    if (settled) begin
      assert (cmb_re_valid == hist_re[LAT-1]);
      assert (cmb_gram_valid == hist_gram[LAT-1]);
      assert (evt_tag_err == hist_disagree[LAT-1]);
      if (cmb_re_valid)
        assert (cmb_re_tag == hist_tag[LAT-1] && cmb_re_part == hist_part[LAT-1]
                && cmb_re_exp == hist_exp[LAT-1]);
      if (cmb_gram_valid)
        assert (cmb_gram_tag == hist_tag[LAT-1] && cmb_gram_part == hist_part[LAT-1]
                && cmb_gram_mask == hist_mask[LAT-1] && cmb_gram_exp == hist_exp[LAT-1]);
    end
    if (rst_n && !first_q && !settled) begin
      assert (!cmb_re_valid && !cmb_gram_valid && !evt_tag_err);
    end
  end

endmodule
