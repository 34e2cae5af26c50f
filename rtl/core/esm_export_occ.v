// Export occasion tracker

module esm_export_occ (
    clk,
    rst_n,
    reg_dp_clear,
    reg_flush_req,
    reg_exp_enable,
    reg_exp_size,
    sch_re_valid,
    sch_re_tag,
    sch_re_ctl,
    occ_take,
    occ_ready,
    occ_slot,
    occ_index,
    occ_hbank,
    occ_prbs,
    run_start,
    run_hbank,
    ovt_seen,
    ovt_prb,
    drop_valid,
    drop_prbs
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_option.vh"
  `include "esm_tag.vh"
  `include "esm_timing.vh"
  `include "esm_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Start an export this long after the completing RE, past the last H RAM write
  localparam integer START_DELAY = LAT_DMP + LAT_CHE_H + 64;
  localparam integer TIMER_W = $clog2(START_DELAY + 1);
  localparam [TIMER_W-1:0] TIMER_LOAD = START_DELAY[TIMER_W-1:0];
  localparam integer COUNT_W = PRB_W + 1;

  input clk;
  input rst_n;
  input reg_dp_clear;
  input reg_flush_req;
  input reg_exp_enable;
  input [REG_EXPORT_SIZE_W-1:0] reg_exp_size;
  input sch_re_valid;
  input [TAG_W-1:0] sch_re_tag;
  input [RECTL_W-1:0] sch_re_ctl;
  input occ_take;
  output occ_ready;
  output [SLOT_W-1:0] occ_slot;
  output occ_index;
  output occ_hbank;
  output [COUNT_W-1:0] occ_prbs;
  input run_start;
  input run_hbank;
  output ovt_seen;
  output [PRB_W-1:0] ovt_prb;
  output drop_valid;
  output [COUNT_W-1:0] drop_prbs;

  // Broadcast capture
  reg last_valid_s1;
  reg last_done_s1;
  reg [PRB_W-1:0] prb_s1;
  reg [SYM_W-1:0] sym_s1;
  reg [SLOT_W-1:0] slot_s1;
  reg hbank_s1;

  // Previous completed occasion
  reg ref_valid_q;
  reg [SLOT_W-1:0] ref_slot_q;
  reg [SYM_W-1:0] ref_sym_q;

  // Waiting occasion
  reg wait_valid_q;
  reg [SLOT_W-1:0] wait_slot_q;
  reg wait_index_q;
  reg wait_hbank_q;
  reg [COUNT_W-1:0] wait_prbs_q;
  reg [TIMER_W-1:0] wait_timer_q;

  // Overtaking front and drop output
  reg ovt_seen_q;
  reg [PRB_W-1:0] ovt_prb_q;
  reg drop_valid_q;
  reg [COUNT_W-1:0] drop_prbs_q;

  wire [KIND_W-1:0] re_kind = sch_re_tag[TAG_KIND_LSB+:KIND_W];
  wire complete = last_valid_s1 && last_done_s1;
  wire same_slot = ref_valid_q && (ref_slot_q == slot_s1) && (ref_sym_q < sym_s1);
  wire [COUNT_W-1:0] complete_prbs = {1'b0, prb_s1} + 1'b1;
  wire [COUNT_W-1:0] size_prbs = {1'b0, reg_exp_size};
  wire [COUNT_W-1:0] wait_export_prbs = (wait_prbs_q < size_prbs) ? wait_prbs_q : size_prbs;
  wire dropping = complete && wait_valid_q && !occ_take && !reg_flush_req;

  // Capture last-pilot REs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_s1 <= 1'b0;
      last_done_s1  <= 1'b0;
    end else if (reg_dp_clear) begin
      last_valid_s1 <= 1'b0;
      last_done_s1  <= 1'b0;
    end else begin
      last_valid_s1 <= sch_re_valid && (re_kind == KIND_PILOT_LAST);
      last_done_s1  <= sch_re_ctl[RECTL_SYM_LAST_BIT];
    end
  end

  always @(posedge clk) begin
    prb_s1   <= sch_re_tag[TAG_PRB_LSB+:PRB_W];
    sym_s1   <= sch_re_tag[TAG_SYM_LSB+:SYM_W];
    slot_s1  <= sch_re_tag[TAG_SLOT_LSB+:SLOT_W];
    hbank_s1 <= sch_re_tag[TAG_HBANK_BIT];
  end

  // Keep the previous occasion over the datapath reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_q <= 1'b0;
      ref_slot_q  <= {SLOT_W{1'b0}};
      ref_sym_q   <= {SYM_W{1'b0}};
    end else if (complete) begin
      ref_valid_q <= 1'b1;
      ref_slot_q  <= slot_s1;
      ref_sym_q   <= sym_s1;
    end
  end

  // Hold one waiting occasion, dropping it when a further one completes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= 1'b0;
      wait_slot_q  <= {SLOT_W{1'b0}};
      wait_index_q <= 1'b0;
      wait_hbank_q <= 1'b0;
      wait_prbs_q  <= {COUNT_W{1'b0}};
      wait_timer_q <= {TIMER_W{1'b0}};
      drop_valid_q <= 1'b0;
      drop_prbs_q  <= {COUNT_W{1'b0}};
    end else if (reg_dp_clear) begin
      wait_valid_q <= 1'b0;
      wait_slot_q  <= {SLOT_W{1'b0}};
      wait_index_q <= 1'b0;
      wait_hbank_q <= 1'b0;
      wait_prbs_q  <= {COUNT_W{1'b0}};
      wait_timer_q <= {TIMER_W{1'b0}};
      drop_valid_q <= 1'b0;
      drop_prbs_q  <= {COUNT_W{1'b0}};
    end else begin
      drop_valid_q <= dropping;
      drop_prbs_q  <= wait_export_prbs;
      if (wait_timer_q != {TIMER_W{1'b0}}) wait_timer_q <= wait_timer_q - 1'b1;
      if (occ_take || reg_flush_req) wait_valid_q <= 1'b0;
      if (complete && reg_exp_enable && !reg_flush_req) begin
        wait_valid_q <= 1'b1;
        wait_slot_q  <= slot_s1;
        wait_index_q <= same_slot;
        wait_hbank_q <= hbank_s1;
        wait_prbs_q  <= complete_prbs;
        wait_timer_q <= TIMER_LOAD;
      end else if (dropping) begin
        wait_valid_q <= 1'b0;
      end
    end
  end

  // Follow the rewrite of the exported bank
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovt_seen_q <= 1'b0;
      ovt_prb_q  <= {PRB_W{1'b0}};
    end else if (reg_dp_clear) begin
      ovt_seen_q <= 1'b0;
      ovt_prb_q  <= {PRB_W{1'b0}};
    end else if (run_start) begin
      ovt_seen_q <= last_valid_s1 && (hbank_s1 == wait_hbank_q);
      ovt_prb_q  <= prb_s1;
    end else if (last_valid_s1 && (hbank_s1 == run_hbank)) begin
      ovt_seen_q <= 1'b1;
      if (!ovt_seen_q || (prb_s1 > ovt_prb_q)) ovt_prb_q <= prb_s1;
    end
  end

  assign occ_ready = wait_valid_q && (wait_timer_q == {TIMER_W{1'b0}});
  assign occ_slot  = wait_slot_q;
  assign occ_index = wait_index_q;
  assign occ_hbank = wait_hbank_q;
  assign occ_prbs  = wait_prbs_q;
  // Include the RE of the previous cycle, so that the front holds every RE issued before a grant
  wire ovt_new = last_valid_s1 && (hbank_s1 == run_hbank);
  wire ovt_ahead = ovt_new && (!ovt_seen_q || (prb_s1 > ovt_prb_q));

  assign ovt_seen = ovt_seen_q || ovt_new;
  assign ovt_prb = ovt_ahead ? prb_s1 : ovt_prb_q;
  assign drop_valid = drop_valid_q;
  assign drop_prbs = drop_prbs_q;

endmodule
