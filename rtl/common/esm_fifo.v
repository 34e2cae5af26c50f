// Synchronous FIFO

module esm_fifo #(
    parameter DEPTH = 4,
    parameter WIDTH = 32,
    parameter COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input clk,
    input rst_n,
    input push,
    input [WIDTH-1:0] wr_data,
    output full,
    input pop,
    output [WIDTH-1:0] rd_data,
    output empty,
    output [COUNT_WIDTH-1:0] count
);

  localparam POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [POINTER_WIDTH-1:0] LAST_ENTRY = DEPTH[POINTER_WIDTH-1:0] - 1'b1;
  localparam [POINTER_WIDTH:0] DEPTH_LIMIT = DEPTH[POINTER_WIDTH:0];
  localparam [COUNT_WIDTH-1:0] FULL_COUNT = DEPTH[COUNT_WIDTH-1:0];

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [POINTER_WIDTH-1:0] wr_pointer_q;
  reg [POINTER_WIDTH-1:0] rd_pointer_q;
  reg [COUNT_WIDTH-1:0] count_q;

  wire push_accepted = push && !full;
  wire pop_accepted = pop && !empty;

  // Advance pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pointer_q <= {POINTER_WIDTH{1'b0}};
      rd_pointer_q <= {POINTER_WIDTH{1'b0}};
      count_q <= {COUNT_WIDTH{1'b0}};
    end else begin
      if (push_accepted) begin
        wr_pointer_q <= (wr_pointer_q == LAST_ENTRY) ? {POINTER_WIDTH{1'b0}} : wr_pointer_q + 1'b1;
      end
      if (pop_accepted) begin
        rd_pointer_q <= (rd_pointer_q == LAST_ENTRY) ? {POINTER_WIDTH{1'b0}} : rd_pointer_q + 1'b1;
      end
      if (push_accepted && !pop_accepted) begin
        count_q <= count_q + 1'b1;
      end else if (pop_accepted && !push_accepted) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Store entries
  always @(posedge clk) begin
    if (push_accepted) mem[wr_pointer_q] <= wr_data;
  end

  // Guard the read so that a depth short of a power of two reads no missing entry
  assign rd_data = ({1'b0, rd_pointer_q} < DEPTH_LIMIT) ? mem[rd_pointer_q] : {WIDTH{1'b0}};
  assign full = (count_q == FULL_COUNT);
  assign empty = (count_q == {COUNT_WIDTH{1'b0}});
  assign count = count_q;

endmodule
