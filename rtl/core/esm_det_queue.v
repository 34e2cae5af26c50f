// Detection output queue

module esm_det_queue #(
    parameter integer DEPTH   = 128,
    parameter integer WIDTH   = 569,
    parameter integer COUNT_W = $clog2(DEPTH + 1)
) (
    input clk,
    input rst_n,
    input clear,
    input push,
    input [WIDTH-1:0] push_data,
    input pop,
    output head_valid,
    output [WIDTH-1:0] head_data,
    output [COUNT_W-1:0] count
);

  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [ADDR_W-1:0] LAST_ADDR = DEPTH[ADDR_W-1:0] - 1'b1;
  localparam integer BUFFER_DEPTH = 3;

  reg [ADDR_W-1:0] write_addr_q;
  reg [ADDR_W-1:0] read_addr_q;
  reg [COUNT_W-1:0] stored_q;
  reg [COUNT_W-1:0] count_q;
  reg read_pending_q;

  wire [WIDTH-1:0] read_data;
  wire buffer_full;
  wire buffer_empty;
  wire [1:0] buffer_count;
  wire pop_accepted = pop && !buffer_empty;
  wire read_issue = (stored_q != {COUNT_W{1'b0}})
      && (({1'b0, buffer_count} + {2'b00, read_pending_q}) < BUFFER_DEPTH[2:0]);

  // Keep the RAM pointers and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= {ADDR_W{1'b0}};
      read_addr_q <= {ADDR_W{1'b0}};
      stored_q <= {COUNT_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
      read_pending_q <= 1'b0;
    end else if (clear) begin
      write_addr_q <= {ADDR_W{1'b0}};
      read_addr_q <= {ADDR_W{1'b0}};
      stored_q <= {COUNT_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
      read_pending_q <= 1'b0;
    end else begin
      if (push) write_addr_q <= (write_addr_q == LAST_ADDR) ? {ADDR_W{1'b0}} : write_addr_q + 1'b1;
      if (read_issue)
        read_addr_q <= (read_addr_q == LAST_ADDR) ? {ADDR_W{1'b0}} : read_addr_q + 1'b1;
      if (push && !read_issue) stored_q <= stored_q + 1'b1;
      else if (!push && read_issue) stored_q <= stored_q - 1'b1;
      if (push && !pop_accepted) count_q <= count_q + 1'b1;
      else if (!push && pop_accepted) count_q <= count_q - 1'b1;
      read_pending_q <= read_issue;
    end
  end

  esm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .ren  (read_issue),
      .raddr(read_addr_q),
      .rdata(read_data),
      .wen  (push),
      .waddr(write_addr_q),
      .wdata(push_data)
  );

  esm_det_regfifo #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(WIDTH)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .push(read_pending_q),
      .push_data(read_data),
      .pop(pop_accepted),
      .head_data(head_data),
      .empty(buffer_empty),
      .full(buffer_full),
      .count(buffer_count)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // The read issue rule keeps the buffer from overflowing
  wire unused_full = buffer_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_valid = !buffer_empty;
  assign count = count_q;

endmodule
