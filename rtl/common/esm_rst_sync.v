// Reset synchronizer

module esm_rst_sync (
    input  clk,
    input  rst_n,
    output sync_rst_n
);

  // The last stage drives the block's asynchronous resets, which is the job of this module
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  // Assert at once, release after two clock edges
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign sync_rst_n = sync_q[1];

endmodule
