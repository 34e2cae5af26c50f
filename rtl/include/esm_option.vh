// Readback bus, calibration and export formats

// Readback request kinds
localparam integer RB_KIND_W = 1;
localparam [RB_KIND_W-1:0] RB_KIND_H = 1'b0;
localparam [RB_KIND_W-1:0] RB_KIND_CAL = 1'b1;

// Readback word: 256 data bits, int8 exponent, ok flag
localparam integer RB_DATA_W = 256;
localparam integer RB_WORDS_W = 6;
localparam integer RB_FIFO_DEPTH = 16;
localparam integer RB_H_WORDS = 8;

// Calibration response lanes in a readback word, receive antenna r at r * CAL_RESP_W
localparam integer CAL_MANT_W = 24;
localparam integer CAL_RESP_W = 48;
localparam integer CAL_RESP_RE_LSB = 0;
localparam integer CAL_RESP_IM_LSB = 24;
localparam integer CAL_ACC_W = 64;
localparam integer CAL_MAX_SUBBANDS = 8;
localparam integer CAL_SB_W = 3;
localparam integer CAL_STEP_W = 2;
localparam integer CAL_GROUP_W = 4;
localparam integer CAL_ADVANCE_DELAY = 64;

// Corrections: int20 I and Q with 14 fraction bits, I in 19:0
localparam integer COR_W = 40;
localparam integer COR_FRAC = 14;
localparam [COR_W-1:0] COR_UNITY = 40'h00000_04000;
localparam integer COR_RD_LAT = 2;

// Export record and burst geometry
localparam integer EXP_BEAT_BYTES = 32;
localparam integer EXP_PRB_BEATS = 128;
localparam integer EXP_BURST_BEATS = 16;
localparam integer EXP_HEADROOM = 5;
localparam integer EXP_ENTRY_SLOT_LSB = 128;
localparam integer EXP_ENTRY_OCC_LSB = 144;
localparam integer EXP_ENTRY_HBANK_BIT = 152;
localparam integer EXP_ENTRY_CAL_BIT = 153;

// Export address and sequence number
localparam integer EXP_ADDR_W = 32;
localparam integer EXP_SEQ_W = 32;

// AXI4 write channel fields of the export
localparam integer EXP_STRB_W = EXP_BEAT_BYTES;
localparam integer EXP_AXI_LEN_W = 8;
localparam integer EXP_AXI_SIZE_W = 3;
localparam integer EXP_AXI_BURST_W = 2;
localparam integer EXP_AXI_CACHE_W = 4;
localparam integer EXP_AXI_PROT_W = 3;
localparam integer EXP_AXI_RESP_W = 2;

// Address bits of a record, a burst and an exponent entry
localparam integer EXP_RECORD_BYTES = EXP_PRB_BEATS * EXP_BEAT_BYTES;
localparam integer EXP_RECORD_ADDR_LSB = $clog2(EXP_RECORD_BYTES);
localparam integer EXP_BURST_ADDR_LSB = $clog2(EXP_BURST_BEATS * EXP_BEAT_BYTES);
localparam integer EXP_ENTRY_ADDR_LSB = $clog2(EXP_BEAT_BYTES);

// Sequence number in the exponent entry
localparam integer EXP_ENTRY_SEQ_LSB = 160;

// H RAM banks
localparam integer H_BANKS = 2;
