// Slice link word and combined word

// Lane layout, eight complex lanes per cycle
localparam integer LANE_RE_LSB = 0;
localparam integer LANE_IM_LSB = 24;
localparam integer LANES_W = 384;
// Lane index within a word
localparam integer LANE_IDX_W = 3;

// Link word fields
localparam integer LINK_DATA_LSB = 0;
localparam integer LINK_EXP_LSB = 384;
localparam integer LINK_TAG_LSB = 392;
localparam integer LINK_VALID_BIT = 424;
localparam integer LINK_OK_BIT = 425;
localparam integer LINK_NOISE_MANT_LSB = 426;
localparam integer LINK_NOISE_EXP_LSB = 450;
localparam integer LINK_NOISE_CNT_LSB = 458;
localparam integer LINK_PART_LSB = 461;
localparam integer LINK_PART_W = 5;
localparam integer LINK_W = 466;

// Empty exponent of an absent contribution
localparam signed [EXP_W-1:0] EXP_EMPTY = -8'sd128;

// Combined lanes, grown by one bit per tree level
localparam integer CMB_MANT_W = 28;
localparam integer CMB_LANE_RE_LSB = 0;
localparam integer CMB_LANE_IM_LSB = 28;
localparam integer CMB_LANES_W = 448;
