// Descriptor bank registers

module esm_regs_desc (
    clk,
    rst_n,
    wr_en,
    wr_word,
    wr_data,
    wr_mask,
    rd_word,
    layers_used,
    rd_data,
    desc
);

  // Include files are shared by every unit, so most of their names go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_desc.vh"
  `include "esm_regmap.vh"
  `include "esm_regs_words.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HALF_WORD_W = REG_DATA_W / 2;
  localparam integer SYMT_TABLE_W = SYM_PER_SLOT * SYMT_W;
  localparam integer PAGE_TABLE_W = SYM_PER_SLOT * DESC_PAGE_W;
  localparam [GAIN_W-1:0] GAIN_UNITY = REG_D_GAIN_RESET[GAIN_W-1:0];

  // Word indices of the scalar registers
  localparam [WORD_W-1:0] W_FORMAT = REG_D_FORMAT[ADDR_REGION_LSB-1:ADDR_WORD_LSB];
  localparam [WORD_W-1:0] W_CARRIER = REG_D_CARRIER[ADDR_REGION_LSB-1:ADDR_WORD_LSB];
  localparam [WORD_W-1:0] W_NOISE_SCALE = REG_D_NOISE_SCALE[ADDR_REGION_LSB-1:ADDR_WORD_LSB];
  localparam [WORD_W-1:0] W_NOISE_OVR = REG_D_NOISE_OVR[ADDR_REGION_LSB-1:ADDR_WORD_LSB];
  localparam [WORD_W-1:0] W_FLOOR = REG_D_FLOOR[ADDR_REGION_LSB-1:ADDR_WORD_LSB];
  localparam [WORD_W-1:0] W_CAL = REG_D_CAL[ADDR_REGION_LSB-1:ADDR_WORD_LSB];
  localparam [WORD_W-1:0] W_SYMT = REG_D_SYMT[ADDR_REGION_LSB-1:ADDR_WORD_LSB];
  localparam [WORD_W-1:0] W_PAGE = REG_D_PAGE[ADDR_REGION_LSB-1:ADDR_WORD_LSB];
  localparam [WORD_W-1:0] W_COMB_OFF = REG_D_COMB_OFF[ADDR_REGION_LSB-1:ADDR_WORD_LSB];
  localparam [WORD_W-1:0] W_CODES = REG_D_CODES[ADDR_REGION_LSB-1:ADDR_WORD_LSB];
  localparam [WORD_W-1:0] W_ANT_MASK0 = REG_D_ANT_MASK0[ADDR_REGION_LSB-1:ADDR_WORD_LSB];
  localparam [WORD_W-1:0] W_ANT_MASK1 = REG_D_ANT_MASK1[ADDR_REGION_LSB-1:ADDR_WORD_LSB];
  localparam integer SMOOTH_COEFS = SMOOTH_SETS * SMOOTH_TAPS;

  input clk;
  input rst_n;
  input wr_en;
  input [WORD_W-1:0] wr_word;
  input [REG_DATA_W-1:0] wr_data;
  input [REG_DATA_W-1:0] wr_mask;
  input [WORD_W-1:0] rd_word;
  input [NUM_LAYERS-1:0] layers_used;
  output reg [REG_DATA_W-1:0] rd_data;
  output [DESC_W-1:0] desc;

  reg [DESC_W-1:0] desc_q;
  reg [REG_DATA_W-1:0] view;
  integer index;

  // Merge the strobed bits of a write into a register view
  function [REG_DATA_W-1:0] merge;
    input [REG_DATA_W-1:0] old_value;
    input [REG_DATA_W-1:0] new_value;
    input [REG_DATA_W-1:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  // Merge the write into one CP entry
  function [CP_W-1:0] merge_cp;
    input [CP_W-1:0] old_value;
    begin
      merge_cp = (old_value & ~wr_mask[CP_W-1:0]) | (wr_data[CP_W-1:0] & wr_mask[CP_W-1:0]);
    end
  endfunction

  // Merge the write into one half-word entry
  function [HALF_WORD_W-1:0] merge_half;
    input [HALF_WORD_W-1:0] old_value;
    begin
      merge_half = (old_value & ~wr_mask[HALF_WORD_W-1:0]) |
          (wr_data[HALF_WORD_W-1:0] & wr_mask[HALF_WORD_W-1:0]);
    end
  endfunction

  // Register views of the scalar fields
  reg [REG_DATA_W-1:0] view_format;
  reg [REG_DATA_W-1:0] view_carrier;
  reg [REG_DATA_W-1:0] view_noise_ovr;
  reg [REG_DATA_W-1:0] view_cal;
  reg [REG_DATA_W-1:0] view_codes;
  wire [REG_DATA_W-1:0] view_noise_scale = {
    {(REG_DATA_W - DESC_SCALE_W) {1'b0}}, desc_q[DESC_NOISE_SCALE_LSB+:DESC_SCALE_W]
  };
  wire [REG_DATA_W-1:0] view_floor = {
    {(REG_DATA_W - DESC_FLOOR_W) {1'b0}}, desc_q[DESC_FLOOR_LSB+:DESC_FLOOR_W]
  };
  wire [REG_DATA_W-1:0] view_symt = {
    {(REG_DATA_W - SYMT_TABLE_W) {1'b0}}, desc_q[DESC_SYMT_LSB+:SYMT_TABLE_W]
  };
  wire [REG_DATA_W-1:0] view_page = {
    {(REG_DATA_W - PAGE_TABLE_W) {1'b0}}, desc_q[DESC_PAGE_LSB+:PAGE_TABLE_W]
  };
  wire [REG_DATA_W-1:0] view_comb_off = desc_q[DESC_COMB_OFF_LSB+:NUM_LAYERS*DESC_COMB_OFF_W];
  wire [REG_DATA_W-1:0] view_ant_mask0 = desc_q[DESC_ANT_MASK_LSB+:REG_DATA_W];
  wire [REG_DATA_W-1:0] view_ant_mask1 = desc_q[DESC_ANT_MASK_LSB+REG_DATA_W+:REG_DATA_W];

  always @(*) begin
    view_format = {REG_DATA_W{1'b0}};
    view_format[REG_D_NOISE_OVR_EN_BIT] = desc_q[DESC_NOISE_OVR_EN_BIT];
    view_format[REG_D_TCODE_EN_BIT] = desc_q[DESC_TCODE_EN_BIT];
    view_format[REG_D_COMB4_BIT] = desc_q[DESC_COMB4_BIT];
    view_format[REG_D_CADENCE_LSB+:CADENCE_W] = desc_q[DESC_CADENCE_LSB+:CADENCE_W];
    view_format[REG_D_FFT_SIZE_LSB+:FFT_SIZE_W] = desc_q[DESC_FFT_SIZE_LSB+:FFT_SIZE_W];

    view_carrier = {REG_DATA_W{1'b0}};
    view_carrier[REG_D_FIRST_BIN_LSB+:BIN_W] = desc_q[DESC_FIRST_BIN_LSB+:BIN_W];
    view_carrier[REG_D_NPRB_LSB+:PRB_W] = desc_q[DESC_NPRB_LSB+:PRB_W];

    view_noise_ovr = {REG_DATA_W{1'b0}};
    view_noise_ovr[REG_D_NOISE_EXP_LSB+:EXP_W] = desc_q[DESC_NOISE_OVR_EXP_LSB+:EXP_W];
    view_noise_ovr[REG_D_NOISE_MANT_LSB+:DESC_NOISE_MANT_W] =
        desc_q[DESC_NOISE_OVR_MANT_LSB+:DESC_NOISE_MANT_W];

    view_cal = {REG_DATA_W{1'b0}};
    view_cal[REG_D_CAL_SB_PRBS_LSB+:DESC_SB_PRBS_W] = desc_q[DESC_CAL_SB_PRBS_LSB+:DESC_SB_PRBS_W];
    view_cal[REG_D_CAL_SUBBAND_LSB+:DESC_SUBBAND_W] = desc_q[DESC_CAL_SUBBAND_LSB+:DESC_SUBBAND_W];
    view_cal[REG_D_CAL_SWEEPS_LSB+:DESC_SWEEPS_W] = desc_q[DESC_CAL_SWEEPS_LSB+:DESC_SWEEPS_W];
    view_cal[REG_D_CAL_REF_LSB+:ANT_W] = desc_q[DESC_CAL_REF_LSB+:ANT_W];

    view_codes = {REG_DATA_W{1'b0}};
    view_codes[REG_D_TCODE_LSB+:NUM_LAYERS] = desc_q[DESC_TCODE_LSB+:NUM_LAYERS];
    view_codes[REG_D_FCODE_LSB+:NUM_LAYERS] = desc_q[DESC_FCODE_LSB+:NUM_LAYERS];
  end

  // Merge the write into each register view, whose reserved bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REG_DATA_W-1:0] new_format = merge(view_format, wr_data, wr_mask);
  wire [REG_DATA_W-1:0] new_carrier = merge(view_carrier, wr_data, wr_mask);
  wire [REG_DATA_W-1:0] new_noise_scale = merge(view_noise_scale, wr_data, wr_mask);
  wire [REG_DATA_W-1:0] new_noise_ovr = merge(view_noise_ovr, wr_data, wr_mask);
  wire [REG_DATA_W-1:0] new_floor = merge(view_floor, wr_data, wr_mask);
  wire [REG_DATA_W-1:0] new_cal = merge(view_cal, wr_data, wr_mask);
  wire [REG_DATA_W-1:0] new_symt = merge(view_symt, wr_data, wr_mask);
  wire [REG_DATA_W-1:0] new_page = merge(view_page, wr_data, wr_mask);
  wire [REG_DATA_W-1:0] new_comb_off = merge(view_comb_off, wr_data, wr_mask);
  wire [REG_DATA_W-1:0] new_codes = merge(view_codes, wr_data, wr_mask);
  wire [REG_DATA_W-1:0] new_ant_mask0 = merge(view_ant_mask0, wr_data, wr_mask);
  wire [REG_DATA_W-1:0] new_ant_mask1 = merge(view_ant_mask1, wr_data, wr_mask);
  /* verilator lint_on UNUSEDSIGNAL */

  // Split the word index into array indices
  wire [WORD_W-1:0] wr_cp_index = wr_word - W_D_CP;
  wire [WORD_W-1:0] wr_gain_index = wr_word - W_D_GAIN;
  wire [WORD_W-1:0] wr_smooth_index = wr_word - W_D_SMOOTH;
  wire [WORD_W-1:0] rd_cp_index = rd_word - W_D_CP;
  wire [WORD_W-1:0] rd_gain_index = rd_word - W_D_GAIN;
  wire [WORD_W-1:0] rd_smooth_index = rd_word - W_D_SMOOTH;

  // Write the addressed register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q <= {DESC_W{1'b0}};
      for (index = 0; index < NUM_ANT; index = index + 1) begin
        desc_q[DESC_GAIN_LSB+index*GAIN_W+:GAIN_W] <= GAIN_UNITY;
      end
    end else if (wr_en) begin
      if (wr_word == W_FORMAT) begin
        desc_q[DESC_FFT_SIZE_LSB+:FFT_SIZE_W] <= new_format[REG_D_FFT_SIZE_LSB+:FFT_SIZE_W];
        desc_q[DESC_CADENCE_LSB+:CADENCE_W] <= new_format[REG_D_CADENCE_LSB+:CADENCE_W];
        desc_q[DESC_COMB4_BIT] <= new_format[REG_D_COMB4_BIT];
        desc_q[DESC_TCODE_EN_BIT] <= new_format[REG_D_TCODE_EN_BIT];
        desc_q[DESC_NOISE_OVR_EN_BIT] <= new_format[REG_D_NOISE_OVR_EN_BIT];
      end
      if (wr_word == W_CARRIER) begin
        desc_q[DESC_NPRB_LSB+:PRB_W] <= new_carrier[REG_D_NPRB_LSB+:PRB_W];
        desc_q[DESC_FIRST_BIN_LSB+:BIN_W] <= new_carrier[REG_D_FIRST_BIN_LSB+:BIN_W];
      end
      if (wr_word == W_NOISE_SCALE) begin
        desc_q[DESC_NOISE_SCALE_LSB+:DESC_SCALE_W] <= new_noise_scale[DESC_SCALE_W-1:0];
      end
      if (wr_word == W_NOISE_OVR) begin
        desc_q[DESC_NOISE_OVR_MANT_LSB+:DESC_NOISE_MANT_W] <=
            new_noise_ovr[REG_D_NOISE_MANT_LSB+:DESC_NOISE_MANT_W];
        desc_q[DESC_NOISE_OVR_EXP_LSB+:EXP_W] <= new_noise_ovr[REG_D_NOISE_EXP_LSB+:EXP_W];
      end
      if (wr_word == W_FLOOR) begin
        desc_q[DESC_FLOOR_LSB+:DESC_FLOOR_W] <= new_floor[DESC_FLOOR_W-1:0];
      end
      if (wr_word == W_CAL) begin
        desc_q[DESC_CAL_REF_LSB+:ANT_W] <= new_cal[REG_D_CAL_REF_LSB+:ANT_W];
        desc_q[DESC_CAL_SWEEPS_LSB+:DESC_SWEEPS_W] <= new_cal[REG_D_CAL_SWEEPS_LSB+:DESC_SWEEPS_W];
        desc_q[DESC_CAL_SUBBAND_LSB+:DESC_SUBBAND_W] <=
            new_cal[REG_D_CAL_SUBBAND_LSB+:DESC_SUBBAND_W];
        desc_q[DESC_CAL_SB_PRBS_LSB+:DESC_SB_PRBS_W] <=
            new_cal[REG_D_CAL_SB_PRBS_LSB+:DESC_SB_PRBS_W];
      end
      if (wr_word == W_SYMT) begin
        desc_q[DESC_SYMT_LSB+:SYMT_TABLE_W] <= new_symt[SYMT_TABLE_W-1:0];
      end
      if (wr_word == W_PAGE) begin
        desc_q[DESC_PAGE_LSB+:PAGE_TABLE_W] <= new_page[PAGE_TABLE_W-1:0];
      end
      if (wr_word == W_COMB_OFF) begin
        desc_q[DESC_COMB_OFF_LSB+:NUM_LAYERS*DESC_COMB_OFF_W] <= new_comb_off;
      end
      if (wr_word == W_CODES) begin
        desc_q[DESC_FCODE_LSB+:NUM_LAYERS] <= new_codes[REG_D_FCODE_LSB+:NUM_LAYERS];
        desc_q[DESC_TCODE_LSB+:NUM_LAYERS] <= new_codes[REG_D_TCODE_LSB+:NUM_LAYERS];
      end
      if (wr_word == W_ANT_MASK0) begin
        desc_q[DESC_ANT_MASK_LSB+:REG_DATA_W] <= new_ant_mask0;
      end
      if (wr_word == W_ANT_MASK1) begin
        desc_q[DESC_ANT_MASK_LSB+REG_DATA_W+:REG_DATA_W] <= new_ant_mask1;
      end

      // Array entries
      for (index = 0; index < SYM_PER_SLOT; index = index + 1) begin
        if (wr_cp_index == index[WORD_W-1:0]) begin
          desc_q[DESC_CP_LSB+index*CP_W+:CP_W] <= merge_cp(desc_q[DESC_CP_LSB+index*CP_W+:CP_W]);
        end
      end
      for (index = 0; index < NUM_ANT; index = index + 1) begin
        if (wr_gain_index == index[WORD_W-1:0]) begin
          desc_q[DESC_GAIN_LSB+index*GAIN_W+:GAIN_W] <=
              merge_half(desc_q[DESC_GAIN_LSB+index*GAIN_W+:GAIN_W]);
        end
      end
      for (index = 0; index < SMOOTH_COEFS; index = index + 1) begin
        if (wr_smooth_index == index[WORD_W-1:0]) begin
          desc_q[DESC_SMOOTH_LSB+index*COEF_W+:COEF_W] <=
              merge_half(desc_q[DESC_SMOOTH_LSB+index*COEF_W+:COEF_W]);
        end
      end
    end
  end

  // Select the register view of the read word
  always @(*) begin
    view = {REG_DATA_W{1'b0}};
    case (rd_word)
      W_FORMAT: view = view_format;
      W_CARRIER: view = view_carrier;
      W_NOISE_SCALE: view = view_noise_scale;
      W_NOISE_OVR: view = view_noise_ovr;
      W_FLOOR: view = view_floor;
      W_CAL: view = view_cal;
      W_SYMT: view = view_symt;
      W_PAGE: view = view_page;
      W_COMB_OFF: view = view_comb_off;
      W_CODES: view = view_codes;
      W_ANT_MASK0: view = view_ant_mask0;
      W_ANT_MASK1: view = view_ant_mask1;
      W_D_LAYERS_USED: view = {{(REG_DATA_W - NUM_LAYERS) {1'b0}}, layers_used};
      default: view = {REG_DATA_W{1'b0}};
    endcase
    for (index = 0; index < SYM_PER_SLOT; index = index + 1) begin
      if (rd_cp_index == index[WORD_W-1:0])
        view = {{(REG_DATA_W - CP_W) {1'b0}}, desc_q[DESC_CP_LSB+index*CP_W+:CP_W]};
    end
    for (index = 0; index < NUM_ANT; index = index + 1) begin
      if (rd_gain_index == index[WORD_W-1:0])
        view = {{(REG_DATA_W - GAIN_W) {1'b0}}, desc_q[DESC_GAIN_LSB+index*GAIN_W+:GAIN_W]};
    end
    for (index = 0; index < SMOOTH_COEFS; index = index + 1) begin
      if (rd_smooth_index == index[WORD_W-1:0])
        view = {{(REG_DATA_W - COEF_W) {1'b0}}, desc_q[DESC_SMOOTH_LSB+index*COEF_W+:COEF_W]};
    end
  end

  // Register the read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data <= {REG_DATA_W{1'b0}};
    end else begin
      rd_data <= view;
    end
  end

  assign desc = desc_q;

endmodule
