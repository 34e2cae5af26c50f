// Detection output checker

module esm_det_output_chk (
    input logic clk,
    input logic rst_n,
    input logic [7:0] live_count,
    input logic live_full_q
);

  `include "esm_params.vh"

  // The full flag, found a cycle ahead, matches the live queue's count
  a_live_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_full_q == (live_count >= 8'(LIVE_QUEUE_DEPTH)));

endmodule

bind esm_det_output esm_det_output_chk u_esm_det_output_chk (
    .clk(clk),
    .rst_n(rst_n),
    .live_count(live_count),
    .live_full_q(live_full_q)
);
