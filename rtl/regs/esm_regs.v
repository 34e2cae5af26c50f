// Register file

module esm_regs (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    sch_slot_accept,
    reg_desc0,
    reg_desc1,
    reg_active_bank,
    reg_swap,
    sch_bank_release,
    sch_release_bank,
    sch_prb_rd_en,
    sch_prb_rd_bank,
    sch_prb_rd_addr,
    reg_prb_rd_data,
    sch_pilot_rd_en,
    sch_pilot_rd_bank,
    sch_pilot_rd_page,
    sch_pilot_rd_addr,
    reg_pilot_rd_data,
    evt_misalign,
    evt_sat,
    evt_reset_discard,
    evt_strobe_err,
    evt_tag_err,
    evt_incomplete,
    evt_floor,
    evt_live_drop,
    evt_no_factor,
    evt_backlog_discard,
    evt_out_sat,
    evt_sinr_drop,
    evt_export_abort,
    evt_export_err,
    evt_cal_done,
    reg_intake_stop,
    reg_flush_req,
    det_quiet,
    sinr_quiet,
    exp_quiet,
    reg_dp_clear,
    reg_cal_enable,
    reg_cal_groups,
    reg_cal_rd_en,
    reg_cal_rd_word,
    cal_rd_valid,
    cal_rd_data,
    reg_exp_enable,
    reg_exp_base,
    reg_exp_regions,
    reg_exp_size,
    reg_exp_exp_base,
    exp_pos_prb,
    exp_pos_region,
    exp_busy,
    irq
);

  // Include files are shared by every unit, so most of their names go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_desc.vh"
  `include "esm_build.vh"
  `include "esm_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = 10;
  localparam integer INDEX_W = 12;
  localparam integer CHECK_LAT = 8;
  localparam integer DP_CLEAR_CYCLES = 16;

  // Write kinds
  localparam [2:0] WK_DECERR = 3'd0;
  localparam [2:0] WK_SLVERR = 3'd1;
  localparam [2:0] WK_IGNORE = 3'd2;
  localparam [2:0] WK_CTRL = 3'd3;
  localparam [2:0] WK_DESC = 3'd4;
  localparam [2:0] WK_PRB = 3'd5;
  localparam [2:0] WK_PILOT = 3'd6;

  // Read kinds
  localparam [2:0] RK_DECERR = 3'd0;
  localparam [2:0] RK_CTRL = 3'd1;
  localparam [2:0] RK_COUNTER = 3'd2;
  localparam [2:0] RK_DESC = 3'd3;
  localparam [2:0] RK_PRB = 3'd4;
  localparam [2:0] RK_PILOT = 3'd5;
  localparam [2:0] RK_CAL = 3'd6;

  // Write states
  localparam [2:0] WR_IDLE = 3'd0;
  localparam [2:0] WR_APPLY = 3'd1;
  localparam [2:0] WR_CHECK = 3'd2;
  localparam [2:0] WR_TABLE = 3'd3;
  localparam [2:0] WR_RESP = 3'd4;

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

  input clk;
  input rst_n;
  input [REG_ADDR_W-1:0] s_axil_awaddr;
  // Protection bits carry no meaning for this slave
  /* verilator lint_off UNUSEDSIGNAL */
  input [2:0] s_axil_awprot;
  input [2:0] s_axil_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input s_axil_awvalid;
  output s_axil_awready;
  input [REG_DATA_W-1:0] s_axil_wdata;
  input [3:0] s_axil_wstrb;
  input s_axil_wvalid;
  output s_axil_wready;
  output reg [1:0] s_axil_bresp;
  output s_axil_bvalid;
  input s_axil_bready;
  input [REG_ADDR_W-1:0] s_axil_araddr;
  input s_axil_arvalid;
  output s_axil_arready;
  output reg [REG_DATA_W-1:0] s_axil_rdata;
  output reg [1:0] s_axil_rresp;
  output s_axil_rvalid;
  input s_axil_rready;
  input sch_slot_accept;
  output [DESC_W-1:0] reg_desc0;
  output [DESC_W-1:0] reg_desc1;
  output reg_active_bank;
  output reg_swap;
  input sch_bank_release;
  input sch_release_bank;
  input sch_prb_rd_en;
  input sch_prb_rd_bank;
  input [PRB_W-1:0] sch_prb_rd_addr;
  output [31:0] reg_prb_rd_data;
  input sch_pilot_rd_en;
  input sch_pilot_rd_bank;
  input [DESC_PAGE_W-1:0] sch_pilot_rd_page;
  input [RE_W-1:0] sch_pilot_rd_addr;
  output [PILOT_W-1:0] reg_pilot_rd_data;
  input [NUM_SLICES-1:0] evt_misalign;
  input [NUM_ANT-1:0] evt_sat;
  input [NUM_SLICES-1:0] evt_reset_discard;
  input evt_strobe_err;
  input evt_tag_err;
  input evt_incomplete;
  input evt_floor;
  input evt_live_drop;
  input evt_no_factor;
  input evt_backlog_discard;
  input evt_out_sat;
  input evt_sinr_drop;
  input evt_export_abort;
  input evt_export_err;
  input evt_cal_done;
  output reg_intake_stop;
  output reg_flush_req;
  input det_quiet;
  input sinr_quiet;
  input exp_quiet;
  output reg_dp_clear;
  output reg_cal_enable;
  output [REG_CAL_GROUPS_W-1:0] reg_cal_groups;
  output reg_exp_enable;
  output [31:0] reg_exp_base;
  output [REG_EXPORT_REGIONS_W-1:0] reg_exp_regions;
  output [REG_EXPORT_SIZE_W-1:0] reg_exp_size;
  output [31:0] reg_exp_exp_base;

  // Calibration window reads
  output reg_cal_rd_en;
  output [WORD_W-1:0] reg_cal_rd_word;
  input cal_rd_valid;
  input [31:0] cal_rd_data;

  // Export position
  input [PRB_W-1:0] exp_pos_prb;
  input [REG_EXPORT_REGIONS_W-1:0] exp_pos_region;
  input exp_busy;
  output irq;

  // Decode a write address
  function [2:0] write_kind;
    input [REG_ADDR_W-1:2] address;
    reg [WORD_W-1:0] word;
    begin
      word = address[11:2];
      write_kind = WK_DECERR;
      if (address[19:16] == RG_PILOT_SHADOW) begin
        if (address[13:2] < PILOT_LIMIT) write_kind = WK_PILOT;
      end else if (address[19:16] == RG_PILOT_ACTIVE) begin
        if (address[13:2] < PILOT_LIMIT) write_kind = WK_SLVERR;
      end else if (address[19:12] == RG_PRB_SHADOW) begin
        if (word < PRB_LIMIT) write_kind = WK_PRB;
      end else if (address[19:12] == RG_PRB_ACTIVE) begin
        if (word < PRB_LIMIT) write_kind = WK_SLVERR;
      end else if (address[19:12] == RG_DESC_SHADOW || address[19:12] == RG_DESC_ACTIVE) begin
        if (desc_word_writable(word)) begin
          write_kind = (address[19:12] == RG_DESC_SHADOW) ? WK_DESC : WK_SLVERR;
        end else if (word == W_D_LAYERS_USED) begin
          write_kind = WK_SLVERR;
        end
      end else if (address[19:12] == RG_CAL) begin
        write_kind = (OPT_CAL != 0) ? WK_SLVERR : WK_IGNORE;
      end else if (address[19:12] == RG_CTRL) begin
        case (word)
          W_ID, W_BANK_STATUS, W_COMMIT_STATUS, W_COMMIT_FAILS: write_kind = WK_SLVERR;
          W_BANK_CMD, W_STATUS, W_IRQ_MASK, W_DP_CTRL, W_CNT_CLEAR: write_kind = WK_CTRL;
          W_CAL_CTRL: write_kind = (OPT_CAL != 0) ? WK_CTRL : WK_IGNORE;
          W_EXPORT_CTRL, W_EXPORT_BASE, W_EXPORT_SIZE, W_EXPORT_EXP_BASE:
          write_kind = (OPT_EXPORT != 0) ? WK_CTRL : WK_IGNORE;
          W_EXPORT_POS: write_kind = (OPT_EXPORT != 0) ? WK_SLVERR : WK_IGNORE;
          default: write_kind = counter_word(word) ? WK_SLVERR : WK_DECERR;
        endcase
      end
    end
  endfunction

  // Decode a read address
  function [2:0] read_kind;
    input [REG_ADDR_W-1:2] address;
    reg [WORD_W-1:0] word;
    begin
      word = address[11:2];
      read_kind = RK_DECERR;
      if (address[19:16] == RG_PILOT_SHADOW || address[19:16] == RG_PILOT_ACTIVE) begin
        if (address[13:2] < PILOT_LIMIT) read_kind = RK_PILOT;
      end else if (address[19:12] == RG_PRB_SHADOW || address[19:12] == RG_PRB_ACTIVE) begin
        if (word < PRB_LIMIT) read_kind = RK_PRB;
      end else if (address[19:12] == RG_DESC_SHADOW || address[19:12] == RG_DESC_ACTIVE) begin
        if (desc_word_writable(word) || word == W_D_LAYERS_USED) read_kind = RK_DESC;
      end else if (address[19:12] == RG_CAL) begin
        read_kind = RK_CAL;
      end else if (address[19:12] == RG_CTRL) begin
        case (word)
          W_ID, W_BANK_STATUS, W_BANK_CMD, W_COMMIT_STATUS, W_COMMIT_FAILS, W_STATUS, W_IRQ_MASK,
              W_DP_CTRL, W_CNT_CLEAR, W_CAL_CTRL, W_EXPORT_CTRL, W_EXPORT_BASE, W_EXPORT_SIZE,
              W_EXPORT_EXP_BASE, W_EXPORT_POS:
          read_kind = RK_CTRL;
          default: read_kind = counter_word(word) ? RK_COUNTER : RK_DECERR;
        endcase
      end
    end
  endfunction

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

  // Lowest failing code
  function [REG_COMMIT_CODE_W-1:0] lowest_code;
    input [REG_COMMIT_FAILS_W-1:0] fails;
    integer code;
    begin
      lowest_code = REG_COMMIT_OK;
      for (code = REG_COMMIT_FAILS_W - 1; code > 0; code = code - 1) begin
        if (fails[code]) lowest_code = code[REG_COMMIT_CODE_W-1:0];
      end
    end
  endfunction

  reg live_q;

  // Write channel state
  reg aw_held_q;
  // Registers are word-addressed, so the byte offset is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [REG_ADDR_W-1:0] aw_addr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg w_held_q;
  reg [REG_DATA_W-1:0] w_data_q;
  reg [3:0] w_strb_q;
  reg [2:0] wr_state_q;
  reg [2:0] wr_kind_q;
  reg [WORD_W-1:0] wr_word_q;
  reg [DESC_PAGE_W-1:0] wr_page_q;
  reg [INDEX_W-1:0] wr_index_q;
  reg [3:0] check_count_q;
  reg [1:0] bresp_q;

  // Read channel state
  reg ar_held_q;
  // Registers are word-addressed, so the byte offset is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [REG_ADDR_W-1:0] ar_addr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2:0] rd_state_q;
  reg [2:0] rd_kind_q;
  reg [WORD_W-1:0] rd_word_q;
  reg rd_bank_q;
  reg [DESC_PAGE_W-1:0] rd_page_q;
  reg [INDEX_W-1:0] rd_index_q;
  reg [REG_DATA_W-1:0] ctrl_rd_q;

  // Bank state
  reg active_q;
  reg [1:0] shadow_state_q;
  reg active_valid_q;
  reg [REG_BANK_SWAP_COUNT_W-1:0] swap_count_q;
  reg [REG_COMMIT_CODE_W-1:0] commit_code_q;
  reg [REG_COMMIT_FAILS_W-1:0] commit_fails_q;

  // Datapath reset state
  reg [1:0] dp_state_q;
  reg [3:0] dp_count_q;
  reg dp_quiet_q;
  reg dp_done_q;

  wire [31:0] opt_rd_data;

  wire [REG_COMMIT_FAILS_W-1:0] check_fails;
  wire [NUM_LAYERS-1:0] layers_used0;
  wire [NUM_LAYERS-1:0] layers_used1;
  wire [31:0] desc_rd_data0;
  wire [31:0] desc_rd_data1;
  wire [31:0] counter_rd_data;
  wire [REG_STATUS_W-1:0] status;
  wire [REG_STATUS_W-1:0] irq_mask;
  wire [31:0] prb_rd_data0;
  wire [31:0] prb_rd_data1;
  wire [31:0] pilot_rd_data0;
  wire [31:0] pilot_rd_data1;
  wire table_wr_done0;
  wire table_wr_done1;
  wire table_rd_grant0;
  wire table_rd_grant1;

  // Expand the byte strobes to a bit mask
  wire [31:0] strb_mask = {{8{w_strb_q[3]}}, {8{w_strb_q[2]}}, {8{w_strb_q[1]}}, {8{w_strb_q[0]}}};
  wire [31:0] wr_data_masked = w_data_q & strb_mask;

  // Bank events of this cycle
  wire wr_apply = (wr_state_q == WR_APPLY);
  wire ctrl_apply = wr_apply && (wr_kind_q == WK_CTRL);
  wire commit_cmd = ctrl_apply && (wr_word_q == W_BANK_CMD) &&
      wr_data_masked[REG_BANK_CMD_COMMIT_BIT] && !wr_data_masked[REG_BANK_CMD_UNCOMMIT_BIT];
  wire uncommit_cmd = ctrl_apply && (wr_word_q == W_BANK_CMD) &&
      wr_data_masked[REG_BANK_CMD_UNCOMMIT_BIT] && !wr_data_masked[REG_BANK_CMD_COMMIT_BIT];
  wire both_cmd = ctrl_apply && (wr_word_q == W_BANK_CMD) &&
      wr_data_masked[REG_BANK_CMD_UNCOMMIT_BIT] && wr_data_masked[REG_BANK_CMD_COMMIT_BIT];
  wire commit_point = (wr_state_q == WR_CHECK) && (check_count_q == 4'd0);
  wire commit_pass = commit_point && (check_fails == {REG_COMMIT_FAILS_W{1'b0}});
  wire dp_idle = (dp_state_q == DP_IDLE);
  wire swap_now = sch_slot_accept && dp_idle &&
      ((shadow_state_q == REG_BANK_COMMITTED) || commit_pass);
  wire shadow_writable = (shadow_state_q == REG_BANK_WRITABLE) && !swap_now;
  wire uncommit_ok = uncommit_cmd && (shadow_state_q == REG_BANK_COMMITTED) && !swap_now;
  wire dp_finish = (dp_state_q == DP_CLEAR) && (dp_count_q == 4'd0);
  wire release_now = (shadow_state_q == REG_BANK_RETIRING) &&
      ((sch_bank_release && (sch_release_bank == !active_q)) || dp_finish);
  wire dp_request = ctrl_apply && (wr_word_q == W_DP_CTRL) &&
      wr_data_masked[REG_DP_REQUEST_BIT] && dp_idle;
  wire table_write_ok = shadow_writable && (w_strb_q == 4'hF);

  // Keep READY low until the first cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign s_axil_awready = live_q && !aw_held_q;
  assign s_axil_wready  = live_q && !w_held_q;
  assign s_axil_bvalid  = (wr_state_q == WR_RESP);
  assign s_axil_arready = live_q && !ar_held_q;
  assign s_axil_rvalid  = (rd_state_q == RD_RESP);

  // Hold the write address and data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= {REG_ADDR_W{1'b0}};
      w_held_q  <= 1'b0;
      w_data_q  <= {REG_DATA_W{1'b0}};
      w_strb_q  <= 4'd0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
      end
    end
  end

  // Sequence a write: decode, apply, check or table access, respond
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state_q <= WR_IDLE;
      wr_kind_q <= WK_DECERR;
      wr_word_q <= {WORD_W{1'b0}};
      wr_page_q <= {DESC_PAGE_W{1'b0}};
      wr_index_q <= {INDEX_W{1'b0}};
      check_count_q <= 4'd0;
      bresp_q <= REG_RESP_OKAY;
    end else begin
      case (wr_state_q)
        WR_IDLE: begin
          if (aw_held_q && w_held_q) begin
            wr_kind_q  <= write_kind(aw_addr_q[REG_ADDR_W-1:2]);
            wr_word_q  <= aw_addr_q[11:2];
            wr_page_q  <= aw_addr_q[15:14];
            wr_index_q <= aw_addr_q[13:2];
            wr_state_q <= WR_APPLY;
          end
        end
        WR_APPLY: begin
          wr_state_q <= WR_RESP;
          bresp_q <= REG_RESP_OKAY;
          case (wr_kind_q)
            WK_DECERR: bresp_q <= REG_RESP_DECERR;
            WK_SLVERR: bresp_q <= REG_RESP_SLVERR;
            WK_DESC:   if (!shadow_writable) bresp_q <= REG_RESP_SLVERR;
            WK_PRB, WK_PILOT: begin
              if (table_write_ok) wr_state_q <= WR_TABLE;
              else bresp_q <= REG_RESP_SLVERR;
            end
            WK_CTRL: begin
              if (both_cmd || (uncommit_cmd && !uncommit_ok)) bresp_q <= REG_RESP_SLVERR;
              if (commit_cmd) begin
                if (shadow_writable) begin
                  wr_state_q <= WR_CHECK;
                  check_count_q <= CHECK_LAT[3:0] - 4'd1;
                end else begin
                  bresp_q <= REG_RESP_SLVERR;
                end
              end
            end
            default:   bresp_q <= REG_RESP_OKAY;
          endcase
        end
        WR_CHECK: begin
          check_count_q <= check_count_q - 4'd1;
          if (commit_point) begin
            wr_state_q <= WR_RESP;
            bresp_q <= commit_pass ? REG_RESP_OKAY : REG_RESP_SLVERR;
          end
        end
        WR_TABLE: begin
          if (table_wr_done0 || table_wr_done1) wr_state_q <= WR_RESP;
        end
        default: begin
          if (s_axil_bready) wr_state_q <= WR_IDLE;
        end
      endcase
    end
  end

  always @(*) begin
    s_axil_bresp = bresp_q;
  end

  // Move the banks between states
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      shadow_state_q <= REG_BANK_WRITABLE;
      active_valid_q <= 1'b0;
      swap_count_q <= {REG_BANK_SWAP_COUNT_W{1'b0}};
      commit_code_q <= REG_COMMIT_OK;
      commit_fails_q <= {REG_COMMIT_FAILS_W{1'b0}};
    end else begin
      if (swap_now) begin
        active_q <= !active_q;
        shadow_state_q <= REG_BANK_RETIRING;
        active_valid_q <= 1'b1;
        swap_count_q <= swap_count_q + 1'b1;
      end else if (commit_pass) begin
        shadow_state_q <= REG_BANK_COMMITTED;
      end else if (uncommit_ok) begin
        shadow_state_q <= REG_BANK_WRITABLE;
      end else if (release_now) begin
        shadow_state_q <= REG_BANK_WRITABLE;
      end

      // Record the commit result
      if (commit_cmd && !shadow_writable) begin
        commit_code_q  <= REG_COMMIT_BANK_BUSY;
        commit_fails_q <= {{(REG_COMMIT_FAILS_W - 2) {1'b0}}, 2'b10};
      end else if (commit_point) begin
        commit_code_q  <= lowest_code(check_fails);
        commit_fails_q <= check_fails;
      end
    end
  end

  // Announce the swap from registers, one cycle after its strobe
  reg swap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_q <= 1'b0;
    end else begin
      swap_q <= swap_now;
    end
  end

  assign reg_active_bank = active_q;
  assign reg_swap = swap_q;

  // Run the datapath reset sequence
  wire all_quiet = det_quiet && (sinr_quiet || (OPT_SINR == 0)) && (exp_quiet || (OPT_EXPORT == 0));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_state_q <= DP_IDLE;
      dp_count_q <= 4'd0;
      dp_quiet_q <= 1'b0;
      dp_done_q  <= 1'b0;
    end else begin
      dp_quiet_q <= !dp_idle && all_quiet;
      case (dp_state_q)
        DP_IDLE: begin
          if (dp_request) begin
            dp_state_q <= DP_STOP;
            dp_done_q  <= 1'b0;
          end
        end
        DP_STOP: begin
          if (dp_quiet_q) begin
            dp_state_q <= DP_CLEAR;
            dp_count_q <= DP_CLEAR_CYCLES[3:0] - 4'd1;
          end
        end
        default: begin
          dp_count_q <= dp_count_q - 4'd1;
          if (dp_finish) begin
            dp_state_q <= DP_IDLE;
            dp_done_q  <= 1'b1;
          end
        end
      endcase
    end
  end

  // Forward a calibration window read
  assign reg_cal_rd_en = (rd_state_q == RD_SAMPLE) && (rd_kind_q == RK_CAL) && (OPT_CAL != 0);
  assign reg_cal_rd_word = rd_word_q;

  assign reg_intake_stop = !dp_idle;
  assign reg_flush_req = !dp_idle;
  assign reg_dp_clear = (dp_state_q == DP_CLEAR);

  // Option control registers
  esm_regs_opt u_opt (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (ctrl_apply),
      .wr_word         (wr_word_q),
      .wr_data         (w_data_q),
      .wr_mask         (strb_mask),
      .rd_word         (rd_word_q),
      .rd_data         (opt_rd_data),
      .evt_cal_done    (evt_cal_done),
      .exp_pos_prb     (exp_pos_prb),
      .exp_pos_region  (exp_pos_region),
      .exp_busy        (exp_busy),
      .reg_cal_enable  (reg_cal_enable),
      .reg_cal_groups  (reg_cal_groups),
      .reg_exp_enable  (reg_exp_enable),
      .reg_exp_base    (reg_exp_base),
      .reg_exp_regions (reg_exp_regions),
      .reg_exp_size    (reg_exp_size),
      .reg_exp_exp_base(reg_exp_exp_base)
  );

  // Hold the read address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
      ar_addr_q <= {REG_ADDR_W{1'b0}};
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= s_axil_araddr;
      end
      if (s_axil_rvalid && s_axil_rready) ar_held_q <= 1'b0;
    end
  end

  // Control register views
  reg [31:0] ctrl_view;
  always @(*) begin
    case (rd_word_q)
      W_ID:
      ctrl_view = {
        REG_ID_BLOCK_VALUE,
        REG_ID_VERSION_VALUE,
        5'd0,
        (OPT_EXPORT != 0),
        (OPT_CAL != 0),
        (OPT_SINR != 0)
      };
      W_BANK_STATUS: ctrl_view = {swap_count_q, 13'd0, shadow_state_q, active_q};
      W_COMMIT_STATUS: ctrl_view = {{(32 - REG_COMMIT_CODE_W) {1'b0}}, commit_code_q};
      W_COMMIT_FAILS: ctrl_view = {{(32 - REG_COMMIT_FAILS_W) {1'b0}}, commit_fails_q};
      W_STATUS: ctrl_view = {{(32 - REG_STATUS_W) {1'b0}}, status};
      W_IRQ_MASK: ctrl_view = {{(32 - REG_STATUS_W) {1'b0}}, irq_mask};
      W_DP_CTRL: ctrl_view = {23'd0, dp_done_q, 7'd0, !dp_idle};
      default: ctrl_view = opt_rd_data;
    endcase
  end

  // Sequence a read: decode, sample, select, respond
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state_q <= RD_IDLE;
      rd_kind_q <= RK_DECERR;
      rd_word_q <= {WORD_W{1'b0}};
      rd_bank_q <= 1'b0;
      rd_page_q <= {DESC_PAGE_W{1'b0}};
      rd_index_q <= {INDEX_W{1'b0}};
      ctrl_rd_q <= 32'd0;
      s_axil_rdata <= {REG_DATA_W{1'b0}};
      s_axil_rresp <= REG_RESP_OKAY;
    end else begin
      case (rd_state_q)
        RD_IDLE: begin
          if (ar_held_q) begin
            rd_kind_q  <= read_kind(ar_addr_q[REG_ADDR_W-1:2]);
            rd_word_q  <= ar_addr_q[11:2];
            rd_page_q  <= ar_addr_q[15:14];
            rd_index_q <= ar_addr_q[13:2];
            // Window bit: 0 for the shadow window, 1 for the active one
            if (ar_addr_q[19:16] == RG_PILOT_SHADOW || ar_addr_q[19:16] == RG_PILOT_ACTIVE) begin
              rd_bank_q <= active_q ^ !ar_addr_q[16];
            end else if (ar_addr_q[19:12] == RG_PRB_SHADOW || ar_addr_q[19:12] == RG_PRB_ACTIVE) begin
              rd_bank_q <= active_q ^ !ar_addr_q[12];
            end else begin
              rd_bank_q <= active_q ^ !ar_addr_q[13];
            end
            rd_state_q <= RD_SAMPLE;
          end
        end
        RD_SAMPLE: begin
          ctrl_rd_q <= ctrl_view;
          if (rd_kind_q == RK_PRB || rd_kind_q == RK_PILOT) begin
            rd_state_q <= RD_TABLE;
          end else if (rd_kind_q == RK_CAL && (OPT_CAL != 0)) begin
            rd_state_q <= RD_CAL;
          end else begin
            rd_state_q <= RD_SELECT;
          end
        end
        RD_CAL: begin
          if (cal_rd_valid) begin
            rd_state_q   <= RD_RESP;
            s_axil_rresp <= REG_RESP_OKAY;
            s_axil_rdata <= cal_rd_data;
          end
        end
        RD_SELECT: begin
          rd_state_q   <= RD_RESP;
          s_axil_rresp <= REG_RESP_OKAY;
          case (rd_kind_q)
            RK_CTRL: s_axil_rdata <= ctrl_rd_q;
            RK_COUNTER: s_axil_rdata <= counter_rd_data;
            RK_DESC: s_axil_rdata <= rd_bank_q ? desc_rd_data1 : desc_rd_data0;
            RK_CAL: s_axil_rdata <= {REG_DATA_W{1'b0}};
            default: begin
              s_axil_rdata <= {REG_DATA_W{1'b0}};
              s_axil_rresp <= REG_RESP_DECERR;
            end
          endcase
        end
        RD_TABLE: begin
          if (rd_bank_q ? table_rd_grant1 : table_rd_grant0) rd_state_q <= RD_TABLE_DATA;
        end
        RD_TABLE_DATA: begin
          rd_state_q   <= RD_RESP;
          s_axil_rresp <= REG_RESP_OKAY;
          if (rd_kind_q == RK_PRB) begin
            s_axil_rdata <= rd_bank_q ? prb_rd_data1 : prb_rd_data0;
          end else begin
            s_axil_rdata <= rd_bank_q ? pilot_rd_data1 : pilot_rd_data0;
          end
        end
        default: begin
          if (s_axil_rready) rd_state_q <= RD_IDLE;
        end
      endcase
    end
  end

  // Descriptor banks
  wire desc_wr_en = wr_apply && (wr_kind_q == WK_DESC) && shadow_writable;

  esm_regs_desc u_desc0 (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(desc_wr_en && active_q),
      .wr_word(wr_word_q),
      .wr_data(w_data_q),
      .wr_mask(strb_mask),
      .rd_word(rd_word_q),
      .layers_used(layers_used0),
      .rd_data(desc_rd_data0),
      .desc(reg_desc0)
  );

  esm_regs_desc u_desc1 (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(desc_wr_en && !active_q),
      .wr_word(wr_word_q),
      .wr_data(w_data_q),
      .wr_mask(strb_mask),
      .rd_word(rd_word_q),
      .layers_used(layers_used1),
      .rd_data(desc_rd_data1),
      .desc(reg_desc1)
  );

  // Table RAMs; host writes go to the shadow bank only
  wire table_wr_req = (wr_state_q == WR_TABLE);
  wire table_rd_req = (rd_state_q == RD_TABLE);
  reg  sch_prb_bank_s1;
  reg  sch_pilot_bank_s1;

  esm_regs_tables u_tables0 (
      .clk(clk),
      .rst_n(rst_n),
      .sch_prb_rd(sch_prb_rd_en && !sch_prb_rd_bank),
      .sch_prb_addr(sch_prb_rd_addr),
      .sch_pilot_rd(sch_pilot_rd_en && !sch_pilot_rd_bank),
      .sch_pilot_page(sch_pilot_rd_page),
      .sch_pilot_addr(sch_pilot_rd_addr),
      .prb_rd_data(prb_rd_data0),
      .pilot_rd_data(pilot_rd_data0),
      .wr_req(table_wr_req && active_q),
      .wr_pilot(wr_kind_q == WK_PILOT),
      .wr_page(wr_page_q),
      .wr_index(wr_index_q),
      .wr_data(w_data_q),
      .wr_done(table_wr_done0),
      .rd_req(table_rd_req && !rd_bank_q),
      .rd_pilot(rd_kind_q == RK_PILOT),
      .rd_page(rd_page_q),
      .rd_index(rd_index_q),
      .rd_grant(table_rd_grant0),
      .layers_used(layers_used0)
  );

  esm_regs_tables u_tables1 (
      .clk(clk),
      .rst_n(rst_n),
      .sch_prb_rd(sch_prb_rd_en && sch_prb_rd_bank),
      .sch_prb_addr(sch_prb_rd_addr),
      .sch_pilot_rd(sch_pilot_rd_en && sch_pilot_rd_bank),
      .sch_pilot_page(sch_pilot_rd_page),
      .sch_pilot_addr(sch_pilot_rd_addr),
      .prb_rd_data(prb_rd_data1),
      .pilot_rd_data(pilot_rd_data1),
      .wr_req(table_wr_req && !active_q),
      .wr_pilot(wr_kind_q == WK_PILOT),
      .wr_page(wr_page_q),
      .wr_index(wr_index_q),
      .wr_data(w_data_q),
      .wr_done(table_wr_done1),
      .rd_req(table_rd_req && rd_bank_q),
      .rd_pilot(rd_kind_q == RK_PILOT),
      .rd_page(rd_page_q),
      .rd_index(rd_index_q),
      .rd_grant(table_rd_grant1),
      .layers_used(layers_used1)
  );

  // Route the scheduler's read data by the bank it named
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_prb_bank_s1   <= 1'b0;
      sch_pilot_bank_s1 <= 1'b0;
    end else begin
      if (sch_prb_rd_en) sch_prb_bank_s1 <= sch_prb_rd_bank;
      if (sch_pilot_rd_en) sch_pilot_bank_s1 <= sch_pilot_rd_bank;
    end
  end

  assign reg_prb_rd_data   = sch_prb_bank_s1 ? prb_rd_data1 : prb_rd_data0;
  assign reg_pilot_rd_data = sch_pilot_bank_s1 ? pilot_rd_data1 : pilot_rd_data0;

  // Commit check against the active bank
  esm_regs_check u_check (
      .clk(clk),
      .rst_n(rst_n),
      .new_desc(active_q ? reg_desc0 : reg_desc1),
      .new_layers_used(active_q ? layers_used0 : layers_used1),
      .old_desc(active_q ? reg_desc1 : reg_desc0),
      .old_valid(active_valid_q),
      .fails(check_fails)
  );

  // Counters, status and interrupt
  esm_regs_events u_events (
      .clk(clk),
      .rst_n(rst_n),
      .evt_misalign(evt_misalign),
      .evt_sat(evt_sat),
      .evt_reset_discard(evt_reset_discard),
      .evt_strobe_err(evt_strobe_err),
      .evt_tag_err(evt_tag_err),
      .evt_incomplete(evt_incomplete),
      .evt_floor(evt_floor),
      .evt_live_drop(evt_live_drop),
      .evt_no_factor(evt_no_factor),
      .evt_backlog_discard(evt_backlog_discard),
      .evt_out_sat(evt_out_sat),
      .evt_sinr_drop(evt_sinr_drop),
      .evt_export_abort(evt_export_abort),
      .evt_export_err(evt_export_err),
      .evt_cal_done(evt_cal_done),
      .dp_done(dp_finish),
      .cnt_clear(ctrl_apply && (wr_word_q == W_CNT_CLEAR) && wr_data_masked[REG_CNT_CLEAR_ALL_BIT]),
      .status_clear((ctrl_apply && (wr_word_q == W_STATUS)) ?
                    wr_data_masked[REG_STATUS_W-1:0] : {REG_STATUS_W{1'b0}}),
      .mask_write(ctrl_apply && (wr_word_q == W_IRQ_MASK)),
      .mask_data((irq_mask & ~strb_mask[REG_STATUS_W-1:0]) |
                 (w_data_q[REG_STATUS_W-1:0] & strb_mask[REG_STATUS_W-1:0])),
      .rd_word(rd_word_q),
      .rd_data(counter_rd_data),
      .status(status),
      .irq_mask(irq_mask),
      .irq(irq)
  );

endmodule
