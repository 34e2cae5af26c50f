// Combining network

module esm_comb #(
    parameter integer SLICE_COUNT = 16
) (
    clk,
    rst_n,
    reg_dp_clear,
    mf_link_all,
    sch_cmb_valid,
    sch_cmb_tag,
    sch_cmb_part,
    sch_cmb_mask,
    cmb_re_valid,
    cmb_re_part,
    cmb_re_tag,
    cmb_re_lanes,
    cmb_re_exp,
    cmb_re_incomplete,
    cmb_gram_valid,
    cmb_gram_part,
    cmb_gram_tag,
    cmb_gram_lanes,
    cmb_gram_exp,
    cmb_gram_incomplete,
    cmb_gram_mask,
    cmb_noise_mant,
    cmb_noise_exp,
    cmb_noise_cnt,
    evt_tag_err,
    evt_incomplete
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LEAVES = 16;
  localparam integer LEVELS = 4;
  localparam integer LANE_COMPONENTS = 2 * LINK_LANES;
  localparam integer SYMBOL_ID_W = SLOT_W + SYM_W;
  localparam integer CTRL_STAGES = 10;

  input clk;
  input rst_n;
  input reg_dp_clear;
  input [SLICE_COUNT*LINK_W-1:0] mf_link_all;
  input sch_cmb_valid;
  input [TAG_W-1:0] sch_cmb_tag;
  input [LINK_PART_W-1:0] sch_cmb_part;
  input [NUM_LAYERS-1:0] sch_cmb_mask;
  output cmb_re_valid;
  output [LINK_PART_W-1:0] cmb_re_part;
  output [TAG_W-1:0] cmb_re_tag;
  output [CMB_LANES_W-1:0] cmb_re_lanes;
  output [EXP_W-1:0] cmb_re_exp;
  output cmb_re_incomplete;
  output cmb_gram_valid;
  output [LINK_PART_W-1:0] cmb_gram_part;
  output [TAG_W-1:0] cmb_gram_tag;
  output [CMB_LANES_W-1:0] cmb_gram_lanes;
  output [EXP_W-1:0] cmb_gram_exp;
  output cmb_gram_incomplete;
  output [NUM_LAYERS-1:0] cmb_gram_mask;
  output [MANT_W-1:0] cmb_noise_mant;
  output [EXP_W-1:0] cmb_noise_exp;
  output [ANT_CNT_W-1:0] cmb_noise_cnt;
  output evt_tag_err;
  output evt_incomplete;

  // Input registers
  reg [SLICE_COUNT*LINK_W-1:0] link_s1;
  reg expect_valid_s1;
  reg accept_s1;
  reg [TAG_W-1:0] expect_tag_s1;
  reg [LINK_PART_W-1:0] expect_part_s1;
  reg [NUM_LAYERS-1:0] expect_mask_s1;

  // Leaves after the slice check
  reg [LEAVES*LANES_W-1:0] leaf_lanes_s2;
  wire [LEAVES*EXP_W-1:0] leaf_exp_s1;
  reg [LEAVES*MANT_W-1:0] leaf_noise_mant_s2;
  wire [LEAVES*EXP_W-1:0] leaf_noise_exp_s1;
  reg [LEAVES*NOISE_CNT_W-1:0] leaf_noise_cnt_s2;

  // Control pipeline, index = stage
  reg valid_q[2:CTRL_STAGES];
  reg [TAG_W-1:0] tag_q[2:CTRL_STAGES];
  reg [LINK_PART_W-1:0] part_q[2:CTRL_STAGES];
  reg [NUM_LAYERS-1:0] mask_q[2:CTRL_STAGES];
  reg tag_err_q[2:CTRL_STAGES];
  reg not_ok_q[2:CTRL_STAGES];

  reg live_seen_q;
  reg [SYMBOL_ID_W-1:0] live_symbol_q;
  reg backlog_seen_q;
  reg [SYMBOL_ID_W-1:0] backlog_symbol_q;
  reg evt_incomplete_s10;
  reg [EXP_W-1:0] exp_s10;
  reg [EXP_W-1:0] noise_exp_s10;

  wire [SLICE_COUNT-1:0] slice_match;
  wire [SLICE_COUNT-1:0] slice_valid;
  wire [SLICE_COUNT-1:0] slice_ok;

  // Register the link and the expectation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_s1 <= 1'b0;
      accept_s1 <= 1'b0;
    end else if (reg_dp_clear) begin
      expect_valid_s1 <= 1'b0;
      accept_s1 <= 1'b0;
    end else begin
      expect_valid_s1 <= sch_cmb_valid;
      accept_s1 <= 1'b1;
    end
  end

  always @(posedge clk) begin
    link_s1 <= mf_link_all;
    expect_tag_s1 <= sch_cmb_tag;
    expect_part_s1 <= sch_cmb_part;
    expect_mask_s1 <= sch_cmb_mask;
  end

  // Check every slice and build its leaf
  genvar s;
  generate
    for (s = 0; s < LEAVES; s = s + 1) begin : g_leaf
      if (s < SLICE_COUNT) begin : g_slice
        wire [LINK_W-1:0] link = link_s1[s*LINK_W+:LINK_W];
        wire contributes;
        assign slice_valid[s] = link[LINK_VALID_BIT];
        assign slice_ok[s] = link[LINK_OK_BIT];
        assign slice_match[s] = link[LINK_VALID_BIT]
            && (link[LINK_TAG_LSB+:TAG_W] == expect_tag_s1)
            && (link[LINK_PART_LSB+:LINK_PART_W] == expect_part_s1);
        assign contributes = expect_valid_s1 && slice_match[s];

        // Give the exponents to the tree one cycle ahead of the mantissas
        assign leaf_exp_s1[s*EXP_W+:EXP_W] = contributes ? link[LINK_EXP_LSB+:EXP_W] : EXP_EMPTY;
        assign leaf_noise_exp_s1[s*EXP_W+:EXP_W] =
            contributes ? link[LINK_NOISE_EXP_LSB+:EXP_W] : EXP_EMPTY;

        always @(posedge clk) begin
          if (contributes) begin
            leaf_lanes_s2[s*LANES_W+:LANES_W] <= link[LINK_DATA_LSB+:LANES_W];
            leaf_noise_mant_s2[s*MANT_W+:MANT_W] <= link[LINK_NOISE_MANT_LSB+:MANT_W];
            leaf_noise_cnt_s2[s*NOISE_CNT_W+:NOISE_CNT_W] <= link[LINK_NOISE_CNT_LSB+:NOISE_CNT_W];
          end else begin
            leaf_lanes_s2[s*LANES_W+:LANES_W] <= {LANES_W{1'b0}};
            leaf_noise_mant_s2[s*MANT_W+:MANT_W] <= {MANT_W{1'b0}};
            leaf_noise_cnt_s2[s*NOISE_CNT_W+:NOISE_CNT_W] <= {NOISE_CNT_W{1'b0}};
          end
        end
      end else begin : g_absent
        assign leaf_exp_s1[s*EXP_W+:EXP_W] = EXP_EMPTY;
        assign leaf_noise_exp_s1[s*EXP_W+:EXP_W] = EXP_EMPTY;
        always @(posedge clk) begin
          leaf_lanes_s2[s*LANES_W+:LANES_W] <= {LANES_W{1'b0}};
          leaf_noise_mant_s2[s*MANT_W+:MANT_W] <= {MANT_W{1'b0}};
          leaf_noise_cnt_s2[s*NOISE_CNT_W+:NOISE_CNT_W] <= {NOISE_CNT_W{1'b0}};
        end
      end
    end
  endgenerate

  // Move the expectation and flags along
  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 2; stage <= CTRL_STAGES; stage = stage + 1) begin
        valid_q[stage]   <= 1'b0;
        tag_err_q[stage] <= 1'b0;
      end
    end else if (reg_dp_clear) begin
      for (stage = 2; stage <= CTRL_STAGES; stage = stage + 1) begin
        valid_q[stage]   <= 1'b0;
        tag_err_q[stage] <= 1'b0;
      end
    end else begin
      valid_q[2]   <= expect_valid_s1;
      tag_err_q[2] <= expect_valid_s1 ? !(&slice_match) : (accept_s1 && (|slice_valid));
      for (stage = 3; stage <= CTRL_STAGES; stage = stage + 1) begin
        valid_q[stage]   <= valid_q[stage-1];
        tag_err_q[stage] <= tag_err_q[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    tag_q[2] <= expect_tag_s1;
    part_q[2] <= expect_part_s1;
    mask_q[2] <= expect_mask_s1;
    not_ok_q[2] <= |(slice_match & ~slice_ok);
    for (stage = 3; stage <= CTRL_STAGES; stage = stage + 1) begin
      tag_q[stage] <= tag_q[stage-1];
      part_q[stage] <= part_q[stage-1];
      mask_q[stage] <= mask_q[stage-1];
      not_ok_q[stage] <= not_ok_q[stage-1];
    end
  end

  // Reduce in four levels of two-stage nodes, the lanes one bit wider per level
  genvar level;
  genvar node;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer NODES = LEAVES >> level;
      localparam integer WORD_W = LANE_COMPONENTS * (MANT_W + level);
      localparam integer CHILD_W = LANE_COMPONENTS * (MANT_W + level - 1);
      wire [NODES*WORD_W-1:0] lanes;
      wire [NODES*EXP_W-1:0] exps;
      wire [NODES*MANT_W-1:0] noise_mant;
      wire [NODES*EXP_W-1:0] noise_exp;
      wire [NODES*ANT_CNT_W-1:0] noise_cnt;
      if (level == 0) begin : g_leaves
        assign lanes = leaf_lanes_s2;
        assign exps = leaf_exp_s1;
        assign noise_mant = leaf_noise_mant_s2;
        assign noise_exp = leaf_noise_exp_s1;
        for (node = 0; node < NODES; node = node + 1) begin : g_count
          assign noise_cnt[node*ANT_CNT_W+:ANT_CNT_W] = {
            {(ANT_CNT_W - NOISE_CNT_W) {1'b0}}, leaf_noise_cnt_s2[node*NOISE_CNT_W+:NOISE_CNT_W]
          };
        end
      end else begin : g_nodes
        for (node = 0; node < NODES; node = node + 1) begin : g_node
          reg [ANT_CNT_W-1:0] cnt_a_s1;
          reg [ANT_CNT_W-1:0] cnt_b_s1;
          reg [ANT_CNT_W-1:0] cnt_s2;

          esm_comb_node #(
              .COMPONENTS(LANE_COMPONENTS),
              .MANT_WIDTH(MANT_W + level - 1),
              .IS_SIGNED (1),
              .WIDEN     (1),
              .EXP_W     (EXP_W)
          ) u_lanes (
              .clk(clk),
              .rst_n(rst_n),
              .a_mant(g_level[level-1].lanes[(2*node)*CHILD_W+:CHILD_W]),
              .a_exp(g_level[level-1].exps[(2*node)*EXP_W+:EXP_W]),
              .b_mant(g_level[level-1].lanes[(2*node+1)*CHILD_W+:CHILD_W]),
              .b_exp(g_level[level-1].exps[(2*node+1)*EXP_W+:EXP_W]),
              .sum_mant(lanes[node*WORD_W+:WORD_W]),
              .sum_exp(exps[node*EXP_W+:EXP_W])
          );

          esm_comb_node #(
              .COMPONENTS(1),
              .MANT_WIDTH(MANT_W),
              .IS_SIGNED (0),
              .WIDEN     (0),
              .EXP_W     (EXP_W)
          ) u_noise (
              .clk(clk),
              .rst_n(rst_n),
              .a_mant(g_level[level-1].noise_mant[(2*node)*MANT_W+:MANT_W]),
              .a_exp(g_level[level-1].noise_exp[(2*node)*EXP_W+:EXP_W]),
              .b_mant(g_level[level-1].noise_mant[(2*node+1)*MANT_W+:MANT_W]),
              .b_exp(g_level[level-1].noise_exp[(2*node+1)*EXP_W+:EXP_W]),
              .sum_mant(noise_mant[node*MANT_W+:MANT_W]),
              .sum_exp(noise_exp[node*EXP_W+:EXP_W])
          );

          // Add the antenna counts in step with the node
          always @(posedge clk) begin
            cnt_a_s1 <= g_level[level-1].noise_cnt[(2*node)*ANT_CNT_W+:ANT_CNT_W];
            cnt_b_s1 <= g_level[level-1].noise_cnt[(2*node+1)*ANT_CNT_W+:ANT_CNT_W];
            cnt_s2   <= cnt_a_s1 + cnt_b_s1;
          end
          assign noise_cnt[node*ANT_CNT_W+:ANT_CNT_W] = cnt_s2;
        end
      end
    end
  endgenerate

  // Count the first incomplete word of each symbol
  wire [KIND_W-1:0] kind_s9 = tag_q[9][TAG_KIND_LSB+:KIND_W];
  wire [SYMBOL_ID_W-1:0] symbol_s9 = {tag_q[9][TAG_SLOT_LSB+:SLOT_W], tag_q[9][TAG_SYM_LSB+:SYM_W]};
  wire incomplete_live_s9 = valid_q[9] && not_ok_q[9] && (kind_s9 == KIND_LIVE);
  wire incomplete_backlog_s9 = valid_q[9] && not_ok_q[9] && (kind_s9 == KIND_BACKLOG);
  wire count_live_s9 = incomplete_live_s9 && !(live_seen_q && (live_symbol_q == symbol_s9));
  wire count_backlog_s9 = incomplete_backlog_s9
      && !(backlog_seen_q && (backlog_symbol_q == symbol_s9));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_seen_q <= 1'b0;
      live_symbol_q <= {SYMBOL_ID_W{1'b0}};
      backlog_seen_q <= 1'b0;
      backlog_symbol_q <= {SYMBOL_ID_W{1'b0}};
      evt_incomplete_s10 <= 1'b0;
    end else if (reg_dp_clear) begin
      live_seen_q <= 1'b0;
      live_symbol_q <= {SYMBOL_ID_W{1'b0}};
      backlog_seen_q <= 1'b0;
      backlog_symbol_q <= {SYMBOL_ID_W{1'b0}};
      evt_incomplete_s10 <= 1'b0;
    end else begin
      if (incomplete_live_s9) begin
        live_seen_q   <= 1'b1;
        live_symbol_q <= symbol_s9;
      end
      if (incomplete_backlog_s9) begin
        backlog_seen_q   <= 1'b1;
        backlog_symbol_q <= symbol_s9;
      end
      evt_incomplete_s10 <= count_live_s9 || count_backlog_s9;
    end
  end

  // Bring the root exponents back in step with the sums
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_s10 <= EXP_EMPTY;
      noise_exp_s10 <= EXP_EMPTY;
    end else begin
      exp_s10 <= g_level[LEVELS].exps;
      noise_exp_s10 <= g_level[LEVELS].noise_exp;
    end
  end

  // Route the sum by kind
  wire [KIND_W-1:0] kind_s10 = tag_q[CTRL_STAGES][TAG_KIND_LSB+:KIND_W];
  wire is_gram_s10 = (kind_s10 == KIND_GRAM);
  wire is_re_s10 = (kind_s10 == KIND_LIVE) || (kind_s10 == KIND_BACKLOG);

  assign cmb_re_valid = valid_q[CTRL_STAGES] && is_re_s10;
  assign cmb_re_part = part_q[CTRL_STAGES];
  assign cmb_re_tag = tag_q[CTRL_STAGES];
  assign cmb_re_lanes = g_level[LEVELS].lanes;
  assign cmb_re_exp = exp_s10;
  assign cmb_re_incomplete = tag_err_q[CTRL_STAGES] || not_ok_q[CTRL_STAGES];

  assign cmb_gram_valid = valid_q[CTRL_STAGES] && is_gram_s10;
  assign cmb_gram_part = part_q[CTRL_STAGES];
  assign cmb_gram_tag = tag_q[CTRL_STAGES];
  assign cmb_gram_lanes = g_level[LEVELS].lanes;
  assign cmb_gram_exp = exp_s10;
  assign cmb_gram_incomplete = tag_err_q[CTRL_STAGES];
  assign cmb_gram_mask = mask_q[CTRL_STAGES];
  assign cmb_noise_mant = g_level[LEVELS].noise_mant;
  assign cmb_noise_exp = noise_exp_s10;
  assign cmb_noise_cnt = g_level[LEVELS].noise_cnt;

  assign evt_tag_err = tag_err_q[CTRL_STAGES];
  assign evt_incomplete = evt_incomplete_s10;

endmodule
