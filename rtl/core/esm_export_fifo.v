// Export register FIFO

module esm_export_fifo #(
    parameter integer DEPTH   = 4,
    parameter integer WIDTH   = 32,
    parameter integer COUNT_W = $clog2(DEPTH + 1)
) (
    input clk,
    input rst_n,
    input clear,
    input push,
    input [WIDTH-1:0] push_data,
    input pop,
    output [WIDTH-1:0] head_data,
    output empty,
    output full,
    output [COUNT_W-1:0] count
);

  localparam integer POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [POINTER_W-1:0] LAST_ENTRY = DEPTH[POINTER_W-1:0] - 1'b1;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];

  reg [WIDTH-1:0] entry_q[0:DEPTH-1];
  reg [POINTER_W-1:0] write_q;
  reg [POINTER_W-1:0] read_q;
  reg [COUNT_W-1:0] count_q;
  reg [WIDTH-1:0] head;
  integer index;

  wire push_accepted = push && (count_q != FULL_COUNT);
  wire pop_accepted = pop && (count_q != {COUNT_W{1'b0}});

  // Advance the pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= {POINTER_W{1'b0}};
      read_q  <= {POINTER_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else if (clear) begin
      write_q <= {POINTER_W{1'b0}};
      read_q  <= {POINTER_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else begin
      if (push_accepted) write_q <= (write_q == LAST_ENTRY) ? {POINTER_W{1'b0}} : write_q + 1'b1;
      if (pop_accepted) read_q <= (read_q == LAST_ENTRY) ? {POINTER_W{1'b0}} : read_q + 1'b1;
      if (push_accepted && !pop_accepted) count_q <= count_q + 1'b1;
      else if (pop_accepted && !push_accepted) count_q <= count_q - 1'b1;
    end
  end

  // Store the entries by constant index
  always @(posedge clk) begin
    for (index = 0; index < DEPTH; index = index + 1) begin
      if (push_accepted && (write_q == index[POINTER_W-1:0])) entry_q[index] <= push_data;
    end
  end

  // Select the head
  always @(*) begin
    head = entry_q[0];
    for (index = 1; index < DEPTH; index = index + 1) begin
      if (read_q == index[POINTER_W-1:0]) head = entry_q[index];
    end
  end

  assign head_data = head;
  assign empty = (count_q == {COUNT_W{1'b0}});
  assign full = (count_q == FULL_COUNT);
  assign count = count_q;

endmodule
