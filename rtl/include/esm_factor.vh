// Factor record, fourteen 512-bit words per PRB

localparam integer FAC_WORD_W = 512;
localparam integer FAC_WORDS = 14;
localparam integer FAC_WORD_IDX_W = 4;
localparam integer FAC_L_ENTRIES = 120;
localparam integer FAC_L_PER_WORD = 10;
localparam integer FAC_L_WORDS = 12;
localparam integer FAC_DINV_WORD = 12;
localparam integer FAC_META_WORD = 13;

// Reciprocal entry in word 12
localparam integer FAC_DINV_MANT_W = 24;
localparam integer FAC_DINV_ENTRY_W = 32;

// Column exponent in the meta word
localparam integer FAC_COLEXP_W = 8;

// Meta word fields
localparam integer FAC_COLEXP_LSB = 0;
localparam integer FAC_EXP_LSB = 120;
localparam integer FAC_MASK_LSB = 128;
localparam integer FAC_FLOORED_LSB = 144;
localparam integer FAC_VALID_BIT = 160;
localparam integer FAC_INCOMPLETE_BIT = 161;

// Regularization and occasion fields for the SINR unit
localparam integer FAC_SIGMA_MANT_LSB = 168;
localparam integer FAC_SIGMA_MANT_W = 24;
localparam integer FAC_SIGMA_EXP_LSB = 192;
localparam integer FAC_SLOT_LSB = 200;
localparam integer FAC_OCCASION_BIT = 210;
localparam integer FAC_NPRB_LSB = 211;

// Slot, occasion bit and PRB count of an occasion
localparam integer FAC_OCCASION_W = 20;
// SINR fields from the sigma mantissa up
localparam integer FAC_EXTRA_W = 52;

// L entry, a complex pair of 24-bit parts
localparam integer FAC_L_ENTRY_W = 48;
// Slot of an L entry within its word
localparam integer FAC_L_SLOT_W = 4;
// L entries of one record word
localparam integer FAC_L_WORD_W = 480;

// LDL^H normalized entry
localparam integer LDL_ENTRY_W = 26;
// Complex normalized entry
localparam integer LDL_ENTRY_CPLX_W = 52;
// One Gram part of normalized entries
localparam integer LDL_LOAD_W = 416;
// Pivot and pivot floor
localparam integer LDL_PIVOT_W = 25;
// Bit length of a pivot
localparam integer LDL_BITLEN_W = 5;
// Strictly lower entry index
localparam integer LDL_LOWER_W = 7;
// Upper-triangle Gram entry index
localparam integer LDL_UPPER_W = 8;
// Accumulator of the engine
localparam integer LDL_ACC_W = 32;

// Reciprocal seed table: index, seed and the reciprocal of a count
localparam integer RECIP_SEED_INDEX_W = 7;
localparam integer RECIP_SEED_W = 12;
localparam integer RECIP_COUNT_RECIP_W = 17;

// Factor RAM banks
localparam integer FAC_BANKS = 2;

// SINR diagonal term q
localparam integer SINR_Q_W = 44;
// SINR code in 1/256 dB
localparam integer SINR_CODE_W = 16;
