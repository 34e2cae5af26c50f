// Complex multiplier testbench

module tb_esm_cmul_case #(
    parameter A_WIDTH = 16,
    parameter B_WIDTH = 16,
    parameter STAGES  = 2,
    parameter VECTORS = 5000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam OUT_WIDTH = A_WIDTH + B_WIDTH + 1;

  logic rst_n;
  logic in_valid;
  logic in_conj;
  logic signed [A_WIDTH-1:0] a_re;
  logic signed [A_WIDTH-1:0] a_im;
  logic signed [B_WIDTH-1:0] b_re;
  logic signed [B_WIDTH-1:0] b_im;
  logic out_valid;
  logic signed [OUT_WIDTH-1:0] out_re;
  logic signed [OUT_WIDTH-1:0] out_im;
  logic [STAGES-1:0] valid_pipe;
  longint expected_re[$];
  longint expected_im[$];
  int results;

  if (STAGES == 2) begin : g_two
    esm_cmul2 #(
        .A_WIDTH(A_WIDTH),
        .B_WIDTH(B_WIDTH)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid),
        .in_conj(in_conj),
        .in_a_re(a_re),
        .in_a_im(a_im),
        .in_b_re(b_re),
        .in_b_im(b_im),
        .out_valid(out_valid),
        .out_re(out_re),
        .out_im(out_im)
    );
  end else begin : g_three
    esm_cmul3 #(
        .A_WIDTH(A_WIDTH),
        .B_WIDTH(B_WIDTH)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid),
        .in_conj(in_conj),
        .in_a_re(a_re),
        .in_a_im(a_im),
        .in_b_re(b_re),
        .in_b_im(b_im),
        .out_valid(out_valid),
        .out_re(out_re),
        .out_im(out_im)
    );
  end

  // Draw an operand, often at the ends of its range
  function automatic longint draw(input int width);
    longint low;
    longint high;
    low  = -(longint'(1) <<< (width - 1));
    high = (longint'(1) <<< (width - 1)) - 1;
    case ($urandom_range(
        7
    ))
      0: return low;
      1: return high;
      2: return 0;
      default: return low + longint'({$urandom(), $urandom()} % (high - low + 1));
    endcase
  endfunction

  // Compute the expected product in 64-bit integers
  task automatic push_expected();
    longint ar;
    longint ai;
    longint br;
    longint bi;
    ar = longint'(a_re);
    ai = longint'(a_im);
    br = longint'(b_re);
    bi = longint'(b_im);
    if (in_conj) begin
      expected_re.push_back(ar * br + ai * bi);
      expected_im.push_back(ai * br - ar * bi);
    end else begin
      expected_re.push_back(ar * br - ai * bi);
      expected_im.push_back(ai * br + ar * bi);
    end
  endtask

  // Compare one output cycle with the latency and the reference
  task automatic check_output();
    if (out_valid !== valid_pipe[STAGES-1]) begin
      $error("cmul%0d %0dx%0d: out_valid %b, expected %b", STAGES, A_WIDTH, B_WIDTH, out_valid,
             valid_pipe[STAGES-1]);
      errors++;
    end
    if (out_valid === 1'b1) begin
      if (expected_re.size() == 0) begin
        $error("cmul%0d %0dx%0d: output with no input", STAGES, A_WIDTH, B_WIDTH);
        errors++;
      end else begin
        if (longint'(out_re) != expected_re[0] || longint'(out_im) != expected_im[0]) begin
          $error("cmul%0d %0dx%0d: (%0d, %0d), expected (%0d, %0d)", STAGES, A_WIDTH, B_WIDTH,
                 out_re, out_im, expected_re[0], expected_im[0]);
          errors++;
        end
        void'(expected_re.pop_front());
        void'(expected_im.pop_front());
        results++;
      end
    end
  endtask

  initial begin
    int sent;
    done = 1'b0;
    errors = 0;
    results = 0;
    sent = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_conj = 1'b0;
    a_re = '0;
    a_im = '0;
    b_re = '0;
    b_im = '0;
    valid_pipe = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    while (sent < VECTORS || expected_re.size() > 0) begin
      check_output();

      // Send a vector in three cycles of four
      in_valid = (sent < VECTORS) && ($urandom_range(3) != 0);
      in_conj = $urandom_range(1) == 1;
      a_re = A_WIDTH'(draw(A_WIDTH));
      a_im = A_WIDTH'(draw(A_WIDTH));
      b_re = B_WIDTH'(draw(B_WIDTH));
      b_im = B_WIDTH'(draw(B_WIDTH));
      if (in_valid) begin
        push_expected();
        sent++;
      end
      @(negedge clk);
      valid_pipe = {valid_pipe[STAGES-2:0], in_valid};
    end

    $display("cmul%0d %0dx%0d: %0d results, %0d errors", STAGES, A_WIDTH, B_WIDTH, results, errors);
    if (results != VECTORS) begin
      $error("cmul%0d %0dx%0d: %0d results of %0d", STAGES, A_WIDTH, B_WIDTH, results, VECTORS);
      errors++;
    end
    in_valid = 1'b0;
    done = 1'b1;
  end

endmodule

module tb_esm_cmul;

  localparam CASES = 4;

  logic clk = 1'b0;
  logic [CASES-1:0] done;
  int errors[CASES];
  int cycles = 0;

  always #1 clk = !clk;

  tb_esm_cmul_case #(
      .A_WIDTH(16),
      .B_WIDTH(16),
      .STAGES (2)
  ) u_cmul2_16x16 (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );

  tb_esm_cmul_case #(
      .A_WIDTH(18),
      .B_WIDTH(11),
      .STAGES (2)
  ) u_cmul2_18x11 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );

  tb_esm_cmul_case #(
      .A_WIDTH(16),
      .B_WIDTH(16),
      .STAGES (3)
  ) u_cmul3_16x16 (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );

  tb_esm_cmul_case #(
      .A_WIDTH(24),
      .B_WIDTH(20),
      .STAGES (3)
  ) u_cmul3_24x20 (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );

  // Stop a hung run
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 100000) $fatal(1, "tb_esm_cmul: watchdog expired");
  end

  initial begin
    wait (&done);
    if (errors.sum() != 0) $fatal(1, "tb_esm_cmul: FAIL with %0d errors", errors.sum());
    $display("tb_esm_cmul: PASS");
    $finish;
  end

endmodule
