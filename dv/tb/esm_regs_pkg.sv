// Register map package

package esm_regs_pkg;

  // Bus widths
  localparam integer REG_ADDR_W = 20;
  localparam integer REG_DATA_W = 32;

  // Response codes
  localparam [1:0] REG_RESP_OKAY = 2'b00;
  localparam [1:0] REG_RESP_SLVERR = 2'b10;
  localparam [1:0] REG_RESP_DECERR = 2'b11;

  // Access types of the register table
  localparam integer REG_ACC_RW = 0;
  localparam integer REG_ACC_RO = 1;
  localparam integer REG_ACC_WO = 2;
  localparam integer REG_ACC_W1C = 3;

  // Regions
  localparam [19:0] REG_CTRL_BASE = 20'h00000;
  localparam [19:0] REG_DESC_SHADOW_BASE = 20'h01000;
  localparam [19:0] REG_DESC_ACTIVE_BASE = 20'h02000;
  localparam [19:0] REG_PRB_SHADOW_BASE = 20'h04000;
  localparam [19:0] REG_PRB_ACTIVE_BASE = 20'h05000;
  localparam [19:0] REG_PILOT_SHADOW_BASE = 20'h40000;
  localparam [19:0] REG_PILOT_ACTIVE_BASE = 20'h50000;
  localparam [19:0] REG_PILOT_PAGE_STRIDE = 20'h04000;
  localparam integer REG_PRB_ENTRIES = 273;
  localparam integer REG_PILOT_ENTRIES = 3276;
  localparam integer REG_PILOT_PAGES = 4;

  // Control registers
  localparam [19:0] REG_ID = 20'h00000;
  localparam [19:0] REG_BANK_STATUS = 20'h00004;
  localparam [19:0] REG_BANK_CMD = 20'h00008;
  localparam [19:0] REG_COMMIT_STATUS = 20'h0000C;
  localparam [19:0] REG_COMMIT_FAILS = 20'h00010;
  localparam [19:0] REG_STATUS = 20'h00014;
  localparam [19:0] REG_IRQ_MASK = 20'h00018;
  localparam [19:0] REG_DP_CTRL = 20'h0001C;
  localparam [19:0] REG_CNT_CLEAR = 20'h00020;
  localparam [19:0] REG_CAL_CTRL = 20'h00030;
  localparam [19:0] REG_EXPORT_CTRL = 20'h00034;
  localparam [19:0] REG_EXPORT_BASE = 20'h00038;
  localparam [19:0] REG_EXPORT_SIZE = 20'h0003C;
  localparam [19:0] REG_EXPORT_EXP_BASE = 20'h00040;
  localparam [19:0] REG_EXPORT_POS = 20'h00044;
  localparam [19:0] REG_CAL_EVENTS = 20'h00048;

  // Calibration window, answered by the calibration unit
  localparam [19:0] REG_CAL_BASE = 20'h08000;
  localparam [19:0] REG_CAL_COR_BASE = 20'h08000;
  localparam [19:0] REG_CAL_VALID_BASE = 20'h09000;
  localparam [19:0] REG_CAL_FLAGGED0 = 20'h09040;
  localparam [19:0] REG_CAL_FLAGGED1 = 20'h09044;
  localparam [19:0] REG_CAL_STATUS = 20'h09048;
  localparam [19:0] REG_CAL_SATURATED0 = 20'h0904C;
  localparam [19:0] REG_CAL_SATURATED1 = 20'h09050;
  localparam [19:0] REG_CAL_STALE0 = 20'h09054;
  localparam [19:0] REG_CAL_STALE1 = 20'h09058;
  localparam integer REG_CAL_WINDOW_WORDS = 2048;
  localparam integer REG_CAL_COR_ENTRIES = 512;

  // ID fields
  localparam integer REG_ID_OPT_SINR_BIT = 0;
  localparam integer REG_ID_OPT_CAL_BIT = 1;
  localparam integer REG_ID_OPT_EXPORT_BIT = 2;
  localparam integer REG_ID_VERSION_LSB = 8;
  localparam integer REG_ID_VERSION_W = 8;
  localparam integer REG_ID_BLOCK_LSB = 16;
  localparam integer REG_ID_BLOCK_W = 16;
  localparam [15:0] REG_ID_BLOCK_VALUE = 16'hE5A7;
  localparam [7:0] REG_ID_VERSION_VALUE = 8'h10;

  // BANK_STATUS fields and shadow states
  localparam integer REG_BANK_ACTIVE_BIT = 0;
  localparam integer REG_BANK_SHADOW_STATE_LSB = 1;
  localparam integer REG_BANK_SHADOW_STATE_W = 2;
  localparam integer REG_BANK_SWAP_COUNT_LSB = 16;
  localparam integer REG_BANK_SWAP_COUNT_W = 16;
  localparam [1:0] REG_BANK_WRITABLE = 2'd0;
  localparam [1:0] REG_BANK_COMMITTED = 2'd1;
  localparam [1:0] REG_BANK_RETIRING = 2'd2;

  // BANK_CMD fields
  localparam integer REG_BANK_CMD_COMMIT_BIT = 0;
  localparam integer REG_BANK_CMD_UNCOMMIT_BIT = 1;

  // COMMIT_STATUS field and codes, COMMIT_FAILS bit i for code i
  localparam integer REG_COMMIT_CODE_LSB = 0;
  localparam integer REG_COMMIT_CODE_W = 8;
  localparam integer REG_COMMIT_FAILS_W = 20;
  localparam [7:0] REG_COMMIT_OK = 8'd0;
  localparam [7:0] REG_COMMIT_BANK_BUSY = 8'd1;
  localparam [7:0] REG_COMMIT_FFT_SIZE = 8'd2;
  localparam [7:0] REG_COMMIT_CADENCE = 8'd3;
  localparam [7:0] REG_COMMIT_NPRB_ZERO = 8'd4;
  localparam [7:0] REG_COMMIT_NPRB_SIZE = 8'd5;
  localparam [7:0] REG_COMMIT_FIRST_BIN = 8'd6;
  localparam [7:0] REG_COMMIT_READOUT = 8'd7;
  localparam [7:0] REG_COMMIT_PRE_PILOT = 8'd8;
  localparam [7:0] REG_COMMIT_OCC_COUNT = 8'd9;
  localparam [7:0] REG_COMMIT_OCC_LENGTH = 8'd10;
  localparam [7:0] REG_COMMIT_LAYER_OFFSET = 8'd11;
  localparam [7:0] REG_COMMIT_LAYER_DUP = 8'd12;
  localparam [7:0] REG_COMMIT_TCODE = 8'd13;
  localparam [7:0] REG_COMMIT_CAL_REF = 8'd14;
  localparam [7:0] REG_COMMIT_TRANS_DRAIN = 8'd15;
  localparam [7:0] REG_COMMIT_TRANS_READOUT = 8'd16;
  localparam [7:0] REG_COMMIT_CAL_SUBBAND = 8'd17;
  localparam [7:0] REG_COMMIT_CP_LEAD = 8'd18;
  localparam [7:0] REG_COMMIT_PRB_TABLE = 8'd19;

  // STATUS and IRQ_MASK bits, one per event class
  localparam integer REG_STATUS_W = 16;
  localparam integer REG_STATUS_MISALIGN_BIT = 0;
  localparam integer REG_STATUS_SAT_BIT = 1;
  localparam integer REG_STATUS_RESET_DISCARD_BIT = 2;
  localparam integer REG_STATUS_STROBE_ERR_BIT = 3;
  localparam integer REG_STATUS_TAG_ERR_BIT = 4;
  localparam integer REG_STATUS_INCOMPLETE_BIT = 5;
  localparam integer REG_STATUS_FLOOR_BIT = 6;
  localparam integer REG_STATUS_LIVE_DROP_BIT = 7;
  localparam integer REG_STATUS_NO_FACTOR_BIT = 8;
  localparam integer REG_STATUS_BACKLOG_DISCARD_BIT = 9;
  localparam integer REG_STATUS_OUT_SAT_BIT = 10;
  localparam integer REG_STATUS_SINR_DROP_BIT = 11;
  localparam integer REG_STATUS_EXPORT_ABORT_BIT = 12;
  localparam integer REG_STATUS_EXPORT_ERR_BIT = 13;
  localparam integer REG_STATUS_CAL_DONE_BIT = 14;
  localparam integer REG_STATUS_DP_DONE_BIT = 15;

  // DP_CTRL, CNT_CLEAR, CAL_CTRL and EXPORT_CTRL fields
  localparam integer REG_DP_REQUEST_BIT = 0;
  localparam integer REG_DP_DONE_BIT = 8;
  localparam integer REG_CNT_CLEAR_ALL_BIT = 0;
  localparam integer REG_CAL_ENABLE_BIT = 0;
  localparam integer REG_CAL_SOLVED_BIT = 8;
  localparam integer REG_CAL_GROUPS_LSB = 16;
  localparam integer REG_CAL_GROUPS_W = 5;
  localparam integer REG_EXPORT_ENABLE_BIT = 0;
  localparam integer REG_EXPORT_REGIONS_LSB = 8;
  localparam integer REG_EXPORT_REGIONS_W = 4;
  localparam integer REG_EXPORT_BASE_LSB = 12;
  localparam integer REG_EXPORT_SIZE_W = 9;
  localparam integer REG_EXPORT_POS_PRB_LSB = 0;
  localparam integer REG_EXPORT_POS_REGION_LSB = 16;
  localparam integer REG_EXPORT_POS_BUSY_BIT = 24;

  // CAL_EVENTS fields
  localparam integer REG_CAL_EVENTS_SOLVED_BIT = 0;
  localparam integer REG_CAL_EVENTS_SKIPPED_BIT = 1;
  localparam [31:0] REG_CAL_EVENTS_MASK = 32'h00000003;

  // CAL_STATUS fields
  localparam integer REG_CAL_EXCLUDED_LSB = 0;
  localparam integer REG_CAL_EXCLUDED_W = 16;
  localparam integer REG_CAL_RUN_SYMBOL_LSB = 16;
  localparam integer REG_CAL_RUN_SYMBOL_W = 7;
  localparam integer REG_CAL_BUSY_BIT = 24;
  localparam integer REG_CAL_BUFFER_BIT = 25;
  localparam integer REG_CAL_SOLVED_ANY_BIT = 26;
  localparam integer REG_CAL_SKIPPED_BIT = 27;
  localparam integer REG_CAL_NO_ANCHOR_BIT = 28;
  localparam integer REG_CAL_SILENT_REF_BIT = 29;

  // Event counters
  localparam [19:0] REG_CNT_STROBE_ERR = 20'h00100;
  localparam [19:0] REG_CNT_TAG_ERR = 20'h00104;
  localparam [19:0] REG_CNT_INCOMPLETE = 20'h00108;
  localparam [19:0] REG_CNT_FLOOR = 20'h0010C;
  localparam [19:0] REG_CNT_LIVE_DROP = 20'h00110;
  localparam [19:0] REG_CNT_NO_FACTOR = 20'h00114;
  localparam [19:0] REG_CNT_BACKLOG_DISCARD = 20'h00118;
  localparam [19:0] REG_CNT_OUT_SAT = 20'h0011C;
  localparam [19:0] REG_CNT_SINR_DROP = 20'h00120;
  localparam [19:0] REG_CNT_EXPORT_ABORT = 20'h00124;
  localparam [19:0] REG_CNT_EXPORT_ERR = 20'h00128;
  localparam [19:0] REG_CNT_CAL_DONE = 20'h0012C;
  localparam [19:0] REG_CNT_CAL_SKIP = 20'h00130;
  localparam [19:0] REG_CNT_CAL_SAT = 20'h00134;
  localparam [19:0] REG_CNT_MISALIGN_BASE = 20'h00200;
  localparam [19:0] REG_CNT_RESET_DISCARD_BASE = 20'h00240;
  localparam [19:0] REG_CNT_SAT_BASE = 20'h00300;
  localparam integer REG_CNT_SINGLES = 14;

  // Descriptor window offsets, added to either window base
  localparam [11:0] REG_D_FORMAT = 12'h000;
  localparam [11:0] REG_D_CARRIER = 12'h004;
  localparam [11:0] REG_D_NOISE_SCALE = 12'h008;
  localparam [11:0] REG_D_NOISE_OVR = 12'h00C;
  localparam [11:0] REG_D_FLOOR = 12'h010;
  localparam [11:0] REG_D_CAL = 12'h014;
  localparam [11:0] REG_D_SYMT = 12'h018;
  localparam [11:0] REG_D_PAGE = 12'h01C;
  localparam [11:0] REG_D_COMB_OFF = 12'h020;
  localparam [11:0] REG_D_CODES = 12'h024;
  localparam [11:0] REG_D_ANT_MASK0 = 12'h028;
  localparam [11:0] REG_D_ANT_MASK1 = 12'h02C;
  localparam [11:0] REG_D_LAYERS_USED = 12'h030;
  localparam [11:0] REG_D_CP_BASE = 12'h040;
  localparam [11:0] REG_D_GAIN_BASE = 12'h100;
  localparam [11:0] REG_D_SMOOTH_BASE = 12'h200;
  localparam integer REG_D_CP_ENTRIES = 14;
  localparam integer REG_D_GAIN_ENTRIES = 64;
  localparam integer REG_D_SMOOTH_ENTRIES = 112;

  // Descriptor fields
  localparam integer REG_D_FFT_SIZE_LSB = 0;
  localparam integer REG_D_CADENCE_LSB = 4;
  localparam integer REG_D_COMB4_BIT = 8;
  localparam integer REG_D_TCODE_EN_BIT = 9;
  localparam integer REG_D_NOISE_OVR_EN_BIT = 10;
  localparam integer REG_D_NPRB_LSB = 0;
  localparam integer REG_D_FIRST_BIN_LSB = 16;
  localparam integer REG_D_NOISE_MANT_LSB = 0;
  localparam integer REG_D_NOISE_EXP_LSB = 16;
  localparam integer REG_D_CAL_REF_LSB = 0;
  localparam integer REG_D_CAL_SWEEPS_LSB = 8;
  localparam integer REG_D_CAL_SUBBAND_LSB = 16;
  localparam integer REG_D_CAL_SB_PRBS_LSB = 20;
  localparam integer REG_D_FCODE_LSB = 0;
  localparam integer REG_D_TCODE_LSB = 16;

  // Reset values
  localparam [31:0] REG_IRQ_MASK_RESET = 32'h00000000;
  localparam [31:0] REG_D_GAIN_RESET = 32'h00004000;

  // Writable bits of the read-write registers
  localparam [31:0] REG_IRQ_MASK_MASK = 32'h0000FFFF;
  localparam [31:0] REG_CAL_CTRL_MASK = 32'h001F0001;
  localparam [31:0] REG_EXPORT_CTRL_MASK = 32'h00000F01;
  localparam [31:0] REG_EXPORT_BASE_MASK = 32'hFFFFF000;
  localparam [31:0] REG_EXPORT_SIZE_MASK = 32'h000001FF;
  localparam [31:0] REG_EXPORT_EXP_BASE_MASK = 32'hFFFFF000;
  localparam [31:0] REG_D_FORMAT_MASK = 32'h00000773;
  localparam [31:0] REG_D_CARRIER_MASK = 32'h0FFF01FF;
  localparam [31:0] REG_D_NOISE_SCALE_MASK = 32'h0000FFFF;
  localparam [31:0] REG_D_NOISE_OVR_MASK = 32'h00FFFFFF;
  localparam [31:0] REG_D_FLOOR_MASK = 32'h00FFFFFF;
  localparam [31:0] REG_D_CAL_MASK = 32'h1FFF0F3F;
  localparam [31:0] REG_D_SYMT_MASK = 32'h0FFFFFFF;
  localparam [31:0] REG_D_PAGE_MASK = 32'h0FFFFFFF;
  localparam [31:0] REG_D_COMB_OFF_MASK = 32'hFFFFFFFF;
  localparam [31:0] REG_D_CODES_MASK = 32'hFFFFFFFF;
  localparam [31:0] REG_D_ANT_MASK_MASK = 32'hFFFFFFFF;
  localparam [31:0] REG_D_CP_MASK = 32'h000003FF;
  localparam [31:0] REG_D_GAIN_MASK = 32'h0000FFFF;
  localparam [31:0] REG_D_SMOOTH_MASK = 32'h0000FFFF;

endpackage
