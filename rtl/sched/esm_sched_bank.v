// Retiring bank release

module esm_sched_bank (
    input clk,
    input rst_n,
    input reg_dp_clear,
    input reg_swap,
    input reg_active_bank,
    input [1:0] bank_busy,
    output reg sch_bank_release,
    output reg sch_release_bank
);

  localparam integer DRAIN_W = 13;
  localparam [DRAIN_W-1:0] RELEASE_DRAIN = 13'd4096;

  reg retiring_q;
  reg retiring_bank_q;
  reg [DRAIN_W-1:0] drain_q[0:1];

  wire release_now = retiring_q && !bank_busy[retiring_bank_q] &&
      (drain_q[retiring_bank_q] == {DRAIN_W{1'b0}});

  // Count quiet cycles per bank
  integer b;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q[0] <= {DRAIN_W{1'b0}};
      drain_q[1] <= {DRAIN_W{1'b0}};
    end else if (reg_dp_clear) begin
      drain_q[0] <= {DRAIN_W{1'b0}};
      drain_q[1] <= {DRAIN_W{1'b0}};
    end else begin
      for (b = 0; b < 2; b = b + 1) begin
        if (bank_busy[b]) begin
          drain_q[b] <= RELEASE_DRAIN;
        end else if (drain_q[b] != {DRAIN_W{1'b0}}) begin
          drain_q[b] <= drain_q[b] - 1'b1;
        end
      end
    end
  end

  // Release the retiring bank once quiet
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
