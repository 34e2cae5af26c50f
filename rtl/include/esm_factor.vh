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
