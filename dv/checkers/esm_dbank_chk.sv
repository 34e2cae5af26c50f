// Descriptor bank release checker

module esm_dbank_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic reg_swap,
    input logic reg_active_bank,
    input logic sch_bank_release,
    input logic sch_release_bank,
    input logic [1:0] sched_busy,
    input logic [1:0] slice_busy,
    input logic [1:0] ldl_busy,
    input logic [1:0] cal_busy,
    input logic sch_prb_rd_en,
    input logic sch_prb_rd_bank,
    input logic sch_pilot_rd_en,
    input logic sch_pilot_rd_bank,
    input logic sch_sym_valid,
    input logic sch_sym_dbank,
    input logic sch_re_valid,
    input logic [31:0] sch_re_tag,
    input logic sch_pf_valid,
    input logic [31:0] sch_pf_tag,
    input logic sch_cmb_valid,
    input logic [31:0] sch_cmb_tag
);

  `include "esm_tag.vh"

  // Follow the released state of each bank
  // After the hard reset bank 1 is the writable shadow. A swap makes the new active bank used
  // again, and a release or the datapath reset hands the retiring bank back to software.
  logic [1:0] released_q;
  logic retiring_q;
  logic retiring_bank_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= 2'b10;
      retiring_q <= 1'b0;
      retiring_bank_q <= 1'b0;
    end else if (reg_dp_clear) begin
      released_q[!reg_active_bank] <= 1'b1;
      retiring_q <= 1'b0;
    end else begin
      if (reg_swap) begin
        released_q[reg_active_bank] <= 1'b0;
        retiring_q <= 1'b1;
        retiring_bank_q <= !reg_active_bank;
      end
      if (sch_bank_release) begin
        released_q[sch_release_bank] <= 1'b1;
        retiring_q <= 1'b0;
      end
    end
  end

  wire [1:0] busy = sched_busy | slice_busy | ldl_busy | cal_busy;

  // Keep the busy bits of the two cycles before
  logic [1:0] sched_busy_d1;
  logic [1:0] unit_busy_d1;
  logic [1:0] unit_busy_d2;
  always_ff @(posedge clk) begin
    sched_busy_d1 <= sched_busy;
    unit_busy_d1 <= slice_busy | ldl_busy | cal_busy;
    unit_busy_d2 <= unit_busy_d1;
  end

  // Measure each release from the last RE of the bank
  longint cycle_q;
  longint last_re_q[2];
  longint worst_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
      last_re_q[0] <= -1;
      last_re_q[1] <= -1;
      worst_q <= -1;
    end else begin
      cycle_q <= cycle_q + 1;
      if (sch_re_valid) last_re_q[sch_re_tag[TAG_DBANK_BIT]] <= cycle_q;
      if (sch_bank_release && !reg_dp_clear && last_re_q[sch_release_bank] >= 0) begin
        $display("esm_dbank_chk: bank %0d released %0d cycles after its last RE", sch_release_bank,
                 cycle_q - last_re_q[sch_release_bank]);
        if (cycle_q - last_re_q[sch_release_bank] > worst_q)
          worst_q <= cycle_q - last_re_q[sch_release_bank];
      end
    end
  end

  final begin
    if (worst_q >= 0)
      $display("esm_dbank_chk: longest release %0d cycles after the last RE of the bank", worst_q);
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reg_dp_clear);

  // Release only the retiring bank, once, and never while a reader holds it
  a_release_retiring :
  assert property (sch_bank_release |-> retiring_q && sch_release_bank == retiring_bank_q);

  a_release_idle :
  assert property (sch_bank_release |-> !sched_busy_d1[sch_release_bank] && !unit_busy_d2[sch_release_bank]);

  // No unit holds or reads a released bank until it is active again
  a_released_bank_0_idle :
  assert property (released_q[0] |-> !busy[0]);

  a_released_bank_1_idle :
  assert property (released_q[1] |-> !busy[1]);

  a_no_table_read :
  assert property (sch_prb_rd_en |-> !released_q[sch_prb_rd_bank]);

  a_no_pilot_read :
  assert property (sch_pilot_rd_en |-> !released_q[sch_pilot_rd_bank]);

  a_no_symbol_window :
  assert property (sch_sym_valid |-> !released_q[sch_sym_dbank]);

  a_no_re :
  assert property (sch_re_valid |-> !released_q[sch_re_tag[TAG_DBANK_BIT]]);

  a_no_prefetch :
  assert property (sch_pf_valid |-> !released_q[sch_pf_tag[TAG_DBANK_BIT]]);

  a_no_link_word :
  assert property (sch_cmb_valid |-> !released_q[sch_cmb_tag[TAG_DBANK_BIT]]);

endmodule

bind esm_sched esm_dbank_chk u_esm_dbank_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .reg_swap(reg_swap),
    .reg_active_bank(reg_active_bank),
    .sch_bank_release(sch_bank_release),
    .sch_release_bank(sch_release_bank),
    .sched_busy(sched_bank_busy),
    .slice_busy(slice_dbank_busy),
    .ldl_busy(ldl_dbank_busy),
    .cal_busy(cal_dbank_busy),
    .sch_prb_rd_en(sch_prb_rd_en),
    .sch_prb_rd_bank(sch_prb_rd_bank),
    .sch_pilot_rd_en(sch_pilot_rd_en),
    .sch_pilot_rd_bank(sch_pilot_rd_bank),
    .sch_sym_valid(sch_sym_valid),
    .sch_sym_dbank(sch_sym_dbank),
    .sch_re_valid(sch_re_valid),
    .sch_re_tag(sch_re_tag),
    .sch_pf_valid(sch_pf_valid),
    .sch_pf_tag(sch_pf_tag),
    .sch_cmb_valid(sch_cmb_valid),
    .sch_cmb_tag(sch_cmb_tag)
);
