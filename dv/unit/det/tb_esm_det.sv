// Detection engine testbench

`timescale 1ns / 1ps

module tb_esm_det;

  localparam int WATCHDOG = 200000;
  localparam int MAX_HOLDOFFS = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_dp_clear = 1'b0;
  logic sch_pf_valid = 1'b0;
  logic [31:0] sch_pf_tag = '0;
  logic det_fac_rd_en;
  logic det_fac_rd_bank;
  logic [8:0] det_fac_rd_prb;
  logic ldl_fac_valid = 1'b0;
  logic [3:0] ldl_fac_idx = '0;
  logic [511:0] ldl_fac_word = '0;
  logic cmb_re_valid = 1'b0;
  logic [4:0] cmb_re_part = '0;
  logic [31:0] cmb_re_tag = '0;
  logic [447:0] cmb_re_lanes = '0;
  logic [7:0] cmb_re_exp = '0;
  logic cmb_re_incomplete = 1'b0;
  logic [511:0] m_layer_tdata;
  logic [63:0] m_layer_tkeep;
  logic [39:0] m_layer_tuser;
  logic m_layer_tlast;
  logic m_layer_tvalid;
  logic m_layer_tready = 1'b0;
  logic det_bl_credit;
  logic reg_flush_req = 1'b0;
  logic det_quiet;
  logic evt_live_drop;
  logic evt_no_factor;
  logic evt_out_sat;

  esm_det u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .sch_pf_valid(sch_pf_valid),
      .sch_pf_tag(sch_pf_tag),
      .det_fac_rd_en(det_fac_rd_en),
      .det_fac_rd_bank(det_fac_rd_bank),
      .det_fac_rd_prb(det_fac_rd_prb),
      .ldl_fac_valid(ldl_fac_valid),
      .ldl_fac_idx(ldl_fac_idx),
      .ldl_fac_word(ldl_fac_word),
      .cmb_re_valid(cmb_re_valid),
      .cmb_re_part(cmb_re_part),
      .cmb_re_tag(cmb_re_tag),
      .cmb_re_lanes(cmb_re_lanes),
      .cmb_re_exp(cmb_re_exp),
      .cmb_re_incomplete(cmb_re_incomplete),
      .m_layer_tdata(m_layer_tdata),
      .m_layer_tkeep(m_layer_tkeep),
      .m_layer_tuser(m_layer_tuser),
      .m_layer_tlast(m_layer_tlast),
      .m_layer_tvalid(m_layer_tvalid),
      .m_layer_tready(m_layer_tready),
      .det_bl_credit(det_bl_credit),
      .reg_flush_req(reg_flush_req),
      .det_quiet(det_quiet),
      .evt_live_drop(evt_live_drop),
      .evt_no_factor(evt_no_factor),
      .evt_out_sat(evt_out_sat)
  );

  always #1 clk = ~clk;

  // Factor records served in request order, as the LDL^H read port would
  class factor_store;
    logic [511:0] words[$];
    int records = 0;
    int next = 0;

    function void load(string path);
      int fd;
      int count;
      logic [511:0] word;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      void'($fscanf(fd, "%d", count));
      for (int r = 0; r < count; r++) begin
        for (int w = 0; w < 14; w++) begin
          void'($fscanf(fd, "%h", word));
          words.push_back(word);
        end
      end
      records = count;
      $fclose(fd);
    endfunction
  endclass

  factor_store factors = new();
  int errors = 0;
  int beats = 0;
  int cycle = 0;
  int log_fd;
  int credits = 0;
  int live_drops = 0;
  int no_factor = 0;
  int out_sat = 0;
  bit script_ready = 1'b0;
  bit override_ready = 1'b0;
  bit override_value = 1'b0;

  // Answer factor reads as the factor RAM does, FAC_RD_LAT cycles after the request
  localparam int FAC_RD_LAT = 5;

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && det_fac_rd_en) begin
        int index;
        index = factors.next++;
        if (index >= factors.records) begin
          $error("factor read %0d has no record", index);
          errors++;
        end else begin
          fork
            automatic int record = index;
            begin
              repeat (FAC_RD_LAT - 1) @(posedge clk);
              for (int w = 0; w < 14; w++) begin
                @(posedge clk);
                #0.2;
                ldl_fac_valid = 1'b1;
                ldl_fac_idx = w[3:0];
                ldl_fac_word = factors.words[record*14+w];
              end
              @(posedge clk);
              #0.2;
              ldl_fac_valid = 1'b0;
            end
          join_none
        end
      end
    end
  end

  // Log every accepted beat and every event
  always @(posedge clk) begin
    if (rst_n) begin
      if (m_layer_tvalid && m_layer_tready) begin
        beats++;
        $fdisplay(log_fd, "BEAT %0d %h %h %h %0d", cycle, m_layer_tdata, m_layer_tkeep,
                  m_layer_tuser, m_layer_tlast);
      end
      if (det_bl_credit) credits++;
      if (evt_live_drop) live_drops++;
      if (evt_no_factor) no_factor++;
      if (evt_out_sat) out_sat++;
      if (evt_live_drop) $fdisplay(log_fd, "EVT %0d live_drop", cycle);
      if (evt_no_factor) $fdisplay(log_fd, "EVT %0d no_factor", cycle);
      if (evt_out_sat) $fdisplay(log_fd, "EVT %0d out_sat", cycle);
      if (det_bl_credit) $fdisplay(log_fd, "EVT %0d credit", cycle);
      cycle++;
    end
  end

  // Sink hold-offs from det_holdoffs.txt, taken in file order
  int hold_count = 0;
  int hold_table[MAX_HOLDOFFS][6];
  int hold_peak[MAX_HOLDOFFS];
  int hold_index = 0;
  int hold_cycle = 0;
  int hold_start = 0;
  int hold_end = 0;
  int hold_started = -1;
  bit hold_armed = 1'b0;
  bit hold_pending = 1'b0;
  int hold_symbol, hold_prb, hold_sc, hold_backlog, hold_after, hold_length;
  logic hold_trigger;
  logic hold_low;

  task automatic load_holdoffs(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("tb_esm_det: no hold-off file, TREADY from the script alone");
      return;
    end
    void'($fscanf(fd, "%d", hold_count));
    if (hold_count > MAX_HOLDOFFS) $fatal(1, "%0d hold-offs, at most %0d", hold_count, MAX_HOLDOFFS);
    for (int h = 0; h < hold_count; h++) begin
      for (int f = 0; f < 6; f++) begin
        if ($fscanf(fd, "%d", hold_table[h][f]) != 1) $fatal(1, "hold-off line %0d unreadable", h);
      end
      hold_peak[h] = 0;
    end
    $fclose(fd);

    // Arm the first trigger while the engine is still in reset
    if (hold_count > 0) begin
      hold_symbol = hold_table[0][0];
      hold_prb = hold_table[0][1];
      hold_sc = hold_table[0][2];
      hold_backlog = hold_table[0][3];
      hold_after = hold_table[0][4];
      hold_length = hold_table[0][5];
      hold_armed = 1'b1;
    end
  endtask

  // Match the armed trigger against the presented beat
  always @(*) begin
    hold_trigger = hold_armed && m_layer_tvalid && m_layer_tuser[13:10] == hold_symbol[3:0]
        && m_layer_tuser[22:14] == hold_prb[8:0] && m_layer_tuser[26:23] == hold_sc[3:0]
        && m_layer_tuser[39] == hold_backlog[0];
    hold_low = (hold_pending && hold_cycle >= hold_start && hold_cycle < hold_end)
        || (hold_trigger && hold_after == 0);
  end

  // Start, end and log each hold-off
  always @(posedge clk) begin
    if (rst_n) begin
      hold_cycle <= hold_cycle + 1;
      if (hold_trigger) begin
        hold_armed <= 1'b0;
        hold_pending <= 1'b1;
        hold_start <= hold_cycle + hold_after;
        hold_end <= hold_cycle + hold_after + hold_length;
        $display("tb_esm_det: hold-off %0d triggered in cycle %0d by symbol %0d PRB %0d sc %0d backlog %0d",
                 hold_index, hold_cycle, hold_symbol, hold_prb, hold_sc, hold_backlog);
        $fdisplay(log_fd, "TRIGGER %0d %0d", hold_index, hold_cycle);
        if (hold_after == 0) begin
          $display("tb_esm_det: hold-off %0d of %0d cycles starts in cycle %0d", hold_index,
                   hold_length, hold_cycle);
          hold_started = hold_index;
        end
      end
      if (hold_pending && hold_after > 0 && hold_cycle == hold_start) begin
        $display("tb_esm_det: hold-off %0d of %0d cycles starts in cycle %0d", hold_index,
                 hold_length, hold_cycle);
        hold_started = hold_index;
      end
      if (hold_pending && hold_cycle == hold_end - 1) begin
        $display("tb_esm_det: hold-off %0d ends in cycle %0d, TREADY follows the script from cycle %0d",
                 hold_index, hold_cycle, hold_end);
        $fdisplay(log_fd, "HOLD %0d %0d %0d", hold_index, hold_start, hold_cycle);
        hold_pending <= 1'b0;
        hold_index <= hold_index + 1;
        if (hold_index + 1 < hold_count) begin
          hold_symbol <= hold_table[hold_index+1][0];
          hold_prb <= hold_table[hold_index+1][1];
          hold_sc <= hold_table[hold_index+1][2];
          hold_backlog <= hold_table[hold_index+1][3];
          hold_after <= hold_table[hold_index+1][4];
          hold_length <= hold_table[hold_index+1][5];
          hold_armed <= 1'b1;
        end
      end
      if (hold_started >= 0 && int'(u_dut.u_live_queue.count) > hold_peak[hold_started])
        hold_peak[hold_started] = int'(u_dut.u_live_queue.count);
    end
  end

  // Drive the sink ready from the script and the hold-offs unless the flush sequence owns it
  always @(*) m_layer_tready = override_ready ? override_value : script_ready && !hold_low;

  // Run the datapath reset sequence with a packet open
  task automatic flush_sequence();
    int waited = 0;
    $display("tb_esm_det: waiting for an open packet to flush");
    while (!(m_layer_tvalid && m_layer_tready && !m_layer_tlast) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 5000) begin
      $error("no open packet seen before the flush");
      errors++;
    end
    #0.2;
    override_ready = 1'b1;
    override_value = 1'b0;
    reg_flush_req  = 1'b1;
    repeat (20) @(posedge clk);
    #0.2 override_value = 1'b1;
    waited = 0;
    while (!det_quiet && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (!det_quiet) begin
      $error("det_quiet never rose after the flush");
      errors++;
    end
    $fdisplay(log_fd, "QUIET %0d", cycle);
    repeat (4) @(posedge clk);
    if (m_layer_tvalid) begin
      $error("TVALID high while quiet");
      errors++;
    end
    #0.2 reg_dp_clear = 1'b1;
    repeat (16) @(posedge clk);
    #0.2;
    reg_dp_clear = 1'b0;
    reg_flush_req = 1'b0;
    override_ready = 1'b0;
    $fdisplay(log_fd, "CLEARED %0d", cycle);
    repeat (4) @(posedge clk);
  endtask

  initial begin
    string dir;
    int fd;
    int total;
    logic [31:0] pf_valid, pf_tag, re_valid, re_part, re_tag, re_exp, re_inc, ready, flush_mark;
    logic [447:0] lanes;
    if (!$value$plusargs("DIR=%s", dir)) dir = "build/test/det_s1";
    factors.load({dir, "/det_factors.txt"});
    load_holdoffs({dir, "/det_holdoffs.txt"});
    log_fd = $fopen({dir, "/det_beats.log"}, "w");
    fd = $fopen({dir, "/det_cycles.txt"}, "r");
    if (fd == 0 || log_fd == 0) $fatal(1, "cannot open the files in %s", dir);
    void'($fscanf(fd, "%d", total));
    $display("tb_esm_det: %0d script cycles, %0d factor records from %s", total,
             factors.records, dir);

    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (3) @(posedge clk);

    for (int c = 0; c < total; c++) begin
      int count;
      count = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h", pf_valid, pf_tag, re_valid, re_part,
                      re_tag, lanes, re_exp, re_inc, ready, flush_mark);
      if (count != 10) $fatal(1, "script line %0d unreadable", c);
      if (flush_mark[0]) flush_sequence();
      #0.2;
      if (c == 0) $fdisplay(log_fd, "START %0d", cycle);
      sch_pf_valid = pf_valid[0];
      sch_pf_tag = pf_tag;
      cmb_re_valid = re_valid[0];
      cmb_re_part = re_part[4:0];
      cmb_re_tag = re_tag;
      cmb_re_lanes = lanes;
      cmb_re_exp = re_exp[7:0];
      cmb_re_incomplete = re_inc[0];
      script_ready = ready[0];
      @(posedge clk);
      if (c % 500 == 0) $display("tb_esm_det: cycle %0d, %0d beats", c, beats);
    end
    #0.2;
    sch_pf_valid = 1'b0;
    cmb_re_valid = 1'b0;
    script_ready = 1'b1;
    repeat (400) @(posedge clk);
    $fdisplay(log_fd, "SUMMARY beats %0d credits %0d live_drop %0d no_factor %0d out_sat %0d", beats,
              credits, live_drops, no_factor, out_sat);
    $fclose(log_fd);
    $display("tb_esm_det: %0d beats, %0d credits, %0d live drops, %0d no-factor, %0d sat", beats,
             credits, live_drops, no_factor, out_sat);
    for (int h = 0; h < hold_count; h++) begin
      if (h < hold_index)
        $display("tb_esm_det: hold-off %0d, peak live queue count %0d up to the next hold-off", h,
                 hold_peak[h]);
      else begin
        $error("hold-off %0d (symbol %0d PRB %0d sc %0d backlog %0d) never %s", h, hold_table[h][0],
               hold_table[h][1], hold_table[h][2], hold_table[h][3],
               h == hold_index && hold_pending ? "ended" : "triggered");
        errors++;
      end
    end
    if (factors.next != factors.records) begin
      $error("%0d factor reads for %0d records", factors.next, factors.records);
      errors++;
    end
    if (errors == 0 && beats > 0) $display("tb_esm_det: PASS (simulation checks)");
    else $fatal(1, "tb_esm_det: FAIL (%0d errors)", errors);
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "tb_esm_det: watchdog expired after %0d cycles", WATCHDOG);
  end

endmodule
