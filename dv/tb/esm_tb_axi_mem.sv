// AXI4 write-only memory

class esm_axi_mem;
  virtual esm_axi_if vif;
  virtual esm_sys_if sys;
  esm_rng rng;

  // Percent of cycles with AWREADY and with WREADY high, longest BVALID delay, percent of
  // responses that are SLVERR
  int aw_ready_percent = 60;
  int w_ready_percent = 60;
  int max_response_delay = 8;
  int slverr_percent = 0;

  byte unsigned memory[longint];
  // Beat addresses with at least one byte written
  bit written_beat[longint];
  longint bursts;
  longint beats;
  longint empty_beats;
  longint responses;
  longint error_responses;
  longint last_activity;
  int errors;

  // Accepted bursts waiting for data: address, length
  local longint burst_address[$];
  local int burst_length[$];
  // Data beats that came before their address: data, strobe, last
  local bit [255:0] early_data[$];
  local bit [31:0] early_strobe[$];
  local bit early_last[$];
  local int beat_index;
  // Responses due: cycle at which BVALID may rise, and the response
  local longint response_due[$];
  local bit [1:0] response_code[$];

  function new(virtual esm_axi_if vif, virtual esm_sys_if sys, esm_rng rng);
    this.vif = vif;
    this.sys = sys;
    this.rng = rng;
  endfunction

  function void error(string text);
    $display("axi_mem: ERROR cycle %0d: %s", sys.cycle, text);
    errors++;
  endfunction

  // Read +mem_aw_ready=P, +mem_w_ready=P, +mem_b_delay=N and +mem_slverr=P
  function bit configure();
    int value;
    if ($value$plusargs("mem_aw_ready=%d", value)) aw_ready_percent = value;
    if ($value$plusargs("mem_w_ready=%d", value)) w_ready_percent = value;
    if ($value$plusargs("mem_b_delay=%d", value)) max_response_delay = value;
    if ($value$plusargs("mem_slverr=%d", value)) slverr_percent = value;
    if (!(aw_ready_percent inside {[1 : 100]}) || !(w_ready_percent inside {[1 : 100]}) ||
        max_response_delay < 0 || !(slverr_percent inside {[0 : 100]})) begin
      $display("axi_mem: bad settings, AWREADY %0d%%, WREADY %0d%%, BVALID delay %0d, SLVERR %0d%%",
               aw_ready_percent, w_ready_percent, max_response_delay, slverr_percent);
      return 0;
    end
    $display("axi_mem: AWREADY in %0d%% and WREADY in %0d%% of cycles", aw_ready_percent,
             w_ready_percent);
    $display("axi_mem: BVALID after 1 to %0d cycles, SLVERR on %0d%% of bursts",
             max_response_delay + 1, slverr_percent);
    return 1;
  endfunction

  // Drop everything in flight, as the hard reset does
  function void clear();
    burst_address.delete();
    burst_length.delete();
    early_data.delete();
    early_strobe.delete();
    early_last.delete();
    response_due.delete();
    response_code.delete();
    beat_index  = 0;
    vif.awready = 1'b0;
    vif.wready  = 1'b0;
    vif.bvalid  = 1'b0;
    vif.bresp   = 2'b00;
  endfunction

  // Forget the stored image
  function void erase();
    memory.delete();
    written_beat.delete();
  endfunction

  // A burst whose address was taken and whose data has started but not ended
  function bit burst_in_flight();
    return burst_address.size() > 0 && beat_index > 0;
  endfunction

  // Bursts whose address or data is still open, and responses not yet taken
  function int open_bursts();
    int count = burst_address.size();
    foreach (early_last[i]) if (early_last[i]) count++;
    return count;
  endfunction

  function int open_responses();
    return response_due.size();
  endfunction

  function bit quiet();
    return burst_address.size() == 0 && early_data.size() == 0 && response_due.size() == 0;
  endfunction

  // Store one data beat of the oldest open burst
  function void store(bit [255:0] data, bit [31:0] strobe, bit last);
    longint address = burst_address[0] + 32 * beat_index;
    for (int b = 0; b < 32; b++) begin
      if (strobe[b]) memory[address+longint'(b)] = data[8*b+:8];
    end
    if (strobe != 0) written_beat[address] = 1;
    else empty_beats++;
    beats++;
    if (last != (beat_index == burst_length[0])) begin
      error($sformatf(
            "WLAST %0d on beat %0d of a burst of %0d", last, beat_index, burst_length[0] + 1));
    end
    if (beat_index == burst_length[0]) begin
      burst_address.pop_front();
      burst_length.pop_front();
      beat_index = 0;
      response_due.push_back(longint'(sys.cycle) + 1 + longint'(rng.range(0, max_response_delay)));
      response_code.push_back(rng.percent(slverr_percent) ? 2'b10 : 2'b00);
    end else begin
      beat_index++;
    end
  endfunction

  task run();
    bit response_taken = 0;
    clear();
    forever begin
      bit take_address;
      bit take_data;
      @(negedge sys.clk);
      if (sys.rst_n !== 1'b1) begin
        clear();
        response_taken = 0;
        continue;
      end
      if (response_taken) begin
        vif.bvalid = 1'b0;
        void'(response_due.pop_front());
        void'(response_code.pop_front());
        response_taken = 0;
      end

      // Random ready, response when due
      vif.awready = rng.percent(aw_ready_percent);
      vif.wready  = rng.percent(w_ready_percent);
      if (!vif.bvalid && response_due.size() > 0 && response_due[0] <= longint'(sys.cycle)) begin
        vif.bvalid = 1'b1;
        vif.bresp  = response_code[0];
      end

      #SETTLE;
      take_address = vif.awready && vif.awvalid === 1'b1;
      take_data = vif.wready && vif.wvalid === 1'b1;

      // Address: INCR bursts of 32-byte beats within one 4 KB page
      if (take_address) begin
        longint address = longint'(vif.awaddr);
        int length = int'(vif.awlen);
        bursts++;
        last_activity = longint'(sys.cycle);
        if (vif.awburst !== 2'b01) error($sformatf("AWBURST %b is not INCR", vif.awburst));
        if (vif.awsize !== 3'd5) error($sformatf("AWSIZE %0d is not 32 bytes", vif.awsize));
        if (address[4:0] != 0) error($sformatf("AWADDR %08h is not beat aligned", address));
        if ((address >> 12) != ((address + 32 * (longint'(length) + 1) - 1) >> 12)) begin
          error($sformatf("burst at %08h of %0d beats crosses 4 KB", address, length + 1));
        end
        burst_address.push_back(address);
        burst_length.push_back(length);
      end

      // Data, held back until its address arrives
      if (take_data) begin
        last_activity = longint'(sys.cycle);
        early_data.push_back(vif.wdata);
        early_strobe.push_back(vif.wstrb);
        early_last.push_back(vif.wlast);
      end
      while (early_data.size() > 0 && burst_address.size() > 0) begin
        store(early_data.pop_front(), early_strobe.pop_front(), early_last.pop_front());
      end

      response_taken = vif.bvalid && vif.bready === 1'b1;
      if (response_taken) begin
        responses++;
        if (vif.bresp != 2'b00) error_responses++;
      end
    end
  endtask

  // Bursts left open at the end of the test
  function void finish();
    if (!quiet()) begin
      error($sformatf(
            "%0d bursts, %0d data beats and %0d responses left open",
            burst_address.size(),
            early_data.size(),
            response_due.size()
            ));
    end
    $display("axi_mem: %0d bursts, %0d beats (%0d with WSTRB zero), %0d bytes written", bursts,
             beats, empty_beats, memory.num());
    $display("axi_mem: %0d responses (%0d SLVERR), %0d errors", responses, error_responses, errors);
  endfunction
endclass
