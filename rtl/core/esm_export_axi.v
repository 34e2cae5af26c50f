// Export write buffer and AXI4 master

module esm_export_axi (
    clk,
    rst_n,
    reg_dp_clear,
    reg_flush_req,
    keep_valid,
    keep_rec_addr,
    keep_ent_addr,
    beat_valid,
    beat_data,
    entry_valid,
    entry_data,
    buf_room,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    axi_quiet,
    evt_export_err
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_option.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BUF_DEPTH = 256;
  localparam integer BUF_ADDR_W = 8;
  localparam integer BUF_COUNT_W = BUF_ADDR_W + 1;
  localparam integer ENTRY_DEPTH = 4;
  localparam integer ENTRY_COUNT_W = 3;
  localparam integer ADDR_DEPTH = 4;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_W = RB_DATA_W + 2;
  localparam integer MAX_BURSTS = 32;
  localparam integer BURST_COUNT_W = 6;
  localparam integer CREDIT_W = 11;
  localparam integer RECORD_BURSTS = EXP_PRB_BEATS / EXP_BURST_BEATS;
  localparam integer POS_W = 8;
  localparam integer STRB_W = RB_DATA_W / 8;
  localparam [BUF_COUNT_W-1:0] RECORD_BEATS = EXP_PRB_BEATS[BUF_COUNT_W-1:0];
  localparam [BUF_COUNT_W-1:0] BURST_BEATS = EXP_BURST_BEATS[BUF_COUNT_W-1:0];
  localparam integer ROOM_BEATS = BUF_DEPTH - EXP_PRB_BEATS;
  localparam [BUF_COUNT_W-1:0] ROOM_LIMIT = ROOM_BEATS[BUF_COUNT_W-1:0];
  localparam [ENTRY_COUNT_W-1:0] ENTRY_LIMIT = ENTRY_DEPTH[ENTRY_COUNT_W-1:0];
  localparam [BURST_COUNT_W-1:0] BURST_LIMIT = MAX_BURSTS[BURST_COUNT_W-1:0];
  localparam [3:0] ENTRY_BURST = RECORD_BURSTS[3:0];
  localparam [POS_W-1:0] ENTRY_POS = EXP_PRB_BEATS[POS_W-1:0];
  localparam [CREDIT_W-1:0] RECORD_CREDIT = EXP_BURST_BEATS[CREDIT_W-1:0];
  localparam [7:0] RECORD_LEN = EXP_BURST_BEATS[7:0] - 8'd1;
  localparam [2:0] BEAT_SIZE = 3'd5;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [3:0] CACHE_BUFFERABLE = 4'b0011;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [3:0] OUT_LIMIT = OUT_DEPTH[3:0];

  input clk;
  input rst_n;
  input reg_dp_clear;
  input reg_flush_req;
  input keep_valid;
  input [31:0] keep_rec_addr;
  input [31:0] keep_ent_addr;
  input beat_valid;
  input [RB_DATA_W-1:0] beat_data;
  input entry_valid;
  input [RB_DATA_W-1:0] entry_data;
  output buf_room;
  output [31:0] m_axi_awaddr;
  output [7:0] m_axi_awlen;
  output [2:0] m_axi_awsize;
  output [1:0] m_axi_awburst;
  output [3:0] m_axi_awcache;
  output [2:0] m_axi_awprot;
  output m_axi_awvalid;
  input m_axi_awready;
  output [255:0] m_axi_wdata;
  output [31:0] m_axi_wstrb;
  output m_axi_wlast;
  output m_axi_wvalid;
  input m_axi_wready;
  input [1:0] m_axi_bresp;
  input m_axi_bvalid;
  output m_axi_bready;
  output axi_quiet;
  output evt_export_err;

  // Buffer pointers and counts
  reg [BUF_ADDR_W-1:0] write_ptr_q;
  reg [BUF_ADDR_W-1:0] read_ptr_q;
  reg [BUF_COUNT_W-1:0] beats_ready_q;
  reg [BUF_COUNT_W-1:0] beats_reserved_q;
  reg [ENTRY_COUNT_W-1:0] entries_ready_q;
  reg [ENTRY_COUNT_W-1:0] entries_reserved_q;

  // Address channel
  reg aw_valid_q;
  reg [31:0] aw_addr_q;
  reg [7:0] aw_len_q;
  reg [3:0] aw_burst_q;
  reg [BURST_COUNT_W-1:0] bursts_open_q;

  // Data channel
  reg [CREDIT_W-1:0] credit_q;
  reg [POS_W-1:0] fetch_pos_q;
  reg fetch_valid_q;
  reg fetch_entry_q;
  reg fetch_last_q;
  reg fetch_zero_q;
  reg [RB_DATA_W-1:0] fetch_entry_data_q;
  reg b_ready_q;
  reg err_q;
  reg flush_q;

  wire addr_empty;
  wire addr_full;
  wire [2:0] addr_count;
  wire [63:0] addr_head;
  wire entry_empty;
  wire entry_full;
  wire [2:0] entry_count;
  wire [RB_DATA_W-1:0] entry_head;
  wire out_empty;
  wire out_full;
  wire [2:0] out_count;
  wire [OUT_W-1:0] out_head;
  wire [RB_DATA_W-1:0] buf_rdata;

  // Issue the next burst once its data is buffered
  wire aw_record = (aw_burst_q != ENTRY_BURST);
  wire aw_data_ready = aw_record ? (beats_ready_q >= BURST_BEATS)
      : (entries_ready_q != {ENTRY_COUNT_W{1'b0}});
  wire aw_issue = !addr_empty && aw_data_ready && (!aw_valid_q || m_axi_awready)
      && !flush_q && !reg_dp_clear && (bursts_open_q < BURST_LIMIT);
  wire [31:0] aw_addr_next = aw_record ? {addr_head[63:44], aw_burst_q[2:0], 9'd0} : addr_head[31:0];
  wire b_take = m_axi_bvalid && b_ready_q;

  // Fetch W beats of issued bursts
  wire fetch = (credit_q != {CREDIT_W{1'b0}})
      && (({1'b0, out_count} + {3'd0, fetch_valid_q}) < OUT_LIMIT);
  wire fetch_entry = (fetch_pos_q == ENTRY_POS);
  wire fetch_buf = fetch && !fetch_entry;
  wire fetch_last = fetch_entry || (fetch_pos_q[3:0] == 4'd15);
  wire w_take = !out_empty && m_axi_wready;

  esm_det_regfifo #(
      .DEPTH(ADDR_DEPTH),
      .WIDTH(64)
  ) u_addr (
      .clk(clk),
      .rst_n(rst_n),
      .clear(reg_dp_clear),
      .push(keep_valid),
      .push_data({keep_rec_addr, keep_ent_addr}),
      .pop(aw_issue && !aw_record),
      .head_data(addr_head),
      .empty(addr_empty),
      .full(addr_full),
      .count(addr_count)
  );

  esm_det_regfifo #(
      .DEPTH(ENTRY_DEPTH),
      .WIDTH(RB_DATA_W)
  ) u_entry (
      .clk(clk),
      .rst_n(rst_n),
      .clear(reg_dp_clear),
      .push(entry_valid),
      .push_data(entry_data),
      .pop(fetch && fetch_entry),
      .head_data(entry_head),
      .empty(entry_empty),
      .full(entry_full),
      .count(entry_count)
  );

  esm_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(RB_DATA_W)
  ) u_buf (
      .clk  (clk),
      .ren  (fetch_buf),
      .raddr(read_ptr_q),
      .rdata(buf_rdata),
      .wen  (beat_valid),
      .waddr(write_ptr_q),
      .wdata(beat_data)
  );

  esm_det_regfifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(OUT_W)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .clear(reg_dp_clear),
      .push(fetch_valid_q),
      .push_data({fetch_zero_q, fetch_last_q, fetch_entry_q ? fetch_entry_data_q : buf_rdata}),
      .pop(w_take),
      .head_data(out_head),
      .empty(out_empty),
      .full(out_full),
      .count(out_count)
  );

  // Count buffered and reserved beats and entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {BUF_ADDR_W{1'b0}};
      read_ptr_q <= {BUF_ADDR_W{1'b0}};
      beats_ready_q <= {BUF_COUNT_W{1'b0}};
      beats_reserved_q <= {BUF_COUNT_W{1'b0}};
      entries_ready_q <= {ENTRY_COUNT_W{1'b0}};
      entries_reserved_q <= {ENTRY_COUNT_W{1'b0}};
    end else if (reg_dp_clear) begin
      write_ptr_q <= {BUF_ADDR_W{1'b0}};
      read_ptr_q <= {BUF_ADDR_W{1'b0}};
      beats_ready_q <= {BUF_COUNT_W{1'b0}};
      beats_reserved_q <= {BUF_COUNT_W{1'b0}};
      entries_ready_q <= {ENTRY_COUNT_W{1'b0}};
      entries_reserved_q <= {ENTRY_COUNT_W{1'b0}};
    end else begin
      if (beat_valid) write_ptr_q <= write_ptr_q + 1'b1;
      if (fetch_buf) read_ptr_q <= read_ptr_q + 1'b1;
      beats_ready_q <= beats_ready_q + {{(BUF_COUNT_W - 1) {1'b0}}, beat_valid}
          - ((aw_issue && aw_record) ? BURST_BEATS : {BUF_COUNT_W{1'b0}});
      beats_reserved_q <= beats_reserved_q + (keep_valid ? RECORD_BEATS : {BUF_COUNT_W{1'b0}})
          - {{(BUF_COUNT_W - 1) {1'b0}}, fetch_buf};
      entries_ready_q <= entries_ready_q + {{(ENTRY_COUNT_W - 1) {1'b0}}, entry_valid}
          - {{(ENTRY_COUNT_W - 1) {1'b0}}, aw_issue && !aw_record};
      entries_reserved_q <= entries_reserved_q + {{(ENTRY_COUNT_W - 1) {1'b0}}, keep_valid}
          - {{(ENTRY_COUNT_W - 1) {1'b0}}, fetch && fetch_entry};
    end
  end

  // Drive the address channel and count open bursts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q <= 32'd0;
      aw_len_q <= 8'd0;
      aw_burst_q <= 4'd0;
      bursts_open_q <= {BURST_COUNT_W{1'b0}};
    end else if (reg_dp_clear) begin
      aw_valid_q <= 1'b0;
      aw_addr_q <= 32'd0;
      aw_len_q <= 8'd0;
      aw_burst_q <= 4'd0;
      bursts_open_q <= {BURST_COUNT_W{1'b0}};
    end else begin
      if (aw_issue) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= aw_addr_next;
        aw_len_q   <= aw_record ? RECORD_LEN : 8'd0;
        aw_burst_q <= aw_record ? aw_burst_q + 1'b1 : 4'd0;
      end else if (m_axi_awready) begin
        aw_valid_q <= 1'b0;
      end
      bursts_open_q <= bursts_open_q + {{(BURST_COUNT_W - 1) {1'b0}}, aw_issue}
          - {{(BURST_COUNT_W - 1) {1'b0}}, b_take};
    end
  end

  // Fetch beats in burst order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= {CREDIT_W{1'b0}};
      fetch_pos_q <= {POS_W{1'b0}};
      fetch_valid_q <= 1'b0;
      fetch_entry_q <= 1'b0;
      fetch_last_q <= 1'b0;
      fetch_zero_q <= 1'b0;
    end else if (reg_dp_clear) begin
      credit_q <= {CREDIT_W{1'b0}};
      fetch_pos_q <= {POS_W{1'b0}};
      fetch_valid_q <= 1'b0;
      fetch_entry_q <= 1'b0;
      fetch_last_q <= 1'b0;
      fetch_zero_q <= 1'b0;
    end else begin
      credit_q <= credit_q + (aw_issue ? (aw_record ? RECORD_CREDIT : {{(CREDIT_W - 1) {1'b0}}, 1'b1})
          : {CREDIT_W{1'b0}}) - {{(CREDIT_W - 1) {1'b0}}, fetch};
      if (fetch) fetch_pos_q <= fetch_entry ? {POS_W{1'b0}} : fetch_pos_q + 1'b1;
      fetch_valid_q <= fetch;
      fetch_entry_q <= fetch_entry;
      fetch_last_q  <= fetch_last;
      fetch_zero_q  <= flush_q;
    end
  end

  always @(posedge clk) begin
    if (fetch && fetch_entry) fetch_entry_data_q <= entry_head;
  end

  // Take every write response and flag the errors
  // The flush is registered here, so a burst may still be issued in its first cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_ready_q <= 1'b0;
      err_q <= 1'b0;
      flush_q <= 1'b0;
    end else begin
      b_ready_q <= !reg_dp_clear;
      err_q <= b_take && (m_axi_bresp != RESP_OKAY) && !reg_dp_clear;
      flush_q <= reg_flush_req && !reg_dp_clear;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The reservations keep the three FIFOs from overflowing
  wire unused_flags = addr_full || entry_full || entry_empty || out_full
      || (addr_count != 3'd0) || (entry_count != 3'd0);
  // Record addresses are 4 KB aligned
  wire unused_addr = |addr_head[43:32];
  /* verilator lint_on UNUSEDSIGNAL */

  assign buf_room = (beats_reserved_q <= ROOM_LIMIT) && (entries_reserved_q < ENTRY_LIMIT);
  assign m_axi_awaddr = aw_addr_q;
  assign m_axi_awlen = aw_len_q;
  assign m_axi_awsize = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = CACHE_BUFFERABLE;
  assign m_axi_awprot = 3'd0;
  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_wdata = out_head[RB_DATA_W-1:0];
  assign m_axi_wstrb = out_head[RB_DATA_W+1] ? {STRB_W{1'b0}} : {STRB_W{1'b1}};
  assign m_axi_wlast = !out_empty && out_head[RB_DATA_W];
  assign m_axi_wvalid = !out_empty;
  assign m_axi_bready = b_ready_q;
  assign axi_quiet = flush_q && !aw_valid_q && (bursts_open_q == {BURST_COUNT_W{1'b0}})
      && (credit_q == {CREDIT_W{1'b0}}) && !fetch_valid_q && out_empty;
  assign evt_export_err = err_q;

endmodule
