// LDL^H regularization and normalization

module esm_ldl_norm #(
    parameter ENGINES  = 42,
    parameter ENGINE_W = 6
) (
    input clk,
    input rst_n,
    input reg_dp_clear,
    input in_valid,
    input [4:0] in_part,
    input [447:0] in_lanes,
    input [7:0] in_exp,
    input in_incomplete,
    input [15:0] in_mask,
    input [23:0] in_noise_mant,
    input [7:0] in_noise_exp,
    input [6:0] in_noise_cnt,
    input [8:0] in_prb,
    input in_hbank,
    input in_desc_valid,
    input in_ovr_en,
    input [15:0] in_scale,
    input [15:0] in_ovr_mant,
    input [7:0] in_ovr_exp,
    input [23:0] in_floor,
    input [19:0] in_occasion,
    output load_valid,
    output [ENGINE_W-1:0] load_engine,
    output [4:0] load_addr,
    output [415:0] load_data,
    output start_valid,
    output [ENGINE_W-1:0] start_engine,
    output [24:0] start_floor,
    output [7:0] start_exp,
    output [15:0] start_mask,
    output start_incomplete,
    output [8:0] start_prb,
    output start_hbank,
    output [51:0] start_record_extra
);

  localparam [4:0] LAST_PART = 5'd16;
  localparam integer PARTS = 17;
  localparam integer LANES = 8;
  localparam integer TABLE_PARTS = 32;
  localparam [47:0] RHO_MAX = {48{1'b1}};
  localparam [25:0] IDENTITY = 26'd8388608;
  localparam integer LANE_W = 56;
  localparam integer GRAM_W = 28;
  // An int28 entry scaled by 2^8 and shifted left by up to 25 bits fits 62
  // bits, so an off-diagonal entry larger than the peak still saturates
  localparam integer WIDE_W = 62;
  localparam integer SUM_W = 50;
  localparam integer SUM_SPLIT = 29;
  localparam signed [WIDE_W-1:0] ENTRY_MAX = 62'sd33554431;
  localparam signed [WIDE_W-1:0] ENTRY_MIN = -62'sd33554432;
  localparam [ENGINE_W-1:0] LAST_ENGINE = ENGINES - 1;

  // Row and column of upper-triangle entry n
  function [7:0] entry_position;
    input integer n;
    integer row;
    integer rest;
    integer step;
    begin
      row  = 0;
      rest = n;
      for (step = 0; step < 16; step = step + 1) begin
        if (rest >= 16 - row) begin
          rest = rest - (16 - row);
          row  = row + 1;
        end
      end
      entry_position = {row[3:0], 4'd0} | {4'd0, row[3:0] + rest[3:0]};
    end
  endfunction

  // Capture the PRB context at part 0
  reg slot_q;
  reg last_q;
  reg [8:0] prb_q;
  reg hbank_q;
  reg [15:0] mask_q;
  reg signed [7:0] exp_q;
  reg incomplete_q;
  reg [23:0] noise_mant_q;
  reg signed [7:0] noise_exp_q;
  reg [6:0] noise_cnt_q;
  reg ovr_en_q;
  reg [15:0] scale_q;
  reg [15:0] ovr_mant_q;
  reg signed [7:0] ovr_exp_q;
  reg [23:0] floor_q;
  reg [19:0] occasion_q;
  reg [GRAM_W-1:0] diag_q[0:15];

  wire first_part = in_valid && (in_part == 5'd0);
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
    for (layer = 0; layer < 16; layer = layer + 1) begin : g_diag
      localparam integer DIAG_INDEX = 16 * layer - (layer * (layer - 1)) / 2;
      localparam integer DIAG_PART = DIAG_INDEX / LANES;
      localparam integer DIAG_LANE = DIAG_INDEX % LANES;
      always @(posedge clk) begin
        if (in_valid && in_part == DIAG_PART[4:0])
          diag_q[layer] <= in_lanes[DIAG_LANE*LANE_W+:GRAM_W];
      end
    end
  endgenerate

  // Buffer the raw words, two PRBs, with the write registered off the ports
  reg raw_wen_q;
  reg [5:0] raw_waddr_q;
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
    raw_waddr_q <= (slot_q ? 6'd17 : 6'd0) + {1'b0, in_part};
    raw_wdata_q <= in_lanes;
  end
  wire [LANES*LANE_W-1:0] raw_rdata;
  reg proc_slot_q;
  reg [4:0] read_part_q;
  reg read_active_q;
  wire [5:0] raw_raddr = (proc_slot_q ? 6'd17 : 6'd0) + {1'b0, read_part_q};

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
  wire [16:0] count_recip;
  wire [11:0] unused_seed;
  reg [39:0] noise_scaled_q;
  reg [16:0] count_recip_q;
  reg [48:0] rho_low_q;
  reg [47:0] rho_high_q;
  reg [56:0] rho_mant_q;
  reg signed [9:0] rho_exp_q;
  reg signed [10:0] rho_shift_q;
  reg [47:0] rho8_q;
  reg [104:0] rho_left;
  reg [56:0] rho_right;
  reg [5:0] left_count;

  esm_recip_seed_rom u_count_rom (
      .seed_index(7'd0),
      .seed(unused_seed),
      .count(noise_cnt_q),
      .count_recip(count_recip)
  );

  always @(*) begin
    left_count = 6'd0 - rho_shift_q[5:0];
    rho_right  = (rho_shift_q >= 11'sd57) ? 57'd0 : (rho_mant_q >> rho_shift_q[5:0]);
    rho_left   = {48'd0, rho_mant_q} << left_count;
  end

  always @(posedge clk) begin
    noise_scaled_q <= noise_mant_q * scale_q;
    count_recip_q <= count_recip;
    rho_low_q <= noise_scaled_q * count_recip_q[8:0];
    rho_high_q <= noise_scaled_q * count_recip_q[16:9];
    rho_mant_q <= ovr_en_q ? {41'd0, ovr_mant_q} : ({8'd0, rho_low_q} + {rho_high_q, 9'd0});
    rho_exp_q      <= ovr_en_q ? {{2{ovr_exp_q[7]}}, ovr_exp_q} : ({{2{noise_exp_q[7]}}, noise_exp_q} - 10'sd30);
    rho_shift_q <= {{3{exp_q[7]}}, exp_q} - {rho_exp_q[9], rho_exp_q} - 11'sd8;
    if (rho_shift_q >= 11'sd0) begin
      rho8_q <= (rho_right > {9'd0, RHO_MAX}) ? RHO_MAX : rho_right[47:0];
    end else if (rho_mant_q == 57'd0) begin
      rho8_q <= 48'd0;
    end else if (rho_shift_q <= -11'sd48) begin
      rho8_q <= RHO_MAX;
    end else begin
      rho8_q <= (rho_left > {57'd0, RHO_MAX}) ? RHO_MAX : rho_left[47:0];
    end
  end

  // Hold the PRB while it is normalized
  reg [8:0] proc_prb_q;
  reg proc_hbank_q;
  reg [15:0] proc_mask_q;
  reg signed [7:0] proc_exp_q;
  reg proc_incomplete_q;
  reg [23:0] proc_floor_q;
  reg [47:0] proc_rho8_q;
  reg [19:0] proc_occasion_q;
  reg signed [GRAM_W-1:0] proc_diag_q[0:15];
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
      for (index = 0; index < 16; index = index + 1) begin
        proc_diag_q[index] <= diag_q[index];
      end
    end
  end

  // Find the largest active diagonal
  reg [8:0] proc_valid_q;
  reg signed [GRAM_W-1:0] group_max_q[0:3];
  reg [3:0] group_any_q;
  reg signed [GRAM_W-1:0] diag_max_q;
  reg diag_any_q;
  reg [48:0] peak_q;
  reg signed [6:0] shift_q;
  reg signed [7:0] block_exp_q;
  reg [24:0] peak_norm_q;
  reg [36:0] floor_low_q;
  reg [35:0] floor_high_q;
  // The fraction bits of the floor product are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [48:0] floor_product_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [24:0] floor_int_q;

  reg signed [GRAM_W-1:0] group_max[0:3];
  reg [3:0] group_any;
  reg signed [GRAM_W-1:0] all_max;
  reg all_any;
  reg signed [49:0] peak_sum;
  reg [5:0] peak_bitlen;
  reg signed [8:0] block_exp_full;
  // The normalized peak fits 25 bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg [73:0] peak_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  integer group;
  integer member;

  always @(*) begin
    for (group = 0; group < 4; group = group + 1) begin
      group_max[group] = -28'sd134217728;
      group_any[group] = 1'b0;
      for (member = 0; member < 4; member = member + 1) begin
        if (proc_mask_q[4*group+member] &&
            (!group_any[group] || proc_diag_q[4*group+member] > group_max[group])) begin
          group_max[group] = proc_diag_q[4*group+member];
          group_any[group] = 1'b1;
        end
      end
    end

    all_max = -28'sd134217728;
    all_any = 1'b0;
    for (group = 0; group < 4; group = group + 1) begin
      if (group_any_q[group] && (!all_any || group_max_q[group] > all_max)) begin
        all_max = group_max_q[group];
        all_any = 1'b1;
      end
    end

    peak_sum = {{14{diag_max_q[27]}}, diag_max_q, 8'd0} + {2'd0, proc_rho8_q};
    peak_bitlen = 6'd0;
    for (member = 0; member < 49; member = member + 1) begin
      if (peak_q[member]) peak_bitlen = member[5:0] + 6'd1;
    end
    block_exp_full = {proc_exp_q[7], proc_exp_q} - 9'sd8 + {{2{shift_q[6]}}, shift_q};
    if (shift_q > 7'sd0) begin
      peak_shifted = ({25'd0, peak_q} + (74'd1 << (shift_q - 7'sd1))) >> shift_q;
    end else begin
      peak_shifted = {25'd0, peak_q} << (7'sd0 - shift_q);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proc_valid_q <= 9'd0;
    end else if (reg_dp_clear) begin
      proc_valid_q <= 9'd0;
    end else begin
      proc_valid_q <= {proc_valid_q[7:0], last_q};
    end
  end

  always @(posedge clk) begin
    for (group = 0; group < 4; group = group + 1) begin
      group_max_q[group] <= group_max[group];
    end
    group_any_q <= group_any;
    diag_max_q <= all_max;
    diag_any_q <= all_any;
    peak_q <= (!diag_any_q || peak_sum < 50'sd0) ? 49'd0 : peak_sum[48:0];
    shift_q <= {1'b0, peak_bitlen} - 7'sd24;
    block_exp_q <= (block_exp_full > 9'sd127) ? 8'sd127 :
        (block_exp_full < -9'sd128) ? -8'sd128 : block_exp_full[7:0];
    peak_norm_q <= peak_shifted[24:0];
    floor_low_q <= proc_floor_q * peak_norm_q[12:0];
    floor_high_q <= proc_floor_q * peak_norm_q[24:13];
    floor_product_q <= {12'd0, floor_low_q} + {floor_high_q, 13'd0};
    floor_int_q <= (floor_product_q[48:24] == 25'd0) ? 25'd1 : floor_product_q[48:24];
  end

  // Read the raw words back once the shift is known
  wire read_begin = proc_valid_q[3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active_q <= 1'b0;
      read_part_q   <= 5'd0;
    end else if (reg_dp_clear) begin
      read_active_q <= 1'b0;
      read_part_q   <= 5'd0;
    end else if (read_begin) begin
      read_active_q <= 1'b1;
      read_part_q   <= 5'd0;
    end else if (read_active_q) begin
      if (read_part_q == LAST_PART) read_active_q <= 1'b0;
      read_part_q <= read_part_q + 5'd1;
    end
  end

  // Normalize every lane
  // The table covers every value of the 5-bit part index, zero past part 16
  wire [TABLE_PARTS*LANES*8-1:0] position_table;
  genvar part;
  genvar lane;
  generate
    for (part = 0; part < TABLE_PARTS; part = part + 1) begin : g_part
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        if (part < PARTS) begin : g_entry
          assign position_table[(part*LANES+lane)*8+:8] = entry_position(part * LANES + lane);
        end else begin : g_pad
          assign position_table[(part*LANES+lane)*8+:8] = 8'd0;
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
  reg [4:0] read_part_s1;
  reg [4:0] norm_part_s1;
  reg [4:0] norm_part_s2;
  reg [4:0] norm_part_s3;
  reg [4:0] norm_part_s4;
  reg [4:0] norm_part_s5;
  reg [415:0] norm_data_s5;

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
  wire shift_right = (shift_q > 7'sd0);
  wire [5:0] right_count = shift_q[5:0] - 6'd1;
  wire [5:0] left_count_norm = 6'd1 - shift_q[5:0];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_norm
      wire [7:0] position = position_table[(read_part_s1*LANES+lane)*8+:8];
      wire [3:0] row = position[7:4];
      wire [3:0] column = position[3:0];
      wire signed [GRAM_W-1:0] raw_re = raw_rdata[lane*LANE_W+:GRAM_W];
      wire signed [GRAM_W-1:0] raw_im = raw_rdata[lane*LANE_W+GRAM_W+:GRAM_W];
      wire [SUM_W-1:0] wide_re = {{(SUM_W - GRAM_W - 8) {raw_re[GRAM_W-1]}}, raw_re, 8'd0};
      wire signed [WIDE_W-1:0] wide_im = {{26{raw_im[GRAM_W-1]}}, raw_im, 8'd0};
      wire [47:0] addend = (row == column) ? proc_rho8_q : 48'd0;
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
        high_rho_s1    <= {{(SUM_W - 48) {1'b0}}, addend[47:SUM_SPLIT]};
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
      wire signed [WIDE_W-1:0] sum_re = half_re_s3 + 62'sd1;
      wire signed [WIDE_W-1:0] sum_im = ~half_im_s3 + 62'sd1;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        lane_diag_s4   <= lane_diag_s3;
        lane_active_s4 <= lane_active_s3;
        round_re_s4    <= {sum_re[WIDE_W-1], sum_re[WIDE_W-1:1]};
        round_im_s4    <= {sum_im[WIDE_W-1], sum_im[WIDE_W-1:1]};
      end

      // Saturate and place the entry
      wire [25:0] sat_re = (round_re_s4 > ENTRY_MAX) ? ENTRY_MAX[25:0] :
          (round_re_s4 < ENTRY_MIN) ? ENTRY_MIN[25:0] : round_re_s4[25:0];
      wire [25:0] sat_im = (round_im_s4 > ENTRY_MAX) ? ENTRY_MAX[25:0] :
          (round_im_s4 < ENTRY_MIN) ? ENTRY_MIN[25:0] : round_im_s4[25:0];

      always @(posedge clk) begin
        if (lane_diag_s4) begin
          norm_data_s5[lane*52+:52] <= {26'd0, lane_active_s4 ? sat_re : IDENTITY};
        end else begin
          norm_data_s5[lane*52+:52] <= lane_active_s4 ? {sat_im, sat_re} : 52'd0;
        end
      end
    end
  endgenerate

  // Hand the PRB to the next engine
  reg [ENGINE_W-1:0] engine_q;
  reg start_q;
  reg [8:0] start_prb_q;
  reg start_hbank_q;
  reg [15:0] start_mask_q;
  reg start_incomplete_q;
  reg [7:0] start_exp_q;
  reg [24:0] start_floor_q;
  reg [51:0] start_extra_q;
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
  reg [5:0] rho_bitlen;
  reg [5:0] sigma_shift;
  reg [23:0] sigma_mant;
  // Only the low 24 bits remain after the shift
  /* verilator lint_off UNUSEDSIGNAL */
  reg [47:0] sigma_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [9:0] sigma_exp_full;
  reg [7:0] sigma_exp;
  integer rho_bit;

  always @(*) begin
    rho_bitlen = 6'd0;
    for (rho_bit = 0; rho_bit < 48; rho_bit = rho_bit + 1) begin
      if (proc_rho8_q[rho_bit]) rho_bitlen = rho_bit[5:0] + 6'd1;
    end
    sigma_shift = (rho_bitlen > 6'd24) ? rho_bitlen - 6'd24 : 6'd0;
    sigma_shifted = proc_rho8_q >> sigma_shift;
    sigma_mant = sigma_shifted[23:0];
    sigma_exp_full = {{2{proc_exp_q[7]}}, proc_exp_q} - 10'sd8 + {4'd0, sigma_shift};
    if (sigma_exp_full > 10'sd127) sigma_exp = 8'h7f;
    else if (sigma_exp_full < -10'sd128) sigma_exp = 8'h80;
    else sigma_exp = sigma_exp_full[7:0];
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
