// ASAP7 fakeregfile 32x46 model

module fakeregfile_32x46 (
    input rclk,
    input ren_in,
    input [4:0] raddr_in,
    output reg [45:0] rdata_out,
    input wclk,
    input wen_in,
    input [4:0] waddr_in,
    input [45:0] wdata_in,
    input [45:0] wmask_in
);

  reg [45:0] mem[0:31];
  integer i;

  // Clear the array and output so that a read never returns X
  initial begin
    for (i = 0; i < 32; i = i + 1) mem[i] = {46{1'b0}};
    rdata_out = {46{1'b0}};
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
