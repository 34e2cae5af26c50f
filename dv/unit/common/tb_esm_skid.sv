// Skid buffer and reset synchronizer testbench

module tb_esm_skid;

  localparam WIDTH = 24;
  localparam CYCLES = 8000;
  localparam STREAM_CYCLES = 200;

  logic clk = 1'b0;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic sync_rst_n;
  logic [WIDTH-1:0] model[$];
  logic accepted;
  logic delivered;
  int valid_percent;
  int ready_percent;
  int errors = 0;
  int transfers = 0;
  int cycles = 0;

  always #1 clk = !clk;

  esm_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data)
  );

  esm_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .sync_rst_n(sync_rst_n)
  );

  // Stop a hung run
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 100000) $fatal(1, "tb_esm_skid: watchdog expired");
  end

  // Record the handshakes that the next edge will take
  task automatic sample_handshakes();
    accepted  = in_valid && in_ready;
    delivered = out_valid && out_ready;
    if (delivered) begin
      if (model.size() == 0) begin
        $error("skid: output with nothing accepted");
        errors++;
      end else if (out_data !== model[0]) begin
        $error("skid: data %h, expected %h", out_data, model[0]);
        errors++;
      end
    end
  endtask

  // Apply the handshakes of the last edge to the queue
  task automatic update_model(input logic [WIDTH-1:0] data);
    if (delivered && model.size() > 0) void'(model.pop_front());
    if (accepted) model.push_back(data);
    transfers += int'(delivered);
  endtask

  // Offer new data once the last offer was taken
  task automatic drive_cycle();
    if (!in_valid || accepted) begin
      in_valid = ($urandom_range(99) < valid_percent);
      in_data  = WIDTH'($urandom());
    end
    out_ready = ($urandom_range(99) < ready_percent);
  endtask

  // Reset the buffer and check the synchronizer edges
  task automatic apply_reset();
    in_valid  = 1'b0;
    out_ready = 1'b0;
    accepted  = 1'b0;
    delivered = 1'b0;
    model.delete();
    rst_n = 1'b0;
    #0.2;
    if (sync_rst_n !== 1'b0) begin
      $error("rst_sync: output not asserted with the reset");
      errors++;
    end
    @(negedge clk);
    if (out_valid !== 1'b0 || in_ready !== 1'b1) begin
      $error("skid: out_valid %b in_ready %b in reset", out_valid, in_ready);
      errors++;
    end
    rst_n = 1'b1;
    @(negedge clk);
    if (sync_rst_n !== 1'b0) begin
      $error("rst_sync: released after one edge");
      errors++;
    end
    @(negedge clk);
    if (sync_rst_n !== 1'b1) begin
      $error("rst_sync: not released after two edges");
      errors++;
    end
  endtask

  initial begin
    logic [WIDTH-1:0] offered;
    int streamed;

    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    @(negedge clk);
    apply_reset();

    // Random traffic with a reset in the middle
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 250 == 0) begin
        valid_percent = $urandom_range(100);
        ready_percent = $urandom_range(100);
      end
      if (cycle == CYCLES / 2) apply_reset();
      drive_cycle();
      sample_handshakes();
      offered = in_data;
      @(negedge clk);
      update_model(offered);
    end

    // Full throughput with both sides always willing
    in_valid  = 1'b0;
    out_ready = 1'b1;
    repeat (4) @(negedge clk);
    model.delete();
    streamed = 0;
    for (int cycle = 0; cycle < STREAM_CYCLES; cycle++) begin
      in_valid  = 1'b1;
      in_data   = WIDTH'(cycle);
      out_ready = 1'b1;
      sample_handshakes();
      streamed += int'(delivered);
      @(negedge clk);
      update_model(WIDTH'(cycle));
    end
    if (streamed < STREAM_CYCLES - 2) begin
      $error("skid: %0d transfers in %0d cycles", streamed, STREAM_CYCLES);
      errors++;
    end

    $display("skid: %0d transfers, %0d errors", transfers, errors);
    if (transfers < CYCLES / 8) begin
      $error("skid: too little traffic");
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_esm_skid: FAIL with %0d errors", errors);
    $display("tb_esm_skid: PASS");
    $finish;
  end

endmodule
