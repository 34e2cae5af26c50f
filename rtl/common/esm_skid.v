// Two-entry skid buffer

module esm_skid #(
    parameter WIDTH = 32
) (
    input clk,
    input rst_n,
    input in_valid,
    output in_ready,
    input [WIDTH-1:0] in_data,
    output out_valid,
    input out_ready,
    output [WIDTH-1:0] out_data
);

  reg main_valid_q;
  reg skid_valid_q;
  reg [WIDTH-1:0] main_data_q;
  reg [WIDTH-1:0] skid_data_q;

  wire main_free = out_ready || !main_valid_q;
  wire in_accepted = in_valid && !skid_valid_q;

  // Move data through the output and skid registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (main_free) begin
      main_valid_q <= skid_valid_q || in_valid;
      skid_valid_q <= 1'b0;
    end else if (in_accepted) begin
      skid_valid_q <= 1'b1;
    end
  end

  // Load data where the valid bits say
  always @(posedge clk) begin
    if (main_free) begin
      main_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (!main_free && in_accepted) begin
      skid_data_q <= in_data;
    end
  end

  assign in_ready  = !skid_valid_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_data_q;

endmodule
