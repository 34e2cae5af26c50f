// RE issue and pilot reads

module esm_sched_issue (
    clk,
    rst_n,
    reg_dp_clear,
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
    sch_pilot_rd_en,
    sch_pilot_rd_bank,
    sch_pilot_rd_page,
    sch_pilot_rd_addr,
    reg_pilot_rd_data,
    sch_re_valid,
    sch_re_tag,
    sch_re_ctl,
    issue_busy,
    issue_dbank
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

  input job_valid;
  input [KIND_W-1:0] job_kind;
  input [SYM_W-1:0] job_sym;
  input [SLOT_W-1:0] job_slot;
  input job_dbank;
  input job_hbank;
  input [PRB_W-1:0] job_prb;
  input [REGION_W-1:0] job_region;
  input [BIN_W-1:0] job_first_bin;
  input job_comb4;
  input [DESC_PAGE_W-1:0] job_page;
  input job_last;
  input [31:0] job_entry;

  output sch_pilot_rd_en;
  output sch_pilot_rd_bank;
  output [DESC_PAGE_W-1:0] sch_pilot_rd_page;
  output [RE_W-1:0] sch_pilot_rd_addr;
  input [PILOT_W-1:0] reg_pilot_rd_data;

  output reg sch_re_valid;
  output reg [TAG_W-1:0] sch_re_tag;
  output reg [RECTL_W-1:0] sch_re_ctl;

  output issue_busy;
  output issue_dbank;

  localparam integer WAIT_W = 5;
  localparam [WAIT_W-1:0] WAIT_LOAD = LAT_PREFETCH[WAIT_W-1:0] - {{(WAIT_W - 3) {1'b0}}, 3'd5};
  localparam [SC_IN_PRB_W-1:0] LAST_SC = SC_PER_PRB[SC_IN_PRB_W-1:0] - 1'b1;

  // Pending PRB
  reg next_valid_q;
  reg [WAIT_W-1:0] next_wait_q;
  reg [KIND_W-1:0] next_kind_q;
  reg [SYM_W-1:0] next_sym_q;
  reg [SLOT_W-1:0] next_slot_q;
  reg next_dbank_q;
  reg next_hbank_q;
  reg [PRB_W-1:0] next_prb_q;
  reg [REGION_W-1:0] next_region_q;
  reg [BIN_W-1:0] next_first_bin_q;
  reg next_comb4_q;
  reg [DESC_PAGE_W-1:0] next_page_q;
  reg next_last_q;
  reg [31:0] next_entry_q;
  reg [RE_W-1:0] next_re_base_q;

  // PRB being issued
  reg active_q;
  reg phase_q;
  reg [SC_IN_PRB_W-1:0] sc_q;
  reg [RE_W-1:0] re_q;
  reg [KIND_W-1:0] cur_kind_q;
  reg [SYM_W-1:0] cur_sym_q;
  reg [SLOT_W-1:0] cur_slot_q;
  reg cur_dbank_q;
  reg cur_hbank_q;
  reg [PRB_W-1:0] cur_prb_q;
  reg [REGION_W-1:0] cur_region_q;
  reg [BIN_W-1:0] cur_first_bin_q;
  reg cur_comb4_q;
  reg [DESC_PAGE_W-1:0] cur_page_q;
  reg cur_last_q;
  reg [31:0] cur_entry_q;

  // Second stage
  reg s1_valid_q;
  reg [SC_IN_PRB_W-1:0] s1_sc_q;
  reg [RE_W-1:0] s1_re_q;

  wire start = next_valid_q && (next_wait_q == {WAIT_W{1'b0}});
  wire s0_fire = active_q && !phase_q;
  wire cur_is_pilot = (cur_kind_q == KIND_PILOT_FIRST) || (cur_kind_q == KIND_PILOT_LAST) ||
      (cur_kind_q == KIND_CAL);
  wire [RE_W-1:0] job_prb_ext = {{(RE_W - PRB_W) {1'b0}}, job_prb};

  assign issue_busy  = next_valid_q || active_q || s1_valid_q;
  assign issue_dbank = active_q ? cur_dbank_q : next_dbank_q;

  // Capture the launched PRB
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_wait_q  <= {WAIT_W{1'b0}};
    end else if (reg_dp_clear) begin
      next_valid_q <= 1'b0;
      next_wait_q  <= {WAIT_W{1'b0}};
    end else if (job_valid) begin
      next_valid_q <= 1'b1;
      next_wait_q  <= WAIT_LOAD;
    end else if (start) begin
      next_valid_q <= 1'b0;
    end else if (next_valid_q) begin
      next_wait_q <= next_wait_q - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_kind_q <= {KIND_W{1'b0}};
      next_sym_q <= {SYM_W{1'b0}};
      next_slot_q <= {SLOT_W{1'b0}};
      next_dbank_q <= 1'b0;
      next_hbank_q <= 1'b0;
      next_prb_q <= {PRB_W{1'b0}};
      next_region_q <= {REGION_W{1'b0}};
      next_first_bin_q <= {BIN_W{1'b0}};
      next_comb4_q <= 1'b0;
      next_page_q <= {DESC_PAGE_W{1'b0}};
      next_last_q <= 1'b0;
      next_entry_q <= 32'd0;
      next_re_base_q <= {RE_W{1'b0}};
    end else if (job_valid) begin
      next_kind_q <= job_kind;
      next_sym_q <= job_sym;
      next_slot_q <= job_slot;
      next_dbank_q <= job_dbank;
      next_hbank_q <= job_hbank;
      next_prb_q <= job_prb;
      next_region_q <= job_region;
      next_first_bin_q <= job_first_bin;
      next_comb4_q <= job_comb4;
      next_page_q <= job_page;
      next_last_q <= job_last;
      next_entry_q <= job_entry;
      next_re_base_q <= (job_prb_ext << 3) + (job_prb_ext << 2);
    end
  end

  // Step through the twelve REs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      phase_q <= 1'b0;
      sc_q <= {SC_IN_PRB_W{1'b0}};
      re_q <= {RE_W{1'b0}};
    end else if (reg_dp_clear) begin
      active_q <= 1'b0;
      phase_q <= 1'b0;
      sc_q <= {SC_IN_PRB_W{1'b0}};
      re_q <= {RE_W{1'b0}};
    end else if (start) begin
      active_q <= 1'b1;
      phase_q <= 1'b0;
      sc_q <= {SC_IN_PRB_W{1'b0}};
      re_q <= next_re_base_q;
    end else if (active_q) begin
      phase_q <= !phase_q;
      if (phase_q) begin
        sc_q <= sc_q + 1'b1;
        re_q <= re_q + 1'b1;
        if (sc_q == LAST_SC) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_kind_q <= {KIND_W{1'b0}};
      cur_sym_q <= {SYM_W{1'b0}};
      cur_slot_q <= {SLOT_W{1'b0}};
      cur_dbank_q <= 1'b0;
      cur_hbank_q <= 1'b0;
      cur_prb_q <= {PRB_W{1'b0}};
      cur_region_q <= {REGION_W{1'b0}};
      cur_first_bin_q <= {BIN_W{1'b0}};
      cur_comb4_q <= 1'b0;
      cur_page_q <= {DESC_PAGE_W{1'b0}};
      cur_last_q <= 1'b0;
      cur_entry_q <= 32'd0;
    end else if (start) begin
      cur_kind_q <= next_kind_q;
      cur_sym_q <= next_sym_q;
      cur_slot_q <= next_slot_q;
      cur_dbank_q <= next_dbank_q;
      cur_hbank_q <= next_hbank_q;
      cur_prb_q <= next_prb_q;
      cur_region_q <= next_region_q;
      cur_first_bin_q <= next_first_bin_q;
      cur_comb4_q <= next_comb4_q;
      cur_page_q <= next_page_q;
      cur_last_q <= next_last_q;
      cur_entry_q <= next_entry_q;
    end
  end

  // Read the pilot value of a pilot or calibration RE
  assign sch_pilot_rd_en   = s0_fire && cur_is_pilot;
  assign sch_pilot_rd_bank = sch_pilot_rd_en && cur_dbank_q;
  assign sch_pilot_rd_page = sch_pilot_rd_en ? cur_page_q : {DESC_PAGE_W{1'b0}};
  assign sch_pilot_rd_addr = sch_pilot_rd_en ? re_q : {RE_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_sc_q <= {SC_IN_PRB_W{1'b0}};
      s1_re_q <= {RE_W{1'b0}};
    end else if (reg_dp_clear) begin
      s1_valid_q <= 1'b0;
      s1_sc_q <= {SC_IN_PRB_W{1'b0}};
      s1_re_q <= {RE_W{1'b0}};
    end else begin
      s1_valid_q <= s0_fire;
      s1_sc_q <= sc_q;
      s1_re_q <= re_q;
    end
  end

  // Form the tag and RE control
  wire [BIN_W-1:0] s1_bin = cur_first_bin_q + s1_re_q;
  wire [1:0] s1_comb_pos = cur_comb4_q ? s1_re_q[1:0] : {1'b0, s1_re_q[0]};
  wire [PILOT_W-1:0] s1_pilot = cur_is_pilot ? reg_pilot_rd_data : {PILOT_W{1'b0}};
  wire s1_prb_first = (s1_sc_q == {SC_IN_PRB_W{1'b0}});
  wire s1_prb_last = (s1_sc_q == LAST_SC);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_re_valid <= 1'b0;
      sch_re_tag   <= {TAG_W{1'b0}};
      sch_re_ctl   <= {RECTL_W{1'b0}};
    end else if (reg_dp_clear || !s1_valid_q) begin
      sch_re_valid <= 1'b0;
      sch_re_tag   <= {TAG_W{1'b0}};
      sch_re_ctl   <= {RECTL_W{1'b0}};
    end else begin
      sch_re_valid <= 1'b1;
      sch_re_tag <= {
        cur_hbank_q, cur_dbank_q, cur_slot_q, cur_kind_q, cur_sym_q, cur_prb_q, s1_sc_q
      };
      sch_re_ctl <= {
        s1_prb_last && cur_last_q,
        s1_prb_last,
        s1_prb_first,
        cur_region_q,
        cur_entry_q,
        s1_comb_pos,
        s1_pilot,
        s1_bin,
        s1_re_q
      };
    end
  end

endmodule
