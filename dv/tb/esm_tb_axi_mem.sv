// AXI4 write-only memory

class esm_axi_mem;
  virtual esm_axi_if vif;
  virtual esm_sys_if sys;
  esm_rng rng;

  // Percent of cycles with AWREADY and WREADY high, longest BVALID delay
  int ready_percent = 60;
  int max_response_delay = 8;

  byte unsigned memory[longint];
  longint bursts;
  longint beats;
  int errors;

  // Accepted bursts waiting for data: address, length
  local longint burst_address[$];
  local int burst_length[$];
  // Data beats that came before their address: data, strobe, last
  local bit [255:0] early_data[$];
  local bit [31:0] early_strobe[$];
  local bit early_last[$];
  local int beat_index;
  // Responses due: cycle at which BVALID may rise
  local longint response_due[$];

  function new(virtual esm_axi_if vif, virtual esm_sys_if sys, esm_rng rng);
    this.vif = vif;
    this.sys = sys;
    this.rng = rng;
  endfunction

  function void error(string text);
    $display("axi_mem: ERROR cycle %0d: %s", sys.cycle, text);
    errors++;
  endfunction

  // Drop everything in flight, as the hard reset does
  function void clear();
    burst_address.delete();
    burst_length.delete();
    early_data.delete();
    early_strobe.delete();
    early_last.delete();
    response_due.delete();
    beat_index  = 0;
    vif.awready = 1'b0;
    vif.wready  = 1'b0;
    vif.bvalid  = 1'b0;
    vif.bresp   = 2'b00;
  endfunction

  // Store one data beat of the oldest open burst
  function void store(bit [255:0] data, bit [31:0] strobe, bit last);
    longint address = burst_address[0] + 32 * beat_index;
    for (int b = 0; b < 32; b++) begin
      if (strobe[b]) memory[address+longint'(b)] = data[8*b+:8];
    end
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
        response_taken = 0;
      end

      // Random ready, response when due
      vif.awready = rng.percent(ready_percent);
      vif.wready  = rng.percent(ready_percent);
      if (!vif.bvalid && response_due.size() > 0 && response_due[0] <= longint'(sys.cycle)) begin
        vif.bvalid = 1'b1;
        vif.bresp  = 2'b00;
      end

      #SETTLE;
      take_address = vif.awready && vif.awvalid === 1'b1;
      take_data = vif.wready && vif.wvalid === 1'b1;

      // Address: INCR bursts of 32-byte beats within one 4 KB page
      if (take_address) begin
        longint address = longint'(vif.awaddr);
        int length = int'(vif.awlen);
        bursts++;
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
        early_data.push_back(vif.wdata);
        early_strobe.push_back(vif.wstrb);
        early_last.push_back(vif.wlast);
      end
      while (early_data.size() > 0 && burst_address.size() > 0) begin
        store(early_data.pop_front(), early_strobe.pop_front(), early_last.pop_front());
      end

      response_taken = vif.bvalid && vif.bready === 1'b1;
    end
  endtask

  // Bursts left open at the end of the test
  function void finish();
    if (burst_address.size() > 0 || early_data.size() > 0 || response_due.size() > 0) begin
      error($sformatf(
            "%0d bursts, %0d data beats and %0d responses left open",
            burst_address.size(),
            early_data.size(),
            response_due.size()
            ));
    end
    $display("axi_mem: %0d bursts, %0d beats, %0d bytes written, %0d errors", bursts, beats,
             memory.num(), errors);
  endfunction
endclass
