// Top-level port checker

module esm_top_chk (
    input logic clk,
    input logic rst_n,
    input logic slot_strobe,
    input logic [9:0] slot_number,
    input logic [511:0] m_layer_tdata,
    input logic [63:0] m_layer_tkeep,
    input logic [39:0] m_layer_tuser,
    input logic m_layer_tlast,
    input logic m_layer_tvalid,
    input logic m_layer_tready,
    input logic [255:0] m_sinr_tdata,
    input logic [31:0] m_sinr_tkeep,
    input logic [36:0] m_sinr_tuser,
    input logic m_sinr_tlast,
    input logic m_sinr_tvalid,
    input logic m_sinr_tready,
    input logic [19:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [19:0] s_axil_araddr,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [31:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic [3:0] m_axi_awcache,
    input logic [2:0] m_axi_awprot,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [255:0] m_axi_wdata,
    input logic [31:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic reg_dp_clear
);

  `include "esm_tuser.vh"
  `include "esm_option.vh"
  `include "esm_build.vh"

  // Rising edges since the reset was released, saturating
  logic [1:0] released;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) released <= 2'd0;
    else if (released != 2'd3) released <= released + 2'd1;
  end

  // Every READY and VALID output of the block
  wire [9:0] handshake_outputs = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_layer_tvalid,
    m_sinr_tvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready
  };

  // No transfer during reset and the two synchronizer cycles after it
  a_quiet_in_reset :
  assert property (@(posedge clk) (!rst_n || released < 2'd2) |-> handshake_outputs === '0);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(handshake_outputs));

  // Layer and SINR streams hold a beat until it is taken
  a_layer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_layer_tvalid && !m_layer_tready |=> m_layer_tvalid &&
      $stable({m_layer_tdata, m_layer_tkeep, m_layer_tuser, m_layer_tlast}));

  a_sinr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_sinr_tvalid && !m_sinr_tready |=> m_sinr_tvalid &&
      $stable({m_sinr_tdata, m_sinr_tkeep, m_sinr_tuser, m_sinr_tlast}));

  // No stream beat during the datapath clear
  a_no_beat_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_dp_clear |-> !m_layer_tvalid && !m_sinr_tvalid);

  // AXI4-Lite requests hold until taken
  a_axil_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr));

  a_axil_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable({s_axil_wdata, s_axil_wstrb}));

  a_axil_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr));

  // AXI4-Lite responses hold until taken
  a_axil_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));

  a_axil_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable({s_axil_rdata, s_axil_rresp}));

  // Count AXI4-Lite requests against responses
  int axil_aw_open;
  int axil_w_open;
  int axil_ar_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_aw_open <= 0;
      axil_w_open  <= 0;
      axil_ar_open <= 0;
    end else begin
      axil_aw_open <= axil_aw_open + int'(s_axil_awvalid && s_axil_awready) -
          int'(s_axil_bvalid && s_axil_bready);
      axil_w_open <= axil_w_open + int'(s_axil_wvalid && s_axil_wready) -
          int'(s_axil_bvalid && s_axil_bready);
      axil_ar_open <= axil_ar_open + int'(s_axil_arvalid && s_axil_arready) -
          int'(s_axil_rvalid && s_axil_rready);
    end
  end

  a_axil_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> axil_aw_open > 0 && axil_w_open > 0);

  a_axil_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> axil_ar_open > 0);

  // AXI4 master requests hold until taken
  a_axi_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot}));

  a_axi_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable({m_axi_wdata, m_axi_wstrb, m_axi_wlast}));

  a_axi_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(m_axi_bresp));

  // INCR bursts that stay inside one 4 KB page
  a_axi_incr :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awburst == 2'b01);

  a_axi_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> ({20'd0, m_axi_awaddr[11:0]} + ((32'(m_axi_awlen) + 1) << m_axi_awsize))
      <= 32'h1000);

  // Legal bursts of the export: 32-byte beats, records in bursts of EXP_BURST_BEATS and
  // single-beat exponent entries
  a_axi_size :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awsize == 3'd5);

  a_axi_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen == 8'd0 || m_axi_awlen == 8'(EXP_BURST_BEATS - 1));

  a_axi_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awaddr[4:0] == 5'd0);

  // No write request or data during the datapath clear
  a_axi_quiet_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_dp_clear |-> !m_axi_awvalid && !m_axi_wvalid);

  // WLAST on the last beat of every burst. Data may come before its address, as AXI4 allows:
  // the beat count of such a burst is checked against AWLEN when the address comes.
  int axi_lengths[$];
  int axi_early_beats[$];
  int axi_beat;
  logic fault_axi_wlast;
  logic fault_axi_early_length;
  wire axi_aw_fire = m_axi_awvalid && m_axi_awready;
  wire axi_w_fire = m_axi_wvalid && m_axi_wready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_lengths.delete();
      axi_early_beats.delete();
      axi_beat <= 0;
      fault_axi_wlast <= 1'b0;
      fault_axi_early_length <= 1'b0;
    end else begin
      automatic int beat = axi_beat;
      fault_axi_wlast <= 1'b0;
      fault_axi_early_length <= 1'b0;

      // Data first: bursts whose address is announced take the beat, the others are counted
      if (axi_w_fire) begin
        if (axi_lengths.size() > 0) begin
          if (m_axi_wlast != (beat == axi_lengths[0])) fault_axi_wlast <= 1'b1;
          if (m_axi_wlast || beat == axi_lengths[0]) begin
            void'(axi_lengths.pop_front());
            beat = 0;
          end else begin
            beat++;
          end
        end else if (m_axi_wlast) begin
          axi_early_beats.push_back(beat + 1);
          beat = 0;
        end else begin
          beat++;
        end
      end

      // Address: match an early burst, or wait for its data
      if (axi_aw_fire) begin
        if (axi_early_beats.size() > 0) begin
          if (axi_early_beats[0] != int'(m_axi_awlen) + 1) fault_axi_early_length <= 1'b1;
          void'(axi_early_beats.pop_front());
        end else begin
          axi_lengths.push_back(int'(m_axi_awlen));
        end
      end
      axi_beat <= beat;
    end
  end

  a_axi_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_axi_wlast);

  a_axi_early_length :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_axi_early_length);

  // Options left out of the build keep their outputs idle
  generate
    if (OPT_SINR == 0) begin : g_no_sinr
      a_sinr_idle :
      assert property (@(posedge clk) disable iff (!rst_n) m_sinr_tvalid == 1'b0);
    end
    if (OPT_EXPORT == 0) begin : g_no_export
      a_axi_idle :
      assert property (@(posedge clk) disable iff (!rst_n) !m_axi_awvalid && !m_axi_wvalid);
    end
  endgenerate

  // SINR stream: one beat per PRB in increasing order within an occasion, TLAST at its end,
  // two TKEEP bytes per layer, and the flush null beat only inside an open occasion
  wire sinr_fire = m_sinr_tvalid && m_sinr_tready;
  wire sinr_null = m_sinr_tkeep == '0;
  wire [10:0] sinr_occasion = {m_sinr_tuser[STU_SLOT_LSB+:10], m_sinr_tuser[STU_OCCASION_BIT]};
  wire [8:0] sinr_prb = m_sinr_tuser[STU_PRB_LSB+:9];

  logic sinr_open;
  logic [10:0] sinr_open_occasion;
  logic [8:0] sinr_last_prb;
  // Occasion closed by the last TLAST, forgotten at a slot strobe that may reuse its number
  logic sinr_closed;
  logic [10:0] sinr_closed_occasion;
  logic fault_sinr_keep;
  logic fault_sinr_packet;
  logic fault_sinr_prb_order;
  logic fault_sinr_null;
  logic fault_sinr_after_tlast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sinr_open <= 1'b0;
      sinr_open_occasion <= '0;
      sinr_last_prb <= '0;
      sinr_closed <= 1'b0;
      sinr_closed_occasion <= '0;
      {fault_sinr_keep, fault_sinr_packet, fault_sinr_prb_order, fault_sinr_null,
       fault_sinr_after_tlast} <= '0;
    end else begin
      {fault_sinr_keep, fault_sinr_packet, fault_sinr_prb_order, fault_sinr_null,
       fault_sinr_after_tlast} <= '0;
      if (slot_strobe) sinr_closed <= 1'b0;
      if (reg_dp_clear) begin
        sinr_open <= 1'b0;
        sinr_closed <= 1'b0;
      end else if (sinr_fire) begin
        for (int l = 0; l < 16; l++) begin
          if (!(m_sinr_tkeep[2*l+:2] inside {2'b00, 2'b11})) fault_sinr_keep <= 1'b1;
        end
        if (sinr_null) begin
          // A null beat closes the open occasion at a flush, a drop or an empty last PRB
          if (!sinr_open || !m_sinr_tlast || m_sinr_tdata != '0 ||
              sinr_occasion != sinr_open_occasion) begin
            fault_sinr_null <= 1'b1;
          end
          sinr_open <= 1'b0;
        end else begin
          if (m_sinr_tuser[STU_FLUSH_BIT]) fault_sinr_null <= 1'b1;
          if (sinr_open && sinr_occasion != sinr_open_occasion) fault_sinr_packet <= 1'b1;
          if (sinr_open && sinr_prb <= sinr_last_prb) fault_sinr_prb_order <= 1'b1;
          if (!sinr_open && sinr_closed && !slot_strobe &&
              sinr_occasion == sinr_closed_occasion) begin
            fault_sinr_after_tlast <= 1'b1;
          end
          sinr_open <= !m_sinr_tlast;
          sinr_open_occasion <= sinr_occasion;
          sinr_last_prb <= sinr_prb;
          if (m_sinr_tlast) begin
            sinr_closed <= 1'b1;
            sinr_closed_occasion <= sinr_occasion;
          end
        end
      end
    end
  end

  a_sinr_keep_groups :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_sinr_keep);

  a_sinr_occasion_whole :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_sinr_packet);

  a_sinr_prb_order :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_sinr_prb_order);

  a_sinr_null_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_sinr_null);

  a_sinr_tlast_last_prb :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_sinr_after_tlast);

  // Cover points of the options
  c_sinr_flush_null :
  cover property (@(posedge clk) disable iff (!rst_n) sinr_fire && sinr_null);

  c_sinr_stalled_in_reset :
  cover property (@(posedge clk) disable iff (!rst_n) m_sinr_tvalid && !m_sinr_tready &&
      $rose(reg_dp_clear));

  c_axi_empty_beat :
  cover property (@(posedge clk) disable iff (!rst_n) axi_w_fire && m_axi_wstrb == '0);

  c_axi_error_response :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && m_axi_bready &&
      m_axi_bresp != 2'b00);

  // Layer stream packets and per-symbol order, checked on every accepted beat
  wire layer_fire = m_layer_tvalid && m_layer_tready;
  wire layer_null = m_layer_tkeep == '0 &&
      (m_layer_tuser[LTU_FLUSH_BIT] || m_layer_tuser[LTU_DROPPED_BIT]);
  wire [3:0] layer_sc = m_layer_tuser[LTU_SC_LSB+:4];
  wire [8:0] layer_prb = m_layer_tuser[LTU_PRB_LSB+:9];
  wire [13:0] layer_symbol = m_layer_tuser[13:0];
  wire [23:0] layer_packet = {m_layer_tuser[LTU_BACKLOG_BIT], m_layer_tuser[22:0]};

  logic packet_open;
  logic [23:0] packet_id;
  logic [3:0] packet_next_sc;
  logic [63:0] packet_keep;
  logic [7:0] packet_exp;
  // Last PRB sent of every symbol, by slot and symbol number
  int symbol_last_prb[int];

  // Rule faults of the last accepted beat
  logic fault_keep_groups;
  logic fault_packet_mix;
  logic fault_sc_order;
  logic fault_tlast;
  logic fault_prb_order;
  logic fault_packet_fields;
  logic fault_null_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open <= 1'b0;
      packet_id <= '0;
      packet_next_sc <= '0;
      packet_keep <= '0;
      packet_exp <= '0;
      symbol_last_prb.delete();
      {fault_keep_groups, fault_packet_mix, fault_sc_order, fault_tlast, fault_prb_order,
       fault_packet_fields, fault_null_beat} <= '0;
    end else begin
      {fault_keep_groups, fault_packet_mix, fault_sc_order, fault_tlast, fault_prb_order,
       fault_packet_fields, fault_null_beat} <= '0;

      // A new slot with a number seen before starts its symbols afresh
      if (slot_strobe) begin
        for (int s = 0; s < 16; s++) symbol_last_prb.delete(int'({slot_number, 4'(s)}));
      end

      if (reg_dp_clear) begin
        packet_open <= 1'b0;
        symbol_last_prb.delete();
      end else if (layer_fire) begin
        for (int l = 0; l < 16; l++) begin
          if (!(m_layer_tkeep[4*l+:4] inside {4'h0, 4'hF})) fault_keep_groups <= 1'b1;
        end
        if (layer_null) begin
          // Null beat closes an open packet of the same PRB
          if (!packet_open || layer_packet != packet_id || !m_layer_tlast ||
              m_layer_tdata != '0) begin
            fault_null_beat <= 1'b1;
          end
          packet_open <= 1'b0;
        end else begin
          if (packet_open) begin
            if (layer_packet != packet_id) fault_packet_mix <= 1'b1;
            if (m_layer_tkeep != packet_keep || m_layer_tuser[LTU_EXP_LSB+:8] != packet_exp) begin
              fault_packet_fields <= 1'b1;
            end
          end else begin
            // First beat of a PRB packet: a later PRB than any of its symbol so far
            if (symbol_last_prb.exists(int'(layer_symbol)) &&
                int'(layer_prb) <= symbol_last_prb[int'(layer_symbol)]) begin
              fault_prb_order <= 1'b1;
            end
            symbol_last_prb[int'(layer_symbol)] = int'(layer_prb);
            packet_id <= layer_packet;
            packet_keep <= m_layer_tkeep;
            packet_exp <= m_layer_tuser[LTU_EXP_LSB+:8];
          end
          if (layer_sc != (packet_open ? packet_next_sc : 4'd0) || m_layer_tkeep == '0) begin
            fault_sc_order <= 1'b1;
          end
          if (m_layer_tlast != (layer_sc == 4'd11)) fault_tlast <= 1'b1;
          packet_open <= !m_layer_tlast;
          packet_next_sc <= layer_sc + 4'd1;
        end
      end
    end
  end

  a_layer_keep_groups :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_keep_groups);

  a_layer_packet_whole :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_packet_mix);

  a_layer_sc_order :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_sc_order);

  a_layer_tlast_sc11 :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_tlast);

  a_layer_prb_once_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_prb_order);

  a_layer_packet_fields :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_packet_fields);

  a_layer_null_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_null_beat);

  // Cover points of the stream rules
  c_layer_dropped_null :
  cover property (@(posedge clk) disable iff (!rst_n) layer_fire && layer_null &&
      m_layer_tuser[LTU_DROPPED_BIT]);

  c_layer_flush_null :
  cover property (@(posedge clk) disable iff (!rst_n) layer_fire && layer_null &&
      m_layer_tuser[LTU_FLUSH_BIT]);

  c_layer_backlog_beat :
  cover property (@(posedge clk) disable iff (!rst_n) layer_fire && m_layer_tuser[LTU_BACKLOG_BIT]);

  c_layer_stalled_in_reset :
  cover property (@(posedge clk) disable iff (!rst_n) m_layer_tvalid && !m_layer_tready &&
      $rose(reg_dp_clear));

endmodule

bind esm_top esm_top_chk u_esm_top_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot_strobe(slot_strobe),
    .slot_number(slot_number),
    .m_layer_tdata(m_layer_tdata),
    .m_layer_tkeep(m_layer_tkeep),
    .m_layer_tuser(m_layer_tuser),
    .m_layer_tlast(m_layer_tlast),
    .m_layer_tvalid(m_layer_tvalid),
    .m_layer_tready(m_layer_tready),
    .m_sinr_tdata(m_sinr_tdata),
    .m_sinr_tkeep(m_sinr_tkeep),
    .m_sinr_tuser(m_sinr_tuser),
    .m_sinr_tlast(m_sinr_tlast),
    .m_sinr_tvalid(m_sinr_tvalid),
    .m_sinr_tready(m_sinr_tready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot(m_axi_awprot),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .reg_dp_clear(reg_dp_clear)
);
