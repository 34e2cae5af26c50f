// LDL^H pivot floor

module esm_ldl_floor (
    input clk,
    input rst_n,
    input reg_dp_clear,
    input in_valid,
    input signed [31:0] in_acc,
    input in_active,
    input [24:0] in_floor,
    output out_valid,
    output [24:0] out_pivot,
    output out_floored
);

  localparam signed [31:0] PIVOT_MAX = 32'sd33554431;
  localparam signed [31:0] PIVOT_MIN = -32'sd33554432;

  reg valid_q;
  reg [24:0] pivot_q;
  reg floored_q;

  wire signed [31:0] floor_wide = {7'd0, in_floor};
  wire signed [31:0] pivot_sat = (in_acc > PIVOT_MAX) ? PIVOT_MAX :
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
    pivot_q   <= below ? in_floor : pivot_sat[24:0];
    floored_q <= below;
  end

  assign out_valid   = valid_q;
  assign out_pivot   = pivot_q;
  assign out_floored = floored_q;

endmodule
