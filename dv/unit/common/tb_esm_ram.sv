// RAM wrapper testbench

module tb_esm_ram_sp_case #(
    parameter DEPTH  = 100,
    parameter WIDTH  = 16,
    parameter CYCLES = 6000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic ce;
  logic we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[int];
  logic [WIDTH-1:0] expected;
  logic expected_known;
  int reads;
  int checked;
  int writes;

  esm_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .ce(ce),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  initial begin
    done = 1'b0;
    errors = 0;
    reads = 0;
    checked = 0;
    writes = 0;
    expected_known = 1'b0;
    expected = '0;
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Read data holds until the next read
      if (expected_known && rdata !== expected) begin
        $error("ram_sp %0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, expected);
        errors++;
      end
      checked += int'(expected_known);

      // Write first, then mix reads and writes over the low and high ends
      ce = ($urandom_range(99) < 80);
      we = (cycle < CYCLES / 4) ? ($urandom_range(99) < 90) : ($urandom_range(99) < 40);
      if ($urandom_range(3) == 0) begin
        addr = ADDR_WIDTH'(DEPTH - 1 - $urandom_range(3 < DEPTH - 1 ? 3 : DEPTH - 1));
      end else begin
        addr = ADDR_WIDTH'($urandom_range(DEPTH - 1));
      end
      wdata = WIDTH'({
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      });
      @(negedge clk);

      // Update the reference after the edge
      if (ce && we) begin
        model[int'(addr)] = wdata;
        writes++;
      end else if (ce) begin
        expected_known = model.exists(int'(addr));
        if (expected_known) expected = model[int'(addr)];
        reads++;
      end
    end

    $display("ram_sp %0dx%0d: %0d reads, %0d writes, %0d cycles checked, %0d errors", DEPTH, WIDTH,
             reads, writes, checked, errors);
    if (checked < CYCLES / 10) begin
      $error("ram_sp %0dx%0d: too few checks", DEPTH, WIDTH);
      errors++;
    end
    ce   = 1'b0;
    done = 1'b1;
  end

endmodule

module tb_esm_ram_1r1w_case #(
    parameter DEPTH  = 16,
    parameter WIDTH  = 16,
    parameter CYCLES = 6000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic ren;
  logic wen;
  logic [ADDR_WIDTH-1:0] raddr;
  logic [ADDR_WIDTH-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[int];
  logic [WIDTH-1:0] expected;
  logic expected_known;
  int reads;
  int checked;
  int writes;
  int collisions;

  esm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata)
  );

  initial begin
    done = 1'b0;
    errors = 0;
    reads = 0;
    checked = 0;
    writes = 0;
    collisions = 0;
    expected_known = 1'b0;
    expected = '0;
    ren = 1'b0;
    wen = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Read data holds until the next read
      if (expected_known && rdata !== expected) begin
        $error("ram_1r1w %0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, expected);
        errors++;
      end
      checked += int'(expected_known);

      // Random ports, with a read of the address being written one cycle in eight
      wen = (cycle < CYCLES / 4) ? ($urandom_range(99) < 90) : ($urandom_range(99) < 50);
      ren = ($urandom_range(99) < 60);
      waddr = ADDR_WIDTH'($urandom_range(DEPTH - 1));
      raddr = ($urandom_range(7) == 0) ? waddr : ADDR_WIDTH'($urandom_range(DEPTH - 1));
      wdata = WIDTH'({
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      });
      @(negedge clk);

      // A read of the word being written returns the old word
      if (ren) begin
        expected_known = model.exists(int'(raddr));
        if (expected_known) expected = model[int'(raddr)];
        reads++;
        collisions += int'(wen && raddr == waddr && expected_known);
      end
      if (wen) begin
        model[int'(waddr)] = wdata;
        writes++;
      end
    end

    $display(
        "ram_1r1w %0dx%0d: %0d reads, %0d writes, %0d same-address, %0d cycles checked, %0d errors",
        DEPTH, WIDTH, reads, writes, collisions, checked, errors);
    if (checked < CYCLES / 10) begin
      $error("ram_1r1w %0dx%0d: too few checks", DEPTH, WIDTH);
      errors++;
    end
    if (collisions == 0) begin
      $error("ram_1r1w %0dx%0d: no read met a write of its address", DEPTH, WIDTH);
      errors++;
    end
    ren  = 1'b0;
    wen  = 1'b0;
    done = 1'b1;
  end

endmodule

module tb_esm_ram;

  localparam CASES = 11;

  logic clk = 1'b0;
  logic [CASES-1:0] done;
  int errors[CASES];
  int cycles = 0;

  always #1 clk = !clk;

  // Flop array
  tb_esm_ram_sp_case #(
      .DEPTH(100),
      .WIDTH(16)
  ) u_sp_100x16 (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );

  // Three rows and three columns of 256x34, with padding
  tb_esm_ram_sp_case #(
      .DEPTH(600),
      .WIDTH(100)
  ) u_sp_600x100 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );

  // Two columns of 128x64 on a short address
  tb_esm_ram_sp_case #(
      .DEPTH(50),
      .WIDTH(100)
  ) u_sp_50x100 (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );

  // Two rows of 2048x39
  tb_esm_ram_sp_case #(
      .DEPTH(4096),
      .WIDTH(39)
  ) u_sp_4096x39 (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );

  // Two rows of 256x256
  tb_esm_ram_sp_case #(
      .DEPTH(512),
      .WIDTH(256)
  ) u_sp_512x256 (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4])
  );

  // Four rows of 256x32
  tb_esm_ram_sp_case #(
      .DEPTH(1024),
      .WIDTH(32)
  ) u_sp_1024x32 (
      .clk(clk),
      .done(done[9]),
      .errors(errors[9])
  );

  // Flop array
  tb_esm_ram_1r1w_case #(
      .DEPTH(16),
      .WIDTH(16)
  ) u_1r1w_16x16 (
      .clk(clk),
      .done(done[5]),
      .errors(errors[5])
  );

  // Two columns of 128x64 on a short address
  tb_esm_ram_1r1w_case #(
      .DEPTH(100),
      .WIDTH(70)
  ) u_1r1w_100x70 (
      .clk(clk),
      .done(done[6]),
      .errors(errors[6])
  );

  // Three rows of 128x64
  tb_esm_ram_1r1w_case #(
      .DEPTH(273),
      .WIDTH(64)
  ) u_1r1w_273x64 (
      .clk(clk),
      .done(done[7]),
      .errors(errors[7])
  );

  // Seven columns of 32x46
  tb_esm_ram_1r1w_case #(
      .DEPTH(20),
      .WIDTH(300)
  ) u_1r1w_20x300 (
      .clk(clk),
      .done(done[8]),
      .errors(errors[8])
  );

  // Two columns of 64x64
  tb_esm_ram_1r1w_case #(
      .DEPTH(64),
      .WIDTH(128)
  ) u_1r1w_64x128 (
      .clk(clk),
      .done(done[10]),
      .errors(errors[10])
  );

  // Stop a hung run
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 100000) $fatal(1, "tb_esm_ram: watchdog expired");
  end

  initial begin
    wait (&done);
    if (errors.sum() != 0) $fatal(1, "tb_esm_ram: FAIL with %0d errors", errors.sum());
    $display("tb_esm_ram: PASS");
    $finish;
  end

endmodule
