// Slot scheduler

module esm_sched (
    clk,
    rst_n,
    reg_dp_clear,
    slot_strobe,
    slot_number,
    reg_desc0,
    reg_desc1,
    reg_active_bank,
    reg_swap,
    slice_dbank_busy,
    ldl_dbank_busy,
    cal_dbank_busy,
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
    sch_sym_valid,
    sch_sym_num,
    sch_sym_slot,
    sch_sym_cp,
    sch_sym_size,
    sch_sym_cadence,
    sch_sym_dbank,
    sch_sym_type,
    sch_re_valid,
    sch_re_tag,
    sch_re_ctl,
    sch_pf_valid,
    sch_pf_tag,
    sch_cmb_valid,
    sch_cmb_tag,
    sch_cmb_part,
    sch_cmb_mask,
    ldl_ready_bank,
    ldl_ready_count,
    det_bl_credit,
    reg_intake_stop,
    evt_strobe_err,
    sch_slot_ready,
    evt_backlog_discard
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_desc.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input reg_dp_clear;

  input slot_strobe;
  input [SLOT_W-1:0] slot_number;

  input [DESC_W-1:0] reg_desc0;
  input [DESC_W-1:0] reg_desc1;
  input reg_active_bank;
  input reg_swap;
  input [1:0] slice_dbank_busy;
  input [1:0] ldl_dbank_busy;
  input [1:0] cal_dbank_busy;
  output sch_bank_release;
  output sch_release_bank;

  output sch_prb_rd_en;
  output sch_prb_rd_bank;
  output [PRB_W-1:0] sch_prb_rd_addr;
  input [31:0] reg_prb_rd_data;
  output sch_pilot_rd_en;
  output sch_pilot_rd_bank;
  output [DESC_PAGE_W-1:0] sch_pilot_rd_page;
  output [RE_W-1:0] sch_pilot_rd_addr;
  input [PILOT_W-1:0] reg_pilot_rd_data;

  output sch_sym_valid;
  output [SYM_W-1:0] sch_sym_num;
  output [SLOT_W-1:0] sch_sym_slot;
  output [CP_W-1:0] sch_sym_cp;
  output [FFT_SIZE_W-1:0] sch_sym_size;
  output [CADENCE_W-1:0] sch_sym_cadence;
  output sch_sym_dbank;
  output [SYMT_W-1:0] sch_sym_type;

  output sch_re_valid;
  output [TAG_W-1:0] sch_re_tag;
  output [RECTL_W-1:0] sch_re_ctl;

  output sch_pf_valid;
  output [TAG_W-1:0] sch_pf_tag;

  output sch_cmb_valid;
  output [TAG_W-1:0] sch_cmb_tag;
  output [LINK_PART_W-1:0] sch_cmb_part;
  output [NUM_LAYERS-1:0] sch_cmb_mask;

  input ldl_ready_bank;
  input [PRB_W:0] ldl_ready_count;
  input det_bl_credit;
  input reg_intake_stop;

  output evt_strobe_err;
  // Registered: the register file swaps the banks on slot_strobe && sch_slot_ready in the
  // strobe cycle, so no path runs from an input of this unit to an output
  output sch_slot_ready;
  output evt_backlog_discard;

  localparam integer TIME_W = 20;

  // Free-running time base
  reg [TIME_W-1:0] now_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= {TIME_W{1'b0}};
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Timeline
  wire rec_valid;
  wire [TIME_W-1:0] rec_start;
  wire [KIND_W-1:0] rec_kind;
  wire [SYM_W-1:0] rec_sym;
  wire [SLOT_W-1:0] rec_slot;
  wire rec_dbank;
  wire rec_hbank;
  wire [REGION_W-1:0] rec_region;
  wire [PRB_W-1:0] rec_nprb;
  wire [BIN_W-1:0] rec_first_bin;
  wire rec_comb4;
  wire [DESC_PAGE_W-1:0] rec_page;
  wire tl_busy;
  wire tl_dbank;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire slot_accept;
  /* verilator lint_on UNUSEDSIGNAL */

  esm_sched_timeline #(
      .TIME_W(TIME_W)
  ) u_timeline (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .now(now_q),
      .slot_strobe(slot_strobe),
      .slot_number(slot_number),
      .reg_desc0(reg_desc0),
      .reg_desc1(reg_desc1),
      .reg_active_bank(reg_active_bank),
      .reg_intake_stop(reg_intake_stop),
      .sch_sym_valid(sch_sym_valid),
      .sch_sym_num(sch_sym_num),
      .sch_sym_slot(sch_sym_slot),
      .sch_sym_cp(sch_sym_cp),
      .sch_sym_size(sch_sym_size),
      .sch_sym_cadence(sch_sym_cadence),
      .sch_sym_dbank(sch_sym_dbank),
      .sch_sym_type(sch_sym_type),
      .evt_strobe_err(evt_strobe_err),
      .rec_valid(rec_valid),
      .rec_start(rec_start),
      .rec_kind(rec_kind),
      .rec_sym(rec_sym),
      .rec_slot(rec_slot),
      .rec_dbank(rec_dbank),
      .rec_hbank(rec_hbank),
      .rec_region(rec_region),
      .rec_nprb(rec_nprb),
      .rec_first_bin(rec_first_bin),
      .rec_comb4(rec_comb4),
      .rec_page(rec_page),
      .tl_busy(tl_busy),
      .tl_accept(slot_accept),
      .tl_ready(sch_slot_ready),
      .tl_dbank(tl_dbank)
  );

  // Windows and launches
  wire cand_ok;
  wire [REGION_W-1:0] cand_region;
  wire [SYM_W-1:0] cand_sym;
  wire [SLOT_W-1:0] cand_slot;
  wire cand_dbank;
  wire cand_hbank;
  wire [PRB_W-1:0] cand_prb;
  wire cand_last;
  wire [BIN_W-1:0] cand_first_bin;
  wire cand_comb4;
  wire bl_take;
  wire credit_use;
  wire fill_valid;
  wire occ_valid;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [KIND_W-1:0] head_kind;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SYM_W-1:0] head_sym;
  wire [SLOT_W-1:0] head_slot;
  wire head_dbank;
  wire head_hbank;
  wire [REGION_W-1:0] head_region;
  wire [PRB_W-1:0] head_nprb;
  wire [BIN_W-1:0] head_first_bin;
  wire head_comb4;
  wire job_valid;
  wire [KIND_W-1:0] job_kind;
  wire [SYM_W-1:0] job_sym;
  wire [SLOT_W-1:0] job_slot;
  wire job_dbank;
  wire job_hbank;
  wire [PRB_W-1:0] job_prb;
  wire [REGION_W-1:0] job_region;
  wire [BIN_W-1:0] job_first_bin;
  wire job_comb4;
  wire [DESC_PAGE_W-1:0] job_page;
  wire job_last;
  wire [31:0] job_entry;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire window_active;
  wire record_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] launch_bank_busy;

  esm_sched_launch #(
      .TIME_W(TIME_W)
  ) u_launch (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .now(now_q),
      .rec_valid(rec_valid),
      .rec_start(rec_start),
      .rec_kind(rec_kind),
      .rec_sym(rec_sym),
      .rec_slot(rec_slot),
      .rec_dbank(rec_dbank),
      .rec_hbank(rec_hbank),
      .rec_region(rec_region),
      .rec_nprb(rec_nprb),
      .rec_first_bin(rec_first_bin),
      .rec_comb4(rec_comb4),
      .rec_page(rec_page),
      .cand_ok(cand_ok),
      .cand_region(cand_region),
      .cand_sym(cand_sym),
      .cand_slot(cand_slot),
      .cand_dbank(cand_dbank),
      .cand_hbank(cand_hbank),
      .cand_prb(cand_prb),
      .cand_last(cand_last),
      .cand_first_bin(cand_first_bin),
      .cand_comb4(cand_comb4),
      .bl_take(bl_take),
      .credit_use(credit_use),
      .fill_valid(fill_valid),
      .occ_valid(occ_valid),
      .head_kind(head_kind),
      .head_sym(head_sym),
      .head_slot(head_slot),
      .head_dbank(head_dbank),
      .head_hbank(head_hbank),
      .head_region(head_region),
      .head_nprb(head_nprb),
      .head_first_bin(head_first_bin),
      .head_comb4(head_comb4),
      .sch_prb_rd_en(sch_prb_rd_en),
      .sch_prb_rd_bank(sch_prb_rd_bank),
      .sch_prb_rd_addr(sch_prb_rd_addr),
      .reg_prb_rd_data(reg_prb_rd_data),
      .sch_pf_valid(sch_pf_valid),
      .sch_pf_tag(sch_pf_tag),
      .job_valid(job_valid),
      .job_kind(job_kind),
      .job_sym(job_sym),
      .job_slot(job_slot),
      .job_dbank(job_dbank),
      .job_hbank(job_hbank),
      .job_prb(job_prb),
      .job_region(job_region),
      .job_first_bin(job_first_bin),
      .job_comb4(job_comb4),
      .job_page(job_page),
      .job_last(job_last),
      .job_entry(job_entry),
      .window_active(window_active),
      .record_full(record_full),
      .bank_busy(launch_bank_busy)
  );

  // Backlog
  wire [1:0] backlog_bank_busy;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRB_W-1:0] credit;
  /* verilator lint_on UNUSEDSIGNAL */

  esm_sched_backlog u_backlog (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .fill_valid(fill_valid),
      .fill_region(head_region),
      .fill_sym(head_sym),
      .fill_slot(head_slot),
      .fill_dbank(head_dbank),
      .fill_hbank(head_hbank),
      .fill_nprb(head_nprb),
      .fill_first_bin(head_first_bin),
      .fill_comb4(head_comb4),
      .occ_valid(occ_valid),
      .occ_hbank(head_hbank),
      .take(bl_take),
      .credit_use(credit_use),
      .det_bl_credit(det_bl_credit),
      .ldl_ready_bank(ldl_ready_bank),
      .ldl_ready_count(ldl_ready_count),
      .cand_ok(cand_ok),
      .cand_region(cand_region),
      .cand_sym(cand_sym),
      .cand_slot(cand_slot),
      .cand_dbank(cand_dbank),
      .cand_hbank(cand_hbank),
      .cand_prb(cand_prb),
      .cand_last(cand_last),
      .cand_first_bin(cand_first_bin),
      .cand_comb4(cand_comb4),
      .evt_backlog_discard(evt_backlog_discard),
      .bank_busy(backlog_bank_busy),
      .credit(credit)
  );

  // RE issue
  wire issue_busy;
  wire issue_dbank;

  esm_sched_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .job_valid(job_valid),
      .job_kind(job_kind),
      .job_sym(job_sym),
      .job_slot(job_slot),
      .job_dbank(job_dbank),
      .job_hbank(job_hbank),
      .job_prb(job_prb),
      .job_region(job_region),
      .job_first_bin(job_first_bin),
      .job_comb4(job_comb4),
      .job_page(job_page),
      .job_last(job_last),
      .job_entry(job_entry),
      .sch_pilot_rd_en(sch_pilot_rd_en),
      .sch_pilot_rd_bank(sch_pilot_rd_bank),
      .sch_pilot_rd_page(sch_pilot_rd_page),
      .sch_pilot_rd_addr(sch_pilot_rd_addr),
      .reg_pilot_rd_data(reg_pilot_rd_data),
      .sch_re_valid(sch_re_valid),
      .sch_re_tag(sch_re_tag),
      .sch_re_ctl(sch_re_ctl),
      .issue_busy(issue_busy),
      .issue_dbank(issue_dbank)
  );

  // Expected link words
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire re_due;
  wire gram_due;
  wire re_full;
  wire gram_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] link_bank_busy;

  esm_sched_link #(
      .TIME_W(TIME_W)
  ) u_link (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .now(now_q),
      .re_valid(sch_re_valid),
      .re_tag(sch_re_tag),
      .re_ctl(sch_re_ctl),
      .sch_cmb_valid(sch_cmb_valid),
      .sch_cmb_tag(sch_cmb_tag),
      .sch_cmb_part(sch_cmb_part),
      .sch_cmb_mask(sch_cmb_mask),
      .re_due(re_due),
      .gram_due(gram_due),
      .re_full(re_full),
      .gram_full(gram_full),
      .link_busy(link_bank_busy)
  );

  // Bank release
  wire re_dbank = sch_re_tag[TAG_DBANK_BIT];
  wire [1:0] sched_bank_busy;
  assign sched_bank_busy[0] = launch_bank_busy[0] || backlog_bank_busy[0] || link_bank_busy[0] ||
      tl_busy && !tl_dbank || issue_busy && !issue_dbank || sch_re_valid && !re_dbank;
  assign sched_bank_busy[1] = launch_bank_busy[1] || backlog_bank_busy[1] || link_bank_busy[1] ||
      tl_busy && tl_dbank || issue_busy && issue_dbank || sch_re_valid && re_dbank;

  esm_sched_bank u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .reg_swap(reg_swap),
      .reg_active_bank(reg_active_bank),
      .sched_busy(sched_bank_busy),
      .slice_busy(slice_dbank_busy),
      .ldl_busy(ldl_dbank_busy),
      .cal_busy(cal_dbank_busy),
      .sch_bank_release(sch_bank_release),
      .sch_release_bank(sch_release_bank)
  );

endmodule
