// Calibration accumulator and slice readback testbench

module tb_esm_calacc;

  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_desc.vh"
  `include "esm_option.vh"
  `include "esm_timing.vh"

  localparam integer RE_RECORD_W = 336;
  localparam integer REQ_RECORD_W = 96;
  localparam integer MAX_RES = 32768;
  localparam integer MAX_REQS = 256;
  localparam integer HRAM_W = RB_DATA_W + EXP_W;
  localparam integer ENTRY_W = 5;
  localparam integer WATCHDOG = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_dp_clear = 1'b0;
  logic [DESC_W-1:0] reg_desc0 = '0;
  logic [DESC_W-1:0] reg_desc1 = '0;
  logic dmp_pilot_valid = 1'b0;
  logic [ANT_PER_SLICE*CPLX_W-1:0] dmp_pilot_y = '0;
  logic [ANT_PER_SLICE*FFT_EXP_W-1:0] dmp_pilot_exp = '0;
  logic dmp_pilot_ok = 1'b0;
  logic [TAG_W-1:0] dmp_pilot_tag = '0;
  logic [RECTL_W-1:0] dmp_pilot_ctl = '0;
  logic cal_run_active = 1'b0;
  logic [CAL_STEP_W-1:0] cal_run_step = '0;
  logic cal_run_buf = 1'b0;
  logic rb_req_valid = 1'b0;
  logic [RB_KIND_W-1:0] rb_req_kind = RB_KIND_H;
  logic rb_req_bank = 1'b0;
  logic [PRB_W-1:0] rb_req_prb = '0;
  logic [RB_WORDS_W-1:0] rb_req_words = '0;
  logic rbs_hrd_valid;
  logic rbs_hrd_bank;
  logic [PRB_W-1:0] rbs_hrd_prb;
  logic [2:0] rbs_hrd_word;
  logic che_rbrd_grant;
  logic che_rbrd_valid;
  logic [RB_DATA_W-1:0] che_rbrd_word;
  logic [EXP_W-1:0] che_rbrd_exp;
  logic rbs_crd_valid;
  logic rbs_crd_buf;
  logic [ENTRY_W-1:0] rbs_crd_entry;
  logic cac_rd_grant;
  logic cac_rd_valid;
  logic [RB_DATA_W-1:0] cac_rd_data;
  logic [EXP_W-1:0] cac_rd_exp;
  logic cac_rd_ok;
  logic rb_valid;
  logic [RB_DATA_W-1:0] rb_data;
  logic [EXP_W-1:0] rb_exp;
  logic rb_ok;
  logic rb_pop = 1'b0;

  always #1 clk = ~clk;

  esm_calacc u_calacc (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .reg_desc0(reg_desc0),
      .reg_desc1(reg_desc1),
      .dmp_pilot_valid(dmp_pilot_valid),
      .dmp_pilot_y(dmp_pilot_y),
      .dmp_pilot_exp(dmp_pilot_exp),
      .dmp_pilot_ok(dmp_pilot_ok),
      .dmp_pilot_tag(dmp_pilot_tag),
      .dmp_pilot_ctl(dmp_pilot_ctl),
      .cal_run_active(cal_run_active),
      .cal_run_step(cal_run_step),
      .cal_run_buf(cal_run_buf),
      .rbs_crd_valid(rbs_crd_valid),
      .rbs_crd_buf(rbs_crd_buf),
      .rbs_crd_entry(rbs_crd_entry),
      .cac_rd_grant(cac_rd_grant),
      .cac_rd_valid(cac_rd_valid),
      .cac_rd_data(cac_rd_data),
      .cac_rd_exp(cac_rd_exp),
      .cac_rd_ok(cac_rd_ok)
  );

  esm_rbslice #(
      .HAS_CAL(1)
  ) u_rbslice (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .rb_req_valid(rb_req_valid),
      .rb_req_kind(rb_req_kind),
      .rb_req_bank(rb_req_bank),
      .rb_req_prb(rb_req_prb),
      .rb_req_words(rb_req_words),
      .rbs_hrd_valid(rbs_hrd_valid),
      .rbs_hrd_bank(rbs_hrd_bank),
      .rbs_hrd_prb(rbs_hrd_prb),
      .rbs_hrd_word(rbs_hrd_word),
      .che_rbrd_grant(che_rbrd_grant),
      .che_rbrd_valid(che_rbrd_valid),
      .che_rbrd_word(che_rbrd_word),
      .che_rbrd_exp(che_rbrd_exp),
      .rbs_crd_valid(rbs_crd_valid),
      .rbs_crd_buf(rbs_crd_buf),
      .rbs_crd_entry(rbs_crd_entry),
      .cac_rd_grant(cac_rd_grant),
      .cac_rd_valid(cac_rd_valid),
      .cac_rd_data(cac_rd_data),
      .cac_rd_exp(cac_rd_exp),
      .cac_rd_ok(cac_rd_ok),
      .rb_valid(rb_valid),
      .rb_data(rb_data),
      .rb_exp(rb_exp),
      .rb_ok(rb_ok),
      .rb_pop(rb_pop)
  );

  logic [RE_RECORD_W-1:0] re_records[MAX_RES];
  logic [REQ_RECORD_W-1:0] req_records[MAX_REQS];
  logic [HRAM_W-1:0] hram[0:8191];
  logic [31:0] count_mem[5];
  int unsigned clear_start = 0;
  int unsigned clear_cycles = 0;
  bit clear_done = 1'b0;
  int unsigned cycle_count = 0;
  int errors = 0;
  int out_file;
  string stim_dir;
  bit res_done = 1'b0;
  bit reqs_done = 1'b0;
  int pops = 0;
  int h_reads = 0;
  int h_deferred = 0;
  int fifo_full_cycles = 0;

  // Words of each issued request still to be popped, oldest first
  int pending_words[$];
  int pending_kind[$];
  int unsigned pending_latest[$];

  always @(posedge clk) if (rst_n) cycle_count <= cycle_count + 1;

  task automatic fail(input string text);
    errors++;
    $error("tb_esm_calacc: %s", text);
  endtask

  // Behavioural H RAM port: a queue of two commands, read in the cycles that are not busy,
  // words two cycles after the read, and a datapath reset drops what is in flight
  logic h_busy;
  logic [1:0] h_count_q;
  logic [12:0] h_addr0_q;
  logic [12:0] h_addr1_q;
  logic h_read_r1;
  logic [12:0] h_key_r1;
  logic [1:0] h_slot;

  assign che_rbrd_grant = h_count_q != 2'd0 && !h_busy;
  assign h_slot = h_count_q - {1'b0, che_rbrd_grant};

  always @(negedge clk) h_busy <= ($urandom_range(99) < 50);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_count_q <= 2'd0;
      h_read_r1 <= 1'b0;
      che_rbrd_valid <= 1'b0;
    end else if (reg_dp_clear) begin
      h_count_q <= 2'd0;
      h_read_r1 <= 1'b0;
      che_rbrd_valid <= 1'b0;
    end else begin
      if (rbs_hrd_valid && h_slot == 2'd2) fail("command into a full H RAM port queue");
      h_count_q <= h_slot + {1'b0, rbs_hrd_valid};
      h_read_r1 <= che_rbrd_grant;
      che_rbrd_valid <= h_read_r1;
    end
  end

  always @(posedge clk) begin
    if (che_rbrd_grant) h_addr0_q <= h_addr1_q;
    if (rbs_hrd_valid && h_slot == 2'd0) h_addr0_q <= {rbs_hrd_bank, rbs_hrd_prb, rbs_hrd_word};
    if (rbs_hrd_valid && h_slot == 2'd1) h_addr1_q <= {rbs_hrd_bank, rbs_hrd_prb, rbs_hrd_word};
    h_key_r1 <= h_addr0_q;
    {che_rbrd_exp, che_rbrd_word} <= h_read_r1 ? hram[h_key_r1] : {HRAM_W{1'bx}};
    if (rst_n && che_rbrd_grant) h_reads++;
    if (rst_n && h_count_q != 2'd0 && h_busy) h_deferred++;
  end

  // Drive every RE in its cycle with the run position and both banks' subband fields
  task automatic drive_res(input int total);
    int index;
    logic [RE_RECORD_W-1:0] rec;
    index = 0;
    while (index < total) begin
      @(negedge clk);
      rec = re_records[index];
      if (rec[31:0] == cycle_count) begin
        dmp_pilot_valid = 1'b1;
        dmp_pilot_tag = rec[63:32];
        dmp_pilot_y = rec[191:64];
        dmp_pilot_exp = rec[207:192];
        dmp_pilot_ok = rec[208];
        dmp_pilot_ctl = rec[303:209];
        cal_run_active = rec[304];
        cal_run_step = rec[306:305];
        cal_run_buf = rec[307];
        reg_desc0[DESC_CAL_SUBBAND_LSB+:DESC_SUBBAND_W] = rec[311:308];
        reg_desc0[DESC_CAL_SB_PRBS_LSB+:DESC_SB_PRBS_W] = rec[320:312];
        reg_desc1[DESC_CAL_SUBBAND_LSB+:DESC_SUBBAND_W] = rec[324:321];
        reg_desc1[DESC_CAL_SB_PRBS_LSB+:DESC_SB_PRBS_W] = rec[333:325];
        index++;
        if (index % 2000 == 0) $display("tb_esm_calacc: %0d of %0d REs driven", index, total);
      end else begin
        dmp_pilot_valid = 1'b0;
      end
    end
    @(negedge clk);
    dmp_pilot_valid = 1'b0;
    res_done = 1'b1;
  endtask

  // Check that the readback and the accumulator are back in their reset state
  task automatic check_reset_state();
    if (rb_valid || u_rbslice.count_q != 5'd0 || u_rbslice.credit_q != 5'd16 ||
        u_rbslice.hq_count_q != 2'd0 || u_rbslice.cal_left_q != 6'd0 || u_rbslice.req_valid_q ||
        u_rbslice.h_open_q != 3'd0 || u_rbslice.cal_open_q != 3'd0 ||
        u_rbslice.h_port_q != 2'd2 || u_rbslice.cal_port_q != 2'd2 || u_calacc.rb_count_q != 2'd0 ||
        u_calacc.ok_q != 2'b00 || u_calacc.take_s1 || u_calacc.acc_valid_q != 5'd0 || cac_rd_valid || che_rbrd_valid)
      fail("the readback or the accumulator is not in its reset state after the datapath reset");
  endtask

  // Issue each request from its cycle on, as the readback multiplexer would, and
  // apply the datapath reset in its cycle
  task automatic issue_requests(input int total);
    int index;
    int h_words;
    int cal_words;
    int clear_left;
    logic [REQ_RECORD_W-1:0] rec;
    index = 0;
    clear_left = 0;
    while (index < total || (clear_cycles != 0 && !clear_done)) begin
      @(negedge clk);
      rb_req_valid = 1'b0;
      if (clear_cycles != 0 && cycle_count == clear_start) begin
        $display("tb_esm_calacc: datapath reset in cycle %0d with %0d words in the FIFO and %0d requests open",
                 cycle_count, u_rbslice.count_q, pending_words.size());
        $fdisplay(out_file, "CLR %0d", cycle_count);
        reg_dp_clear = 1'b1;
        clear_left = clear_cycles + 1;
        pending_words.delete();
        pending_kind.delete();
        pending_latest.delete();
      end
      if (reg_dp_clear) begin
        clear_left--;
        if (clear_left == 0) begin
          reg_dp_clear = 1'b0;
          @(negedge clk);
          check_reset_state();
          clear_done = 1'b1;
        end
        continue;
      end
      if (index >= total) continue;
      rec = req_records[index];
      h_words = 0;
      cal_words = 0;
      foreach (pending_words[item]) begin
        if (pending_kind[item] == int'(RB_KIND_H)) h_words += pending_words[item];
        else cal_words += pending_words[item];
      end
      if (cycle_count >= rec[31:0] && (rec[64] == RB_KIND_H ? cal_words == 0 && h_words <= 8 :
                                       cal_words == 0 && h_words == 0)) begin
        rb_req_valid = 1'b1;
        rb_req_kind = rec[64];
        rb_req_bank = rec[65];
        rb_req_prb = rec[74:66];
        rb_req_words = rec[80:75];
        if (rec[63:32] != 0 && cycle_count > rec[63:32])
          fail($sformatf("buffer request issued in cycle %0d, after its deadline %0d", cycle_count,
                         rec[63:32]));
        pending_words.push_back(rec[64] == RB_KIND_H ? RB_H_WORDS : int'(rec[80:75]));
        pending_kind.push_back(int'(rec[64]));
        pending_latest.push_back(rec[63:32]);
        $fdisplay(out_file, "REQ %0d %0d %0d %0d %0d", cycle_count, rec[64], rec[65], rec[74:66],
                  rec[80:75]);
        index++;
      end
    end
    @(negedge clk);
    rb_req_valid = 1'b0;
    reqs_done = 1'b1;
  endtask

  // Pop the FIFO head with a rate that changes every 700 cycles
  always @(negedge clk) begin
    case ((cycle_count / 700) % 3)
      0: rb_pop <= rb_valid;
      1: rb_pop <= rb_valid && ($urandom_range(99) < 50);
      default: rb_pop <= rb_valid && ($urandom_range(99) < 15);
    endcase
  end

  always @(posedge clk) begin
    if (rst_n && rb_valid && u_rbslice.count_q == 5'd16) fifo_full_cycles++;
    if (rst_n && rb_pop && !reg_dp_clear) begin
      if (!rb_valid) fail("pop without a valid head");
      $fdisplay(out_file, "POP %0d %h %0d %0d", cycle_count, rb_data, rb_exp, rb_ok);
      pops++;
      if (pending_words.size() == 0) begin
        fail($sformatf("word popped in cycle %0d without a request", cycle_count));
      end else begin
        pending_words[0]--;
        if (pending_words[0] == 0) begin
          if (pending_latest[0] != 0 && cycle_count >= pending_latest[0])
            fail($sformatf("buffer words left the FIFO in cycle %0d, after the buffer was rewritten in %0d",
                           cycle_count, pending_latest[0]));
          void'(pending_words.pop_front());
          void'(pending_kind.pop_front());
          void'(pending_latest.pop_front());
        end
      end
    end
  end

  initial begin
    int unsigned res_total;
    int unsigned req_total;
    int unsigned last_cycle;
    if (!$value$plusargs("STIM=%s", stim_dir)) stim_dir = "build/test/calacc";
    $readmemh({stim_dir, "/calacc_re.hex"}, re_records);
    $readmemh({stim_dir, "/calacc_req.hex"}, req_records);
    $readmemh({stim_dir, "/calacc_h.hex"}, hram);
    $readmemh({stim_dir, "/calacc_count.hex"}, count_mem);
    res_total = count_mem[0];
    req_total = count_mem[1];
    last_cycle = count_mem[2];
    clear_start = count_mem[3];
    clear_cycles = count_mem[4];
    out_file = $fopen({stim_dir, "/calacc_out.txt"}, "w");
    $display("tb_esm_calacc: %0d REs and %0d requests from %s", res_total, req_total, stim_dir);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    fork
      drive_res(res_total);
      issue_requests(req_total);
    join
    $display("tb_esm_calacc: every RE driven and every request issued in cycle %0d", cycle_count);
    while (pending_words.size() != 0 && cycle_count < last_cycle + WATCHDOG) @(negedge clk);
    repeat (20) @(negedge clk);
    if (pending_words.size() != 0) fail($sformatf("%0d requests not answered", pending_words.size()));
    if (rb_valid) fail("the FIFO holds words that no request asked for");
    if (clear_cycles != 0 && !clear_done) fail("the datapath reset was not applied");
    $fclose(out_file);
    $display("tb_esm_calacc: %0d words popped, %0d H reads with %0d cycles deferred, FIFO full in %0d cycles",
             pops, h_reads, h_deferred, fifo_full_cycles);
    if (errors == 0 && pops > 0) $display("tb_esm_calacc: PASS");
    else $fatal(1, "tb_esm_calacc: FAIL with %0d errors", errors);
    $finish;
  end

  // Stop a hung run
  initial begin
    #(2 * 200000);
    $fatal(1, "tb_esm_calacc: FAIL, watchdog expired");
  end

endmodule
