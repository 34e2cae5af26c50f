// Slice bank release checker

module esm_slice_release_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic reg_swap,
    input logic reg_active_bank,
    input logic sch_bank_release,
    input logic sch_release_bank,
    input logic [1:0] slice_busy
);

  // Follow the released state of each bank
  // After the hard reset bank 1 is the writable shadow. A swap makes the new active bank used
  // again, and a release or the datapath reset hands the retiring bank back to software.
  logic [1:0] released_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= 2'b10;
    end else if (reg_dp_clear) begin
      released_q[!reg_active_bank] <= 1'b1;
    end else begin
      if (reg_swap) released_q[reg_active_bank] <= 1'b0;
      if (sch_bank_release) released_q[sch_release_bank] <= 1'b1;
    end
  end

  // Keep the merged slice bits of the three cycles before
  logic [1:0] slice_busy_d1;
  logic [1:0] slice_busy_d2;
  logic [1:0] slice_busy_d3;
  always_ff @(posedge clk) begin
    slice_busy_d1 <= slice_busy;
    slice_busy_d2 <= slice_busy_d1;
    slice_busy_d3 <= slice_busy_d2;
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reg_dp_clear);

  // The scheduler decides a release from slice bits that are two cycles old, so only its own
  // busy bits keep the bank from a release in the cycles that a slice rises within that lag.
  a_release_slices_idle :
  assert property (sch_bank_release |-> !slice_busy[sch_release_bank] &&
      !slice_busy_d1[sch_release_bank] && !slice_busy_d2[sch_release_bank]);

  // No slice holds a released bank until it is active again
  a_released_bank_0_slices_idle :
  assert property (released_q[0] |-> !slice_busy[0]);

  a_released_bank_1_slices_idle :
  assert property (released_q[1] |-> !slice_busy[1]);

  // A release held back by the slices alone, at the earliest cycle the lag allows
  c_release_on_slice_fall :
  cover property (sch_bank_release && slice_busy_d3[sch_release_bank]);

endmodule

bind esm_top esm_slice_release_chk u_esm_slice_release_chk (
    .clk(clk),
    .rst_n(rst_sync_n),
    .reg_dp_clear(reg_dp_clear),
    .reg_swap(reg_swap),
    .reg_active_bank(reg_active_bank),
    .sch_bank_release(sch_bank_release),
    .sch_release_bank(sch_release_bank),
    .slice_busy(slice_dbank_busy)
);
