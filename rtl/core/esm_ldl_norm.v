// LDL^H regularization and normalization

module esm_ldl_norm #(
    parameter ENGINES  = 42,
    parameter ENGINE_W = 6
) (
    clk,
    rst_n,
    reg_dp_clear,
    in_valid,
    in_part,
    in_lanes,
    in_exp,
    in_incomplete,
    in_mask,
    in_noise_mant,
    in_noise_exp,
    in_noise_cnt,
    in_prb,
    in_hbank,
    in_desc_valid,
    in_ovr_en,
    in_scale,
    in_ovr_mant,
    in_ovr_exp,
    in_floor,
    in_occasion,
    load_valid,
    load_engine,
    load_addr,
    load_data,
    start_valid,
    start_engine,
    start_floor,
    start_exp,
    start_mask,
    start_incomplete,
    start_prb,
    start_hbank,
    start_record_extra
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_link.vh"
  `include "esm_desc.vh"
  `include "esm_factor.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;
  input wire in_valid;
  input wire [LINK_PART_W-1:0] in_part;
  input wire [CMB_LANES_W-1:0] in_lanes;
  input wire [EXP_W-1:0] in_exp;
  input wire in_incomplete;
  input wire [NUM_LAYERS-1:0] in_mask;
  input wire [MANT_W-1:0] in_noise_mant;
  input wire [EXP_W-1:0] in_noise_exp;
  input wire [ANT_CNT_W-1:0] in_noise_cnt;
  input wire [PRB_W-1:0] in_prb;
  input wire in_hbank;
  input wire in_desc_valid;
  input wire in_ovr_en;
  input wire [DESC_SCALE_W-1:0] in_scale;
  input wire [DESC_NOISE_MANT_W-1:0] in_ovr_mant;
  input wire [EXP_W-1:0] in_ovr_exp;
  input wire [DESC_FLOOR_W-1:0] in_floor;
  input wire [FAC_OCCASION_W-1:0] in_occasion;
  output wire load_valid;
  output wire [ENGINE_W-1:0] load_engine;
  output wire [LINK_PART_W-1:0] load_addr;
  output wire [LDL_LOAD_W-1:0] load_data;
  output wire start_valid;
  output wire [ENGINE_W-1:0] start_engine;
  output wire [LDL_PIVOT_W-1:0] start_floor;
  output wire [EXP_W-1:0] start_exp;
  output wire [NUM_LAYERS-1:0] start_mask;
  output wire start_incomplete;
  output wire [PRB_W-1:0] start_prb;
  output wire start_hbank;
  output wire [FAC_EXTRA_W-1:0] start_record_extra;

  localparam integer PARTS = GRAM_CYCLES;
  localparam [LINK_PART_W-1:0] FIRST_PART = {LINK_PART_W{1'b0}};
  localparam [LINK_PART_W-1:0] LAST_PART = PARTS[LINK_PART_W-1:0] - 1'b1;
  localparam integer LANES = LINK_LANES;
  localparam integer TABLE_PARTS = 1 << LINK_PART_W;
  localparam integer POSITION_W = 2 * LAYER_W;
  localparam integer RAW_ADDR_W = LINK_PART_W + 1;
  localparam [RAW_ADDR_W-1:0] SECOND_SLOT = PARTS[RAW_ADDR_W-1:0];
  localparam integer DIAG_GROUPS = 4;
  localparam integer DIAG_GROUP_SIZE = NUM_LAYERS / DIAG_GROUPS;
  localparam integer SEED_W = RECIP_SEED_W;
  localparam integer COUNT_RECIP_W = RECIP_COUNT_RECIP_W;
  localparam integer COUNT_SPLIT = 9;
  localparam integer NOISE_W = MANT_W + DESC_SCALE_W;
  localparam integer RHO_MANT_W = NOISE_W + COUNT_RECIP_W;
  localparam integer RHO_EXP_W = EXP_W + 2;
  localparam integer RHO_SHIFT_W = EXP_W + 3;
  localparam integer RHO_W = 48;
  localparam signed [RHO_SHIFT_W-1:0] RHO_SHIFT_MAX = $signed(RHO_MANT_W[RHO_SHIFT_W-1:0]);
  localparam signed [RHO_SHIFT_W-1:0] RHO_SHIFT_MIN = -$signed(RHO_W[RHO_SHIFT_W-1:0]);
  localparam integer COUNT_W = 6;
  localparam [COUNT_W-1:0] SIGMA_BITS = FAC_SIGMA_MANT_W[COUNT_W-1:0];
  localparam integer PEAK_W = RHO_W + 1;
  localparam integer FLOOR_SPLIT = 13;
  localparam integer FLOOR_PRODUCT_W = DESC_FLOOR_W + LDL_PIVOT_W;
  localparam [RHO_W-1:0] RHO_MAX = {RHO_W{1'b1}};
  localparam integer IDENTITY_PAD_W = LDL_ENTRY_W - MANT_W;
  localparam [LDL_ENTRY_W-1:0] IDENTITY = {{IDENTITY_PAD_W{1'b0}}, 1'b1, {(MANT_W - 1) {1'b0}}};
  // Fraction bits of rho in Gram units and of the scaled noise
  localparam integer RHO_FRAC_W = 8;
  localparam integer NOISE_FRAC_W = 30;
  localparam signed [RHO_EXP_W-1:0] NOISE_EXP_BIAS = NOISE_FRAC_W[RHO_EXP_W-1:0];
  localparam signed [RHO_SHIFT_W-1:0] RHO_SHIFT_BIAS = RHO_FRAC_W[RHO_SHIFT_W-1:0];
  localparam signed [EXP_W:0] BLOCK_EXP_BIAS = RHO_FRAC_W[EXP_W:0];
  localparam signed [EXP_W+1:0] SIGMA_EXP_BIAS = RHO_FRAC_W[EXP_W+1:0];
  localparam [EXP_W-1:0] EXP_CODE_MAX = {1'b0, {(EXP_W - 1) {1'b1}}};
  localparam [EXP_W-1:0] EXP_CODE_MIN = {1'b1, {(EXP_W - 1) {1'b0}}};
  localparam signed [EXP_W:0] BLOCK_EXP_MAX = {EXP_CODE_MAX[EXP_W-1], EXP_CODE_MAX};
  localparam signed [EXP_W:0] BLOCK_EXP_MIN = {EXP_CODE_MIN[EXP_W-1], EXP_CODE_MIN};
  localparam signed [EXP_W+1:0] SIGMA_EXP_MAX = {{2{EXP_CODE_MAX[EXP_W-1]}}, EXP_CODE_MAX};
  localparam signed [EXP_W+1:0] SIGMA_EXP_MIN = {{2{EXP_CODE_MIN[EXP_W-1]}}, EXP_CODE_MIN};
  localparam integer LANE_W = 2 * CMB_MANT_W;
  localparam integer GRAM_W = CMB_MANT_W;
  localparam signed [GRAM_W-1:0] GRAM_MIN = -(1 << (GRAM_W - 1));
  // An int28 entry scaled by 2^8 and shifted left by up to 25 bits fits 62
  // bits, so an off-diagonal entry larger than the peak still saturates
  localparam integer WIDE_W = 62;
  localparam integer SUM_W = 50;
  localparam integer SUM_SPLIT = 29;
  localparam signed [WIDE_W-1:0] ENTRY_MAX = (1 << (LDL_ENTRY_W - 1)) - 1;
  localparam signed [WIDE_W-1:0] WIDE_ONE = 1;
  localparam signed [WIDE_W-1:0] ENTRY_MIN = -(1 << (LDL_ENTRY_W - 1));
  localparam integer LAST_NUMBER = ENGINES - 1;
  localparam [ENGINE_W-1:0] LAST_ENGINE = LAST_NUMBER[ENGINE_W-1:0];

  // Row and column of upper-triangle entry n
  function [POSITION_W-1:0] entry_position;
    input integer n;
    integer row;
    integer rest;
    integer step;
    begin
      row  = 0;
      rest = n;
      for (step = 0; step < NUM_LAYERS; step = step + 1) begin
        if (rest >= NUM_LAYERS - row) begin
          rest = rest - (NUM_LAYERS - row);
          row  = row + 1;
        end
      end
      entry_position = {row[LAYER_W-1:0], {LAYER_W{1'b0}}} |
          {{LAYER_W{1'b0}}, row[LAYER_W-1:0] + rest[LAYER_W-1:0]};
    end
  endfunction

  // Capture the PRB context at part 0
  reg slot_q;
  reg last_q;
  reg [PRB_W-1:0] prb_q;
  reg hbank_q;
  reg [NUM_LAYERS-1:0] mask_q;
  reg signed [EXP_W-1:0] exp_q;
  reg incomplete_q;
  reg [MANT_W-1:0] noise_mant_q;
  reg signed [EXP_W-1:0] noise_exp_q;
  reg [ANT_CNT_W-1:0] noise_cnt_q;
  reg ovr_en_q;
  reg [DESC_SCALE_W-1:0] scale_q;
  reg [DESC_NOISE_MANT_W-1:0] ovr_mant_q;
  reg signed [EXP_W-1:0] ovr_exp_q;
  reg [DESC_FLOOR_W-1:0] floor_q;
  reg [FAC_OCCASION_W-1:0] occasion_q;
  reg [GRAM_W-1:0] diag_q[0:NUM_LAYERS-1];

  wire first_part = in_valid && (in_part == FIRST_PART);
  wire last_part = in_valid && (in_part == LAST_PART);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= 1'b0;
      last_q <= 1'b0;
    end else if (reg_dp_clear) begin
      slot_q <= 1'b0;
      last_q <= 1'b0;
    end else begin
      last_q <= last_part;
      if (last_part) slot_q <= !slot_q;
    end
  end

  always @(posedge clk) begin
    if (first_part) begin
      prb_q        <= in_prb;
      hbank_q      <= in_hbank;
      mask_q       <= in_mask;
      exp_q        <= in_exp;
      noise_mant_q <= in_noise_mant;
      noise_exp_q  <= in_noise_exp;
      noise_cnt_q  <= in_noise_cnt;
      incomplete_q <= in_incomplete;
    end else if (in_valid) begin
      incomplete_q <= incomplete_q || in_incomplete;
    end
  end

  // Copy the descriptor fields, read in the cycle after part 0
  always @(posedge clk) begin
    if (in_desc_valid) begin
      ovr_en_q   <= in_ovr_en;
      scale_q    <= in_scale;
      ovr_mant_q <= in_ovr_mant;
      ovr_exp_q  <= in_ovr_exp;
      floor_q    <= in_floor;
      occasion_q <= in_occasion;
    end
  end

  genvar layer;
  generate
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin : g_diag
      localparam integer DIAG_INDEX = NUM_LAYERS * layer - (layer * (layer - 1)) / 2;
      localparam integer DIAG_PART = DIAG_INDEX / LANES;
      localparam integer DIAG_LANE = DIAG_INDEX % LANES;
      always @(posedge clk) begin
        if (in_valid && in_part == DIAG_PART[LINK_PART_W-1:0])
          diag_q[layer] <= in_lanes[DIAG_LANE*LANE_W+:GRAM_W];
      end
    end
  endgenerate

  // Buffer the raw words, two PRBs, with the write registered off the ports
  reg raw_wen_q;
  reg [RAW_ADDR_W-1:0] raw_waddr_q;
  reg [LANES*LANE_W-1:0] raw_wdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_wen_q <= 1'b0;
    end else if (reg_dp_clear) begin
      raw_wen_q <= 1'b0;
    end else begin
      raw_wen_q <= in_valid;
    end
  end

  always @(posedge clk) begin
    raw_waddr_q <= (slot_q ? SECOND_SLOT : {RAW_ADDR_W{1'b0}}) + {1'b0, in_part};
    raw_wdata_q <= in_lanes;
  end
  wire [LANES*LANE_W-1:0] raw_rdata;
  reg proc_slot_q;
  reg [LINK_PART_W-1:0] read_part_q;
  reg read_active_q;
  wire [RAW_ADDR_W-1:0] raw_raddr = (proc_slot_q ? SECOND_SLOT : {RAW_ADDR_W{1'b0}}) + {1'b0, read_part_q};

  esm_ram_1r1w #(
      .DEPTH(2 * PARTS),
      .WIDTH(LANES * LANE_W)
  ) u_raw_ram (
      .clk  (clk),
      .ren  (read_active_q),
      .raddr(raw_raddr),
      .rdata(raw_rdata),
      .wen  (raw_wen_q),
      .waddr(raw_waddr_q),
      .wdata(raw_wdata_q)
  );

  // Form the regularization in Gram units
  wire [COUNT_RECIP_W-1:0] count_recip;
  wire [SEED_W-1:0] unused_seed;
  reg [NOISE_W-1:0] noise_scaled_q;
  reg [COUNT_RECIP_W-1:0] count_recip_q;
  reg [NOISE_W+COUNT_SPLIT-1:0] rho_low_q;
  reg [NOISE_W+COUNT_RECIP_W-COUNT_SPLIT-1:0] rho_high_q;
  reg [RHO_MANT_W-1:0] rho_mant_q;
  reg signed [RHO_EXP_W-1:0] rho_exp_q;
  reg signed [RHO_SHIFT_W-1:0] rho_shift_q;
  reg [RHO_W-1:0] rho8_q;
  reg [RHO_MANT_W+RHO_W-1:0] rho_left;
  reg [RHO_MANT_W-1:0] rho_right;
  reg [COUNT_W-1:0] left_count;

  esm_recip_seed_rom u_count_rom (
      .seed_index({RECIP_SEED_INDEX_W{1'b0}}),
      .seed(unused_seed),
      .count(noise_cnt_q),
      .count_recip(count_recip)
  );

  always @(*) begin
    left_count = {COUNT_W{1'b0}} - rho_shift_q[COUNT_W-1:0];
    rho_right  = (rho_shift_q >= RHO_SHIFT_MAX) ? {RHO_MANT_W{1'b0}} :
        (rho_mant_q >> rho_shift_q[COUNT_W-1:0]);
    rho_left = {{RHO_W{1'b0}}, rho_mant_q} << left_count;
  end

  always @(posedge clk) begin
    noise_scaled_q <= noise_mant_q * scale_q;
    count_recip_q <= count_recip;
    rho_low_q <= noise_scaled_q * count_recip_q[COUNT_SPLIT-1:0];
    rho_high_q <= noise_scaled_q * count_recip_q[COUNT_RECIP_W-1:COUNT_SPLIT];
    rho_mant_q <= ovr_en_q ? {{(RHO_MANT_W - DESC_NOISE_MANT_W) {1'b0}}, ovr_mant_q} :
        ({{(COUNT_RECIP_W - COUNT_SPLIT) {1'b0}}, rho_low_q} + {rho_high_q, {COUNT_SPLIT{1'b0}}});
    rho_exp_q <= ovr_en_q ? {{2{ovr_exp_q[EXP_W-1]}}, ovr_exp_q} :
        ({{2{noise_exp_q[EXP_W-1]}}, noise_exp_q} - NOISE_EXP_BIAS);
    rho_shift_q <= {{3{exp_q[EXP_W-1]}}, exp_q} - {rho_exp_q[RHO_EXP_W-1], rho_exp_q} - RHO_SHIFT_BIAS;
    if (!rho_shift_q[RHO_SHIFT_W-1]) begin
      rho8_q <= (rho_right > {{(RHO_MANT_W - RHO_W) {1'b0}}, RHO_MAX}) ? RHO_MAX : rho_right[RHO_W-1:0];
    end else if (rho_mant_q == {RHO_MANT_W{1'b0}}) begin
      rho8_q <= {RHO_W{1'b0}};
    end else if (rho_shift_q <= RHO_SHIFT_MIN) begin
      rho8_q <= RHO_MAX;
    end else begin
      rho8_q <= (rho_left > {{RHO_MANT_W{1'b0}}, RHO_MAX}) ? RHO_MAX : rho_left[RHO_W-1:0];
    end
  end

  // Hold the PRB while it is normalized
  reg [PRB_W-1:0] proc_prb_q;
  reg proc_hbank_q;
  reg [NUM_LAYERS-1:0] proc_mask_q;
  reg signed [EXP_W-1:0] proc_exp_q;
  reg proc_incomplete_q;
  reg [DESC_FLOOR_W-1:0] proc_floor_q;
  reg [RHO_W-1:0] proc_rho8_q;
  reg [FAC_OCCASION_W-1:0] proc_occasion_q;
  reg signed [GRAM_W-1:0] proc_diag_q[0:NUM_LAYERS-1];
  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proc_slot_q <= 1'b0;
    end else if (last_q) begin
      proc_slot_q <= !slot_q;
    end
  end

  always @(posedge clk) begin
    if (last_q) begin
      proc_prb_q        <= prb_q;
      proc_hbank_q      <= hbank_q;
      proc_mask_q       <= mask_q;
      proc_exp_q        <= exp_q;
      proc_incomplete_q <= incomplete_q;
      proc_floor_q      <= floor_q;
      proc_rho8_q       <= rho8_q;
      proc_occasion_q   <= occasion_q;
      for (index = 0; index < NUM_LAYERS; index = index + 1) begin
        proc_diag_q[index] <= diag_q[index];
      end
    end
  end

  // Find the largest active diagonal
  localparam integer PROC_STAGES = 9;
  reg [PROC_STAGES-1:0] proc_valid_q;
  reg signed [GRAM_W-1:0] group_max_q[0:DIAG_GROUPS-1];
  reg [DIAG_GROUPS-1:0] group_any_q;
  reg signed [GRAM_W-1:0] diag_max_q;
  reg diag_any_q;
  reg [PEAK_W-1:0] peak_q;
  reg signed [COUNT_W:0] shift_q;
  localparam signed [COUNT_W:0] SHIFT_ZERO = 0;
  localparam signed [COUNT_W:0] SHIFT_ONE = 1;
  localparam [PEAK_W+LDL_PIVOT_W-1:0] PEAK_ONE = 1;
  reg signed [EXP_W-1:0] block_exp_q;
  reg [LDL_PIVOT_W-1:0] peak_norm_q;
  reg [DESC_FLOOR_W+FLOOR_SPLIT-1:0] floor_low_q;
  reg [FLOOR_PRODUCT_W-FLOOR_SPLIT-1:0] floor_high_q;
  // The fraction bits of the floor product are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [FLOOR_PRODUCT_W-1:0] floor_product_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LDL_PIVOT_W-1:0] floor_int_q;

  reg signed [GRAM_W-1:0] group_max[0:DIAG_GROUPS-1];
  reg [DIAG_GROUPS-1:0] group_any;
  reg signed [GRAM_W-1:0] all_max;
  reg all_any;
  reg signed [PEAK_W:0] peak_sum;
  reg [COUNT_W-1:0] peak_bitlen;
  reg signed [EXP_W:0] block_exp_full;
  // The normalized peak fits 25 bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PEAK_W+LDL_PIVOT_W-1:0] peak_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  integer group;
  integer member;

  always @(*) begin
    for (group = 0; group < DIAG_GROUPS; group = group + 1) begin
      group_max[group] = GRAM_MIN;
      group_any[group] = 1'b0;
      for (member = 0; member < DIAG_GROUP_SIZE; member = member + 1) begin
        if (proc_mask_q[DIAG_GROUP_SIZE*group+member] &&
            (!group_any[group] || proc_diag_q[DIAG_GROUP_SIZE*group+member] > group_max[group])) begin
          group_max[group] = proc_diag_q[DIAG_GROUP_SIZE*group+member];
          group_any[group] = 1'b1;
        end
      end
    end

    all_max = GRAM_MIN;
    all_any = 1'b0;
    for (group = 0; group < DIAG_GROUPS; group = group + 1) begin
      if (group_any_q[group] && (!all_any || group_max_q[group] > all_max)) begin
        all_max = group_max_q[group];
        all_any = 1'b1;
      end
    end

    peak_sum = {{(PEAK_W + 1 - GRAM_W - RHO_FRAC_W) {diag_max_q[GRAM_W-1]}}, diag_max_q, {RHO_FRAC_W{1'b0}}} +
        {{(PEAK_W + 1 - RHO_W) {1'b0}}, proc_rho8_q};
    peak_bitlen = {COUNT_W{1'b0}};
    for (member = 0; member < PEAK_W; member = member + 1) begin
      if (peak_q[member]) peak_bitlen = member[COUNT_W-1:0] + 1'b1;
    end
    block_exp_full = {proc_exp_q[EXP_W-1], proc_exp_q} - BLOCK_EXP_BIAS + {{2{shift_q[COUNT_W]}}, shift_q};
    if (shift_q > SHIFT_ZERO) begin
      peak_shifted = ({{LDL_PIVOT_W{1'b0}}, peak_q} + (PEAK_ONE << (shift_q - SHIFT_ONE))) >> shift_q;
    end else begin
      peak_shifted = {{LDL_PIVOT_W{1'b0}}, peak_q} << (7'sd0 - shift_q);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proc_valid_q <= {PROC_STAGES{1'b0}};
    end else if (reg_dp_clear) begin
      proc_valid_q <= {PROC_STAGES{1'b0}};
    end else begin
      proc_valid_q <= {proc_valid_q[PROC_STAGES-2:0], last_q};
    end
  end

  always @(posedge clk) begin
    for (group = 0; group < DIAG_GROUPS; group = group + 1) begin
      group_max_q[group] <= group_max[group];
    end
    group_any_q <= group_any;
    diag_max_q <= all_max;
    diag_any_q <= all_any;
    peak_q <= (!diag_any_q || peak_sum[PEAK_W]) ? {PEAK_W{1'b0}} : peak_sum[PEAK_W-1:0];
    shift_q <= {1'b0, peak_bitlen} - 7'sd24;
    block_exp_q <= (block_exp_full > BLOCK_EXP_MAX) ? EXP_CODE_MAX :
        (block_exp_full < BLOCK_EXP_MIN) ? EXP_CODE_MIN : block_exp_full[EXP_W-1:0];
    peak_norm_q <= peak_shifted[LDL_PIVOT_W-1:0];
    floor_low_q <= proc_floor_q * peak_norm_q[FLOOR_SPLIT-1:0];
    floor_high_q <= proc_floor_q * peak_norm_q[LDL_PIVOT_W-1:FLOOR_SPLIT];
    floor_product_q <= {{(LDL_PIVOT_W - FLOOR_SPLIT) {1'b0}}, floor_low_q} +
        {floor_high_q, {FLOOR_SPLIT{1'b0}}};
    floor_int_q <= (floor_product_q[FLOOR_PRODUCT_W-1:DESC_FLOOR_W] == {LDL_PIVOT_W{1'b0}}) ?
        {{(LDL_PIVOT_W - 1) {1'b0}}, 1'b1} : floor_product_q[FLOOR_PRODUCT_W-1:DESC_FLOOR_W];
  end

  // Read the raw words back once the shift is known
  wire read_begin = proc_valid_q[3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active_q <= 1'b0;
      read_part_q   <= FIRST_PART;
    end else if (reg_dp_clear) begin
      read_active_q <= 1'b0;
      read_part_q   <= FIRST_PART;
    end else if (read_begin) begin
      read_active_q <= 1'b1;
      read_part_q   <= FIRST_PART;
    end else if (read_active_q) begin
      if (read_part_q == LAST_PART) read_active_q <= 1'b0;
      read_part_q <= read_part_q + 1'b1;
    end
  end

  // Normalize every lane
  // The table covers every value of the part index, zero past the last part
  wire [TABLE_PARTS*LANES*POSITION_W-1:0] position_table;
  genvar part;
  genvar lane;
  generate
    for (part = 0; part < TABLE_PARTS; part = part + 1) begin : g_part
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        if (part < PARTS) begin : g_entry
          assign position_table[(part*LANES+lane)*POSITION_W+:POSITION_W] = entry_position(
              part * LANES + lane
          );
        end else begin : g_pad
          assign position_table[(part*LANES+lane)*POSITION_W+:POSITION_W] = {POSITION_W{1'b0}};
        end
      end
    end
  endgenerate

  reg norm_valid_s0;
  reg norm_valid_s1;
  reg norm_valid_s2;
  reg norm_valid_s3;
  reg norm_valid_s4;
  reg norm_valid_s5;
  reg [LINK_PART_W-1:0] read_part_s1;
  reg [LINK_PART_W-1:0] norm_part_s1;
  reg [LINK_PART_W-1:0] norm_part_s2;
  reg [LINK_PART_W-1:0] norm_part_s3;
  reg [LINK_PART_W-1:0] norm_part_s4;
  reg [LINK_PART_W-1:0] norm_part_s5;
  reg [LDL_LOAD_W-1:0] norm_data_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_s0 <= 1'b0;
      norm_valid_s1 <= 1'b0;
      norm_valid_s2 <= 1'b0;
      norm_valid_s3 <= 1'b0;
      norm_valid_s4 <= 1'b0;
      norm_valid_s5 <= 1'b0;
    end else if (reg_dp_clear) begin
      norm_valid_s0 <= 1'b0;
      norm_valid_s1 <= 1'b0;
      norm_valid_s2 <= 1'b0;
      norm_valid_s3 <= 1'b0;
      norm_valid_s4 <= 1'b0;
      norm_valid_s5 <= 1'b0;
    end else begin
      norm_valid_s0 <= read_active_q;
      norm_valid_s1 <= norm_valid_s0;
      norm_valid_s2 <= norm_valid_s1;
      norm_valid_s3 <= norm_valid_s2;
      norm_valid_s4 <= norm_valid_s3;
      norm_valid_s5 <= norm_valid_s4;
    end
  end

  always @(posedge clk) begin
    read_part_s1 <= read_part_q;
    norm_part_s1 <= read_part_s1;
    norm_part_s2 <= norm_part_s1;
    norm_part_s3 <= norm_part_s2;
    norm_part_s4 <= norm_part_s3;
    norm_part_s5 <= norm_part_s4;
  end

  // Round in two steps as in the engine: shift by one bit less (or one bit
  // more to the left), then add one and halve. The imaginary part is negated
  // on the way, because -floor((h + 1) / 2) equals floor((~h + 1) / 2).
  wire shift_right = (shift_q > SHIFT_ZERO);
  wire [COUNT_W-1:0] right_count = shift_q[COUNT_W-1:0] - 1'b1;
  wire [COUNT_W-1:0] left_count_norm = {{(COUNT_W - 1) {1'b0}}, 1'b1} - shift_q[COUNT_W-1:0];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_norm
      wire [POSITION_W-1:0] position = position_table[(read_part_s1*LANES+lane)*POSITION_W+:POSITION_W];
      wire [LAYER_W-1:0] row = position[POSITION_W-1:LAYER_W];
      wire [LAYER_W-1:0] column = position[LAYER_W-1:0];
      wire signed [GRAM_W-1:0] raw_re = raw_rdata[lane*LANE_W+:GRAM_W];
      wire signed [GRAM_W-1:0] raw_im = raw_rdata[lane*LANE_W+GRAM_W+:GRAM_W];
      wire [SUM_W-1:0] wide_re = {
        {(SUM_W - GRAM_W - RHO_FRAC_W) {raw_re[GRAM_W-1]}}, raw_re, {RHO_FRAC_W{1'b0}}
      };
      wire signed [WIDE_W-1:0] wide_im = {
        {(WIDE_W - GRAM_W - RHO_FRAC_W) {raw_im[GRAM_W-1]}}, raw_im, {RHO_FRAC_W{1'b0}}
      };
      wire [RHO_W-1:0] addend = (row == column) ? proc_rho8_q : {RHO_W{1'b0}};
      wire [SUM_SPLIT:0] sum_low = {1'b0, wide_re[SUM_SPLIT-1:0]} + {1'b0, addend[SUM_SPLIT-1:0]};

      reg lane_diag_s1;
      reg lane_active_s1;
      reg [SUM_SPLIT-1:0] low_re_s1;
      reg carry_s1;
      reg [SUM_W-SUM_SPLIT-1:0] high_re_s1;
      reg [SUM_W-SUM_SPLIT-1:0] high_rho_s1;
      reg signed [WIDE_W-1:0] value_im_s1;
      reg lane_diag_s2;
      reg lane_active_s2;
      reg lane_negative_s2;
      reg signed [WIDE_W-1:0] value_re_s2;
      reg signed [WIDE_W-1:0] value_im_s2;
      reg lane_diag_s3;
      reg lane_active_s3;
      reg signed [WIDE_W-1:0] half_re_s3;
      reg signed [WIDE_W-1:0] half_im_s3;
      reg lane_diag_s4;
      reg lane_active_s4;
      reg signed [WIDE_W-1:0] round_re_s4;
      reg signed [WIDE_W-1:0] round_im_s4;
      wire [SUM_W-SUM_SPLIT-1:0] sum_high = high_re_s1 + high_rho_s1 +
          {{(SUM_W - SUM_SPLIT - 1) {1'b0}}, carry_s1};

      // Add the regularization to the diagonal, in two halves
      // The add takes two stages, because as one it missed the clock by 37 ps
      // in the full LDL^H unit. A diagonal sum fits SUM_W bits, and a negative
      // one is cleared after the shift, which leaves a zero unchanged.
      always @(posedge clk) begin
        lane_diag_s1   <= (row == column);
        lane_active_s1 <= proc_mask_q[row] && proc_mask_q[column];
        low_re_s1      <= sum_low[SUM_SPLIT-1:0];
        carry_s1       <= sum_low[SUM_SPLIT];
        high_re_s1     <= wide_re[SUM_W-1:SUM_SPLIT];
        high_rho_s1    <= {{(SUM_W - RHO_W) {1'b0}}, addend[RHO_W-1:SUM_SPLIT]};
        value_im_s1    <= wide_im;
      end

      always @(posedge clk) begin
        lane_diag_s2     <= lane_diag_s1;
        lane_active_s2   <= lane_active_s1;
        lane_negative_s2 <= lane_diag_s1 && sum_high[SUM_W-SUM_SPLIT-1];
        value_re_s2      <= {{(WIDE_W - SUM_W) {sum_high[SUM_W-SUM_SPLIT-1]}}, sum_high, low_re_s1};
        value_im_s2      <= value_im_s1;
      end

      // Shift to the block exponent
      always @(posedge clk) begin
        lane_diag_s3   <= lane_diag_s2;
        lane_active_s3 <= lane_active_s2;
        if (lane_negative_s2) begin
          half_re_s3 <= {WIDE_W{1'b0}};
        end else if (shift_right) begin
          half_re_s3 <= value_re_s2 >>> right_count;
        end else begin
          half_re_s3 <= value_re_s2 <<< left_count_norm;
        end
        half_im_s3 <= shift_right ? (value_im_s2 >>> right_count) : (value_im_s2 <<< left_count_norm);
      end

      // Add one and halve
      // The low bit of each sum is dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [WIDE_W-1:0] sum_re = half_re_s3 + WIDE_ONE;
      wire signed [WIDE_W-1:0] sum_im = ~half_im_s3 + WIDE_ONE;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        lane_diag_s4   <= lane_diag_s3;
        lane_active_s4 <= lane_active_s3;
        round_re_s4    <= {sum_re[WIDE_W-1], sum_re[WIDE_W-1:1]};
        round_im_s4    <= {sum_im[WIDE_W-1], sum_im[WIDE_W-1:1]};
      end

      // Saturate and place the entry
      wire [LDL_ENTRY_W-1:0] sat_re = (round_re_s4 > ENTRY_MAX) ? ENTRY_MAX[LDL_ENTRY_W-1:0] :
          (round_re_s4 < ENTRY_MIN) ? ENTRY_MIN[LDL_ENTRY_W-1:0] : round_re_s4[LDL_ENTRY_W-1:0];
      wire [LDL_ENTRY_W-1:0] sat_im = (round_im_s4 > ENTRY_MAX) ? ENTRY_MAX[LDL_ENTRY_W-1:0] :
          (round_im_s4 < ENTRY_MIN) ? ENTRY_MIN[LDL_ENTRY_W-1:0] : round_im_s4[LDL_ENTRY_W-1:0];

      always @(posedge clk) begin
        if (lane_diag_s4) begin
          norm_data_s5[lane*LDL_ENTRY_CPLX_W+:LDL_ENTRY_CPLX_W] <= {
            {LDL_ENTRY_W{1'b0}}, lane_active_s4 ? sat_re : IDENTITY
          };
        end else begin
          norm_data_s5[lane*LDL_ENTRY_CPLX_W+:LDL_ENTRY_CPLX_W] <= lane_active_s4 ? {sat_im, sat_re} :
              {LDL_ENTRY_CPLX_W{1'b0}};
        end
      end
    end
  endgenerate

  // Hand the PRB to the next engine
  reg [ENGINE_W-1:0] engine_q;
  reg start_q;
  reg [PRB_W-1:0] start_prb_q;
  reg start_hbank_q;
  reg [NUM_LAYERS-1:0] start_mask_q;
  reg start_incomplete_q;
  reg [EXP_W-1:0] start_exp_q;
  reg [LDL_PIVOT_W-1:0] start_floor_q;
  reg [FAC_EXTRA_W-1:0] start_extra_q;
  wire load_last = norm_valid_s5 && (norm_part_s5 == LAST_PART);
  wire start_capture = proc_valid_q[8];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_q <= {ENGINE_W{1'b0}};
      start_q  <= 1'b0;
    end else if (reg_dp_clear) begin
      engine_q <= {ENGINE_W{1'b0}};
      start_q  <= 1'b0;
    end else begin
      start_q <= load_last;
      if (start_q) engine_q <= (engine_q == LAST_ENGINE) ? {ENGINE_W{1'b0}} : engine_q + 1'b1;
    end
  end

  // Round the regularization to a 24-bit mantissa and an exponent
  reg [COUNT_W-1:0] rho_bitlen;
  reg [COUNT_W-1:0] sigma_shift;
  reg [FAC_SIGMA_MANT_W-1:0] sigma_mant;
  // Only the low 24 bits remain after the shift
  /* verilator lint_off UNUSEDSIGNAL */
  reg [RHO_W-1:0] sigma_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [EXP_W+1:0] sigma_exp_full;
  reg [EXP_W-1:0] sigma_exp;
  integer rho_bit;

  always @(*) begin
    rho_bitlen = {COUNT_W{1'b0}};
    for (rho_bit = 0; rho_bit < RHO_W; rho_bit = rho_bit + 1) begin
      if (proc_rho8_q[rho_bit]) rho_bitlen = rho_bit[COUNT_W-1:0] + 1'b1;
    end
    sigma_shift = (rho_bitlen > SIGMA_BITS) ? rho_bitlen - SIGMA_BITS : {COUNT_W{1'b0}};
    sigma_shifted = proc_rho8_q >> sigma_shift;
    sigma_mant = sigma_shifted[FAC_SIGMA_MANT_W-1:0];
    sigma_exp_full = {{2{proc_exp_q[EXP_W-1]}}, proc_exp_q} - SIGMA_EXP_BIAS +
        {{(EXP_W + 2 - COUNT_W) {1'b0}}, sigma_shift};
    if (sigma_exp_full > SIGMA_EXP_MAX) sigma_exp = EXP_CODE_MAX;
    else if (sigma_exp_full < SIGMA_EXP_MIN) sigma_exp = EXP_CODE_MIN;
    else sigma_exp = sigma_exp_full[EXP_W-1:0];
  end

  // Capture the start fields once the floor is known, before the next PRB
  // replaces the held context
  always @(posedge clk) begin
    if (start_capture) begin
      start_prb_q        <= proc_prb_q;
      start_hbank_q      <= proc_hbank_q;
      start_mask_q       <= proc_mask_q;
      start_incomplete_q <= proc_incomplete_q;
      start_exp_q        <= block_exp_q;
      start_floor_q      <= floor_int_q;
      start_extra_q      <= {proc_occasion_q, sigma_exp, sigma_mant};
    end
  end

  assign load_valid         = norm_valid_s5;
  assign load_engine        = engine_q;
  assign load_addr          = norm_part_s5;
  assign load_data          = norm_data_s5;
  assign start_valid        = start_q;
  assign start_engine       = engine_q;
  assign start_floor        = start_floor_q;
  assign start_exp          = start_exp_q;
  assign start_mask         = start_mask_q;
  assign start_incomplete   = start_incomplete_q;
  assign start_prb          = start_prb_q;
  assign start_hbank        = start_hbank_q;
  assign start_record_extra = start_extra_q;

endmodule
