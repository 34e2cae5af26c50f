// RE demapper testbench

module tb_esm_demap;

  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_timing.vh"

  localparam int MAX_ERRORS = 20;
  localparam int STORE_W = ANT_PER_SLICE * 2 * FFT_STORE_W;

  typedef struct {
    int cycle;
    byte path;
    bit ok;
    logic [127:0] y;
    logic [15:0] exp;
    logic [TAG_W-1:0] tag;
    logic [RECTL_W-1:0] ctl;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_dp_clear = 1'b0;
  logic sch_re_valid = 1'b0;
  logic [TAG_W-1:0] sch_re_tag = '0;
  logic [RECTL_W-1:0] sch_re_ctl = '0;
  logic dmp_rd_en;
  logic [BIN_W-1:0] dmp_rd_bin;
  logic [STORE_W-1:0] fft_rd_data;
  logic [4*FFT_EXP_W-1:0] fft_rd_exp = '0;
  logic [SYM_W-1:0] fft_rd_sym = '0;
  logic [SLOT_W-1:0] fft_rd_slot = '0;
  logic fft_rd_ok = 1'b0;
  logic dmp_pilot_valid;
  logic [4*CPLX_W-1:0] dmp_pilot_y;
  logic [4*FFT_EXP_W-1:0] dmp_pilot_exp;
  logic dmp_pilot_ok;
  logic [TAG_W-1:0] dmp_pilot_tag;
  logic [RECTL_W-1:0] dmp_pilot_ctl;
  logic dmp_data_valid;
  logic [4*CPLX_W-1:0] dmp_data_y;
  logic [4*FFT_EXP_W-1:0] dmp_data_exp;
  logic dmp_data_ok;
  logic [TAG_W-1:0] dmp_data_tag;
  logic [RECTL_W-1:0] dmp_data_ctl;

  esm_demap u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .sch_re_valid(sch_re_valid),
      .sch_re_tag(sch_re_tag),
      .sch_re_ctl(sch_re_ctl),
      .dmp_rd_en(dmp_rd_en),
      .dmp_rd_bin(dmp_rd_bin),
      .fft_rd_data(fft_rd_data),
      .fft_rd_exp(fft_rd_exp),
      .fft_rd_sym(fft_rd_sym),
      .fft_rd_slot(fft_rd_slot),
      .fft_rd_ok(fft_rd_ok),
      .dmp_pilot_valid(dmp_pilot_valid),
      .dmp_pilot_y(dmp_pilot_y),
      .dmp_pilot_exp(dmp_pilot_exp),
      .dmp_pilot_ok(dmp_pilot_ok),
      .dmp_pilot_tag(dmp_pilot_tag),
      .dmp_pilot_ctl(dmp_pilot_ctl),
      .dmp_data_valid(dmp_data_valid),
      .dmp_data_y(dmp_data_y),
      .dmp_data_exp(dmp_data_exp),
      .dmp_data_ok(dmp_data_ok),
      .dmp_data_tag(dmp_data_tag),
      .dmp_data_ctl(dmp_data_ctl)
  );

  always #1 clk = ~clk;

  // Reorder RAM model, data FFT_RD_LAT cycles after the request
  logic [STORE_W-1:0] reorder[1 << BIN_W];
  logic [STORE_W-1:0] read_s1;

  always @(posedge clk) begin
    read_s1 <= dmp_rd_en ? reorder[dmp_rd_bin] : {6{$urandom()}};
    fft_rd_data <= read_s1;
  end

  expect_t pending[$];
  int cycle = 0;
  int errors = 0;
  int checked = 0;
  int pilots = 0;
  int datas = 0;
  int oks = 0;
  int expect_fd;
  string vectors;

  task automatic fail(string text);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR: %s", text);
  endtask

  // Compare the outputs of this cycle with the RE due now
  task automatic check_cycle();
    bit due = pending.size() > 0 && pending[0].cycle == cycle;
    expect_t item;
    logic valid;
    logic ok;
    logic [127:0] y;
    logic [15:0] exp;
    logic [TAG_W-1:0] tag;
    logic [RECTL_W-1:0] ctl;
    if (pending.size() > 0 && pending[0].cycle < cycle) $fatal(1, "scoreboard out of order");
    if (!due) begin
      if (dmp_pilot_valid || dmp_data_valid)
        fail($sformatf("cycle %0d: output valid with no RE due", cycle));
      return;
    end
    item = pending.pop_front();
    checked++;
    if (item.path == "n") begin
      if (dmp_pilot_valid || dmp_data_valid)
        fail($sformatf("cycle %0d: RE of tag %h has no path but was output", cycle, item.tag));
      return;
    end
    if (item.path == "p") begin
      valid = dmp_pilot_valid && !dmp_data_valid;
      {ok, y, exp, tag, ctl} = {dmp_pilot_ok, dmp_pilot_y, dmp_pilot_exp, dmp_pilot_tag,
                                dmp_pilot_ctl};
      pilots++;
    end else begin
      valid = dmp_data_valid && !dmp_pilot_valid;
      {ok, y, exp, tag, ctl} = {dmp_data_ok, dmp_data_y, dmp_data_exp, dmp_data_tag, dmp_data_ctl};
      datas++;
    end
    oks += ok;
    if (valid !== 1'b1)
      fail($sformatf("cycle %0d: tag %h expected on path %c", cycle, item.tag, item.path));
    else if (ok !== item.ok || y !== item.y || exp !== item.exp || tag !== item.tag ||
             ctl !== item.ctl)
      fail($sformatf(
          "cycle %0d: ok %b y %h exp %h tag %h, expected ok %b y %h exp %h tag %h%s",
          cycle,
          ok,
          y,
          exp,
          tag,
          item.ok,
          item.y,
          item.exp,
          item.tag,
          (ctl !== item.ctl) ? " (control differs)" : ""
      ));
  endtask

  // Advance one cycle, checking outputs
  task automatic step();
    @(negedge clk);
    cycle++;
    check_cycle();
  endtask

  task automatic idle(int cycles);
    sch_re_valid = 1'b0;
    repeat (cycles) step();
  endtask

  // Issue one RE and queue its expected output
  task automatic issue(int gap, logic [TAG_W-1:0] tag, logic [RECTL_W-1:0] ctl);
    expect_t item;
    string path;
    int code;
    code = $fscanf(expect_fd, "%s %d %h %h %h %h\n", path, item.ok, item.y, item.exp, item.tag,
                   item.ctl);
    if (code != 6) $fatal(1, "expected values end early");
    if (item.tag !== tag || item.ctl !== ctl) $fatal(1, "expected values out of step with the ops");
    item.path  = path[0];
    item.cycle = cycle + LAT_DMP;
    pending.push_back(item);
    sch_re_valid = 1'b1;
    sch_re_tag = tag;
    sch_re_ctl = ctl;
    step();
    sch_re_valid = 1'b0;
    sch_re_tag = {$urandom()};
    sch_re_ctl = RECTL_W'({$urandom(), $urandom(), $urandom()});
    repeat (gap - 1) step();
  endtask

  initial begin
    int fd;
    int code;
    int count;
    string op;
    string name;
    int gap;
    int sym;
    int slot;
    int ok;
    logic [15:0] exps;
    logic [TAG_W-1:0] tag;
    logic [RECTL_W-1:0] ctl;

    count = 0;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/test/demap";
    fd = $fopen({vectors, "/demap_ops.txt"}, "r");
    expect_fd = $fopen({vectors, "/demap_expect.txt"}, "r");
    if (fd == 0 || expect_fd == 0) $fatal(1, "cannot open the vectors in %s", vectors);

    // Reset, then run the operations
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    idle(4);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", op);
      if (code != 1) break;
      case (op)
        "L": begin
          code = $fscanf(fd, "%s %h %h %d %h\n", name, sym, slot, ok, exps);
          idle(LAT_DMP + 4);
          $readmemh({vectors, "/", name}, reorder);
          fft_rd_sym = sym[SYM_W-1:0];
          fft_rd_slot = slot[SLOT_W-1:0];
          fft_rd_ok = ok[0];
          fft_rd_exp = exps;
          $display("tb_esm_demap: cycle %0d, loaded %s, %0d REs checked, %0d errors", cycle, name,
                   checked, errors);
          idle(2);
        end
        "O": begin
          code = $fscanf(fd, "%d\n", ok);
          idle(LAT_DMP + 4);
          fft_rd_ok = ok[0];
          idle(2);
        end
        "W": begin
          code = $fscanf(fd, "%d\n", gap);
          idle(gap);
        end
        "I": begin
          code = $fscanf(fd, "%d %h %h\n", gap, tag, ctl);
          issue(gap, tag, ctl);
          count++;
        end
        default: $fatal(1, "unknown operation %s", op);
      endcase
    end
    idle(LAT_DMP + 4);

    // Datapath clear empties the pipeline
    issue_clear();

    if (pending.size() != 0) fail($sformatf("%0d REs never checked", pending.size()));
    $display("tb_esm_demap: %0d REs issued, %0d checked, %0d pilot path, %0d data path, %0d ok",
             count, checked, pilots, datas, oks);
    if (errors == 0) $display("tb_esm_demap: PASS");
    else $error("tb_esm_demap: FAIL with %0d errors", errors);
    $finish;
  end

  // Issue REs into a datapath clear, none may come out
  task automatic issue_clear();
    sch_re_valid = 1'b1;
    sch_re_tag = {$urandom()} & ~(32'h7 << TAG_KIND_LSB);
    step();
    sch_re_valid = 1'b0;
    step();
    reg_dp_clear = 1'b1;
    repeat (16) begin
      step();
      if (dmp_pilot_valid || dmp_data_valid) fail("output valid during the datapath clear");
    end
    reg_dp_clear = 1'b0;
    repeat (LAT_DMP + 2) begin
      step();
      if (dmp_pilot_valid || dmp_data_valid) fail("output valid after the datapath clear");
    end

    // Region status is cleared, so a backlog read is not ok
    begin
      expect_t item;
      item.path = "d";
      item.ok = 1'b0;
      item.y = '0;
      item.exp = '0;
      item.tag = (32'd1 << TAG_SYM_LSB) | (32'd200 << TAG_SLOT_LSB) | ({29'd0, KIND_BACKLOG} << TAG_KIND_LSB);
      item.ctl = (95'd1 << RECTL_REGION_LSB) | 95'd3;
      item.cycle = cycle + LAT_DMP;
      pending.push_back(item);
      sch_re_valid = 1'b1;
      sch_re_tag = item.tag;
      sch_re_ctl = item.ctl;
      step();
      sch_re_valid = 1'b0;
      idle(LAT_DMP + 2);
    end
  endtask

  // Cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "tb_esm_demap: watchdog expired");
  end

endmodule
