// AXI4-Lite host

class esm_axil_host;
  virtual esm_axil_if vif;
  virtual esm_sys_if sys;
  esm_rng rng;
  semaphore write_lock;
  semaphore read_lock;
  // Reads waiting for read_lock, so that a polling loop can let them go first
  int reads_waiting;
  // Longest random wait before BREADY and RREADY
  int max_delay = 2;
  int timeout = 20000;
  int errors;

  function new(virtual esm_axil_if vif, virtual esm_sys_if sys, esm_rng rng);
    this.vif   = vif;
    this.sys   = sys;
    this.rng   = rng;
    write_lock = new(1);
    read_lock  = new(1);
  endfunction

  function void idle();
    vif.awvalid = 1'b0;
    vif.wvalid  = 1'b0;
    vif.bready  = 1'b0;
    vif.arvalid = 1'b0;
    vif.rready  = 1'b0;
    vif.awaddr  = '0;
    vif.awprot  = '0;
    vif.wdata   = '0;
    vif.wstrb   = '0;
    vif.araddr  = '0;
    vif.arprot  = '0;
  endfunction

  // Write starting in the current cycle, called just after a falling edge
  task write_now(bit [19:0] address, bit [31:0] data, output logic [1:0] resp,
                 input bit [3:0] strobe = 4'hF);
    bit address_done = 0;
    bit data_done = 0;
    int waited = 0;
    int delay;
    write_lock.get();
    vif.awaddr  = address;
    vif.awprot  = 3'b000;
    vif.awvalid = 1'b1;
    vif.wdata   = data;
    vif.wstrb   = strobe;
    vif.wvalid  = 1'b1;
    vif.bready  = 1'b0;

    // Address and data handshakes, in either order
    forever begin
      #SETTLE;
      if (vif.awvalid && vif.awready === 1'b1) address_done = 1;
      if (vif.wvalid && vif.wready === 1'b1) data_done = 1;
      @(negedge sys.clk);
      if (address_done) vif.awvalid = 1'b0;
      if (data_done) vif.wvalid = 1'b0;
      if (address_done && data_done) break;
      if (++waited > timeout) begin
        $display("axil: ERROR write to %05h not accepted in %0d cycles", address, timeout);
        errors++;
        break;
      end
    end

    // Response after a random wait
    delay  = rng.range(0, max_delay);
    waited = 0;
    forever begin
      vif.bready = (delay == 0);
      if (delay > 0) delay--;
      #SETTLE;
      if (vif.bready && vif.bvalid === 1'b1) begin
        resp = vif.bresp;
        break;
      end
      @(negedge sys.clk);
      if (++waited > timeout) begin
        $display("axil: ERROR no write response for %05h in %0d cycles", address, timeout);
        errors++;
        resp = 2'bxx;
        break;
      end
    end
    @(negedge sys.clk);
    vif.bready = 1'b0;
    write_lock.put();
  endtask

  // Read starting in the current cycle, called just after a falling edge
  task read_now(bit [19:0] address, output logic [31:0] data, output logic [1:0] resp);
    int waited = 0;
    int delay;
    data = 'x;
    reads_waiting++;
    read_lock.get();
    reads_waiting--;
    vif.araddr  = address;
    vif.arprot  = 3'b000;
    vif.arvalid = 1'b1;
    vif.rready  = 1'b0;
    forever begin
      #SETTLE;
      if (vif.arready === 1'b1) break;
      @(negedge sys.clk);
      if (++waited > timeout) begin
        $display("axil: ERROR read of %05h not accepted in %0d cycles", address, timeout);
        errors++;
        break;
      end
    end
    @(negedge sys.clk);
    vif.arvalid = 1'b0;

    delay = rng.range(0, max_delay);
    waited = 0;
    forever begin
      vif.rready = (delay == 0);
      if (delay > 0) delay--;
      #SETTLE;
      if (vif.rready && vif.rvalid === 1'b1) begin
        data = vif.rdata;
        resp = vif.rresp;
        if ($isunknown(vif.rdata)) begin
          $display("axil: ERROR read of %05h returned unknown bits %h", address, vif.rdata);
          errors++;
        end
        break;
      end
      @(negedge sys.clk);
      if (++waited > timeout) begin
        $display("axil: ERROR no read data for %05h in %0d cycles", address, timeout);
        errors++;
        resp = 2'bxx;
        break;
      end
    end
    @(negedge sys.clk);
    vif.rready = 1'b0;
    read_lock.put();
  endtask

  task write(bit [19:0] address, bit [31:0] data, output logic [1:0] resp);
    @(negedge sys.clk);
    write_now(address, data, resp);
  endtask

  task read(bit [19:0] address, output logic [31:0] data, output logic [1:0] resp);
    @(negedge sys.clk);
    read_now(address, data, resp);
  endtask

  // Write that must return OKAY
  task write_ok(bit [19:0] address, bit [31:0] data);
    logic [1:0] resp;
    write(address, data, resp);
    if (resp !== 2'b00) begin
      $display("axil: ERROR write %08h to %05h returned %b", data, address, resp);
      errors++;
    end
  endtask

  // Read that must return OKAY
  task read_ok(bit [19:0] address, output logic [31:0] data);
    logic [1:0] resp;
    read(address, data, resp);
    if (resp !== 2'b00) begin
      $display("axil: ERROR read of %05h returned %b", address, resp);
      errors++;
    end
  endtask

  // Play a register list of "address data" lines, each write must return OKAY except a
  // commit, which must return commit_resp
  task play(string path, output int count, input logic [1:0] commit_resp = 2'b00);
    int fd = $fopen(path, "r");
    string line;
    int number = 0;
    count = 0;
    if (fd == 0) begin
      $display("axil: ERROR cannot open %s", path);
      errors++;
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      bit   [31:0] address;
      bit   [31:0] data;
      logic [ 1:0] resp;
      number++;
      if ($sscanf(line, "%h %h", address, data) != 2) begin
        $display("axil: ERROR %s:%0d: unparsed line", path, number);
        errors++;
        break;
      end
      write(address[19:0], data, resp);
      count++;
      if (address[19:0] == esm_regs_pkg::REG_BANK_CMD && commit_resp !== 2'b00) begin
        if (resp !== commit_resp) begin
          $display("axil: ERROR %s:%0d: commit returned %b, expected %b", path, number, resp,
                   commit_resp);
          errors++;
        end else begin
          $display("axil: %s:%0d: commit refused with %b as expected", path, number, resp);
        end
      end else if (resp !== 2'b00) begin
        bit [31:0] status;
        $display("axil: ERROR %s:%0d: write %08h to %05h returned %b", path, number, data,
                 address[19:0], resp);
        errors++;
        if (address[19:0] == esm_regs_pkg::REG_BANK_CMD) begin
          read_ok(esm_regs_pkg::REG_COMMIT_STATUS, status);
          $display("axil: commit status code %0d", status[7:0]);
        end
      end
    end
    $fclose(fd);
  endtask
endclass
