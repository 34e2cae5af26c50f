// Detection delay line checker

module esm_det_delay_chk #(
    parameter int DELAY = 32,
    parameter int WIDTH = 64,
    parameter int DEPTH = 128
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [WIDTH-1:0] in_data,
    input logic [WIDTH-1:0] out_data
);

  // Keep every input word in a ring of its own, indexed by the cycles since reset or clear
  int filled;
  int index;
  logic [WIDTH-1:0] history[DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled <= 0;
      index  <= 0;
    end else if (clear) begin
      filled <= 0;
      index  <= 0;
    end else begin
      if (filled < DELAY) filled <= filled + 1;
      index <= (index + 1) % DEPTH;
    end
  end

  always_ff @(posedge clk) begin
    history[index] <= in_data;
  end

  // The pointer distance needs a power-of-two depth of at least the delay
  initial begin
    a_delay_range :
    assert (DELAY >= 2 && DELAY <= DEPTH && (DEPTH & (DEPTH - 1)) == 0)
    else $error("esm_det_delay %m: delay %0d does not fit depth %0d", DELAY, DEPTH);
  end

  // Every word comes out exactly DELAY cycles after it went in
  a_delayed_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      filled == DELAY && !clear |-> out_data === history[(index + DEPTH - DELAY) % DEPTH]);

endmodule

bind esm_det_delay esm_det_delay_chk #(
    .DELAY(DELAY),
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_esm_det_delay_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .in_data(in_data),
    .out_data(out_data)
);
