// RE tag and RE control broadcast

// Tag kinds
localparam integer KIND_W = 3;
localparam [KIND_W-1:0] KIND_LIVE = 3'd0;
localparam [KIND_W-1:0] KIND_BACKLOG = 3'd1;
localparam [KIND_W-1:0] KIND_PILOT_FIRST = 3'd2;
localparam [KIND_W-1:0] KIND_PILOT_LAST = 3'd3;
localparam [KIND_W-1:0] KIND_CAL = 3'd4;
localparam [KIND_W-1:0] KIND_GRAM = 3'd5;
localparam [KIND_W-1:0] KIND_PRE_PILOT = 3'd6;

// Tag fields
localparam integer TAG_W = 32;
localparam integer TAG_SC_LSB = 0;
localparam integer TAG_PRB_LSB = 4;
localparam integer TAG_SYM_LSB = 13;
localparam integer TAG_KIND_LSB = 17;
localparam integer TAG_SLOT_LSB = 20;
localparam integer TAG_DBANK_BIT = 30;
localparam integer TAG_HBANK_BIT = 31;

// RE control fields, broadcast beside the tag
localparam integer RECTL_RE_LSB = 0;
localparam integer RECTL_BIN_LSB = 12;
localparam integer RECTL_PILOT_LSB = 24;
localparam integer RECTL_COMB_POS_LSB = 56;
localparam integer RECTL_MASK_LSB = 58;
localparam integer RECTL_BOUNDARY_LSB = 74;
localparam integer RECTL_REGION_LSB = 90;
localparam integer RECTL_PRB_FIRST_BIT = 92;
localparam integer RECTL_PRB_LAST_BIT = 93;
localparam integer RECTL_SYM_LAST_BIT = 94;
localparam integer RECTL_W = 95;
