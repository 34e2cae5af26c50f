// Detection delay line in a RAM

module esm_det_delay #(
    parameter integer DELAY = 32,
    parameter integer WIDTH = 64,
    parameter integer DEPTH = 128,
    parameter integer START = 0
) (
    clk,
    rst_n,
    clear,
    in_data,
    out_data
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer LAG = DELAY - 1;
  localparam [ADDR_W-1:0] READ_LAG = LAG[ADDR_W-1:0];
  localparam [ADDR_W-1:0] FIRST_ADDR = START[ADDR_W-1:0];

  input clk;
  input rst_n;
  input clear;
  input [WIDTH-1:0] in_data;
  output [WIDTH-1:0] out_data;

  // Advance the write address every cycle. Each line of a unit starts at its own address, so
  // that no two counters are equal and synthesis keeps one beside the macros of each line.
  reg [ADDR_W-1:0] write_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_addr_q <= FIRST_ADDR;
    else if (clear) write_addr_q <= FIRST_ADDR;
    else write_addr_q <= write_addr_q + 1'b1;
  end

  // Read one cycle ahead, since the RAM registers its output
  wire [ADDR_W-1:0] read_addr = write_addr_q - READ_LAG;

  esm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .ren  (1'b1),
      .raddr(read_addr),
      .rdata(out_data),
      .wen  (1'b1),
      .waddr(write_addr_q),
      .wdata(in_data)
  );

endmodule
