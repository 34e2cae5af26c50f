// Output TUSER layouts

// Layer stream
localparam integer LTU_SLOT_LSB = 0;
localparam integer LTU_SYM_LSB = 10;
localparam integer LTU_PRB_LSB = 14;
localparam integer LTU_SC_LSB = 23;
localparam integer LTU_EXP_LSB = 27;
localparam integer LTU_FLOORED_BIT = 35;
localparam integer LTU_INCOMPLETE_BIT = 36;
localparam integer LTU_FLUSH_BIT = 37;
localparam integer LTU_DROPPED_BIT = 38;
localparam integer LTU_BACKLOG_BIT = 39;
localparam integer LAYER_TUSER_W = 40;
localparam integer LAYER_TDATA_W = 512;
localparam integer LAYER_TKEEP_W = 64;

// SINR stream
localparam integer STU_SLOT_LSB = 0;
localparam integer STU_PRB_LSB = 10;
localparam integer STU_OCCASION_BIT = 19;
localparam integer STU_FLUSH_BIT = 20;
localparam integer STU_FLOORED_LSB = 21;
localparam integer SINR_TUSER_W = 37;
localparam integer SINR_TDATA_W = 256;
localparam integer SINR_TKEEP_W = 32;
