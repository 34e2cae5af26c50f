// Skid buffer checker

module esm_skid_chk #(
    parameter WIDTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data
);

  wire in_stalled = in_valid && !in_ready;
  wire out_stalled = out_valid && !out_ready;

  // Upstream holds its offer
  a_in_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_stalled |=> in_valid);

  a_in_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_stalled |=> $stable(in_data));

  // The buffer holds its offer
  a_out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_stalled |=> out_valid);

  a_out_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_stalled |=> $stable(out_data));

  // Ready only drops with data in hand
  a_ready_drops_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) !in_ready |-> out_valid);

endmodule

bind esm_skid esm_skid_chk #(
    .WIDTH(WIDTH)
) u_esm_skid_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data)
);
