// FIFO checker

module esm_fifo_chk #(
    parameter DEPTH = 4,
    parameter WIDTH = 32,
    parameter COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic full,
    input logic pop,
    input logic empty,
    input logic [COUNT_WIDTH-1:0] count
);

  wire push_accepted = push && !full;
  wire pop_accepted = pop && !empty;
  wire push_only = push_accepted && !pop_accepted;
  wire pop_only = pop_accepted && !push_accepted;

  // Larger FIFOs belong in a RAM wrapper
  initial begin
    a_flop_limit :
    assert (DEPTH * WIDTH <= 4096)
    else $error("esm_fifo %m holds %0d bits, over the 4096-bit flop limit", DEPTH * WIDTH);
  end

  // Handshake rules
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full));

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty));

  // Flags and count
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (count == DEPTH));

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == 0));

  a_count_up :
  assert property (@(posedge clk) disable iff (!rst_n) push_only |=> count == $past(count) + 1'b1);

  a_count_down :
  assert property (@(posedge clk) disable iff (!rst_n) pop_only |=> count == $past(count) - 1'b1);

  a_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !push_only && !pop_only |=> $stable(count));

endmodule

bind esm_fifo esm_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_esm_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full),
    .pop  (pop),
    .empty(empty),
    .count(count)
);
