// Scheduler queue with synchronous clear

module esm_sched_queue #(
    parameter DEPTH = 4,
    parameter WIDTH = 32
) (
    input clk,
    input rst_n,
    input clear,
    input push,
    input [WIDTH-1:0] push_data,
    input pop,
    output [WIDTH-1:0] head_data,
    output empty,
    output full
);

  localparam integer POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam [POINTER_W-1:0] LAST_ENTRY = DEPTH[POINTER_W-1:0] - 1'b1;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];

  reg [WIDTH-1:0] entry_q[0:DEPTH-1];
  reg [POINTER_W-1:0] write_pointer_q;
  reg [POINTER_W-1:0] read_pointer_q;
  reg [COUNT_W-1:0] count_q;

  wire push_accepted = push && (count_q != FULL_COUNT);
  wire pop_accepted = pop && (count_q != {COUNT_W{1'b0}});

  assign head_data = entry_q[read_pointer_q];
  assign empty = (count_q == {COUNT_W{1'b0}});
  assign full = (count_q == FULL_COUNT);

  // Advance pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= {POINTER_W{1'b0}};
      read_pointer_q <= {POINTER_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else if (clear) begin
      write_pointer_q <= {POINTER_W{1'b0}};
      read_pointer_q <= {POINTER_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else begin
      if (push_accepted) begin
        write_pointer_q <= (write_pointer_q == LAST_ENTRY) ? {POINTER_W{1'b0}} : write_pointer_q + 1'b1;
      end
      if (pop_accepted) begin
        read_pointer_q <= (read_pointer_q == LAST_ENTRY) ? {POINTER_W{1'b0}} : read_pointer_q + 1'b1;
      end
      if (push_accepted && !pop_accepted) begin
        count_q <= count_q + 1'b1;
      end else if (pop_accepted && !push_accepted) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Store entries, qualified by the count
  always @(posedge clk) begin
    if (push_accepted) begin
      entry_q[write_pointer_q] <= push_data;
    end
  end

endmodule
