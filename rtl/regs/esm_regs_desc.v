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
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = 10;
  localparam [15:0] GAIN_UNITY = REG_D_GAIN_RESET[15:0];

  // Word indices of the window
  localparam [WORD_W-1:0] W_FORMAT = REG_D_FORMAT[11:2];
  localparam [WORD_W-1:0] W_CARRIER = REG_D_CARRIER[11:2];
  localparam [WORD_W-1:0] W_NOISE_SCALE = REG_D_NOISE_SCALE[11:2];
  localparam [WORD_W-1:0] W_NOISE_OVR = REG_D_NOISE_OVR[11:2];
  localparam [WORD_W-1:0] W_FLOOR = REG_D_FLOOR[11:2];
  localparam [WORD_W-1:0] W_CAL = REG_D_CAL[11:2];
  localparam [WORD_W-1:0] W_SYMT = REG_D_SYMT[11:2];
  localparam [WORD_W-1:0] W_PAGE = REG_D_PAGE[11:2];
  localparam [WORD_W-1:0] W_COMB_OFF = REG_D_COMB_OFF[11:2];
  localparam [WORD_W-1:0] W_CODES = REG_D_CODES[11:2];
  localparam [WORD_W-1:0] W_ANT_MASK0 = REG_D_ANT_MASK0[11:2];
  localparam [WORD_W-1:0] W_ANT_MASK1 = REG_D_ANT_MASK1[11:2];
  localparam [WORD_W-1:0] W_LAYERS_USED = REG_D_LAYERS_USED[11:2];
  localparam [WORD_W-1:0] W_CP = REG_D_CP_BASE[11:2];
  localparam [WORD_W-1:0] W_GAIN = REG_D_GAIN_BASE[11:2];
  localparam [WORD_W-1:0] W_SMOOTH = REG_D_SMOOTH_BASE[11:2];
  localparam integer SMOOTH_COEFS = SMOOTH_SETS * SMOOTH_TAPS;

  input clk;
  input rst_n;
  input wr_en;
  input [WORD_W-1:0] wr_word;
  input [31:0] wr_data;
  input [31:0] wr_mask;
  input [WORD_W-1:0] rd_word;
  input [NUM_LAYERS-1:0] layers_used;
  output reg [31:0] rd_data;
  output [DESC_W-1:0] desc;

  reg [DESC_W-1:0] desc_q;
  reg [31:0] view;
  integer index;

  // Merge the strobed bits of a write into a register view
  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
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

  // Merge the write into one 16-bit entry
  function [15:0] merge_half;
    input [15:0] old_value;
    begin
      merge_half = (old_value & ~wr_mask[15:0]) | (wr_data[15:0] & wr_mask[15:0]);
    end
  endfunction

  // Register views of the scalar fields
  wire [31:0] view_format = {
    21'd0,
    desc_q[DESC_NOISE_OVR_EN_BIT],
    desc_q[DESC_TCODE_EN_BIT],
    desc_q[DESC_COMB4_BIT],
    1'b0,
    desc_q[DESC_CADENCE_LSB+:CADENCE_W],
    2'd0,
    desc_q[DESC_FFT_SIZE_LSB+:FFT_SIZE_W]
  };
  wire [31:0] view_carrier = {
    4'd0, desc_q[DESC_FIRST_BIN_LSB+:BIN_W], 7'd0, desc_q[DESC_NPRB_LSB+:PRB_W]
  };
  wire [31:0] view_noise_scale = {16'd0, desc_q[DESC_NOISE_SCALE_LSB+:DESC_SCALE_W]};
  wire [31:0] view_noise_ovr = {
    8'd0, desc_q[DESC_NOISE_OVR_EXP_LSB+:EXP_W], desc_q[DESC_NOISE_OVR_MANT_LSB+:DESC_NOISE_MANT_W]
  };
  wire [31:0] view_floor = {8'd0, desc_q[DESC_FLOOR_LSB+:DESC_FLOOR_W]};
  wire [31:0] view_cal = {
    3'd0,
    desc_q[DESC_CAL_SB_PRBS_LSB+:DESC_SB_PRBS_W],
    desc_q[DESC_CAL_SUBBAND_LSB+:DESC_SUBBAND_W],
    4'd0,
    desc_q[DESC_CAL_SWEEPS_LSB+:DESC_SWEEPS_W],
    2'd0,
    desc_q[DESC_CAL_REF_LSB+:ANT_W]
  };
  wire [31:0] view_symt = {4'd0, desc_q[DESC_SYMT_LSB+:SYM_PER_SLOT*SYMT_W]};
  wire [31:0] view_page = {4'd0, desc_q[DESC_PAGE_LSB+:SYM_PER_SLOT*DESC_PAGE_W]};
  wire [31:0] view_comb_off = desc_q[DESC_COMB_OFF_LSB+:NUM_LAYERS*DESC_COMB_OFF_W];
  wire [31:0] view_codes = {desc_q[DESC_TCODE_LSB+:NUM_LAYERS], desc_q[DESC_FCODE_LSB+:NUM_LAYERS]};
  wire [31:0] view_ant_mask0 = desc_q[DESC_ANT_MASK_LSB+:32];
  wire [31:0] view_ant_mask1 = desc_q[DESC_ANT_MASK_LSB+32+:32];

  // Merge the write into each register view, whose reserved bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] new_format = merge(view_format, wr_data, wr_mask);
  wire [31:0] new_carrier = merge(view_carrier, wr_data, wr_mask);
  wire [31:0] new_noise_scale = merge(view_noise_scale, wr_data, wr_mask);
  wire [31:0] new_noise_ovr = merge(view_noise_ovr, wr_data, wr_mask);
  wire [31:0] new_floor = merge(view_floor, wr_data, wr_mask);
  wire [31:0] new_cal = merge(view_cal, wr_data, wr_mask);
  wire [31:0] new_symt = merge(view_symt, wr_data, wr_mask);
  wire [31:0] new_page = merge(view_page, wr_data, wr_mask);
  wire [31:0] new_comb_off = merge(view_comb_off, wr_data, wr_mask);
  wire [31:0] new_codes = merge(view_codes, wr_data, wr_mask);
  wire [31:0] new_ant_mask0 = merge(view_ant_mask0, wr_data, wr_mask);
  wire [31:0] new_ant_mask1 = merge(view_ant_mask1, wr_data, wr_mask);
  /* verilator lint_on UNUSEDSIGNAL */

  // Split the word index into array indices
  wire [WORD_W-1:0] wr_cp_index = wr_word - W_CP;
  wire [WORD_W-1:0] wr_gain_index = wr_word - W_GAIN;
  wire [WORD_W-1:0] wr_smooth_index = wr_word - W_SMOOTH;
  wire [WORD_W-1:0] rd_cp_index = rd_word - W_CP;
  wire [WORD_W-1:0] rd_gain_index = rd_word - W_GAIN;
  wire [WORD_W-1:0] rd_smooth_index = rd_word - W_SMOOTH;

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
        desc_q[DESC_SYMT_LSB+:SYM_PER_SLOT*SYMT_W] <= new_symt[SYM_PER_SLOT*SYMT_W-1:0];
      end
      if (wr_word == W_PAGE) begin
        desc_q[DESC_PAGE_LSB+:SYM_PER_SLOT*DESC_PAGE_W] <= new_page[SYM_PER_SLOT*DESC_PAGE_W-1:0];
      end
      if (wr_word == W_COMB_OFF) begin
        desc_q[DESC_COMB_OFF_LSB+:NUM_LAYERS*DESC_COMB_OFF_W] <= new_comb_off;
      end
      if (wr_word == W_CODES) begin
        desc_q[DESC_FCODE_LSB+:NUM_LAYERS] <= new_codes[REG_D_FCODE_LSB+:NUM_LAYERS];
        desc_q[DESC_TCODE_LSB+:NUM_LAYERS] <= new_codes[REG_D_TCODE_LSB+:NUM_LAYERS];
      end
      if (wr_word == W_ANT_MASK0) begin
        desc_q[DESC_ANT_MASK_LSB+:32] <= new_ant_mask0;
      end
      if (wr_word == W_ANT_MASK1) begin
        desc_q[DESC_ANT_MASK_LSB+32+:32] <= new_ant_mask1;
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
    view = 32'd0;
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
      W_LAYERS_USED: view = {16'd0, layers_used};
      default: view = 32'd0;
    endcase
    for (index = 0; index < SYM_PER_SLOT; index = index + 1) begin
      if (rd_cp_index == index[WORD_W-1:0]) view = {22'd0, desc_q[DESC_CP_LSB+index*CP_W+:CP_W]};
    end
    for (index = 0; index < NUM_ANT; index = index + 1) begin
      if (rd_gain_index == index[WORD_W-1:0])
        view = {16'd0, desc_q[DESC_GAIN_LSB+index*GAIN_W+:GAIN_W]};
    end
    for (index = 0; index < SMOOTH_COEFS; index = index + 1) begin
      if (rd_smooth_index == index[WORD_W-1:0])
        view = {16'd0, desc_q[DESC_SMOOTH_LSB+index*COEF_W+:COEF_W]};
    end
  end

  // Register the read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data <= 32'd0;
    end else begin
      rd_data <= view;
    end
  end

  assign desc = desc_q;

endmodule
