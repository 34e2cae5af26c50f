// ASAP7 fakeregfile 64x64 model

module fakeregfile_64x64 (
    input rclk,
    input ren_in,
    input [5:0] raddr_in,
    output reg [63:0] rdata_out,
    input wclk,
    input wen_in,
    input [5:0] waddr_in,
    input [63:0] wdata_in,
    input [63:0] wmask_in
);

  reg [63:0] mem[0:63];
  integer i;

  // Clear the array and output so that a read never returns X
  initial begin
    for (i = 0; i < 64; i = i + 1) mem[i] = {64{1'b0}};
    rdata_out = {64{1'b0}};
  end

  // Write the bits that wmask_in selects
  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // Read the old word when the same address is written in the same cycle
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
