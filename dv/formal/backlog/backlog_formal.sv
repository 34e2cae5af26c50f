// Backlog region bookkeeping proof harness

module backlog_formal (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic fill_valid,
    input logic [1:0] fill_region,
    input logic [3:0] fill_sym,
    input logic [9:0] fill_slot,
    input logic fill_dbank,
    input logic fill_hbank,
    input logic [8:0] fill_nprb,
    input logic [11:0] fill_first_bin,
    input logic fill_comb4,
    input logic occ_valid,
    input logic occ_hbank,
    input logic take,
    input logic credit_use,
    input logic det_bl_credit,
    input logic ldl_ready_bank,
    input logic [9:0] ldl_ready_count
);

  `include "esm_params.vh"
  `include "esm_desc.vh"
  `include "esm_tag.vh"

  // Proof size
  localparam int NPRB_MAX = 16;
  localparam int REGIONS = MAX_PRE_PILOT;
  localparam int GAP_W = 5;
  localparam int AGE_W = 3;

  logic cand_ok;
  logic [REGION_W-1:0] cand_region;
  logic [SYM_W-1:0] cand_sym;
  logic [SLOT_W-1:0] cand_slot;
  logic cand_dbank;
  logic cand_hbank;
  logic [PRB_W-1:0] cand_prb;
  logic cand_last;
  logic [BIN_W-1:0] cand_first_bin;
  logic cand_comb4;
  logic evt_backlog_discard;
  logic [1:0] bank_busy;
  logic [PRB_W-1:0] credit;

  esm_sched_backlog u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .fill_valid(fill_valid),
      .fill_region(fill_region),
      .fill_sym(fill_sym),
      .fill_slot(fill_slot),
      .fill_dbank(fill_dbank),
      .fill_hbank(fill_hbank),
      .fill_nprb(fill_nprb),
      .fill_first_bin(fill_first_bin),
      .fill_comb4(fill_comb4),
      .occ_valid(occ_valid),
      .occ_hbank(occ_hbank),
      .take(take),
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
      .bank_busy(bank_busy),
      .credit(credit)
  );

  // Start in reset, then keep the hard reset released
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb begin
    if (first_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // Space readout launches one PRB period apart
  logic [GAP_W-1:0] gap_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gap_q <= '0;
    else if (fill_valid || occ_valid) gap_q <= GAP_W'(PRB_PERIOD - 1);
    else if (gap_q != '0) gap_q <= gap_q - 1'b1;
  end

  // Drive the stage as the launch stage does
  always_comb begin
    assume (32'(fill_valid) + 32'(occ_valid) + 32'(take) <= 1);
    if (take) assume (cand_ok);
    if (fill_valid || occ_valid) assume (gap_q == '0);
    if (fill_valid) begin
      assume (fill_region < REGIONS);
      assume (fill_nprb != '0 && fill_nprb <= NPRB_MAX);
    end
  end

  // Reference model of the regions
  logic [PRB_W-1:0] pending_q[REGIONS];
  logic [REGIONS-1:0] armed_q;
  logic [REGIONS-1:0] older_q[REGIONS];
  logic [SYM_W-1:0] sym_q[REGIONS];
  logic [SLOT_W-1:0] slot_q[REGIONS];
  logic [REGIONS-1:0] dbank_q;
  logic [REGIONS-1:0] hbank_q;
  logic [PRB_W-1:0] nprb_q[REGIONS];
  logic [BIN_W-1:0] first_bin_q[REGIONS];
  logic [REGIONS-1:0] comb4_q;

  // Find regions whose pending PRBs are lost this cycle
  logic [REGIONS-1:0] lost;
  logic [1:0] lost_count;
  always_comb begin
    lost = '0;
    for (int r = 0; r < REGIONS; r++) begin
      if (fill_valid && fill_region == r && pending_q[r] != '0) lost[r] = 1'b1;
      if (occ_valid && pending_q[r] != '0 && armed_q[r] && hbank_q[r] == occ_hbank) lost[r] = 1'b1;
    end
    lost_count = 2'(lost[0]) + 2'(lost[1]) + 2'(lost[2]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < REGIONS; r++) begin
        pending_q[r] <= '0;
        older_q[r]   <= '0;
      end
      armed_q <= '0;
    end else if (reg_dp_clear) begin
      for (int r = 0; r < REGIONS; r++) pending_q[r] <= '0;
      armed_q <= '0;
    end else begin
      for (int r = 0; r < REGIONS; r++) begin
        if (fill_valid && fill_region == r) begin
          pending_q[r] <= fill_nprb;
          armed_q[r] <= 1'b0;
          sym_q[r] <= fill_sym;
          slot_q[r] <= fill_slot;
          dbank_q[r] <= fill_dbank;
          hbank_q[r] <= fill_hbank;
          nprb_q[r] <= fill_nprb;
          first_bin_q[r] <= fill_first_bin;
          comb4_q[r] <= fill_comb4;
          for (int o = 0; o < REGIONS; o++) older_q[r][o] <= (o != r);
        end else begin
          if (fill_valid) older_q[r][fill_region] <= 1'b0;
          if (lost[r]) begin
            pending_q[r] <= '0;
            armed_q[r]   <= 1'b0;
          end else if (occ_valid && pending_q[r] != '0 && hbank_q[r] == occ_hbank) begin
            armed_q[r] <= 1'b1;
          end else if (take && cand_region == r) begin
            pending_q[r] <= pending_q[r] - 1'b1;
          end
        end
      end
    end
  end

  // Balance lost symbols against discard events
  logic [2:0] owed_q;
  logic [AGE_W-1:0] age_q;
  wire [2:0] owed_add = owed_q + 3'(lost_count);
  wire [2:0] owed_next = owed_add - 3'(evt_backlog_discard);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
      age_q  <= '0;
    end else if (reg_dp_clear) begin
      owed_q <= '0;
      age_q  <= '0;
    end else begin
      owed_q <= owed_next;
      age_q  <= (owed_next != '0) ? age_q + 1'b1 : '0;
    end
  end

  // The PRB the head region releases next
  wire [PRB_W-1:0] next_prb = nprb_q[cand_region] - pending_q[cand_region];
  logic head_oldest;
  always_comb begin
    head_oldest = 1'b1;
    for (int r = 0; r < REGIONS; r++) begin
      if (r != cand_region && pending_q[r] != '0 && older_q[cand_region][r]) head_oldest = 1'b0;
    end
  end

  // Release rules
  always_comb begin
    if (rst_n && !reg_dp_clear) begin
      if (take) begin
        assert (cand_region < REGIONS);
        assert (pending_q[cand_region] != '0);
        assert (armed_q[cand_region]);
        assert (head_oldest);
        assert (cand_prb == next_prb);
        assert (cand_last == (pending_q[cand_region] == 1));
        assert (cand_sym == sym_q[cand_region] && cand_slot == slot_q[cand_region]);
        assert (cand_dbank == dbank_q[cand_region] && cand_hbank == hbank_q[cand_region]);
        assert (cand_first_bin == first_bin_q[cand_region]);
        assert (cand_comb4 == comb4_q[cand_region]);
      end
      assert (!evt_backlog_discard || owed_add != '0);
      assert (owed_next <= 3'(REGIONS));
      assert (age_q < 3'd5);
    end
  end

  // Reach a full release, both discards and a datapath clear with work pending
  always_comb begin
    if (rst_n && !reg_dp_clear) begin
      cover (take && cand_last && nprb_q[cand_region] == NPRB_MAX);
      cover (fill_valid && lost_count != '0);
      cover (occ_valid && lost_count == 2'd2);
    end
    if (rst_n) cover (reg_dp_clear && pending_q[0] != '0 && owed_q != '0);
  end

endmodule
