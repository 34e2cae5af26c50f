// Commit check pipeline

module esm_regs_check (
    clk,
    rst_n,
    new_desc,
    new_layers_used,
    old_desc,
    old_valid,
    table_differs,
    fails
);

  // Include files are shared by every unit, so most of their names go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_desc.vh"
  `include "esm_timing.vh"
  `include "esm_option.vh"
  `include "esm_build.vh"
  `include "esm_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CALC_W = 20;
  localparam integer SYM_COUNT_W = $clog2(SYM_PER_SLOT + 1);
  localparam integer LAYER_KEY_W = DESC_COMB_OFF_W + 2;
  localparam integer CP_PAIRS = SYM_PER_SLOT / 2;
  localparam integer CP_QUADS = (CP_PAIRS + 1) / 2;
  localparam integer FFT_N_MIN = FFT_N_MAX >> FFT_SIZE_4096;
  localparam integer TRANSITION_CYCLES = 128;
  localparam [CALC_W-1:0] POINTS_MIN = FFT_N_MIN[CALC_W-1:0];
  localparam [CALC_W-1:0] TRANSITION_MARGIN = TRANSITION_CYCLES[CALC_W-1:0];
  localparam [CALC_W-1:0] SKEW_MARGIN = PORT_SKEW_MAX[CALC_W-1:0];
  localparam [SYM_COUNT_W-1:0] PRE_DATA_LIMIT = MAX_PRE_PILOT[SYM_COUNT_W-1:0];
  localparam [SYM_COUNT_W-1:0] OCCASION_LIMIT = MAX_OCCASIONS[SYM_COUNT_W-1:0];
  localparam [DESC_SUBBAND_W-1:0] CAL_SUBBANDS_MAX = CAL_MAX_SUBBANDS[DESC_SUBBAND_W-1:0];
  localparam [CADENCE_W-1:0] CADENCE_ONE = 3'd1;
  localparam [CADENCE_W-1:0] CADENCE_TWO = 3'd2;
  localparam [CADENCE_W-1:0] CADENCE_FOUR = 3'd4;
  localparam [CALC_W-1:0] OFFSET_1024 = READOUT_OFFSET_1024[CALC_W-1:0];
  localparam [CALC_W-1:0] OFFSET_2048 = READOUT_OFFSET_2048[CALC_W-1:0];
  localparam [CALC_W-1:0] OFFSET_4096 = READOUT_OFFSET_4096[CALC_W-1:0];

  input clk;
  input rst_n;
  // Only the fields that the checks read are used
  /* verilator lint_off UNUSEDSIGNAL */
  input [DESC_W-1:0] new_desc;
  input [DESC_W-1:0] old_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input [NUM_LAYERS-1:0] new_layers_used;
  input old_valid;
  input table_differs;
  output reg [REG_COMMIT_FAILS_W-1:0] fails;

  // FFT size in points and readout offset
  function [CALC_W-1:0] fft_points;
    input [FFT_SIZE_W-1:0] size;
    begin
      fft_points = POINTS_MIN << size;
    end
  endfunction

  function [CALC_W-1:0] readout_offset;
    input [FFT_SIZE_W-1:0] size;
    begin
      case (size)
        FFT_SIZE_1024: readout_offset = OFFSET_1024;
        FFT_SIZE_2048: readout_offset = OFFSET_2048;
        default: readout_offset = OFFSET_4096;
      endcase
    end
  endfunction

  // Smaller of two CP entries
  function [CP_W-1:0] cp_min2;
    input [CP_W-1:0] first;
    input [CP_W-1:0] second;
    begin
      cp_min2 = (second < first) ? second : first;
    end
  endfunction

  // One, two or four times a value, first and second partial sums
  function [CALC_W-1:0] times_low;
    input [CALC_W-1:0] value;
    input [CADENCE_W-2:0] cadence_low;
    begin
      times_low = (cadence_low[0] ? value : {CALC_W{1'b0}}) +
          (cadence_low[1] ? value << 1 : {CALC_W{1'b0}});
    end
  endfunction

  function [CALC_W-1:0] times_high;
    input [CALC_W-1:0] partial;
    input [CALC_W-1:0] value;
    input cadence_high;
    begin
      times_high = partial + (cadence_high ? value << 2 : {CALC_W{1'b0}});
    end
  endfunction

  // Fields of the new descriptor
  wire [FFT_SIZE_W-1:0] size = new_desc[DESC_FFT_SIZE_LSB+:FFT_SIZE_W];
  wire [CADENCE_W-1:0] cadence = new_desc[DESC_CADENCE_LSB+:CADENCE_W];
  wire [PRB_W-1:0] nprb = new_desc[DESC_NPRB_LSB+:PRB_W];
  wire [BIN_W-1:0] first_bin = new_desc[DESC_FIRST_BIN_LSB+:BIN_W];
  wire comb4 = new_desc[DESC_COMB4_BIT];
  wire tcode_en = new_desc[DESC_TCODE_EN_BIT];
  wire [ANT_W-1:0] cal_ref = new_desc[DESC_CAL_REF_LSB+:ANT_W];
  wire [NUM_ANT-1:0] ant_mask = new_desc[DESC_ANT_MASK_LSB+:NUM_ANT];
  wire [CP_W-1:0] cp0 = new_desc[DESC_CP_LSB+:CP_W];
  wire [DESC_SUBBAND_W-1:0] subbands = new_desc[DESC_CAL_SUBBAND_LSB+:DESC_SUBBAND_W];
  wire [DESC_SB_PRBS_W-1:0] sb_prbs = new_desc[DESC_CAL_SB_PRBS_LSB+:DESC_SB_PRBS_W];
  wire [CALC_W-1:0] points = fft_points(size);

  // Fields of the descriptor it follows
  wire [FFT_SIZE_W-1:0] old_size = old_desc[DESC_FFT_SIZE_LSB+:FFT_SIZE_W];
  wire [CADENCE_W-1:0] old_cadence = old_desc[DESC_CADENCE_LSB+:CADENCE_W];
  wire [PRB_W-1:0] old_nprb = old_desc[DESC_NPRB_LSB+:PRB_W];
  wire [BIN_W-1:0] old_first_bin = old_desc[DESC_FIRST_BIN_LSB+:BIN_W];

  reg [SYM_PER_SLOT-1:0] pilot;
  reg [SYM_PER_SLOT-1:0] data;
  reg [SYM_PER_SLOT-1:0] cal;
  reg [SYM_PER_SLOT-1:0] pre_data;
  reg [SYM_PER_SLOT-1:0] run_start;
  reg [SYM_PER_SLOT-1:0] run_single;
  reg run_long;
  reg seen;
  reg [LAYER_KEY_W-1:0] layer_key[0:NUM_LAYERS-1];
  reg layer_dup;
  reg layer_offset_bad;
  reg [CP_W-1:0] cp_level1[0:CP_PAIRS-1];
  reg [CP_W-1:0] cp_level2[0:CP_QUADS-1];
  integer index;
  integer other;

  // Classify the symbol types and find the occasions
  always @(*) begin
    seen = 1'b0;
    run_long = 1'b0;
    for (index = 0; index < SYM_PER_SLOT; index = index + 1) begin
      pilot[index] = (new_desc[DESC_SYMT_LSB+index*SYMT_W+:SYMT_W] == SYMT_PILOT);
      data[index]  = (new_desc[DESC_SYMT_LSB+index*SYMT_W+:SYMT_W] == SYMT_DATA);
      cal[index]   = (new_desc[DESC_SYMT_LSB+index*SYMT_W+:SYMT_W] == SYMT_CAL);
    end
    for (index = 0; index < SYM_PER_SLOT; index = index + 1) begin
      pre_data[index] = data[index] && !seen;
      seen = seen || pilot[index];
      run_start[index] = pilot[index] && ((index == 0) ? 1'b1 : !pilot[index-1]);
      run_single[index] = run_start[index] &&
          ((index == SYM_PER_SLOT - 1) ? 1'b1 : !pilot[index+1]);
      if (index < SYM_PER_SLOT - 2) begin
        run_long = run_long || (pilot[index] && pilot[index+1] && pilot[index+2]);
      end
    end
  end

  // Compare the pilot keys of every pair of used layers
  always @(*) begin
    layer_dup = 1'b0;
    layer_offset_bad = 1'b0;
    for (index = 0; index < NUM_LAYERS; index = index + 1) begin
      layer_key[index] = {
        new_desc[DESC_COMB_OFF_LSB+index*DESC_COMB_OFF_W+:DESC_COMB_OFF_W],
        new_desc[DESC_FCODE_LSB+index],
        new_desc[DESC_TCODE_LSB+index] && tcode_en
      };
      layer_offset_bad = layer_offset_bad || (new_layers_used[index] && !comb4 &&
          new_desc[DESC_COMB_OFF_LSB+index*DESC_COMB_OFF_W+DESC_COMB_OFF_W-1]);
    end
    for (index = 0; index < NUM_LAYERS; index = index + 1) begin
      for (other = index + 1; other < NUM_LAYERS; other = other + 1) begin
        layer_dup = layer_dup || (new_layers_used[index] && new_layers_used[other] &&
            (layer_key[index] == layer_key[other]));
      end
    end
  end

  // Reduce the CP table to pairs and fours
  always @(*) begin
    for (index = 0; index < CP_PAIRS; index = index + 1) begin
      cp_level1[index] = cp_min2(new_desc[DESC_CP_LSB+2*index*CP_W+:CP_W],
                                 new_desc[DESC_CP_LSB+(2*index+1)*CP_W+:CP_W]);
    end
    cp_level2[0] = cp_min2(cp_level1[0], cp_level1[1]);
    cp_level2[1] = cp_min2(cp_level1[2], cp_level1[3]);
    cp_level2[2] = cp_min2(cp_level1[4], cp_level1[5]);
    cp_level2[3] = cp_level1[6];
  end

  // Stage 1
  reg fft_bad_s1;
  reg cadence_bad_s1;
  reg nprb_zero_s1;
  reg [CALC_W-1:0] points_s1;
  reg [CALC_W-1:0] nprb12_s1;
  reg [CALC_W-1:0] nprb24_s1;
  reg [CALC_W-1:0] offset_s1;
  reg [BIN_W-1:0] first_bin_s1;
  reg [CP_W-1:0] cp_quad_s1[0:CP_QUADS-1];
  reg [SYM_PER_SLOT-1:0] pre_data_s1;
  reg [SYM_PER_SLOT-1:0] run_start_s1;
  reg run_single_s1;
  reg run_long_s1;
  reg tcode_en_s1;
  reg layer_dup_s1;
  reg layer_offset_bad_s1;
  reg cal_ref_bad_s1;
  reg cal_used_s1;
  reg subbands_bad_s1;
  reg [CALC_W-1:0] sb_cover_s1;
  reg [CALC_W-1:0] sb_prbs_s1;
  reg [PRB_W-1:0] nprb_s1;
  reg [CADENCE_W-1:0] cadence_s1;
  reg [CALC_W-1:0] drain_term_s1;
  reg [CALC_W-1:0] start_term_s1;
  reg [CALC_W-1:0] drain_right_s1;
  reg [CALC_W-1:0] old_offset_s1;
  reg [CALC_W-1:0] old_nprb24_s1;
  reg [CADENCE_W-1:0] old_cadence_s1;
  reg old_valid_s1;
  reg prb_table_bad_s1;

  // Split the cadence for the partial sums
  wire [CADENCE_W-2:0] cadence_low_s1 = cadence_s1[CADENCE_W-2:0];
  wire cadence_high_s1 = cadence_s1[CADENCE_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_bad_s1 <= 1'b0;
      cadence_bad_s1 <= 1'b0;
      nprb_zero_s1 <= 1'b0;
      points_s1 <= {CALC_W{1'b0}};
      nprb12_s1 <= {CALC_W{1'b0}};
      nprb24_s1 <= {CALC_W{1'b0}};
      offset_s1 <= {CALC_W{1'b0}};
      first_bin_s1 <= {BIN_W{1'b0}};
      for (index = 0; index < CP_QUADS; index = index + 1) cp_quad_s1[index] <= {CP_W{1'b0}};
      pre_data_s1 <= {SYM_PER_SLOT{1'b0}};
      run_start_s1 <= {SYM_PER_SLOT{1'b0}};
      run_single_s1 <= 1'b0;
      run_long_s1 <= 1'b0;
      tcode_en_s1 <= 1'b0;
      layer_dup_s1 <= 1'b0;
      layer_offset_bad_s1 <= 1'b0;
      cal_ref_bad_s1 <= 1'b0;
      cal_used_s1 <= 1'b0;
      subbands_bad_s1 <= 1'b0;
      sb_cover_s1 <= {CALC_W{1'b0}};
      sb_prbs_s1 <= {CALC_W{1'b0}};
      nprb_s1 <= {PRB_W{1'b0}};
      cadence_s1 <= {CADENCE_W{1'b0}};
      drain_term_s1 <= {CALC_W{1'b0}};
      start_term_s1 <= {CALC_W{1'b0}};
      drain_right_s1 <= {CALC_W{1'b0}};
      old_offset_s1 <= {CALC_W{1'b0}};
      old_nprb24_s1 <= {CALC_W{1'b0}};
      old_cadence_s1 <= {CADENCE_W{1'b0}};
      old_valid_s1 <= 1'b0;
      prb_table_bad_s1 <= 1'b0;
    end else begin
      fft_bad_s1 <= (size > FFT_SIZE_4096);
      cadence_bad_s1 <= !((cadence == CADENCE_ONE) || (cadence == CADENCE_TWO) ||
          (cadence == CADENCE_FOUR));
      nprb_zero_s1 <= (nprb == {PRB_W{1'b0}});
      points_s1 <= points;
      nprb12_s1 <= ({{(CALC_W - PRB_W) {1'b0}}, nprb} << 3) +
          ({{(CALC_W - PRB_W) {1'b0}}, nprb} << 2);
      nprb24_s1 <= ({{(CALC_W - PRB_W) {1'b0}}, nprb} << 4) +
          ({{(CALC_W - PRB_W) {1'b0}}, nprb} << 3);
      offset_s1 <= readout_offset(size);
      first_bin_s1 <= first_bin;
      for (index = 0; index < CP_QUADS; index = index + 1) cp_quad_s1[index] <= cp_level2[index];
      pre_data_s1 <= pre_data;
      run_start_s1 <= run_start;
      run_single_s1 <= |run_single;
      run_long_s1 <= run_long;
      tcode_en_s1 <= tcode_en;
      layer_dup_s1 <= layer_dup;
      layer_offset_bad_s1 <= layer_offset_bad;
      cal_ref_bad_s1 <= (OPT_CAL != 0) && ant_mask[cal_ref];
      cal_used_s1 <= (OPT_CAL != 0) && (|cal);
      subbands_bad_s1 <= (subbands == {DESC_SUBBAND_W{1'b0}}) ||
          (subbands > CAL_SUBBANDS_MAX) || (sb_prbs == {DESC_SB_PRBS_W{1'b0}});
      sb_cover_s1 <= {{(CALC_W - DESC_SB_PRBS_W) {1'b0}}, sb_prbs} *
          {{(CALC_W - DESC_SUBBAND_W) {1'b0}}, subbands};
      sb_prbs_s1 <= {{(CALC_W - DESC_SB_PRBS_W) {1'b0}}, sb_prbs};
      nprb_s1 <= nprb;
      cadence_s1 <= cadence;
      drain_term_s1 <= ({{(CALC_W - CP_W) {1'b0}}, cp0} << 2) + (points << 1);
      start_term_s1 <= {{(CALC_W - CP_W) {1'b0}}, cp0} + points;
      drain_right_s1 <= (fft_points(old_size) << 1) + TRANSITION_MARGIN;
      old_offset_s1 <= readout_offset(old_size) + TRANSITION_MARGIN;
      old_nprb24_s1 <= ({{(CALC_W - PRB_W) {1'b0}}, old_nprb} << 4) +
          ({{(CALC_W - PRB_W) {1'b0}}, old_nprb} << 3);
      old_cadence_s1 <= old_cadence;
      old_valid_s1 <= old_valid;
      prb_table_bad_s1 <= !(|pilot) && (|data) &&
          ((nprb != old_nprb) || (first_bin != old_first_bin) || table_differs);
    end
  end

  // Count the DATA symbols before the first occasion and the occasions
  function [SYM_COUNT_W-1:0] count_bits;
    input [SYM_PER_SLOT-1:0] bits;
    integer position;
    begin
      count_bits = {SYM_COUNT_W{1'b0}};
      for (position = 0; position < SYM_PER_SLOT; position = position + 1) begin
        count_bits = count_bits + {{(SYM_COUNT_W - 1) {1'b0}}, bits[position]};
      end
    end
  endfunction

  // Stage 2
  reg nprb_size_bad_s2;
  reg [CALC_W-1:0] bin_end_s2;
  reg [CALC_W-1:0] points_s2;
  reg [CP_W-1:0] cp_min_s2;
  reg [CALC_W-1:0] readout_need_s2;
  reg pre_pilot_bad_s2;
  reg occ_count_bad_s2;
  reg tcode_bad_s2;
  reg [CALC_W-1:0] drain_partial_s2;
  reg [CALC_W-1:0] start_partial_s2;
  reg [CALC_W-1:0] old_end_s2;
  reg cal_subband_bad_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nprb_size_bad_s2 <= 1'b0;
      bin_end_s2 <= {CALC_W{1'b0}};
      points_s2 <= {CALC_W{1'b0}};
      cp_min_s2 <= {CP_W{1'b0}};
      readout_need_s2 <= {CALC_W{1'b0}};
      pre_pilot_bad_s2 <= 1'b0;
      occ_count_bad_s2 <= 1'b0;
      tcode_bad_s2 <= 1'b0;
      drain_partial_s2 <= {CALC_W{1'b0}};
      start_partial_s2 <= {CALC_W{1'b0}};
      old_end_s2 <= {CALC_W{1'b0}};
      cal_subband_bad_s2 <= 1'b0;
    end else begin
      nprb_size_bad_s2 <= (nprb12_s1 > points_s1);
      bin_end_s2 <= {{(CALC_W - BIN_W) {1'b0}}, first_bin_s1} + nprb12_s1;
      points_s2 <= points_s1;
      cp_min_s2 <= cp_min2(
          cp_min2(cp_quad_s1[0], cp_quad_s1[1]), cp_min2(cp_quad_s1[2], cp_quad_s1[3])
      );
      readout_need_s2 <= offset_s1 + nprb24_s1 + SKEW_MARGIN;
      pre_pilot_bad_s2 <= (count_bits(pre_data_s1) > PRE_DATA_LIMIT);
      occ_count_bad_s2 <= (count_bits(run_start_s1) > OCCASION_LIMIT);
      tcode_bad_s2 <= tcode_en_s1 && run_single_s1;
      drain_partial_s2 <= times_low(drain_term_s1, cadence_low_s1);
      start_partial_s2 <= times_low(start_term_s1 << 2, cadence_low_s1);
      old_end_s2 <= old_offset_s1 + old_nprb24_s1;
      cal_subband_bad_s2 <= cal_used_s1 && (subbands_bad_s1 ||
          ({{(CALC_W - PRB_W) {1'b0}}, nprb_s1} > sb_cover_s1) ||
          ({{(CALC_W - PRB_W) {1'b0}}, nprb_s1} + sb_prbs_s1 <= sb_cover_s1));
    end
  end

  // Stage 3
  reg first_bin_bad_s3;
  reg [CALC_W-1:0] readout_avail_s3;
  reg [CALC_W-1:0] drain_full_s3;
  reg [CALC_W-1:0] start_full_s3;
  reg [CALC_W-1:0] old_end_s3;
  reg cp_lead_bad_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_bin_bad_s3 <= 1'b0;
      readout_avail_s3 <= {CALC_W{1'b0}};
      drain_full_s3 <= {CALC_W{1'b0}};
      start_full_s3 <= {CALC_W{1'b0}};
      old_end_s3 <= {CALC_W{1'b0}};
      cp_lead_bad_s3 <= 1'b0;
    end else begin
      first_bin_bad_s3 <= (bin_end_s2 > points_s2);
      readout_avail_s3 <= {{(CALC_W - CP_W) {1'b0}}, cp_min_s2} + points_s2;
      drain_full_s3 <= times_high(drain_partial_s2, drain_term_s1, cadence_high_s1);
      start_full_s3 <= times_high(start_partial_s2, start_term_s1 << 2, cadence_high_s1);
      old_end_s3 <= old_end_s2 + {{(CALC_W - CADENCE_W) {1'b0}}, cadence_s1};
      cp_lead_bad_s3 <= (times_high(times_low({{(CALC_W - CP_W) {1'b0}}, cp_min_s2}, cadence_low_s1),
                                    {{(CALC_W - CP_W) {1'b0}}, cp_min_s2}, cadence_high_s1) <
                         SKEW_MARGIN + {{(CALC_W - CADENCE_W) {1'b0}}, cadence_s1});
    end
  end

  // Stage 4
  reg [CALC_W-1:0] readout_partial_s4;
  reg [CALC_W-1:0] drain_left_s4;
  reg [CALC_W-1:0] start_left_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readout_partial_s4 <= {CALC_W{1'b0}};
      drain_left_s4 <= {CALC_W{1'b0}};
      start_left_s4 <= {CALC_W{1'b0}};
    end else begin
      readout_partial_s4 <= times_low(readout_avail_s3 << 2, cadence_low_s1);
      drain_left_s4 <= drain_full_s3 + {{(CALC_W - CADENCE_W) {1'b0}}, old_cadence_s1};
      start_left_s4 <= start_full_s3 + {{(CALC_W - CADENCE_W) {1'b0}}, old_cadence_s1};
    end
  end

  // Stage 5
  reg [CALC_W-1:0] readout_full_s5;
  reg drain_bad_s5;
  reg start_bad_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readout_full_s5 <= {CALC_W{1'b0}};
      drain_bad_s5 <= 1'b0;
      start_bad_s5 <= 1'b0;
    end else begin
      readout_full_s5 <= times_high(readout_partial_s4, readout_avail_s3 << 2, cadence_high_s1);
      drain_bad_s5 <= old_valid_s1 && !(drain_left_s4 > drain_right_s1);
      start_bad_s5 <= old_valid_s1 && !(start_left_s4 > old_end_s3);
    end
  end

  // Stage 6
  reg readout_bad_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readout_bad_s6 <= 1'b0;
    end else begin
      readout_bad_s6 <= (readout_need_s2 > readout_full_s5);
    end
  end

  // Collect the failing checks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fails <= {REG_COMMIT_FAILS_W{1'b0}};
    end else begin
      // Bit i holds code i, and codes 0 and 1 are not checks of this pipeline
      fails <= {
        prb_table_bad_s1,
        cp_lead_bad_s3,
        cal_subband_bad_s2,
        start_bad_s5,
        drain_bad_s5,
        cal_ref_bad_s1,
        tcode_bad_s2,
        layer_dup_s1,
        layer_offset_bad_s1,
        run_long_s1,
        occ_count_bad_s2,
        pre_pilot_bad_s2,
        readout_bad_s6,
        first_bin_bad_s3,
        nprb_size_bad_s2,
        nprb_zero_s1,
        cadence_bad_s1,
        fft_bad_s1,
        {REG_COMMIT_FFT_SIZE{1'b0}}
      };
    end
  end

endmodule
