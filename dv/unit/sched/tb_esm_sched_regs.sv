// Scheduler and register file bank swap testbench

`timescale 1ns / 1ps

module tb_esm_sched_regs;

  `include "esm_params.vh"
  `include "esm_desc.vh"
  `include "esm_tag.vh"
  `include "esm_regmap.vh"

  localparam longint WATCHDOG = 400000;
  localparam int MAX_WRITES = 8192;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Host port
  logic [REG_ADDR_W-1:0] awaddr = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = 4'hF;
  logic wvalid = 1'b0;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [REG_ADDR_W-1:0] araddr = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready = 1'b0;

  // Between the two units
  logic slot_strobe = 1'b0;
  logic [SLOT_W-1:0] slot_number = '0;
  wire sch_slot_ready;

  // Both units form the accept of a strobe, and the two views must agree
  wire sch_slot_accept = u_sched.slot_accept;
  wire reg_slot_accept = u_regs.slot_accept;

  a_accept_views_agree :
  assert property (@(posedge clk) disable iff (!rst_n) sch_slot_accept == reg_slot_accept)
  else $error("scheduler accept %0b, register file accept %0b", sch_slot_accept, reg_slot_accept);
  wire [DESC_W-1:0] reg_desc0;
  wire [DESC_W-1:0] reg_desc1;
  wire reg_active_bank;
  wire reg_swap;
  wire sch_bank_release;
  wire sch_release_bank;
  wire sch_prb_rd_en;
  wire sch_prb_rd_bank;
  wire [PRB_W-1:0] sch_prb_rd_addr;
  wire [31:0] reg_prb_rd_data;
  wire sch_pilot_rd_en;
  wire sch_pilot_rd_bank;
  wire [DESC_PAGE_W-1:0] sch_pilot_rd_page;
  wire [RE_W-1:0] sch_pilot_rd_addr;
  wire [PILOT_W-1:0] reg_pilot_rd_data;
  wire reg_intake_stop;
  wire reg_dp_clear;
  wire evt_strobe_err;
  wire evt_backlog_discard;

  // Scheduler outputs that this test only watches
  wire sch_sym_valid;
  wire [SYM_W-1:0] sch_sym_num;
  wire [SLOT_W-1:0] sch_sym_slot;
  wire [CP_W-1:0] sch_sym_cp;
  wire [FFT_SIZE_W-1:0] sch_sym_size;
  wire [CADENCE_W-1:0] sch_sym_cadence;
  wire sch_sym_dbank;
  wire [SYMT_W-1:0] sch_sym_type;
  wire sch_re_valid;
  wire [TAG_W-1:0] sch_re_tag;
  wire [RECTL_W-1:0] sch_re_ctl;
  wire sch_pf_valid;
  wire [TAG_W-1:0] sch_pf_tag;
  wire sch_cmb_valid;
  wire [TAG_W-1:0] sch_cmb_tag;
  wire [4:0] sch_cmb_part;
  wire [NUM_LAYERS-1:0] sch_cmb_mask;
  wire reg_flush_req;
  wire reg_cal_enable;
  wire reg_exp_enable;
  wire [31:0] reg_exp_base;
  wire [REG_EXPORT_REGIONS_W-1:0] reg_exp_regions;
  wire irq;

  esm_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(awaddr),
      .s_axil_awprot(3'd0),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(wstrb),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_bresp(bresp),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_araddr(araddr),
      .s_axil_arprot(3'd0),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
      .slot_strobe(slot_strobe),
      .sch_slot_ready(sch_slot_ready),
      .reg_desc0(reg_desc0),
      .reg_desc1(reg_desc1),
      .reg_active_bank(reg_active_bank),
      .reg_swap(reg_swap),
      .sch_bank_release(sch_bank_release),
      .sch_release_bank(sch_release_bank),
      .sch_prb_rd_en(sch_prb_rd_en),
      .sch_prb_rd_bank(sch_prb_rd_bank),
      .sch_prb_rd_addr(sch_prb_rd_addr),
      .reg_prb_rd_data(reg_prb_rd_data),
      .sch_pilot_rd_en(sch_pilot_rd_en),
      .sch_pilot_rd_bank(sch_pilot_rd_bank),
      .sch_pilot_rd_page(sch_pilot_rd_page),
      .sch_pilot_rd_addr(sch_pilot_rd_addr),
      .reg_pilot_rd_data(reg_pilot_rd_data),
      .evt_misalign('0),
      .evt_sat('0),
      .evt_reset_discard('0),
      .evt_strobe_err(evt_strobe_err),
      .evt_tag_err(1'b0),
      .evt_incomplete(1'b0),
      .evt_floor(1'b0),
      .evt_live_drop(1'b0),
      .evt_no_factor(1'b0),
      .evt_backlog_discard(evt_backlog_discard),
      .evt_out_sat(1'b0),
      .evt_sinr_drop(1'b0),
      .evt_export_abort(1'b0),
      .evt_export_err(1'b0),
      .evt_cal_done(1'b0),
      .reg_intake_stop(reg_intake_stop),
      .reg_flush_req(reg_flush_req),
      .det_quiet(1'b1),
      .sinr_quiet(1'b1),
      .exp_quiet(1'b1),
      .reg_dp_clear(reg_dp_clear),
      .reg_dp_clear_slice(),
      .reg_dp_clear_core(),
      .reg_dp_clear_option(),
      .reg_cal_enable(reg_cal_enable),
      .reg_exp_enable(reg_exp_enable),
      .reg_exp_base(reg_exp_base),
      .reg_exp_regions(reg_exp_regions),
      .irq(irq)
  );

  esm_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .slot_strobe(slot_strobe),
      .slot_number(slot_number),
      .reg_desc0(reg_desc0),
      .reg_desc1(reg_desc1),
      .reg_active_bank(reg_active_bank),
      .reg_swap(reg_swap),
      .slice_dbank_busy(2'b00),
      .ldl_dbank_busy(2'b00),
      .cal_dbank_busy(2'b00),
      .sch_bank_release(sch_bank_release),
      .sch_release_bank(sch_release_bank),
      .sch_prb_rd_en(sch_prb_rd_en),
      .sch_prb_rd_bank(sch_prb_rd_bank),
      .sch_prb_rd_addr(sch_prb_rd_addr),
      .reg_prb_rd_data(reg_prb_rd_data),
      .sch_pilot_rd_en(sch_pilot_rd_en),
      .sch_pilot_rd_bank(sch_pilot_rd_bank),
      .sch_pilot_rd_page(sch_pilot_rd_page),
      .sch_pilot_rd_addr(sch_pilot_rd_addr),
      .reg_pilot_rd_data(reg_pilot_rd_data),
      .sch_sym_valid(sch_sym_valid),
      .sch_sym_num(sch_sym_num),
      .sch_sym_slot(sch_sym_slot),
      .sch_sym_cp(sch_sym_cp),
      .sch_sym_size(sch_sym_size),
      .sch_sym_cadence(sch_sym_cadence),
      .sch_sym_dbank(sch_sym_dbank),
      .sch_sym_type(sch_sym_type),
      .sch_re_valid(sch_re_valid),
      .sch_re_tag(sch_re_tag),
      .sch_re_ctl(sch_re_ctl),
      .sch_pf_valid(sch_pf_valid),
      .sch_pf_tag(sch_pf_tag),
      .sch_cmb_valid(sch_cmb_valid),
      .sch_cmb_tag(sch_cmb_tag),
      .sch_cmb_part(sch_cmb_part),
      .sch_cmb_mask(sch_cmb_mask),
      .ldl_ready_bank(1'b0),
      .ldl_ready_count('0),
      .det_bl_credit(1'b0),
      .reg_intake_stop(reg_intake_stop),
      .evt_strobe_err(evt_strobe_err),
      .sch_slot_ready(sch_slot_ready),
      .evt_backlog_discard(evt_backlog_discard)
  );

  longint cycle = 0;
  int errors = 0;
  int windows = 0;
  int accepts = 0;
  int strobe_errors = 0;
  longint strobe_cycle = 0;
  logic [REG_ADDR_W-1:0] list_addr[MAX_WRITES];
  logic [31:0] list_data[MAX_WRITES];

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    errors++;
    $error("tb_esm_sched_regs: cycle %0d: %s", cycle, text);
  endtask

  // Host writes and reads
  task automatic axil_write(logic [REG_ADDR_W-1:0] addr, logic [31:0] data,
                            output logic [1:0] resp);
    bit aw_done = 0;
    bit w_done = 0;
    @(negedge clk);
    awaddr  = addr;
    wdata   = data;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    while (!aw_done || !w_done) begin
      @(posedge clk);
      if (awvalid && awready) aw_done = 1;
      if (wvalid && wready) w_done = 1;
      @(negedge clk);
      if (aw_done) awvalid = 1'b0;
      if (w_done) wvalid = 1'b0;
    end
    bready = 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axil_read(logic [REG_ADDR_W-1:0] addr, output logic [31:0] data);
    @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    @(negedge clk);
    rready = 1'b0;
  endtask

  // Program the shadow bank from the register list of a case, the commit last
  task automatic program_shadow(string path);
    int fd;
    int count = 0;
    logic [1:0] resp;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_esm_sched_regs: cannot open %s", path);
    while ($fscanf(fd, "%h %h\n", list_addr[count], list_data[count]) == 2) count++;
    $fclose(fd);
    for (int i = 0; i < count; i++) begin
      axil_write(list_addr[i], list_data[i], resp);
      if (resp != REG_RESP_OKAY)
        fail($sformatf("write %0d to %05h answered %0d", i, list_addr[i], resp));
    end
    $display("tb_esm_sched_regs: %0d register writes from %s, commit answered %0d", count, path,
             resp);
  endtask

  function automatic logic [1:0] shadow_state(logic [31:0] status);
    return status[REG_BANK_SHADOW_STATE_LSB+:REG_BANK_SHADOW_STATE_W];
  endfunction

  task automatic wait_writable();
    logic [31:0] status;
    do begin
      repeat (200) @(negedge clk);
      axil_read(REG_BANK_STATUS, status);
    end while (shadow_state(
        status
    ) != REG_BANK_WRITABLE);
  endtask

  // Pulse the strobe and check whether the scheduler accepts it and the banks swap
  task automatic strobe(int number, bit expect_accept, bit expect_swap);
    logic bank_before;
    logic [31:0] status;
    @(negedge clk);
    strobe_cycle = cycle;
    bank_before  = reg_active_bank;
    slot_strobe  = 1'b1;
    slot_number  = number[SLOT_W-1:0];
    @(posedge clk);
    if (sch_slot_accept !== expect_accept)
      fail($sformatf(
           "strobe of slot %0d: sch_slot_accept %0b, expected %0b",
           number,
           sch_slot_accept,
           expect_accept
           ));
    @(negedge clk);
    slot_strobe = 1'b0;
    if (reg_swap !== expect_swap)
      fail($sformatf("strobe of slot %0d: reg_swap %0b, expected %0b", number, reg_swap, expect_swap
           ));
    if (reg_active_bank !== (bank_before ^ expect_swap))
      fail($sformatf(
           "strobe of slot %0d: active bank %0b, expected %0b",
           number,
           reg_active_bank,
           bank_before ^ expect_swap
           ));
    axil_read(REG_BANK_STATUS, status);
    if (status[REG_BANK_ACTIVE_BIT] !== reg_active_bank)
      fail($sformatf(
           "BANK_STATUS active bank %0b, the scheduler's input %0b",
           status[REG_BANK_ACTIVE_BIT],
           reg_active_bank
           ));
    $display(
        "tb_esm_sched_regs: cycle %0d strobe of slot %0d, accepted %0b, swap %0b, BANK_STATUS %08h",
        cycle, number, expect_accept, expect_swap, status);
  endtask

  // Every window runs on the bank that BANK_STATUS reports active
  always @(posedge clk) begin
    if (rst_n && sch_sym_valid) begin
      windows++;
      if (sch_sym_dbank !== reg_active_bank)
        fail($sformatf(
             "window of symbol %0d slot %0d on bank %0b, active bank %0b",
             sch_sym_num,
             sch_sym_slot,
             sch_sym_dbank,
             reg_active_bank
             ));
    end
    if (rst_n && sch_slot_accept) accepts++;
    if (rst_n && evt_strobe_err) strobe_errors++;
  end

  initial begin
    string dir;
    longint first_strobe;
    longint slot_cycles;
    longint target;
    logic [31:0] status;
    if (!$value$plusargs("DIR=%s", dir))
      $fatal(1, "tb_esm_sched_regs: +DIR=<case folder> is required");
    if (!$value$plusargs("SLOT_CYCLES=%d", slot_cycles))
      $fatal(1, "tb_esm_sched_regs: +SLOT_CYCLES=<cycles per slot> is required");
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // First slot on a committed bank
    program_shadow({dir, "/regs.txt"});
    strobe(20, 1, 1);
    first_strobe = strobe_cycle;

    // Commit the other bank while the slot runs
    wait_writable();
    program_shadow({dir, "/regs.txt"});
    axil_read(REG_BANK_STATUS, status);
    if (shadow_state(status) != REG_BANK_COMMITTED) fail("shadow not committed after the commit");

    // An early strobe must leave the committed shadow alone
    target = first_strobe + slot_cycles / 2;
    while (cycle < target - 1) @(negedge clk);
    strobe(21, 0, 0);
    axil_read(REG_BANK_STATUS, status);
    if (shadow_state(status) != REG_BANK_COMMITTED) fail("early strobe took the committed shadow");

    // The back-to-back strobe, one slot after the first, swaps
    target = first_strobe + slot_cycles;
    while (cycle < target - 1) @(negedge clk);
    strobe(21, 1, 1);
    if (strobe_cycle != target) fail($sformatf("back-to-back strobe in cycle %0d", strobe_cycle));
    repeat (3000) @(negedge clk);

    if (windows < 15) fail($sformatf("only %0d symbol windows", windows));
    if (accepts != 2 || strobe_errors != 1)
      fail($sformatf("%0d accepted and %0d early strobes, expected 2 and 1", accepts, strobe_errors
           ));
    $display("tb_esm_sched_regs: %0d windows, %0d accepted strobes, %0d early strobes", windows,
             accepts, strobe_errors);
    if (errors == 0) $display("tb_esm_sched_regs: PASS");
    else $error("tb_esm_sched_regs: FAIL with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    wait (cycle > WATCHDOG);
    $fatal(1, "tb_esm_sched_regs: watchdog expired");
  end

endmodule
