// Slot timeline and symbol windows

module esm_sched_timeline #(
    parameter TIME_W = 20
) (
    clk,
    rst_n,
    reg_dp_clear,
    now,
    slot_strobe,
    slot_number,
    reg_desc0,
    reg_desc1,
    reg_active_bank,
    reg_intake_stop,
    sch_sym_valid,
    sch_sym_num,
    sch_sym_slot,
    sch_sym_cp,
    sch_sym_size,
    sch_sym_cadence,
    sch_sym_dbank,
    sch_sym_type,
    evt_strobe_err,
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
    tl_busy,
    tl_accept,
    tl_ready,
    tl_dbank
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

  input slot_strobe;
  input [SLOT_W-1:0] slot_number;
  input [DESC_W-1:0] reg_desc0;
  input [DESC_W-1:0] reg_desc1;
  input reg_active_bank;
  input reg_intake_stop;

  output reg sch_sym_valid;
  output reg [SYM_W-1:0] sch_sym_num;
  output reg [SLOT_W-1:0] sch_sym_slot;
  output reg [CP_W-1:0] sch_sym_cp;
  output reg [FFT_SIZE_W-1:0] sch_sym_size;
  output reg [CADENCE_W-1:0] sch_sym_cadence;
  output reg sch_sym_dbank;
  output reg [SYMT_W-1:0] sch_sym_type;
  output reg evt_strobe_err;

  output reg rec_valid;
  output reg [TIME_W-1:0] rec_start;
  output reg [KIND_W-1:0] rec_kind;
  output reg [SYM_W-1:0] rec_sym;
  output reg [SLOT_W-1:0] rec_slot;
  output reg rec_dbank;
  output reg rec_hbank;
  output reg [REGION_W-1:0] rec_region;
  output reg [PRB_W-1:0] rec_nprb;
  output reg [BIN_W-1:0] rec_first_bin;
  output reg rec_comb4;
  output reg [DESC_PAGE_W-1:0] rec_page;

  output tl_busy;
  output tl_accept;
  output tl_ready;
  output tl_dbank;

  localparam integer LEN_W = 17;
  localparam integer CP_TABLE_W = SYM_PER_SLOT * CP_W;
  localparam integer SYMT_TABLE_W = SYM_PER_SLOT * SYMT_W;
  localparam integer PAGE_TABLE_W = SYM_PER_SLOT * DESC_PAGE_W;
  localparam [SYM_W-1:0] LAST_SYM = SYM_PER_SLOT[SYM_W-1:0] - 1'b1;
  localparam [LEN_W-1:0] START_LOAD = SLOT_START_DELAY[LEN_W-1:0] - {{(LEN_W - 2) {1'b0}}, 2'd2};
  localparam [1:0] LAST_REGION = MAX_PRE_PILOT[1:0] - 1'b1;

  // Timeline state
  reg running_q;
  reg ready_q;
  reg tail_q;
  reg capture_q;
  reg [LEN_W-1:0] count_q;
  reg [SYM_W-1:0] sym_q;
  reg [SLOT_W-1:0] slot_q;
  reg dbank_q;

  // Slot parameters
  reg [FFT_SIZE_W-1:0] size_q;
  reg [CADENCE_W-1:0] cadence_q;
  reg [PRB_W-1:0] nprb_q;
  reg [BIN_W-1:0] first_bin_q;
  reg comb4_q;
  reg [CP_TABLE_W-1:0] cp_table_q;
  reg [SYMT_TABLE_W-1:0] symt_table_q;
  reg [PAGE_TABLE_W-1:0] page_table_q;

  // Pad the tables to sixteen entries so a 4-bit symbol index stays in range
  wire [16*CP_W-1:0] cp_table_pad = {{((16 - SYM_PER_SLOT) * CP_W) {1'b0}}, cp_table_q};
  wire [16*SYMT_W-1:0] symt_table_pad = {{((16 - SYM_PER_SLOT) * SYMT_W) {1'b0}}, symt_table_q};
  wire [16*DESC_PAGE_W-1:0] page_table_pad = {
    {((16 - SYM_PER_SLOT) * DESC_PAGE_W) {1'b0}}, page_table_q
  };

  // Classification state
  reg occ_hbank_q;
  reg occ_seen_q;
  reg prev_first_q;
  reg [1:0] pre_count_q;

  // Length pipeline
  reg [CP_W-1:0] cp_sel_q;
  reg [LEN_W-1:0] len_q;
  reg [TIME_W-1:0] rel_q;

  wire [DESC_W-1:0] desc_sel = reg_active_bank ? reg_desc1 : reg_desc0;
  // Keep the strobe one gate from the registers: ready_q is the complement of running_q,
  // and the register file forms the same accept from the strobe and ready_q
  wire accept = slot_strobe && ready_q && !reg_intake_stop;
  wire fire = running_q && !tail_q && (count_q == {LEN_W{1'b0}});
  wire tail_done = running_q && tail_q && (count_q == {LEN_W{1'b0}});

  assign tl_busy   = running_q;
  assign tl_accept = accept;
  assign tl_ready  = ready_q;
  assign tl_dbank  = dbank_q;

  // Select the size constants
  reg [LEN_W-1:0] fft_n;
  reg [LEN_W-1:0] readout_offset;
  always @(*) begin
    case (size_q)
      FFT_SIZE_2048: begin
        fft_n = 17'd2048;
        readout_offset = READOUT_OFFSET_2048[LEN_W-1:0];
      end
      FFT_SIZE_4096: begin
        fft_n = 17'd4096;
        readout_offset = READOUT_OFFSET_4096[LEN_W-1:0];
      end
      default: begin
        fft_n = 17'd1024;
        readout_offset = READOUT_OFFSET_1024[LEN_W-1:0];
      end
    endcase
  end

  // Select the cadence shift
  reg [2:0] len_shift;
  always @(*) begin
    case (cadence_q)
      3'd4: len_shift = 3'd4;
      3'd2: len_shift = 3'd3;
      default: len_shift = 3'd2;
    endcase
  end

  wire [LEN_W-1:0] cadence_cycles = {{(LEN_W - CADENCE_W) {1'b0}}, cadence_q};
  wire [LEN_W-1:0] cp_ext = {{(LEN_W - CP_W) {1'b0}}, cp_sel_q};
  wire [LEN_W-1:0] body_samples = cp_ext + fft_n;
  wire [LEN_W-1:0] rel_sum = len_q - cadence_cycles + readout_offset - LAT_PREFETCH[LEN_W-1:0];

  // Compute the current symbol length
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_sel_q <= {CP_W{1'b0}};
      len_q <= {LEN_W{1'b0}};
      rel_q <= {TIME_W{1'b0}};
    end else begin
      cp_sel_q <= cp_table_pad[sym_q*CP_W+:CP_W];
      len_q <= body_samples << len_shift;
      rel_q <= {{(TIME_W - LEN_W) {1'b0}}, rel_sum};
    end
  end

  // Run the timeline
  // The tail ends SLOT_START_DELAY cycles before the slot end, so that a strobe for the
  // next slot is accepted exactly when its first sample follows this slot's last one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      ready_q <= 1'b1;
      tail_q <= 1'b0;
      capture_q <= 1'b0;
      count_q <= {LEN_W{1'b0}};
      sym_q <= {SYM_W{1'b0}};
      slot_q <= {SLOT_W{1'b0}};
      evt_strobe_err <= 1'b0;
    end else if (reg_dp_clear) begin
      running_q <= 1'b0;
      ready_q <= 1'b1;
      tail_q <= 1'b0;
      capture_q <= 1'b0;
      count_q <= {LEN_W{1'b0}};
      sym_q <= {SYM_W{1'b0}};
      slot_q <= {SLOT_W{1'b0}};
      evt_strobe_err <= 1'b0;
    end else begin
      evt_strobe_err <= slot_strobe && running_q;
      capture_q <= accept;
      if (accept) begin
        running_q <= 1'b1;
        ready_q <= 1'b0;
        tail_q <= 1'b0;
        count_q <= START_LOAD;
        sym_q <= {SYM_W{1'b0}};
        slot_q <= slot_number;
      end else if (fire) begin
        count_q <= (sym_q == LAST_SYM) ? len_q - SLOT_START_DELAY[LEN_W-1:0] - 1'b1 : len_q - 1'b1;
        if (sym_q == LAST_SYM) begin
          tail_q <= 1'b1;
        end else begin
          sym_q <= sym_q + 1'b1;
        end
      end else if (tail_done) begin
        running_q <= 1'b0;
        ready_q <= 1'b1;
        tail_q <= 1'b0;
      end else if (running_q) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Capture the slot descriptor one cycle after the strobe
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbank_q <= 1'b0;
      size_q <= {FFT_SIZE_W{1'b0}};
      cadence_q <= {CADENCE_W{1'b0}};
      nprb_q <= {PRB_W{1'b0}};
      first_bin_q <= {BIN_W{1'b0}};
      comb4_q <= 1'b0;
      cp_table_q <= {CP_TABLE_W{1'b0}};
      symt_table_q <= {SYMT_TABLE_W{1'b0}};
      page_table_q <= {PAGE_TABLE_W{1'b0}};
    end else if (capture_q) begin
      dbank_q <= reg_active_bank;
      size_q <= desc_sel[DESC_FFT_SIZE_LSB+:FFT_SIZE_W];
      cadence_q <= desc_sel[DESC_CADENCE_LSB+:CADENCE_W];
      nprb_q <= desc_sel[DESC_NPRB_LSB+:PRB_W];
      first_bin_q <= desc_sel[DESC_FIRST_BIN_LSB+:BIN_W];
      comb4_q <= desc_sel[DESC_COMB4_BIT];
      cp_table_q <= desc_sel[DESC_CP_LSB+:CP_TABLE_W];
      symt_table_q <= desc_sel[DESC_SYMT_LSB+:SYMT_TABLE_W];
      page_table_q <= desc_sel[DESC_PAGE_LSB+:PAGE_TABLE_W];
    end
  end

  // Look up the symbol types
  wire [SYMT_W-1:0] sym_type = symt_table_pad[sym_q*SYMT_W+:SYMT_W];
  wire [SYM_W-1:0] next_sym = sym_q + 1'b1;
  wire next_is_pilot = (sym_q != LAST_SYM) && (symt_table_pad[next_sym*SYMT_W+:SYMT_W] == SYMT_PILOT);

  reg slot_has_occ;
  integer s;
  always @(*) begin
    slot_has_occ = 1'b0;
    for (s = 0; s < SYM_PER_SLOT; s = s + 1) begin
      if (symt_table_q[s*SYMT_W+:SYMT_W] == SYMT_PILOT) begin
        slot_has_occ = 1'b1;
      end
    end
  end

  // Classify the firing symbol
  reg issue;
  reg [KIND_W-1:0] kind;
  reg hbank;
  always @(*) begin
    issue = 1'b1;
    kind  = KIND_LIVE;
    hbank = occ_hbank_q;
    case (sym_type)
      SYMT_PILOT: begin
        if (prev_first_q) begin
          kind = KIND_PILOT_LAST;
        end else begin
          hbank = !occ_hbank_q;
          kind  = next_is_pilot ? KIND_PILOT_FIRST : KIND_PILOT_LAST;
        end
      end
      SYMT_DATA: begin
        if (slot_has_occ && !occ_seen_q) begin
          kind  = KIND_PRE_PILOT;
          hbank = !occ_hbank_q;
          issue = (pre_count_q <= LAST_REGION);
        end
      end
      SYMT_CAL: kind = KIND_CAL;
      default:  issue = 1'b0;
    endcase
  end

  // Track occasions and regions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_hbank_q  <= 1'b1;
      occ_seen_q   <= 1'b0;
      prev_first_q <= 1'b0;
      pre_count_q  <= 2'd0;
    end else if (reg_dp_clear) begin
      occ_hbank_q  <= 1'b1;
      occ_seen_q   <= 1'b0;
      prev_first_q <= 1'b0;
      pre_count_q  <= 2'd0;
    end else if (accept) begin
      occ_seen_q   <= 1'b0;
      prev_first_q <= 1'b0;
      pre_count_q  <= 2'd0;
    end else if (fire) begin
      prev_first_q <= issue && (kind == KIND_PILOT_FIRST);
      if (sym_type == SYMT_PILOT && !prev_first_q) begin
        occ_hbank_q <= !occ_hbank_q;
        occ_seen_q  <= 1'b1;
      end
      if (kind == KIND_PRE_PILOT && issue) begin
        pre_count_q <= pre_count_q + 1'b1;
      end
    end
  end

  // Drive the symbol window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_sym_valid <= 1'b0;
      sch_sym_num <= {SYM_W{1'b0}};
      sch_sym_slot <= {SLOT_W{1'b0}};
      sch_sym_cp <= {CP_W{1'b0}};
      sch_sym_size <= {FFT_SIZE_W{1'b0}};
      sch_sym_cadence <= {CADENCE_W{1'b0}};
      sch_sym_dbank <= 1'b0;
      sch_sym_type <= {SYMT_W{1'b0}};
    end else if (reg_dp_clear || !fire) begin
      sch_sym_valid <= 1'b0;
      sch_sym_num <= {SYM_W{1'b0}};
      sch_sym_slot <= {SLOT_W{1'b0}};
      sch_sym_cp <= {CP_W{1'b0}};
      sch_sym_size <= {FFT_SIZE_W{1'b0}};
      sch_sym_cadence <= {CADENCE_W{1'b0}};
      sch_sym_dbank <= 1'b0;
      sch_sym_type <= {SYMT_W{1'b0}};
    end else begin
      sch_sym_valid <= 1'b1;
      sch_sym_num <= sym_q;
      sch_sym_slot <= slot_q;
      sch_sym_cp <= cp_sel_q;
      sch_sym_size <= size_q;
      sch_sym_cadence <= cadence_q;
      sch_sym_dbank <= dbank_q;
      sch_sym_type <= sym_type;
    end
  end

  // Schedule the readout
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
      rec_start <= {TIME_W{1'b0}};
      rec_kind <= {KIND_W{1'b0}};
      rec_sym <= {SYM_W{1'b0}};
      rec_slot <= {SLOT_W{1'b0}};
      rec_dbank <= 1'b0;
      rec_hbank <= 1'b0;
      rec_region <= {REGION_W{1'b0}};
      rec_nprb <= {PRB_W{1'b0}};
      rec_first_bin <= {BIN_W{1'b0}};
      rec_comb4 <= 1'b0;
      rec_page <= {DESC_PAGE_W{1'b0}};
    end else begin
      rec_valid <= fire && issue && !reg_dp_clear;
      rec_start <= now + rel_q;
      rec_kind <= kind;
      rec_sym <= sym_q;
      rec_slot <= slot_q;
      rec_dbank <= dbank_q;
      rec_hbank <= hbank;
      rec_region <= (kind == KIND_PRE_PILOT) ? pre_count_q : {REGION_W{1'b0}};
      rec_nprb <= nprb_q;
      rec_first_bin <= first_bin_q;
      rec_comb4 <= comb4_q;
      rec_page <= page_table_pad[sym_q*DESC_PAGE_W+:DESC_PAGE_W];
    end
  end

endmodule
