// Register word indices, word classes and channel states

localparam integer WORD_W = 10;
localparam integer INDEX_W = 12;

// Word indices of the control block
localparam [WORD_W-1:0] W_ID = REG_ID[11:2];
localparam [WORD_W-1:0] W_BANK_STATUS = REG_BANK_STATUS[11:2];
localparam [WORD_W-1:0] W_BANK_CMD = REG_BANK_CMD[11:2];
localparam [WORD_W-1:0] W_COMMIT_STATUS = REG_COMMIT_STATUS[11:2];
localparam [WORD_W-1:0] W_COMMIT_FAILS = REG_COMMIT_FAILS[11:2];
localparam [WORD_W-1:0] W_STATUS = REG_STATUS[11:2];
localparam [WORD_W-1:0] W_IRQ_MASK = REG_IRQ_MASK[11:2];
localparam [WORD_W-1:0] W_DP_CTRL = REG_DP_CTRL[11:2];
localparam [WORD_W-1:0] W_CNT_CLEAR = REG_CNT_CLEAR[11:2];
localparam [WORD_W-1:0] W_CAL_CTRL = REG_CAL_CTRL[11:2];
localparam [WORD_W-1:0] W_EXPORT_CTRL = REG_EXPORT_CTRL[11:2];
localparam [WORD_W-1:0] W_EXPORT_BASE = REG_EXPORT_BASE[11:2];
localparam [WORD_W-1:0] W_EXPORT_SIZE = REG_EXPORT_SIZE[11:2];
localparam [WORD_W-1:0] W_EXPORT_EXP_BASE = REG_EXPORT_EXP_BASE[11:2];
localparam [WORD_W-1:0] W_EXPORT_POS = REG_EXPORT_POS[11:2];
localparam [WORD_W-1:0] W_CNT_SINGLE = REG_CNT_STROBE_ERR[11:2];
localparam [WORD_W-1:0] W_CNT_MISALIGN = REG_CNT_MISALIGN_BASE[11:2];
localparam [WORD_W-1:0] W_CNT_SAT = REG_CNT_SAT_BASE[11:2];
localparam [WORD_W-1:0] W_CNT_SAT_LAST = W_CNT_SAT + NUM_ANT[WORD_W-1:0] - 1'b1;
localparam [WORD_W-1:0] W_CNT_SINGLE_LAST = W_CNT_SINGLE + REG_CNT_SINGLES[WORD_W-1:0] - 1'b1;
localparam [WORD_W-1:0] W_CNT_PER_SLICE_LAST = W_CNT_MISALIGN + 2 * NUM_SLICES[WORD_W-1:0] - 1'b1;

// Word indices of the descriptor window
localparam [WORD_W-1:0] W_D_LAST_SCALAR = REG_D_ANT_MASK1[11:2];
localparam [WORD_W-1:0] W_D_LAYERS_USED = REG_D_LAYERS_USED[11:2];
localparam [WORD_W-1:0] W_D_CP = REG_D_CP_BASE[11:2];
localparam [WORD_W-1:0] W_D_GAIN = REG_D_GAIN_BASE[11:2];
localparam [WORD_W-1:0] W_D_SMOOTH = REG_D_SMOOTH_BASE[11:2];
localparam [WORD_W-1:0] W_D_CP_END = W_D_CP + REG_D_CP_ENTRIES[WORD_W-1:0];
localparam [WORD_W-1:0] W_D_GAIN_END = W_D_GAIN + REG_D_GAIN_ENTRIES[WORD_W-1:0];
localparam [WORD_W-1:0] W_D_SMOOTH_END = W_D_SMOOTH + REG_D_SMOOTH_ENTRIES[WORD_W-1:0];
localparam [WORD_W-1:0] PRB_LIMIT = REG_PRB_ENTRIES[WORD_W-1:0];
localparam [INDEX_W-1:0] PILOT_LIMIT = REG_PILOT_ENTRIES[INDEX_W-1:0];

// Region numbers, address bits 19:12
localparam [7:0] RG_CTRL = REG_CTRL_BASE[19:12];
localparam [7:0] RG_CAL = REG_CAL_BASE[19:12];
localparam [7:0] RG_DESC_SHADOW = REG_DESC_SHADOW_BASE[19:12];
localparam [7:0] RG_DESC_ACTIVE = REG_DESC_ACTIVE_BASE[19:12];
localparam [7:0] RG_PRB_SHADOW = REG_PRB_SHADOW_BASE[19:12];
localparam [7:0] RG_PRB_ACTIVE = REG_PRB_ACTIVE_BASE[19:12];
localparam [3:0] RG_PILOT_SHADOW = REG_PILOT_SHADOW_BASE[19:16];
localparam [3:0] RG_PILOT_ACTIVE = REG_PILOT_ACTIVE_BASE[19:16];

// Write kinds, decided at decode
localparam [2:0] WK_DECERR = 3'd0;
localparam [2:0] WK_SLVERR = 3'd1;
localparam [2:0] WK_IGNORE = 3'd2;
localparam [2:0] WK_CTRL = 3'd3;
localparam [2:0] WK_DESC = 3'd4;
localparam [2:0] WK_PRB = 3'd5;
localparam [2:0] WK_PILOT = 3'd6;

// Write states
localparam [2:0] WR_IDLE = 3'd0;
localparam [2:0] WR_APPLY = 3'd1;
localparam [2:0] WR_CHECK = 3'd2;
localparam [2:0] WR_TABLE = 3'd3;
localparam [2:0] WR_RESP = 3'd4;

// Read kinds, decided at decode
localparam [2:0] RK_DECERR = 3'd0;
localparam [2:0] RK_CTRL = 3'd1;
localparam [2:0] RK_COUNTER = 3'd2;
localparam [2:0] RK_DESC = 3'd3;
localparam [2:0] RK_PRB = 3'd4;
localparam [2:0] RK_PILOT = 3'd5;
localparam [2:0] RK_CAL = 3'd6;

// Read states
localparam [2:0] RD_IDLE = 3'd0;
localparam [2:0] RD_SAMPLE = 3'd1;
localparam [2:0] RD_SELECT = 3'd2;
localparam [2:0] RD_TABLE = 3'd3;
localparam [2:0] RD_TABLE_DATA = 3'd4;
localparam [2:0] RD_RESP = 3'd5;
localparam [2:0] RD_CAL = 3'd6;

// Datapath reset states
localparam [1:0] DP_IDLE = 2'd0;
localparam [1:0] DP_STOP = 2'd1;
localparam [1:0] DP_CLEAR = 2'd2;

// Words of the descriptor window that software writes
function desc_word_writable;
  input [WORD_W-1:0] word;
  begin
    desc_word_writable = (word <= W_D_LAST_SCALAR) ||
        (word >= W_D_CP && word < W_D_CP_END) ||
        (word >= W_D_GAIN && word < W_D_GAIN_END) ||
        (word >= W_D_SMOOTH && word < W_D_SMOOTH_END);
  end
endfunction

// Words of the event counters
function counter_word;
  input [WORD_W-1:0] word;
  begin
    counter_word = (word >= W_CNT_SINGLE && word <= W_CNT_SINGLE_LAST) ||
        (word >= W_CNT_MISALIGN && word <= W_CNT_PER_SLICE_LAST) ||
        (word >= W_CNT_SAT && word <= W_CNT_SAT_LAST);
  end
endfunction
