// Backlog regions, ready counts and credits

module esm_sched_backlog (
    clk,
    rst_n,
    reg_dp_clear,
    fill_valid,
    fill_region,
    fill_sym,
    fill_slot,
    fill_dbank,
    fill_hbank,
    fill_nprb,
    fill_first_bin,
    fill_comb4,
    occ_valid,
    occ_hbank,
    take,
    credit_use,
    det_bl_credit,
    ldl_ready_bank,
    ldl_ready_count,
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
    evt_backlog_discard,
    bank_busy,
    credit
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_desc.vh"
  `include "esm_tag.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input reg_dp_clear;

  input fill_valid;
  input [REGION_W-1:0] fill_region;
  input [SYM_W-1:0] fill_sym;
  input [SLOT_W-1:0] fill_slot;
  input fill_dbank;
  input fill_hbank;
  input [PRB_W-1:0] fill_nprb;
  input [BIN_W-1:0] fill_first_bin;
  input fill_comb4;

  input occ_valid;
  input occ_hbank;

  input take;
  input credit_use;
  input det_bl_credit;
  input ldl_ready_bank;
  input [PRB_W:0] ldl_ready_count;

  output reg cand_ok;
  output reg [REGION_W-1:0] cand_region;
  output reg [SYM_W-1:0] cand_sym;
  output reg [SLOT_W-1:0] cand_slot;
  output reg cand_dbank;
  output reg cand_hbank;
  output reg [PRB_W-1:0] cand_prb;
  output reg cand_last;
  output reg [BIN_W-1:0] cand_first_bin;
  output reg cand_comb4;

  output reg evt_backlog_discard;
  output reg [1:0] bank_busy;
  output [PRB_W-1:0] credit;

  localparam integer REGIONS = MAX_PRE_PILOT;
  localparam integer CREDIT_W = PRB_W;
  localparam [CREDIT_W-1:0] CREDIT_INIT = BACKLOG_QUEUE_DEPTH[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] CREDIT_PRB = SC_PER_PRB[CREDIT_W-1:0];

  // Region state
  reg [REGIONS-1:0] valid_q;

  // Pad the region flags so a 2-bit region index stays in range
  wire [(1<<REGION_W)-1:0] valid_pad = {{((1 << REGION_W) - REGIONS) {1'b0}}, valid_q};
  reg [REGIONS-1:0] armed_q;
  reg [REGIONS*REGIONS-1:0] older_q;
  reg [SYM_W-1:0] sym_q[0:REGIONS-1];
  reg [SLOT_W-1:0] slot_q[0:REGIONS-1];
  reg [REGIONS-1:0] dbank_q;
  reg [REGIONS-1:0] hbank_q;
  reg [PRB_W-1:0] nprb_q[0:REGIONS-1];
  reg [BIN_W-1:0] first_bin_q[0:REGIONS-1];
  reg [REGIONS-1:0] comb4_q;
  reg [PRB_W-1:0] next_prb_q[0:REGIONS-1];

  // Ready counts and credits
  reg [PRB_W:0] ready_q[0:1];
  reg [1:0] block_q;
  reg [CREDIT_W-1:0] credit_q;
  reg [2:0] discard_pending_q;

  assign credit = credit_q;

  // Find the oldest pending region
  reg [REGIONS-1:0] head;
  integer i;
  integer j;
  always @(*) begin
    for (i = 0; i < REGIONS; i = i + 1) begin
      head[i] = valid_q[i];
      for (j = 0; j < REGIONS; j = j + 1) begin
        if (j != i && valid_q[j] && older_q[j*REGIONS+i]) begin
          head[i] = 1'b0;
        end
      end
    end
  end

  // Select the head fields
  reg head_armed;
  always @(*) begin
    cand_region = {REGION_W{1'b0}};
    cand_sym = {SYM_W{1'b0}};
    cand_slot = {SLOT_W{1'b0}};
    cand_dbank = 1'b0;
    cand_hbank = 1'b0;
    cand_prb = {PRB_W{1'b0}};
    cand_last = 1'b0;
    cand_first_bin = {BIN_W{1'b0}};
    cand_comb4 = 1'b0;
    head_armed = 1'b0;
    for (i = 0; i < REGIONS; i = i + 1) begin
      if (head[i]) begin
        cand_region = i[REGION_W-1:0];
        cand_sym = sym_q[i];
        cand_slot = slot_q[i];
        cand_dbank = dbank_q[i];
        cand_hbank = hbank_q[i];
        cand_prb = next_prb_q[i];
        cand_last = (next_prb_q[i] + 1'b1 == nprb_q[i]);
        cand_first_bin = first_bin_q[i];
        cand_comb4 = comb4_q[i];
        head_armed = armed_q[i];
      end
    end
  end

  // Gate the candidate
  wire [PRB_W:0] cand_ready = ready_q[cand_hbank];
  always @(*) begin
    cand_ok = (|head) && head_armed && !block_q[cand_hbank] &&
        ({1'b0, cand_prb} < cand_ready) && (credit_q >= CREDIT_PRB);
  end

  // Count discards of this cycle
  reg [1:0] discard_now;
  always @(*) begin
    discard_now = 2'd0;
    if (fill_valid && valid_pad[fill_region]) begin
      discard_now = 2'd1;
    end
    if (occ_valid) begin
      for (i = 0; i < REGIONS; i = i + 1) begin
        if (valid_q[i] && armed_q[i] && hbank_q[i] == occ_hbank) begin
          discard_now = discard_now + 1'b1;
        end
      end
    end
  end

  // Update regions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {REGIONS{1'b0}};
      armed_q <= {REGIONS{1'b0}};
      older_q <= {(REGIONS * REGIONS) {1'b0}};
      dbank_q <= {REGIONS{1'b0}};
      hbank_q <= {REGIONS{1'b0}};
      comb4_q <= {REGIONS{1'b0}};
      for (i = 0; i < REGIONS; i = i + 1) begin
        sym_q[i] <= {SYM_W{1'b0}};
        slot_q[i] <= {SLOT_W{1'b0}};
        nprb_q[i] <= {PRB_W{1'b0}};
        first_bin_q[i] <= {BIN_W{1'b0}};
        next_prb_q[i] <= {PRB_W{1'b0}};
      end
    end else if (reg_dp_clear) begin
      valid_q <= {REGIONS{1'b0}};
      armed_q <= {REGIONS{1'b0}};
      older_q <= {(REGIONS * REGIONS) {1'b0}};
    end else begin
      for (i = 0; i < REGIONS; i = i + 1) begin
        if (fill_valid && fill_region == i[REGION_W-1:0]) begin
          valid_q[i] <= (fill_nprb != {PRB_W{1'b0}});
          armed_q[i] <= 1'b0;
          sym_q[i] <= fill_sym;
          slot_q[i] <= fill_slot;
          dbank_q[i] <= fill_dbank;
          hbank_q[i] <= fill_hbank;
          nprb_q[i] <= fill_nprb;
          first_bin_q[i] <= fill_first_bin;
          comb4_q[i] <= fill_comb4;
          next_prb_q[i] <= {PRB_W{1'b0}};
          for (j = 0; j < REGIONS; j = j + 1) begin
            older_q[i*REGIONS+j] <= 1'b0;
            if (j != i) begin
              older_q[j*REGIONS+i] <= 1'b1;
            end
          end
        end else if (occ_valid && valid_q[i] && hbank_q[i] == occ_hbank) begin
          if (armed_q[i]) begin
            valid_q[i] <= 1'b0;
          end else begin
            armed_q[i] <= 1'b1;
          end
        end else if (take && head[i]) begin
          next_prb_q[i] <= next_prb_q[i] + 1'b1;
          if (cand_last) begin
            valid_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // Follow the ready count of each factor bank
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q[0] <= {(PRB_W + 1) {1'b0}};
      ready_q[1] <= {(PRB_W + 1) {1'b0}};
      block_q <= 2'b00;
    end else if (reg_dp_clear) begin
      ready_q[0] <= {(PRB_W + 1) {1'b0}};
      ready_q[1] <= {(PRB_W + 1) {1'b0}};
      block_q <= 2'b00;
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        if (occ_valid && occ_hbank == i[0]) begin
          ready_q[i] <= {(PRB_W + 1) {1'b0}};
          block_q[i] <= 1'b1;
        end else if (ldl_ready_bank == i[0]) begin
          if (!block_q[i] || ldl_ready_count == {(PRB_W + 1) {1'b0}}) begin
            ready_q[i] <= ldl_ready_count;
            block_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // Count credits and emit discards
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_INIT;
      discard_pending_q <= 3'd0;
      evt_backlog_discard <= 1'b0;
    end else if (reg_dp_clear) begin
      credit_q <= CREDIT_INIT;
      discard_pending_q <= 3'd0;
      evt_backlog_discard <= 1'b0;
    end else begin
      credit_q <= credit_q + {{(CREDIT_W - 1) {1'b0}}, det_bl_credit} -
          (credit_use ? CREDIT_PRB : {CREDIT_W{1'b0}});
      evt_backlog_discard <= (discard_pending_q != 3'd0);
      discard_pending_q <= discard_pending_q + {1'b0, discard_now} -
          {2'b00, (discard_pending_q != 3'd0)};
    end
  end

  // Report banks held by pending regions
  always @(*) begin
    bank_busy = 2'b00;
    for (i = 0; i < REGIONS; i = i + 1) begin
      if (valid_q[i]) begin
        bank_busy[dbank_q[i]] = 1'b1;
      end
    end
  end

endmodule
