// Retiring bank release

module esm_sched_bank (
    input clk,
    input rst_n,
    input reg_dp_clear,
    input reg_swap,
    input reg_active_bank,
    input [1:0] sched_busy,
    input [1:0] slice_busy,
    input [1:0] ldl_busy,
    input [1:0] cal_busy,
    output reg sch_bank_release,
    output reg sch_release_bank
);

  reg retiring_q;
  reg retiring_bank_q;
  reg [1:0] unit_busy_q;

  // Register the busy bits of the other units
  // Every read of a bank is preceded by a busy bit of some unit in the cycle before, because
  // each unit holds its bit until the next unit in the chain holds its own, so the one-cycle
  // lag cannot release a bank that is still read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_busy_q <= 2'b00;
    end else if (reg_dp_clear) begin
      unit_busy_q <= 2'b00;
    end else begin
      unit_busy_q <= slice_busy | ldl_busy | cal_busy;
    end
  end

  wire [1:0] bank_busy = sched_busy | unit_busy_q;
  wire release_now = retiring_q && !reg_swap && !bank_busy[retiring_bank_q];

  // Release the retiring bank once no unit holds it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retiring_q <= 1'b0;
      retiring_bank_q <= 1'b0;
      sch_bank_release <= 1'b0;
      sch_release_bank <= 1'b0;
    end else if (reg_dp_clear) begin
      retiring_q <= 1'b0;
      retiring_bank_q <= 1'b0;
      sch_bank_release <= 1'b0;
      sch_release_bank <= 1'b0;
    end else begin
      sch_bank_release <= release_now;
      sch_release_bank <= release_now && retiring_bank_q;
      if (reg_swap) begin
        retiring_q <= 1'b1;
        retiring_bank_q <= !reg_active_bank;
      end else if (release_now) begin
        retiring_q <= 1'b0;
      end
    end
  end

endmodule
