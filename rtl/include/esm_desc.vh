// Descriptor bank bus exported by the register file

// Symbol types in the symbol type table
localparam integer SYMT_W = 2;
localparam [SYMT_W-1:0] SYMT_EMPTY = 2'd0;
localparam [SYMT_W-1:0] SYMT_DATA = 2'd1;
localparam [SYMT_W-1:0] SYMT_PILOT = 2'd2;
localparam [SYMT_W-1:0] SYMT_CAL = 2'd3;

// Descriptor banks
localparam integer DESC_BANKS = 2;

// Field widths
localparam integer DESC_PAGE_W = 2;
localparam integer DESC_COMB_OFF_W = 2;
localparam integer DESC_NOISE_MANT_W = 16;
localparam integer DESC_SCALE_W = 16;
localparam integer DESC_FLOOR_W = 24;
localparam integer DESC_SWEEPS_W = 4;
localparam integer DESC_SUBBAND_W = 4;
localparam integer DESC_SB_PRBS_W = 9;

// Scalar fields
localparam integer DESC_FFT_SIZE_LSB = 0;
localparam integer DESC_CADENCE_LSB = 2;
localparam integer DESC_NPRB_LSB = 5;
localparam integer DESC_FIRST_BIN_LSB = 14;
localparam integer DESC_COMB4_BIT = 26;
localparam integer DESC_TCODE_EN_BIT = 27;
localparam integer DESC_NOISE_OVR_EN_BIT = 28;
localparam integer DESC_NOISE_SCALE_LSB = 29;
localparam integer DESC_NOISE_OVR_MANT_LSB = 45;
localparam integer DESC_NOISE_OVR_EXP_LSB = 61;
localparam integer DESC_FLOOR_LSB = 69;
localparam integer DESC_CAL_REF_LSB = 93;
localparam integer DESC_CAL_SWEEPS_LSB = 99;
localparam integer DESC_CAL_SUBBAND_LSB = 103;

// Per-symbol tables, entry s at LSB + s * width
localparam integer DESC_CP_LSB = 107;
localparam integer DESC_SYMT_LSB = 247;
localparam integer DESC_PAGE_LSB = 275;

// Per-layer pilot map, entry l at LSB + l * width
localparam integer DESC_COMB_OFF_LSB = 303;
localparam integer DESC_FCODE_LSB = 335;
localparam integer DESC_TCODE_LSB = 351;

// Per-antenna fields, entry a at LSB + a * width
localparam integer DESC_ANT_MASK_LSB = 367;
localparam integer DESC_GAIN_LSB = 431;

// Smoothing coefficients, set e tap t at LSB + (e * SMOOTH_TAPS + t) * COEF_W
localparam integer DESC_SMOOTH_LSB = 1455;

// Subband size of calibration, appended after the smoothing coefficients
localparam integer DESC_CAL_SB_PRBS_LSB = 3247;

localparam integer DESC_W = 3256;
