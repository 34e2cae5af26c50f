// Slot scheduler unit testbench

`timescale 1ns / 1ps

module tb_esm_sched;

  `include "esm_params.vh"
  `include "esm_desc.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"

  localparam int MAX_EVENTS = 4096;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Stimulus
  logic reg_dp_clear = 1'b0;
  logic slot_strobe = 1'b0;
  logic [SLOT_W-1:0] slot_number = '0;
  logic [DESC_W-1:0] reg_desc0 = '0;
  logic [DESC_W-1:0] reg_desc1 = '0;
  logic reg_active_bank = 1'b0;
  logic reg_swap = 1'b0;
  logic [31:0] reg_prb_rd_data = '0;
  logic [PILOT_W-1:0] reg_pilot_rd_data = '0;
  logic ldl_ready_bank = 1'b0;
  logic [PRB_W:0] ldl_ready_count = '0;
  logic det_bl_credit = 1'b0;
  logic reg_intake_stop = 1'b0;
  logic [1:0] slice_dbank_busy = 2'b00;
  logic [1:0] ldl_dbank_busy = 2'b00;
  logic [1:0] cal_dbank_busy = 2'b00;

  // Responses
  wire sch_bank_release;
  wire sch_release_bank;
  wire sch_prb_rd_en;
  wire sch_prb_rd_bank;
  wire [PRB_W-1:0] sch_prb_rd_addr;
  wire sch_pilot_rd_en;
  wire sch_pilot_rd_bank;
  wire [DESC_PAGE_W-1:0] sch_pilot_rd_page;
  wire [RE_W-1:0] sch_pilot_rd_addr;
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
  wire [LINK_PART_W-1:0] sch_cmb_part;
  wire [NUM_LAYERS-1:0] sch_cmb_mask;
  wire evt_strobe_err;
  wire sch_slot_ready;
  // Form the accept from the ports as the register file does
  wire sch_slot_accept = slot_strobe && sch_slot_ready && !reg_intake_stop;
  wire evt_backlog_discard;

  esm_sched dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .slot_strobe(slot_strobe),
      .slot_number(slot_number),
      .reg_desc0(reg_desc0),
      .reg_desc1(reg_desc1),
      .reg_active_bank(reg_active_bank),
      .reg_swap(reg_swap),
      .slice_dbank_busy(slice_dbank_busy),
      .ldl_dbank_busy(ldl_dbank_busy),
      .cal_dbank_busy(cal_dbank_busy),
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
      .ldl_ready_bank(ldl_ready_bank),
      .ldl_ready_count(ldl_ready_count),
      .det_bl_credit(det_bl_credit),
      .reg_intake_stop(reg_intake_stop),
      .evt_strobe_err(evt_strobe_err),
      .sch_slot_ready(sch_slot_ready),
      .evt_backlog_discard(evt_backlog_discard)
  );

  // Scenario
  class scenario_t;
    int n_desc;
    longint desc_cycle[MAX_EVENTS];
    bit desc_bank[MAX_EVENTS];
    logic [DESC_W-1:0] desc_value[MAX_EVENTS];
    int n_prb;
    longint prb_cycle[MAX_EVENTS * 4];
    bit prb_bank[MAX_EVENTS * 4];
    int prb_index[MAX_EVENTS * 4];
    logic [31:0] prb_value[MAX_EVENTS * 4];
    int n_strobe;
    longint strobe_cycle[MAX_EVENTS];
    int strobe_slot[MAX_EVENTS];
    bit strobe_swap[MAX_EVENTS];
    int n_intake;
    longint intake_from[16];
    longint intake_to[16];
    int n_clear;
    longint clear_from[16];
    longint clear_cycles[16];
    int n_hold;
    longint hold_from[64];
    longint hold_to[64];
    int ready_delay[64];
    int ready_period[64];
    int n_busy;
    longint busy_from[64];
    longint busy_to[64];
    int busy_bank[64];
    int busy_unit[64];
    longint end_cycle;

    function void load(string path);
      int fd;
      string kind;
      int code;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      while (!$feof(
          fd
      )) begin
        code = $fscanf(fd, "%s", kind);
        if (code != 1) break;
        case (kind)
          "D": begin
            code = $fscanf(
                fd, "%d %d %h", desc_cycle[n_desc], desc_bank[n_desc], desc_value[n_desc]
            );
            n_desc++;
          end
          "P": begin
            code = $fscanf(
                fd, "%d %d %d %h", prb_cycle[n_prb], prb_bank[n_prb], prb_index[n_prb], prb_value[n_prb]
            );
            n_prb++;
          end
          "S": begin
            code = $fscanf(
                fd, "%d %d %d", strobe_cycle[n_strobe], strobe_slot[n_strobe], strobe_swap[n_strobe]
            );
            n_strobe++;
          end
          "I": begin
            code = $fscanf(fd, "%d %d", intake_from[n_intake], intake_to[n_intake]);
            n_intake++;
          end
          "C": begin
            code = $fscanf(fd, "%d %d", clear_from[n_clear], clear_cycles[n_clear]);
            n_clear++;
          end
          "H": begin
            code = $fscanf(fd, "%d %d", hold_from[n_hold], hold_to[n_hold]);
            n_hold++;
          end
          "R": begin
            int k;
            code = $fscanf(fd, "%d", k);
            code = $fscanf(fd, "%d %d", ready_delay[k], ready_period[k]);
          end
          "B": begin
            code = $fscanf(fd, "%d %d %d %d", busy_from[n_busy], busy_to[n_busy], busy_bank[n_busy],
                           busy_unit[n_busy]);
            n_busy++;
          end
          "E": code = $fscanf(fd, "%d", end_cycle);
          default: $fatal(1, "unparsed scenario line kind %s", kind);
        endcase
      end
      $fclose(fd);
    endfunction
  endclass

  scenario_t sc = new();
  string outdir;
  int log_fd;
  int errors = 0;
  longint cycle = 0;

  // Stand-in tables
  logic [31:0] prb_table[2][MAX_PRB];
  bit retiring_valid = 0;
  bit retiring_bank = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("tb_esm_sched: ERROR at cycle %0d: %s", cycle, msg);
  endtask

  // LDL^H ready stand-in
  int occasion = -1;
  bit occ_bank = 0;
  longint occ_start = 0;
  int gram_done = 0;
  int ready_model;
  always_comb begin
    longint age;
    age = 0;
    ready_model = 0;
    if (occasion >= 0) begin
      age = cycle - occ_start - longint'(sc.ready_delay[occasion]);
      if (age >= 0) ready_model = int'(age / longint'(sc.ready_period[occasion])) + 1;
      if (ready_model > gram_done) ready_model = gram_done;
    end
  end

  // Backlog queue stand-in
  longint beat_due[$];
  int outstanding = 0;
  int max_outstanding = 0;
  int credits = 0;

  function automatic bit in_hold(longint t);
    for (int i = 0; i < sc.n_hold; i++) begin
      if (t >= sc.hold_from[i] && t < sc.hold_to[i]) return 1;
    end
    return 0;
  endfunction

  function automatic bit in_clear(longint t);
    for (int i = 0; i < sc.n_clear; i++) begin
      if (t >= sc.clear_from[i] && t < sc.clear_from[i] + sc.clear_cycles[i]) return 1;
    end
    return 0;
  endfunction

  function automatic bit in_intake(longint t);
    for (int i = 0; i < sc.n_intake; i++) begin
      if (t >= sc.intake_from[i] && t < sc.intake_to[i]) return 1;
    end
    return 0;
  endfunction

  // Hold the busy bits of the other readers as the scenario says
  task automatic drive_busy(longint t);
    logic [1:0] busy[3];
    busy[0] = 2'b00;
    busy[1] = 2'b00;
    busy[2] = 2'b00;
    for (int i = 0; i < sc.n_busy; i++) begin
      if (t >= sc.busy_from[i] && t < sc.busy_to[i]) busy[sc.busy_unit[i]][sc.busy_bank[i]] = 1'b1;
    end
    slice_dbank_busy <= busy[0];
    ldl_dbank_busy <= busy[1];
    cal_dbank_busy <= busy[2];
  endtask

  // Drive the inputs of the next cycle
  int desc_next = 0;
  int prb_next = 0;
  int strobe_next = 0;
  always @(negedge clk) begin
    if (rst_n) begin
      slot_strobe <= 1'b0;
      reg_swap <= 1'b0;
      det_bl_credit <= 1'b0;
      while (desc_next < sc.n_desc && sc.desc_cycle[desc_next] == cycle) begin
        if (retiring_valid && retiring_bank == sc.desc_bank[desc_next])
          fail($sformatf("descriptor write to bank %0d before its release", retiring_bank));
        if (sc.desc_bank[desc_next]) reg_desc1 <= sc.desc_value[desc_next];
        else reg_desc0 <= sc.desc_value[desc_next];
        desc_next++;
      end
      while (prb_next < sc.n_prb && sc.prb_cycle[prb_next] == cycle) begin
        prb_table[sc.prb_bank[prb_next]][sc.prb_index[prb_next]] = sc.prb_value[prb_next];
        prb_next++;
      end
      if (strobe_next < sc.n_strobe && sc.strobe_cycle[strobe_next] == cycle) begin
        slot_strobe <= 1'b1;
        slot_number <= sc.strobe_slot[strobe_next][SLOT_W-1:0];
        if (sc.strobe_swap[strobe_next]) begin
          reg_swap <= 1'b1;
          reg_active_bank <= !reg_active_bank;
          retiring_valid = 1;
          retiring_bank = reg_active_bank;
          $fdisplay(log_fd, "SWAP %0d %0d", cycle, !reg_active_bank);
        end
        strobe_next++;
      end
      reg_intake_stop <= in_intake(cycle);
      drive_busy(cycle);
      reg_dp_clear <= in_clear(cycle);
      // The register file releases a retiring bank at the end of a datapath reset
      if (in_clear(cycle) && !in_clear(cycle + 1) && retiring_valid) begin
        $fdisplay(log_fd, "REL %0d %0d", cycle, retiring_bank);
        retiring_valid = 0;
      end
      if (in_clear(cycle - 1) && !in_clear(cycle) && dut.u_timeline.running_q)
        fail("timeline still running after the datapath clear");
      if (in_clear(cycle)) begin
        gram_done = 0;
        beat_due.delete();
        outstanding = 0;
      end
      if (ldl_ready_count != ready_model[PRB_W:0] || ldl_ready_bank != occ_bank) begin
        $fdisplay(log_fd, "RDY %0d %0d %0d", cycle, occ_bank, ready_model);
      end
      ldl_ready_bank <= occ_bank;
      ldl_ready_count <= ready_model[PRB_W:0];
      if (beat_due.size() > 0 && beat_due[0] <= cycle && !in_hold(cycle)) begin
        void'(beat_due.pop_front());
        det_bl_credit <= 1'b1;
        outstanding--;
        credits++;
      end
    end
  end


  // Answer table reads one cycle later
  bit prb_rd_last = 0;
  bit pilot_rd_last = 0;
  always @(posedge clk) begin
    if (sch_prb_rd_en) reg_prb_rd_data <= prb_table[sch_prb_rd_bank][sch_prb_rd_addr];
    if (sch_pilot_rd_en)
      reg_pilot_rd_data <= {sch_pilot_rd_bank, sch_pilot_rd_page, sch_pilot_rd_addr, 17'h1ACE5};
    if (rst_n && sch_prb_rd_en && prb_rd_last) fail("PRB table read in two consecutive cycles");
    if (rst_n && sch_pilot_rd_en && pilot_rd_last) fail("pilot RAM read in two consecutive cycles");
    prb_rd_last <= sch_prb_rd_en;
    pilot_rd_last <= sch_pilot_rd_en;
  end

  // Log and check every output
  bit re_last = 0;
  int n_sym = 0;
  int n_re = 0;
  int n_bl = 0;
  int n_dis = 0;
  int n_err = 0;
  int n_rel = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (sch_sym_valid) begin
        $fdisplay(log_fd, "SYM %0d %0d %0d %0d %0d %0d %0d %0d", cycle, sch_sym_num, sch_sym_slot,
                  sch_sym_cp, sch_sym_size, sch_sym_cadence, sch_sym_dbank, sch_sym_type);
        n_sym++;
      end
      if (sch_re_valid) begin
        $fdisplay(log_fd, "RE %0d %08x %024x", cycle, sch_re_tag, sch_re_ctl);
        if (re_last) fail("RE issued in two consecutive cycles");
        n_re++;
        if (sch_re_tag[TAG_KIND_LSB+:KIND_W] == KIND_BACKLOG) begin
          n_bl++;
          if (sch_re_ctl[RECTL_MASK_LSB+:NUM_LAYERS] != '0) begin
            beat_due.push_back(cycle + 40);
            outstanding++;
            if (outstanding > max_outstanding) max_outstanding = outstanding;
            if (outstanding > BACKLOG_QUEUE_DEPTH)
              fail($sformatf("backlog beats outstanding %0d over the queue depth", outstanding));
          end
        end
      end
      re_last <= sch_re_valid;
      if (sch_pf_valid) $fdisplay(log_fd, "PF %0d %08x", cycle, sch_pf_tag);
      if (sch_cmb_valid) begin
        $fdisplay(log_fd, "CMB %0d %08x %0d %04x", cycle, sch_cmb_tag, sch_cmb_part, sch_cmb_mask);
        if (sch_cmb_tag[TAG_KIND_LSB+:KIND_W] == KIND_GRAM) begin
          if (sch_cmb_part == 0 && sch_cmb_tag[TAG_PRB_LSB+:PRB_W] == 0) begin
            occasion++;
            occ_start = cycle;
            occ_bank = sch_cmb_tag[TAG_HBANK_BIT];
            gram_done = 0;
          end
          if (int'(sch_cmb_part) == GRAM_CYCLES - 1) gram_done++;
        end
      end
      if (sch_slot_accept) $fdisplay(log_fd, "ACC %0d", cycle);
      if (evt_strobe_err) begin
        $fdisplay(log_fd, "ERR %0d", cycle);
        n_err++;
      end
      if (evt_backlog_discard) begin
        $fdisplay(log_fd, "DIS %0d", cycle);
        n_dis++;
      end
      if (sch_bank_release) begin
        $fdisplay(log_fd, "REL %0d %0d", cycle, sch_release_bank);
        if (!retiring_valid || sch_release_bank != retiring_bank)
          fail($sformatf("release of bank %0d that is not retiring", sch_release_bank));
        retiring_valid = 0;
        n_rel++;
      end
    end
    cycle <= cycle + 1;
  end

  // Run the scenario
  initial begin
    if (!$value$plusargs("OUT=%s", outdir)) outdir = "build/sched";
    sc.load({outdir, "/scenario.txt"});
    $display("tb_esm_sched: %0d descriptor writes, %0d strobes, end at cycle %0d", sc.n_desc,
             sc.n_strobe, sc.end_cycle);
    log_fd = $fopen({outdir, "/events.log"}, "w");
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    while (cycle < sc.end_cycle) begin
      @(posedge clk);
      if (cycle % 200000 == 0)
        $display(
            "tb_esm_sched: cycle %0d, %0d windows, %0d REs (%0d backlog), %0d credits returned",
            cycle,
            n_sym,
            n_re,
            n_bl,
            credits
        );
    end
    $fclose(log_fd);
    $display("tb_esm_sched: at most %0d backlog beats outstanding", max_outstanding);
    $display("tb_esm_sched: %0d windows, %0d REs, %0d backlog REs, %0d early strobes, %0d discards, %0d releases",
             n_sym, n_re, n_bl, n_err, n_dis, n_rel);
    if (errors == 0) begin
      $display("tb_esm_sched: PASS (protocol checks; expected values follow in the checker)");
    end else begin
      $error("tb_esm_sched: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
