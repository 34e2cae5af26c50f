// LDL^H pivot floor

module esm_ldl_floor (
    clk,
    rst_n,
    reg_dp_clear,
    in_valid,
    in_acc,
    in_active,
    in_floor,
    out_valid,
    out_pivot,
    out_floored
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_factor.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;
  input wire in_valid;
  input signed [LDL_ACC_W-1:0] in_acc;
  input wire in_active;
  input wire [LDL_PIVOT_W-1:0] in_floor;
  output wire out_valid;
  output wire [LDL_PIVOT_W-1:0] out_pivot;
  output wire out_floored;

  localparam signed [LDL_ACC_W-1:0] PIVOT_MAX = (1 << LDL_PIVOT_W) - 1;
  localparam signed [LDL_ACC_W-1:0] PIVOT_MIN = -(1 << LDL_PIVOT_W);

  reg valid_q;
  reg [LDL_PIVOT_W-1:0] pivot_q;
  reg floored_q;

  wire signed [LDL_ACC_W-1:0] floor_wide = {{(LDL_ACC_W - LDL_PIVOT_W) {1'b0}}, in_floor};
  wire signed [LDL_ACC_W-1:0] pivot_sat = (in_acc > PIVOT_MAX) ? PIVOT_MAX :
      (in_acc < PIVOT_MIN) ? PIVOT_MIN : in_acc;
  wire below = in_active && (pivot_sat < floor_wide);

  // Register the clamped pivot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid && !reg_dp_clear;
    end
  end

  always @(posedge clk) begin
    pivot_q   <= below ? in_floor : pivot_sat[LDL_PIVOT_W-1:0];
    floored_q <= below;
  end

  assign out_valid   = valid_q;
  assign out_pivot   = pivot_q;
  assign out_floored = floored_q;

endmodule
