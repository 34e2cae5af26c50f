// Block sizes and number formats

// Array geometry
localparam integer NUM_SLICES = 16;
localparam integer ANT_PER_SLICE = 4;
localparam integer NUM_ANT = 64;
localparam integer NUM_LAYERS = 16;
localparam integer MAX_PRB = 273;
localparam integer SC_PER_PRB = 12;
localparam integer MAX_SC = 3276;
localparam integer SYM_PER_SLOT = 14;
localparam integer MAX_PRE_PILOT = 3;
localparam integer MAX_OCCASIONS = 2;

// FFT sizes
localparam integer FFT_LOG2_MAX = 12;
localparam integer FFT_N_MAX = 4096;
localparam integer FFT_SIZE_W = 2;
localparam [FFT_SIZE_W-1:0] FFT_SIZE_1024 = 2'd0;
localparam [FFT_SIZE_W-1:0] FFT_SIZE_2048 = 2'd1;
localparam [FFT_SIZE_W-1:0] FFT_SIZE_4096 = 2'd2;

// Index widths
localparam integer SLICE_W = 4;
localparam integer ANT_W = 6;
localparam integer LAYER_W = 4;
localparam integer PRB_W = 9;
localparam integer SC_IN_PRB_W = 4;
localparam integer RE_W = 12;
localparam integer BIN_W = 12;
localparam integer SYM_W = 4;
localparam integer SLOT_W = 10;
localparam integer CP_W = 10;
localparam integer CADENCE_W = 3;
localparam integer REGION_W = 2;

// Sample and coefficient formats
localparam integer IQ_W = 16;
localparam integer CPLX_W = 32;
localparam integer GAIN_W = 16;
localparam integer GAIN_FRAC = 14;
localparam integer PILOT_W = 32;
localparam integer COEF_W = 16;
localparam integer COEF_FRAC = 14;
localparam integer FFT_EXP_W = 4;
localparam integer FFT_STORE_W = 24;
localparam integer EXP_W = 8;
localparam integer MANT_W = 24;
localparam integer MANT_CPLX_W = 48;
localparam integer NOISE_CNT_W = 3;
localparam integer ANT_CNT_W = 7;

// Central timing
localparam integer RE_PERIOD = 2;
localparam integer PRB_PERIOD = 24;
// Phase within the PRB period
localparam integer PRB_PHASE_W = 5;
localparam integer PORT_SKEW_MAX = 64;
localparam integer SMOOTH_REACH = 3;
localparam integer SMOOTH_TAPS = 7;
localparam integer SMOOTH_SETS = 16;
localparam integer GRAM_CYCLES = 17;
localparam integer GRAM_ENTRIES = 136;
localparam integer LINK_LANES = 8;

// Output queues
// The live queue takes 256 cycles of hold-off that start behind a backlog packet with live beats
// already queued. Up to 139 live beats arrive in that time, so the queue holds 12 PRBs.
localparam integer LIVE_QUEUE_DEPTH = 144;
localparam integer BACKLOG_QUEUE_DEPTH = 160;
