// Readout windows and PRB launches

module esm_sched_launch #(
    parameter TIME_W = 20
) (
    clk,
    rst_n,
    reg_dp_clear,
    now,
    rec_valid,
    rec_start,
    rec_kind,
    rec_sym,
    rec_slot,
    rec_dbank,
    rec_hbank,
    rec_region,
    rec_nprb,
    rec_first_bin,
    rec_comb4,
    rec_page,
    cand_ok,
    cand_region,
    cand_sym,
    cand_slot,
    cand_dbank,
    cand_hbank,
    cand_prb,
    cand_last,
    cand_first_bin,
    cand_comb4,
    bl_take,
    credit_use,
    fill_valid,
    occ_valid,
    head_kind,
    head_sym,
    head_slot,
    head_dbank,
    head_hbank,
    head_region,
    head_nprb,
    head_first_bin,
    head_comb4,
    sch_prb_rd_en,
    sch_prb_rd_bank,
    sch_prb_rd_addr,
    reg_prb_rd_data,
    sch_pf_valid,
    sch_pf_tag,
    job_valid,
    job_kind,
    job_sym,
    job_slot,
    job_dbank,
    job_hbank,
    job_prb,
    job_region,
    job_first_bin,
    job_comb4,
    job_page,
    job_last,
    job_entry,
    window_active,
    record_full,
    bank_busy
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_desc.vh"
  `include "esm_tag.vh"
  `include "esm_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input reg_dp_clear;
  input [TIME_W-1:0] now;

  input rec_valid;
  input [TIME_W-1:0] rec_start;
  input [KIND_W-1:0] rec_kind;
  input [SYM_W-1:0] rec_sym;
  input [SLOT_W-1:0] rec_slot;
  input rec_dbank;
  input rec_hbank;
  input [REGION_W-1:0] rec_region;
  input [PRB_W-1:0] rec_nprb;
  input [BIN_W-1:0] rec_first_bin;
  input rec_comb4;
  input [DESC_PAGE_W-1:0] rec_page;

  input cand_ok;
  input [REGION_W-1:0] cand_region;
  input [SYM_W-1:0] cand_sym;
  input [SLOT_W-1:0] cand_slot;
  input cand_dbank;
  input cand_hbank;
  input [PRB_W-1:0] cand_prb;
  input cand_last;
  input [BIN_W-1:0] cand_first_bin;
  input cand_comb4;
  output bl_take;
  output credit_use;

  output fill_valid;
  output occ_valid;
  output [KIND_W-1:0] head_kind;
  output [SYM_W-1:0] head_sym;
  output [SLOT_W-1:0] head_slot;
  output head_dbank;
  output head_hbank;
  output [REGION_W-1:0] head_region;
  output [PRB_W-1:0] head_nprb;
  output [BIN_W-1:0] head_first_bin;
  output head_comb4;

  output sch_prb_rd_en;
  output sch_prb_rd_bank;
  output [PRB_W-1:0] sch_prb_rd_addr;
  input [31:0] reg_prb_rd_data;
  output reg sch_pf_valid;
  output reg [TAG_W-1:0] sch_pf_tag;

  output job_valid;
  output [KIND_W-1:0] job_kind;
  output [SYM_W-1:0] job_sym;
  output [SLOT_W-1:0] job_slot;
  output job_dbank;
  output job_hbank;
  output [PRB_W-1:0] job_prb;
  output [REGION_W-1:0] job_region;
  output [BIN_W-1:0] job_first_bin;
  output job_comb4;
  output [DESC_PAGE_W-1:0] job_page;
  output job_last;
  output [31:0] job_entry;

  output window_active;
  output record_full;
  output [1:0] bank_busy;

  localparam integer REC_W = TIME_W + KIND_W + SYM_W + SLOT_W + 2 + REGION_W + PRB_W + BIN_W + 1 +
      DESC_PAGE_W;
  localparam integer HOLD_W = 14;
  localparam integer PERIOD_W = 5;
  localparam [PERIOD_W-1:0] PERIOD_LOAD = PRB_PERIOD[PERIOD_W-1:0] - 1'b1;
  localparam integer GRAM_TAIL = LAT_DMP + LAT_CHE_H + LAT_MF_GRAM + GRAM_CYCLES + BACKLOG_GUARD -
      LAT_PREFETCH;
  localparam [HOLD_W-1:0] HOLD_PILOT_LAST = GRAM_TAIL[HOLD_W-1:0] - 1'b1;
  localparam [HOLD_W-1:0] HOLD_CAL = BACKLOG_GUARD[HOLD_W-1:0] - 1'b1;
  localparam [HOLD_W-1:0] HOLD_PLAIN = {HOLD_W{1'b1}};
  localparam integer LOOKAHEAD = LAT_PREFETCH + 2 * PRB_PERIOD;
  localparam [TIME_W-1:0] LOOKAHEAD_CYCLES = LOOKAHEAD[TIME_W-1:0];

  // Queue readout records
  wire [REC_W-1:0] rec_data = {
    rec_start,
    rec_kind,
    rec_sym,
    rec_slot,
    rec_dbank,
    rec_hbank,
    rec_region,
    rec_nprb,
    rec_first_bin,
    rec_comb4,
    rec_page
  };
  wire [REC_W-1:0] head_data;
  wire rec_empty;
  wire [TIME_W-1:0] head_start;
  wire [DESC_PAGE_W-1:0] head_page;
  wire pop;

  assign {head_start, head_kind, head_sym, head_slot, head_dbank, head_hbank, head_region, head_nprb,
          head_first_bin, head_comb4, head_page} = head_data;

  esm_sched_queue #(
      .DEPTH(4),
      .WIDTH(REC_W)
  ) u_records (
      .clk(clk),
      .rst_n(rst_n),
      .clear(reg_dp_clear),
      .push(rec_valid),
      .push_data(rec_data),
      .pop(pop),
      .head_data(head_data),
      .empty(rec_empty),
      .full(record_full)
  );

  // Open a window when its first launch is due
  assign pop = !rec_empty && (head_start == now);
  assign fill_valid = pop && (head_kind == KIND_PRE_PILOT);
  assign occ_valid = pop && (head_kind == KIND_PILOT_LAST);

  // Window state
  reg win_active_q;
  reg [PERIOD_W-1:0] win_period_q;
  reg [PRB_W-1:0] win_next_prb_q;
  reg [KIND_W-1:0] win_kind_q;
  reg [SYM_W-1:0] win_sym_q;
  reg [SLOT_W-1:0] win_slot_q;
  reg win_dbank_q;
  reg win_hbank_q;
  reg [REGION_W-1:0] win_region_q;
  reg [PRB_W-1:0] win_nprb_q;
  reg [BIN_W-1:0] win_first_bin_q;
  reg win_comb4_q;
  reg [DESC_PAGE_W-1:0] win_page_q;
  reg [HOLD_W-1:0] hold_q;
  reg [PERIOD_W-1:0] bl_space_q;

  wire win_launch = win_active_q && (win_period_q == {PERIOD_W{1'b0}});
  wire [TIME_W-1:0] head_lead = head_start - now;
  wire head_clear = rec_empty || !head_lead[TIME_W-1] && (head_lead >= LOOKAHEAD_CYCLES);

  assign bl_take = cand_ok && !pop && !win_active_q && (hold_q == {HOLD_W{1'b0}}) &&
      (bl_space_q == {PERIOD_W{1'b0}}) && head_clear;
  assign window_active = win_active_q || (hold_q != {HOLD_W{1'b0}});

  // Hold backlog for the window and its tail
  wire [HOLD_W-1:0] nprb_ext = {{(HOLD_W - PRB_W) {1'b0}}, head_nprb};
  wire [HOLD_W-1:0] window_cycles = (nprb_ext << 4) + (nprb_ext << 3);
  reg  [HOLD_W-1:0] hold_tail;
  always @(*) begin
    case (head_kind)
      KIND_PILOT_LAST: hold_tail = HOLD_PILOT_LAST;
      KIND_CAL: hold_tail = HOLD_CAL;
      default: hold_tail = HOLD_PLAIN;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_active_q <= 1'b0;
      win_period_q <= {PERIOD_W{1'b0}};
      win_next_prb_q <= {PRB_W{1'b0}};
      hold_q <= {HOLD_W{1'b0}};
      bl_space_q <= {PERIOD_W{1'b0}};
    end else if (reg_dp_clear) begin
      win_active_q <= 1'b0;
      win_period_q <= {PERIOD_W{1'b0}};
      win_next_prb_q <= {PRB_W{1'b0}};
      hold_q <= {HOLD_W{1'b0}};
      bl_space_q <= {PERIOD_W{1'b0}};
    end else begin
      if (pop) begin
        win_active_q <= (head_nprb > {{(PRB_W - 1) {1'b0}}, 1'b1});
        win_period_q <= PERIOD_LOAD;
        win_next_prb_q <= {{(PRB_W - 1) {1'b0}}, 1'b1};
        hold_q <= window_cycles + hold_tail;
      end else begin
        if (win_launch) begin
          win_period_q   <= PERIOD_LOAD;
          win_next_prb_q <= win_next_prb_q + 1'b1;
          win_active_q   <= (win_next_prb_q + 1'b1 != win_nprb_q);
        end else if (win_active_q) begin
          win_period_q <= win_period_q - 1'b1;
        end
        if (hold_q != {HOLD_W{1'b0}}) begin
          hold_q <= hold_q - 1'b1;
        end
      end
      if (bl_take) begin
        bl_space_q <= PERIOD_LOAD;
      end else if (bl_space_q != {PERIOD_W{1'b0}}) begin
        bl_space_q <= bl_space_q - 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_kind_q <= {KIND_W{1'b0}};
      win_sym_q <= {SYM_W{1'b0}};
      win_slot_q <= {SLOT_W{1'b0}};
      win_dbank_q <= 1'b0;
      win_hbank_q <= 1'b0;
      win_region_q <= {REGION_W{1'b0}};
      win_nprb_q <= {PRB_W{1'b0}};
      win_first_bin_q <= {BIN_W{1'b0}};
      win_comb4_q <= 1'b0;
      win_page_q <= {DESC_PAGE_W{1'b0}};
    end else if (pop) begin
      win_kind_q <= head_kind;
      win_sym_q <= head_sym;
      win_slot_q <= head_slot;
      win_dbank_q <= head_dbank;
      win_hbank_q <= head_hbank;
      win_region_q <= head_region;
      win_nprb_q <= head_nprb;
      win_first_bin_q <= head_first_bin;
      win_comb4_q <= head_comb4;
      win_page_q <= head_page;
    end
  end

  // Launch register
  reg launch_q;
  reg launch_d1_q;
  reg [KIND_W-1:0] launch_kind_q;
  reg [SYM_W-1:0] launch_sym_q;
  reg [SLOT_W-1:0] launch_slot_q;
  reg launch_dbank_q;
  reg launch_hbank_q;
  reg [PRB_W-1:0] launch_prb_q;
  reg [REGION_W-1:0] launch_region_q;
  reg [BIN_W-1:0] launch_first_bin_q;
  reg launch_comb4_q;
  reg [DESC_PAGE_W-1:0] launch_page_q;
  reg launch_last_q;

  wire launch_any = pop || win_launch || bl_take;

  // Pick the source of the next launch
  reg [KIND_W-1:0] next_kind;
  reg [SYM_W-1:0] next_sym;
  reg [SLOT_W-1:0] next_slot;
  reg next_dbank;
  reg next_hbank;
  reg [PRB_W-1:0] next_prb;
  reg [REGION_W-1:0] next_region;
  reg [BIN_W-1:0] next_first_bin;
  reg next_comb4;
  reg [DESC_PAGE_W-1:0] next_page;
  reg next_last;
  always @(*) begin
    if (pop) begin
      next_kind = head_kind;
      next_sym = head_sym;
      next_slot = head_slot;
      next_dbank = head_dbank;
      next_hbank = head_hbank;
      next_prb = {PRB_W{1'b0}};
      next_region = head_region;
      next_first_bin = head_first_bin;
      next_comb4 = head_comb4;
      next_page = head_page;
      next_last = (head_nprb == {{(PRB_W - 1) {1'b0}}, 1'b1});
    end else if (win_launch) begin
      next_kind = win_kind_q;
      next_sym = win_sym_q;
      next_slot = win_slot_q;
      next_dbank = win_dbank_q;
      next_hbank = win_hbank_q;
      next_prb = win_next_prb_q;
      next_region = win_region_q;
      next_first_bin = win_first_bin_q;
      next_comb4 = win_comb4_q;
      next_page = win_page_q;
      next_last = (win_next_prb_q + 1'b1 == win_nprb_q);
    end else begin
      next_kind = KIND_BACKLOG;
      next_sym = cand_sym;
      next_slot = cand_slot;
      next_dbank = cand_dbank;
      next_hbank = cand_hbank;
      next_prb = cand_prb;
      next_region = cand_region;
      next_first_bin = cand_first_bin;
      next_comb4 = cand_comb4;
      next_page = {DESC_PAGE_W{1'b0}};
      next_last = cand_last;
    end
  end

  wire next_is_data = (next_kind == KIND_LIVE) || (next_kind == KIND_BACKLOG);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_q <= 1'b0;
      launch_d1_q <= 1'b0;
      sch_pf_valid <= 1'b0;
      sch_pf_tag <= {TAG_W{1'b0}};
    end else if (reg_dp_clear) begin
      launch_q <= 1'b0;
      launch_d1_q <= 1'b0;
      sch_pf_valid <= 1'b0;
      sch_pf_tag <= {TAG_W{1'b0}};
    end else begin
      launch_q <= launch_any;
      launch_d1_q <= launch_q;
      sch_pf_valid <= launch_any && next_is_data;
      if (launch_any && next_is_data) begin
        sch_pf_tag <= {
          next_hbank, next_dbank, next_slot, next_kind, next_sym, next_prb, {SC_IN_PRB_W{1'b0}}
        };
      end else begin
        sch_pf_tag <= {TAG_W{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_kind_q <= {KIND_W{1'b0}};
      launch_sym_q <= {SYM_W{1'b0}};
      launch_slot_q <= {SLOT_W{1'b0}};
      launch_dbank_q <= 1'b0;
      launch_hbank_q <= 1'b0;
      launch_prb_q <= {PRB_W{1'b0}};
      launch_region_q <= {REGION_W{1'b0}};
      launch_first_bin_q <= {BIN_W{1'b0}};
      launch_comb4_q <= 1'b0;
      launch_page_q <= {DESC_PAGE_W{1'b0}};
      launch_last_q <= 1'b0;
    end else if (launch_any) begin
      launch_kind_q <= next_kind;
      launch_sym_q <= next_sym;
      launch_slot_q <= next_slot;
      launch_dbank_q <= next_dbank;
      launch_hbank_q <= next_hbank;
      launch_prb_q <= next_prb;
      launch_region_q <= next_region;
      launch_first_bin_q <= next_first_bin;
      launch_comb4_q <= next_comb4;
      launch_page_q <= next_page;
      launch_last_q <= next_last;
    end
  end

  // Read the PRB table in the launch cycle
  assign sch_prb_rd_en = launch_q;
  assign sch_prb_rd_bank = launch_q && launch_dbank_q;
  assign sch_prb_rd_addr = launch_q ? launch_prb_q : {PRB_W{1'b0}};

  // Hand the PRB to the issue stage with its table entry
  assign job_valid = launch_d1_q;
  assign job_kind = launch_kind_q;
  assign job_sym = launch_sym_q;
  assign job_slot = launch_slot_q;
  assign job_dbank = launch_dbank_q;
  assign job_hbank = launch_hbank_q;
  assign job_prb = launch_prb_q;
  assign job_region = launch_region_q;
  assign job_first_bin = launch_first_bin_q;
  assign job_comb4 = launch_comb4_q;
  assign job_page = launch_page_q;
  assign job_last = launch_last_q;
  assign job_entry = reg_prb_rd_data;
  assign credit_use = launch_d1_q && (launch_kind_q == KIND_BACKLOG) &&
      (reg_prb_rd_data[NUM_LAYERS-1:0] != {NUM_LAYERS{1'b0}});

  // Track banks of pending records and windows
  reg [2:0] rec_count_q[0:1];
  integer b;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_count_q[0] <= 3'd0;
      rec_count_q[1] <= 3'd0;
    end else if (reg_dp_clear) begin
      rec_count_q[0] <= 3'd0;
      rec_count_q[1] <= 3'd0;
    end else begin
      for (b = 0; b < 2; b = b + 1) begin
        rec_count_q[b] <= rec_count_q[b] + {2'b00, (rec_valid && !record_full && rec_dbank == b[0])}
            - {2'b00, (pop && head_dbank == b[0])};
      end
    end
  end

  assign bank_busy[0] = (rec_count_q[0] != 3'd0) || window_active && !win_dbank_q ||
      launch_q && !launch_dbank_q;
  assign bank_busy[1] = (rec_count_q[1] != 3'd0) || window_active && win_dbank_q ||
      launch_q && launch_dbank_q;

endmodule
