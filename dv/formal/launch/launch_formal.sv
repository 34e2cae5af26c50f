// Launch stage proof harness

module launch_formal (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic rec_valid,
    input logic [7:0] rec_lead,
    input logic [2:0] rec_kind,
    input logic [1:0] rec_sym_low,
    input logic rec_slot_low,
    input logic rec_dbank,
    input logic rec_hbank,
    input logic [1:0] rec_region,
    input logic [1:0] rec_nprb_low,
    input logic rec_first_bin_low,
    input logic rec_comb4,
    input logic rec_page_low,
    input logic cand_ok,
    input logic [1:0] cand_region,
    input logic [1:0] cand_sym_low,
    input logic cand_slot_low,
    input logic cand_dbank,
    input logic cand_hbank,
    input logic [1:0] cand_prb_low,
    input logic cand_last,
    input logic cand_first_bin_low,
    input logic cand_comb4,
    input logic prb_mask_low
);

  `include "esm_params.vh"
  `include "esm_desc.vh"
  `include "esm_tag.vh"
  `include "esm_timing.vh"

  // Proof size
  localparam int TIME_W = 8;
  localparam int NPRB_MAX = 3;
  localparam int LEAD_MIN = LAT_PREFETCH + 2 * PRB_PERIOD;
  localparam int LEAD_MAX = (1 << (TIME_W - 1)) - 1;
  localparam int BUSY_W = 9;
  localparam int GAP_W = 5;

  // Scheduler time base
  logic [TIME_W-1:0] now_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  wire [TIME_W-1:0] rec_start = now_q + rec_lead;

  // Narrow the data fields to the bits that tell records apart
  wire [SYM_W-1:0] rec_sym = {2'b00, rec_sym_low};
  wire [SLOT_W-1:0] rec_slot = {9'd0, rec_slot_low};
  wire [PRB_W-1:0] rec_nprb = {7'd0, rec_nprb_low};
  wire [BIN_W-1:0] rec_first_bin = {11'd0, rec_first_bin_low};
  wire [DESC_PAGE_W-1:0] rec_page = {1'b0, rec_page_low};
  wire [SYM_W-1:0] cand_sym = {2'b00, cand_sym_low};
  wire [SLOT_W-1:0] cand_slot = {9'd0, cand_slot_low};
  wire [PRB_W-1:0] cand_prb = {7'd0, cand_prb_low};
  wire [BIN_W-1:0] cand_first_bin = {11'd0, cand_first_bin_low};
  wire [31:0] reg_prb_rd_data = {31'd0, prb_mask_low};

  logic bl_take;
  logic credit_use;
  logic fill_valid;
  logic occ_valid;
  logic [KIND_W-1:0] head_kind;
  logic [SYM_W-1:0] head_sym;
  logic [SLOT_W-1:0] head_slot;
  logic head_dbank;
  logic head_hbank;
  logic [REGION_W-1:0] head_region;
  logic [PRB_W-1:0] head_nprb;
  logic [BIN_W-1:0] head_first_bin;
  logic head_comb4;
  logic sch_prb_rd_en;
  logic sch_prb_rd_bank;
  logic [PRB_W-1:0] sch_prb_rd_addr;
  logic sch_pf_valid;
  logic [TAG_W-1:0] sch_pf_tag;
  logic job_valid;
  logic [KIND_W-1:0] job_kind;
  logic [SYM_W-1:0] job_sym;
  logic [SLOT_W-1:0] job_slot;
  logic job_dbank;
  logic job_hbank;
  logic [PRB_W-1:0] job_prb;
  logic [REGION_W-1:0] job_region;
  logic [BIN_W-1:0] job_first_bin;
  logic job_comb4;
  logic [DESC_PAGE_W-1:0] job_page;
  logic job_last;
  logic [31:0] job_entry;
  logic window_active;
  logic record_full;
  logic [1:0] launch_bank_busy;

  esm_sched_launch #(
      .TIME_W(TIME_W)
  ) u_dut (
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

  // Start in reset, then keep the hard reset released
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb begin
    if (first_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // Track the end of the last pushed readout
  logic [BUSY_W-1:0] busy_q;
  wire  [BUSY_W-1:0] rec_end = BUSY_W'(rec_lead) + BUSY_W'(PRB_PERIOD) * BUSY_W'(rec_nprb);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_q <= '0;
    else if (reg_dp_clear) busy_q <= '0;
    else if (rec_valid) busy_q <= rec_end - 1'b1;
    else if (busy_q != '0) busy_q <= busy_q - 1'b1;
  end

  // Give records as the timeline does
  always_comb begin
    if (rec_valid) begin
      assume (!record_full && !reg_dp_clear);
      assume (rec_kind == KIND_LIVE || rec_kind == KIND_PRE_PILOT || rec_kind == KIND_PILOT_FIRST
              || rec_kind == KIND_PILOT_LAST || rec_kind == KIND_CAL);
      assume (rec_nprb != '0 && rec_nprb <= NPRB_MAX);
      assume (rec_kind != KIND_PRE_PILOT || rec_region < MAX_PRE_PILOT);
      assume (rec_lead >= LEAD_MIN && rec_lead <= LEAD_MAX);
      assume (BUSY_W'(rec_lead) >= busy_q);
    end
  end

  // Reference launches: each readout launches its PRBs one period apart from its start
  typedef struct packed {
    logic [KIND_W-1:0] kind;
    logic [SYM_W-1:0] sym;
    logic [SLOT_W-1:0] slot;
    logic dbank;
    logic hbank;
    logic [PRB_W-1:0] prb;
    logic [REGION_W-1:0] region;
    logic [BIN_W-1:0] first_bin;
    logic comb4;
    logic [DESC_PAGE_W-1:0] page;
    logic last;
  } launch_t;

  wire pop = u_dut.pop;
  logic win_q;
  logic [GAP_W-1:0] win_period_q;
  logic [PRB_W-1:0] win_prb_q;
  logic [PRB_W-1:0] win_nprb_q;
  launch_t win_fields_q;
  wire win_due = win_q && win_period_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_q <= 1'b0;
      win_period_q <= '0;
      win_prb_q <= '0;
      win_nprb_q <= '0;
      win_fields_q <= '0;
    end else if (reg_dp_clear) begin
      win_q <= 1'b0;
    end else if (pop) begin
      win_q <= head_nprb > PRB_W'(1);
      win_period_q <= GAP_W'(PRB_PERIOD - 1);
      win_prb_q <= PRB_W'(1);
      win_nprb_q <= head_nprb;
      win_fields_q <= {
        head_kind,
        head_sym,
        head_slot,
        head_dbank,
        head_hbank,
        {PRB_W{1'b0}},
        head_region,
        head_first_bin,
        head_comb4,
        u_dut.head_page,
        1'b0
      };
    end else if (win_due) begin
      win_q <= win_prb_q + 1'b1 != win_nprb_q;
      win_period_q <= GAP_W'(PRB_PERIOD - 1);
      win_prb_q <= win_prb_q + 1'b1;
    end else if (win_q) begin
      win_period_q <= win_period_q - 1'b1;
    end
  end

  // Launch expected in this cycle
  wire launch_due = pop || win_due || bl_take;
  launch_t expect_now;
  always_comb begin
    if (pop) begin
      expect_now = {
        head_kind,
        head_sym,
        head_slot,
        head_dbank,
        head_hbank,
        {PRB_W{1'b0}},
        head_region,
        head_first_bin,
        head_comb4,
        u_dut.head_page,
        head_nprb == PRB_W'(1)
      };
    end else if (win_due) begin
      expect_now = win_fields_q;
      expect_now.prb = win_prb_q;
      expect_now.last = win_prb_q + 1'b1 == win_nprb_q;
    end else begin
      expect_now = {
        KIND_BACKLOG,
        cand_sym,
        cand_slot,
        cand_dbank,
        cand_hbank,
        cand_prb,
        cand_region,
        cand_first_bin,
        cand_comb4,
        {DESC_PAGE_W{1'b0}},
        cand_last
      };
    end
  end

  // Follow each launch to the table read and the job
  logic read_q;
  logic job_q;
  launch_t read_fields_q;
  launch_t job_fields_q;
  logic [GAP_W-1:0] gap_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      job_q <= 1'b0;
      gap_q <= '0;
      read_fields_q <= '0;
      job_fields_q <= '0;
    end else if (reg_dp_clear) begin
      read_q <= 1'b0;
      job_q  <= 1'b0;
      gap_q  <= '0;
    end else begin
      read_q <= launch_due;
      job_q  <= read_q;
      if (launch_due) read_fields_q <= expect_now;
      job_fields_q <= read_fields_q;
      if (launch_due) gap_q <= GAP_W'(PRB_PERIOD - 1);
      else if (gap_q != '0) gap_q <= gap_q - 1'b1;
    end
  end

  wire read_data_kind = read_fields_q.kind == KIND_LIVE || read_fields_q.kind == KIND_BACKLOG;
  wire [TAG_W-1:0] pf_expect = {
    read_fields_q.hbank,
    read_fields_q.dbank,
    read_fields_q.slot,
    read_fields_q.kind,
    read_fields_q.sym,
    read_fields_q.prb,
    {SC_IN_PRB_W{1'b0}}
  };
  wire [TIME_W-1:0] head_lead = u_dut.head_start - now_q;


  // Source of the last launch: a readout, or the backlog
  logic last_readout_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_readout_q <= 1'b0;
    else if (reg_dp_clear) last_readout_q <= 1'b0;
    else if (pop || win_due) last_readout_q <= 1'b1;
    else if (bl_take) last_readout_q <= 1'b0;
  end

  // Queued records, oldest first
  localparam int QUEUE = 4;
  localparam int REC_W = TIME_W + KIND_W + SYM_W + SLOT_W + 2 + REGION_W + PRB_W + BIN_W + 1 +
      DESC_PAGE_W;
  localparam int START_LSB = REC_W - TIME_W;
  localparam int NPRB_LSB = BIN_W + 1 + DESC_PAGE_W;
  int count;
  int lead  [QUEUE];
  int nprb  [QUEUE];
  always_comb begin
    count = int'(u_dut.u_records.count_q);
    for (int j = 0; j < QUEUE; j++) begin
      logic [REC_W-1:0] entry;
      entry   = u_dut.u_records.entry_q[2'(u_dut.u_records.read_pointer_q+2'(j))];
      lead[j] = int'(TIME_W'(entry[START_LSB+:TIME_W] - now_q));
      nprb[j] = int'(entry[NPRB_LSB+:PRB_W]);
    end
  end

  int window_left;
  always_comb window_left = int'(win_period_q) + PRB_PERIOD * (int'(win_nprb_q) - int'(win_prb_q));
  wire launch_t window_rtl = {
    u_dut.win_kind_q,
    u_dut.win_sym_q,
    u_dut.win_slot_q,
    u_dut.win_dbank_q,
    u_dut.win_hbank_q,
    {PRB_W{1'b0}},
    u_dut.win_region_q,
    u_dut.win_first_bin_q,
    u_dut.win_comb4_q,
    u_dut.win_page_q,
    1'b0
  };
  wire launch_t launch_rtl = {
    u_dut.launch_kind_q,
    u_dut.launch_sym_q,
    u_dut.launch_slot_q,
    u_dut.launch_dbank_q,
    u_dut.launch_hbank_q,
    u_dut.launch_prb_q,
    u_dut.launch_region_q,
    u_dut.launch_first_bin_q,
    u_dut.launch_comb4_q,
    u_dut.launch_page_q,
    u_dut.launch_last_q
  };

  // Invariants that make the launch rules inductive
  always_comb begin
    if (rst_n && !first_q) begin
      assert (count <= QUEUE);
      assert (u_dut.u_records.write_pointer_q == 2'(u_dut.u_records.read_pointer_q + 2'(count)));
      for (int j = 0; j < QUEUE; j++) begin
        if (j < count) begin
          assert (nprb[j] >= 1 && nprb[j] <= NPRB_MAX);
          assert (lead[j] <= LEAD_MAX);
          if (j >= 1) assert (lead[j] >= lead[j-1] + PRB_PERIOD * nprb[j-1]);
          if (j == count - 1) assert (int'(busy_q) == lead[j] + PRB_PERIOD * nprb[j]);
        end
      end
      if (count > 0) assert (lead[0] >= int'(gap_q));
      assert (win_q == u_dut.win_active_q);
      if (win_q) begin
        assert (win_period_q == u_dut.win_period_q && win_prb_q == u_dut.win_next_prb_q);
        assert (win_nprb_q == u_dut.win_nprb_q && win_nprb_q <= NPRB_MAX);
        assert (win_prb_q >= 1 && win_prb_q < win_nprb_q);
        assert (int'(u_dut.hold_q) >= window_left);
        assert (win_fields_q == window_rtl);
        assert (gap_q == win_period_q && last_readout_q);
        if (count > 0)
          assert (lead[0] >= window_left);
          else assert (int'(busy_q) == window_left);
      end else if (count == 0 && last_readout_q) begin
        assert (busy_q == BUSY_W'(gap_q));
      end else if (count == 0) begin
        assert (busy_q == '0);
      end
      if (last_readout_q)
        assert (u_dut.hold_q >= 14'(gap_q));
        else assert (u_dut.bl_space_q == gap_q && !win_q);
      assert (read_q == u_dut.launch_q && job_q == u_dut.launch_d1_q);
      if (read_q) assert (read_fields_q == launch_rtl && gap_q == GAP_W'(PRB_PERIOD - 1));
      if (job_q) assert (job_fields_q == launch_rtl && gap_q == GAP_W'(PRB_PERIOD - 2));
    end
  end

  // Launch rules
  always_comb begin
    if (rst_n && !first_q && !reg_dp_clear) begin
      assert (u_dut.rec_empty || !head_lead[TIME_W-1]);
      assert (!(pop && win_due));
      assert (!(bl_take && (pop || win_due)));
      if (bl_take) assert (cand_ok);
      if (launch_due) assert (gap_q == '0);
      assert (sch_prb_rd_en == read_q);
      if (read_q)
        assert (sch_prb_rd_addr == read_fields_q.prb && sch_prb_rd_bank == read_fields_q.dbank);
      assert (sch_pf_valid == (read_q && read_data_kind));
      if (sch_pf_valid) assert (sch_pf_tag == pf_expect);
      assert (job_valid == job_q);
      if (job_valid) begin
        assert (job_kind == job_fields_q.kind && job_sym == job_fields_q.sym);
        assert (job_slot == job_fields_q.slot && job_dbank == job_fields_q.dbank);
        assert (job_hbank == job_fields_q.hbank && job_prb == job_fields_q.prb);
        assert (job_region == job_fields_q.region && job_first_bin == job_fields_q.first_bin);
        assert (job_comb4 == job_fields_q.comb4 && job_page == job_fields_q.page);
        assert (job_last == job_fields_q.last && job_entry == reg_prb_rd_data);
        assert (credit_use == (job_fields_q.kind == KIND_BACKLOG && prb_mask_low));
      end else begin
        assert (!credit_use);
      end
    end
  end

  // Reach a full window and a backlog launch right after a window
  always_comb begin
    if (rst_n && !first_q && !reg_dp_clear) begin
      cover (win_due && win_prb_q == PRB_W'(NPRB_MAX - 1));
      cover (bl_take && u_dut.hold_q == '0 && !u_dut.rec_empty);
    end
  end

endmodule
