// FIFO testbench

module tb_esm_fifo_case #(
    parameter DEPTH  = 5,
    parameter WIDTH  = 16,
    parameter CYCLES = 6000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam COUNT_WIDTH = $clog2(DEPTH + 1);

  logic rst_n;
  logic push;
  logic pop;
  logic full;
  logic empty;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] rd_data;
  logic [COUNT_WIDTH-1:0] count;
  logic [WIDTH-1:0] model[$];
  logic pushed;
  logic popped;
  int push_percent;
  int pop_percent;
  int pushes;
  int pops;

  esm_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .wr_data(wr_data),
      .full(full),
      .pop(pop),
      .rd_data(rd_data),
      .empty(empty),
      .count(count)
  );

  // Compare flags, count and head with the queue
  task automatic check_outputs();
    if (count != COUNT_WIDTH'(model.size())) begin
      $error("fifo %0dx%0d: count %0d, expected %0d", DEPTH, WIDTH, count, model.size());
      errors++;
    end
    if (empty != (model.size() == 0) || full != (model.size() == DEPTH)) begin
      $error("fifo %0dx%0d: empty %b full %b with %0d entries", DEPTH, WIDTH, empty, full,
             model.size());
      errors++;
    end
    if (model.size() > 0 && rd_data !== model[0]) begin
      $error("fifo %0dx%0d: head %h, expected %h", DEPTH, WIDTH, rd_data, model[0]);
      errors++;
    end
  endtask

  // Apply the handshakes of the last edge to the queue
  task automatic update_model();
    if (popped) void'(model.pop_front());
    if (pushed) model.push_back(wr_data);
  endtask

  // Drive one cycle of random traffic
  task automatic drive_cycle();
    push = !full && ($urandom_range(99) < push_percent);
    pop = !empty && ($urandom_range(99) < pop_percent);
    wr_data = WIDTH'($urandom());
    pushed = push;
    popped = pop;
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    pushes = 0;
    pops = 0;
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    pushed = 1'b0;
    popped = 1'b0;
    wr_data = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Change the traffic mix every 200 cycles
      if (cycle % 200 == 0) begin
        push_percent = $urandom_range(100);
        pop_percent  = $urandom_range(100);
      end

      // Reset in mid-traffic, then push in the first cycle after it
      if (cycle == CYCLES / 2) begin
        rst_n  = 1'b0;
        push   = 1'b0;
        pop    = 1'b0;
        pushed = 1'b0;
        popped = 1'b0;
        model.delete();
        @(negedge clk);
        check_outputs();
        @(negedge clk);
        rst_n = 1'b1;
        push_percent = 100;
      end

      check_outputs();
      drive_cycle();
      pushes += int'(pushed);
      pops += int'(popped);
      @(negedge clk);
      update_model();
    end

    push = 1'b0;
    pop  = 1'b0;
    check_outputs();
    $display("fifo %0dx%0d: %0d pushes, %0d pops, %0d errors", DEPTH, WIDTH, pushes, pops, errors);
    if (pushes < CYCLES / 8 || pops < CYCLES / 8) begin
      $error("fifo %0dx%0d: too little traffic", DEPTH, WIDTH);
      errors++;
    end
    done = 1'b1;
  end

endmodule

module tb_esm_fifo;

  logic clk = 1'b0;
  logic [2:0] done;
  int errors[3];
  int cycles = 0;

  always #1 clk = !clk;

  tb_esm_fifo_case #(
      .DEPTH(5),
      .WIDTH(16)
  ) u_case_5x16 (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );

  tb_esm_fifo_case #(
      .DEPTH(8),
      .WIDTH(33)
  ) u_case_8x33 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );

  tb_esm_fifo_case #(
      .DEPTH(1),
      .WIDTH(8)
  ) u_case_1x8 (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );

  // Stop a hung run
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 100000) $fatal(1, "tb_esm_fifo: watchdog expired");
  end

  initial begin
    wait (&done);
    if (errors.sum() != 0) $fatal(1, "tb_esm_fifo: FAIL with %0d errors", errors.sum());
    $display("tb_esm_fifo: PASS");
    $finish;
  end

endmodule
