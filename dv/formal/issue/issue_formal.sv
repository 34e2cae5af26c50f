// RE issue proof harness

module issue_formal (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic job_valid,
    input logic [2:0] job_kind,
    input logic [3:0] job_sym,
    input logic [9:0] job_slot,
    input logic job_dbank,
    input logic job_hbank,
    input logic [8:0] job_prb,
    input logic [1:0] job_region,
    input logic [11:0] job_first_bin,
    input logic job_comb4,
    input logic [1:0] job_page,
    input logic job_last,
    input logic [31:0] job_entry,
    input logic [31:0] reg_pilot_rd_data
);

  `include "esm_params.vh"
  `include "esm_desc.vh"
  `include "esm_tag.vh"
  `include "esm_timing.vh"

  // A job arrives one cycle after its launch cycle, the cycle of the table read
  localparam int FIRST_RE = LAT_PREFETCH - 1;
  localparam int LAST_RE = FIRST_RE + 2 * (SC_PER_PRB - 1);
  localparam int AGE_W = 6;
  localparam int GAP_W = 5;

  logic sch_pilot_rd_en;
  logic sch_pilot_rd_bank;
  logic [DESC_PAGE_W-1:0] sch_pilot_rd_page;
  logic [RE_W-1:0] sch_pilot_rd_addr;
  logic sch_re_valid;
  logic [TAG_W-1:0] sch_re_tag;
  logic [RECTL_W-1:0] sch_re_ctl;
  logic issue_busy;
  logic issue_dbank;

  esm_sched_issue u_dut (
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

  // Start in reset, then keep the hard reset released
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb begin
    if (first_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // Jobs come one PRB period apart, as the launch stage spaces them
  logic [GAP_W-1:0] gap_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gap_q <= '0;
    else if (reg_dp_clear) gap_q <= '0;
    else if (job_valid) gap_q <= GAP_W'(PRB_PERIOD - 1);
    else if (gap_q != '0) gap_q <= gap_q - 1'b1;
  end
  always_comb begin
    if (job_valid) begin
      assume (gap_q == '0);
      assume (job_prb < MAX_PRB);
    end
  end

  // Reference job in its issue period, and the one after it
  typedef struct packed {
    logic [2:0] kind;
    logic [3:0] sym;
    logic [9:0] slot;
    logic dbank;
    logic hbank;
    logic [8:0] prb;
    logic [1:0] region;
    logic [11:0] first_bin;
    logic comb4;
    logic [1:0] page;
    logic last;
    logic [31:0] entry;
  } job_t;

  job_t job_in;
  assign job_in = '{
          kind: job_kind,
          sym: job_sym,
          slot: job_slot,
          dbank: job_dbank,
          hbank: job_hbank,
          prb: job_prb,
          region: job_region,
          first_bin: job_first_bin,
          comb4: job_comb4,
          page: job_page,
          last: job_last,
          entry: job_entry
      };

  job_t old_job_q;
  job_t new_job_q;
  logic old_valid_q;
  logic new_valid_q;
  logic [AGE_W-1:0] old_age_q;
  logic [AGE_W-1:0] new_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_valid_q <= 1'b0;
      new_valid_q <= 1'b0;
      old_age_q   <= '0;
      new_age_q   <= '0;
    end else if (reg_dp_clear) begin
      old_valid_q <= 1'b0;
      new_valid_q <= 1'b0;
    end else if (job_valid) begin
      old_valid_q <= new_valid_q && new_age_q < AGE_W'(LAST_RE + 2);
      old_job_q   <= new_job_q;
      old_age_q   <= new_age_q + 1'b1;
      new_valid_q <= 1'b1;
      new_job_q   <= job_in;
      new_age_q   <= AGE_W'(1);
    end else begin
      if (old_valid_q) begin
        old_age_q <= old_age_q + 1'b1;
        if (old_age_q >= AGE_W'(LAST_RE + 1)) old_valid_q <= 1'b0;
      end
      if (new_valid_q && new_age_q < AGE_W'(LAST_RE + 2)) new_age_q <= new_age_q + 1'b1;
    end
  end

  // Expected RE and pilot read of this cycle
  function automatic logic due(input logic valid, input logic [AGE_W-1:0] age, input int lead);
    int offset;
    offset = int'(age) + lead - FIRST_RE;
    return valid && offset >= 0 && offset <= LAST_RE - FIRST_RE && offset % 2 == 0;
  endfunction

  function automatic logic is_pilot(input logic [2:0] kind);
    return kind == KIND_PILOT_FIRST || kind == KIND_PILOT_LAST || kind == KIND_CAL;
  endfunction

  wire old_due = due(old_valid_q, old_age_q, 0);
  wire new_due = due(new_valid_q, new_age_q, 0);
  wire old_read_due = due(old_valid_q, old_age_q, 2);
  wire new_read_due = due(new_valid_q, new_age_q, 2);
  job_t cur;
  job_t read_job;
  logic [AGE_W-1:0] cur_age;
  logic [AGE_W-1:0] read_age;
  always_comb begin
    cur = old_due ? old_job_q : new_job_q;
    cur_age = old_due ? old_age_q : new_age_q;
    read_job = old_read_due ? old_job_q : new_job_q;
    read_age = (old_read_due ? old_age_q : new_age_q) + AGE_W'(2);
  end

  wire [SC_IN_PRB_W-1:0] sc = SC_IN_PRB_W'((int'(cur_age) - FIRST_RE) / 2);
  wire [RE_W-1:0] re = RE_W'(int'(cur.prb) * SC_PER_PRB + int'(sc));
  wire [SC_IN_PRB_W-1:0] read_sc = SC_IN_PRB_W'((int'(read_age) - FIRST_RE) / 2);
  wire [RE_W-1:0] read_re = RE_W'(int'(read_job.prb) * SC_PER_PRB + int'(read_sc));

  logic [31:0] pilot_q;
  always_ff @(posedge clk) pilot_q <= reg_pilot_rd_data;

  wire [TAG_W-1:0] tag_expect = {cur.hbank, cur.dbank, cur.slot, cur.kind, cur.sym, cur.prb, sc};
  wire [RECTL_W-1:0] ctl_expect = {
    cur.last && sc == 4'd11,
    sc == 4'd11,
    sc == 4'd0,
    cur.region,
    cur.entry,
    cur.comb4 ? re[1:0] : {1'b0, re[0]},
    is_pilot(cur.kind) ? pilot_q : 32'd0,
    BIN_W'(cur.first_bin + re),
    re
  };

  // Each job issues its twelve REs in order at the fixed offsets
  always_comb begin
    if (rst_n && !first_q && !reg_dp_clear) begin
      assert (!(old_due && new_due));
      assert (sch_re_valid == (old_due || new_due));
      if (sch_re_valid) begin
        assert (sch_re_tag == tag_expect);
        assert (sch_re_ctl == ctl_expect);
      end
      assert (sch_pilot_rd_en == ((old_read_due || new_read_due) && is_pilot(read_job.kind)));
      if (sch_pilot_rd_en) begin
        assert (sch_pilot_rd_addr == read_re);
        assert (sch_pilot_rd_page == read_job.page && sch_pilot_rd_bank == read_job.dbank);
      end
    end
  end

  // Reach back-to-back jobs and a pilot read
  always_comb begin
    if (rst_n && !first_q && !reg_dp_clear) begin
      cover (sch_re_valid && old_due && old_valid_q && new_valid_q);
      cover (sch_pilot_rd_en && sch_pilot_rd_addr == 12'd3275);
    end
  end

endmodule
