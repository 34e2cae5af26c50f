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

  localparam integer BUF_RECORDS = 2;
  localparam integer BUF_DEPTH = BUF_RECORDS * EXP_PRB_BEATS;
  localparam integer BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam integer BUF_COUNT_W = BUF_ADDR_W + 1;
  localparam integer ENTRY_DEPTH = 4;
  localparam integer ENTRY_COUNT_W = $clog2(ENTRY_DEPTH + 1);
  localparam integer ADDR_DEPTH = 4;
  localparam integer ADDR_COUNT_W = $clog2(ADDR_DEPTH + 1);
  localparam integer ADDR_PAIR_W = 2 * EXP_ADDR_W;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam integer OUT_LAST_BIT = RB_DATA_W;
  localparam integer OUT_ZERO_BIT = RB_DATA_W + 1;
  localparam integer OUT_W = OUT_ZERO_BIT + 1;
  localparam integer MAX_BURSTS = 32;
  localparam integer BURST_COUNT_W = $clog2(MAX_BURSTS + 1);
  localparam integer CREDIT_W = 11;
  localparam integer RECORD_BURSTS = EXP_PRB_BEATS / EXP_BURST_BEATS;
  localparam integer RECORD_BURST_W = $clog2(RECORD_BURSTS);
  localparam integer BURST_INDEX_W = RECORD_BURST_W + 1;
  localparam integer BEAT_INDEX_W = $clog2(EXP_BURST_BEATS);
  localparam integer POS_W = $clog2(EXP_PRB_BEATS) + 1;
  localparam [BUF_COUNT_W-1:0] RECORD_BEATS = EXP_PRB_BEATS[BUF_COUNT_W-1:0];
  localparam [BUF_COUNT_W-1:0] BURST_BEATS = EXP_BURST_BEATS[BUF_COUNT_W-1:0];
  localparam integer ROOM_BEATS = BUF_DEPTH - EXP_PRB_BEATS;
  localparam [BUF_COUNT_W-1:0] ROOM_LIMIT = ROOM_BEATS[BUF_COUNT_W-1:0];
  localparam [ENTRY_COUNT_W-1:0] ENTRY_LIMIT = ENTRY_DEPTH[ENTRY_COUNT_W-1:0];
  localparam [BURST_COUNT_W-1:0] BURST_LIMIT = MAX_BURSTS[BURST_COUNT_W-1:0];
  localparam [BURST_INDEX_W-1:0] ENTRY_BURST = RECORD_BURSTS[BURST_INDEX_W-1:0];
  localparam [POS_W-1:0] ENTRY_POS = EXP_PRB_BEATS[POS_W-1:0];
  localparam integer LAST_BEAT_INDEX = EXP_BURST_BEATS - 1;
  localparam [BEAT_INDEX_W-1:0] LAST_BEAT = LAST_BEAT_INDEX[BEAT_INDEX_W-1:0];
  localparam [CREDIT_W-1:0] RECORD_CREDIT = EXP_BURST_BEATS[CREDIT_W-1:0];
  localparam [EXP_AXI_LEN_W-1:0] RECORD_LEN = EXP_BURST_BEATS[EXP_AXI_LEN_W-1:0] - 1'b1;
  localparam integer BEAT_BYTES_LOG2 = $clog2(EXP_BEAT_BYTES);
  localparam [EXP_AXI_SIZE_W-1:0] BEAT_SIZE = BEAT_BYTES_LOG2[EXP_AXI_SIZE_W-1:0];
  localparam [EXP_AXI_BURST_W-1:0] BURST_INCR = 2'b01;
  localparam [EXP_AXI_CACHE_W-1:0] CACHE_BUFFERABLE = 4'b0011;
  localparam [EXP_AXI_RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam [OUT_COUNT_W:0] OUT_LIMIT = OUT_DEPTH[OUT_COUNT_W:0];

  input clk;
  input rst_n;
  input reg_dp_clear;
  input reg_flush_req;
  input keep_valid;
  input [EXP_ADDR_W-1:0] keep_rec_addr;
  input [EXP_ADDR_W-1:0] keep_ent_addr;
  input beat_valid;
  input [RB_DATA_W-1:0] beat_data;
  input entry_valid;
  input [RB_DATA_W-1:0] entry_data;
  output buf_room;
  output [EXP_ADDR_W-1:0] m_axi_awaddr;
  output [EXP_AXI_LEN_W-1:0] m_axi_awlen;
  output [EXP_AXI_SIZE_W-1:0] m_axi_awsize;
  output [EXP_AXI_BURST_W-1:0] m_axi_awburst;
  output [EXP_AXI_CACHE_W-1:0] m_axi_awcache;
  output [EXP_AXI_PROT_W-1:0] m_axi_awprot;
  output m_axi_awvalid;
  input m_axi_awready;
  output [RB_DATA_W-1:0] m_axi_wdata;
  output [EXP_STRB_W-1:0] m_axi_wstrb;
  output m_axi_wlast;
  output m_axi_wvalid;
  input m_axi_wready;
  input [EXP_AXI_RESP_W-1:0] m_axi_bresp;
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
  reg [EXP_ADDR_W-1:0] aw_addr_q;
  reg [EXP_AXI_LEN_W-1:0] aw_len_q;
  reg [BURST_INDEX_W-1:0] aw_burst_q;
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
  wire [ADDR_COUNT_W-1:0] addr_count;
  wire [ADDR_PAIR_W-1:0] addr_head;
  wire entry_empty;
  wire entry_full;
  wire [ENTRY_COUNT_W-1:0] entry_count;
  wire [RB_DATA_W-1:0] entry_head;
  wire out_empty;
  wire out_full;
  wire [OUT_COUNT_W-1:0] out_count;
  wire [OUT_W-1:0] out_head;
  wire [RB_DATA_W-1:0] buf_rdata;

  // Issue the next burst once its data is buffered
  wire aw_record = (aw_burst_q != ENTRY_BURST);
  wire aw_data_ready = aw_record ? (beats_ready_q >= BURST_BEATS)
      : (entries_ready_q != {ENTRY_COUNT_W{1'b0}});
  wire aw_issue = !addr_empty && aw_data_ready && (!aw_valid_q || m_axi_awready)
      && !flush_q && !reg_dp_clear && (bursts_open_q < BURST_LIMIT);
  wire [EXP_ADDR_W-1:0] aw_addr_next = aw_record ? {
    addr_head[ADDR_PAIR_W-1:EXP_ADDR_W+EXP_RECORD_ADDR_LSB],
    aw_burst_q[RECORD_BURST_W-1:0],
    {EXP_BURST_ADDR_LSB{1'b0}}
  } : addr_head[EXP_ADDR_W-1:0];
  wire b_take = m_axi_bvalid && b_ready_q;

  // Fetch W beats of issued bursts
  wire fetch = (credit_q != {CREDIT_W{1'b0}})
      && (({1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, fetch_valid_q}) < OUT_LIMIT);
  wire fetch_entry = (fetch_pos_q == ENTRY_POS);
  wire fetch_buf = fetch && !fetch_entry;
  wire fetch_last = fetch_entry || (fetch_pos_q[BEAT_INDEX_W-1:0] == LAST_BEAT);
  wire w_take = !out_empty && m_axi_wready;

  esm_det_regfifo #(
      .DEPTH(ADDR_DEPTH),
      .WIDTH(ADDR_PAIR_W)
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
      aw_addr_q <= {EXP_ADDR_W{1'b0}};
      aw_len_q <= {EXP_AXI_LEN_W{1'b0}};
      aw_burst_q <= {BURST_INDEX_W{1'b0}};
      bursts_open_q <= {BURST_COUNT_W{1'b0}};
    end else if (reg_dp_clear) begin
      aw_valid_q <= 1'b0;
      aw_addr_q <= {EXP_ADDR_W{1'b0}};
      aw_len_q <= {EXP_AXI_LEN_W{1'b0}};
      aw_burst_q <= {BURST_INDEX_W{1'b0}};
      bursts_open_q <= {BURST_COUNT_W{1'b0}};
    end else begin
      if (aw_issue) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= aw_addr_next;
        aw_len_q   <= aw_record ? RECORD_LEN : {EXP_AXI_LEN_W{1'b0}};
        aw_burst_q <= aw_record ? aw_burst_q + 1'b1 : {BURST_INDEX_W{1'b0}};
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
      || (addr_count != {ADDR_COUNT_W{1'b0}}) || (entry_count != {ENTRY_COUNT_W{1'b0}});
  // Record addresses are 4 KB aligned
  wire unused_addr = |addr_head[EXP_ADDR_W+EXP_RECORD_ADDR_LSB-1:EXP_ADDR_W];
  /* verilator lint_on UNUSEDSIGNAL */

  assign buf_room = (beats_reserved_q <= ROOM_LIMIT) && (entries_reserved_q < ENTRY_LIMIT);
  assign m_axi_awaddr = aw_addr_q;
  assign m_axi_awlen = aw_len_q;
  assign m_axi_awsize = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = CACHE_BUFFERABLE;
  assign m_axi_awprot = {EXP_AXI_PROT_W{1'b0}};
  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_wdata = out_head[RB_DATA_W-1:0];
  assign m_axi_wstrb = out_head[OUT_ZERO_BIT] ? {EXP_STRB_W{1'b0}} : {EXP_STRB_W{1'b1}};
  assign m_axi_wlast = !out_empty && out_head[OUT_LAST_BIT];
  assign m_axi_wvalid = !out_empty;
  assign m_axi_bready = b_ready_q;
  assign axi_quiet = flush_q && !aw_valid_q && (bursts_open_q == {BURST_COUNT_W{1'b0}})
      && (credit_q == {CREDIT_W{1'b0}}) && !fetch_valid_q && out_empty;
  assign evt_export_err = err_q;

endmodule
