// ASAP7 fakeram 128x64 model

module fakeram7_128x64 (
    input clk,
    input ce_in,
    input we_in,
    input [6:0] addr_in,
    input [63:0] wd_in,
    output reg [63:0] rd_out
);

  reg [63:0] mem[0:127];
  integer i;

  // Clear the array and output so that a read never returns X
  initial begin
    for (i = 0; i < 128; i = i + 1) mem[i] = {64{1'b0}};
    rd_out = {64{1'b0}};
  end

  // Write, or read with rd_out held on a write and while ce_in is low
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end

endmodule
