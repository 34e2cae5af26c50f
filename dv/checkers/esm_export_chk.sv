// Export unit checker

module esm_export_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic reg_flush_req,
    input logic exp_rb_req,
    input logic exp_rb_req_bank,
    input logic [8:0] exp_rb_req_prb,
    input logic exp_rb_grant,
    input logic exp_cor_rd_en,
    input logic exp_cor_rd_buf,
    input logic exp_cor_lock,
    input logic exp_cor_lock_buf,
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
    input logic m_axi_bready,
    input logic exp_quiet
);

  // Address and data payloads stay while valid and not ready
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr)
      && $stable(m_axi_awlen) && $stable(m_axi_awsize) && $stable(m_axi_awburst)
      && $stable(m_axi_awcache) && $stable(m_axi_awprot));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata)
      && $stable(m_axi_wstrb) && $stable(m_axi_wlast));

  // Burst shape: 32-byte INCR beats, 16 or 1 of them, inside one 4 KB page
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01
      && (m_axi_awlen == 8'd15 || m_axi_awlen == 8'd0) && m_axi_awaddr[4:0] == 5'd0);

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:0]} + ({5'd0, m_axi_awlen} + 13'd1) * 13'd32)
      <= 13'd4096);

  a_strobe_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> m_axi_wstrb == '1 || m_axi_wstrb == '0);

  // Nothing is presented in the hard reset or the clear. The registers take their reset value at
  // the first edge, so the hard-reset check starts at the second.
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

  a_no_valid_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_dp_clear |-> !m_axi_awvalid && !m_axi_wvalid);

  a_clear_after_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(reg_dp_clear) |-> exp_quiet);

  // The export registers the flush, so the first flush cycle may still issue a burst
  a_no_burst_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(m_axi_awvalid) |-> !$past(reg_flush_req, 2));

  a_zero_strobe_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && m_axi_wstrb == '0 |-> reg_flush_req);

  // Readback requests are held until granted
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      exp_rb_req && !exp_rb_grant |=> exp_rb_req && $stable(exp_rb_req_bank)
      && $stable(exp_rb_req_prb));

  // Corrections come from the locked buffer only
  a_lock_buffer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_cor_lock && $past(exp_cor_lock) |-> $stable(exp_cor_lock_buf));

  a_read_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_cor_rd_en |-> exp_cor_lock && exp_cor_rd_buf == exp_cor_lock_buf);

  // WLAST closes every burst on its last beat, and W follows its AW
  int unsigned burst_lengths[$];
  int unsigned beat;
  logic aw_waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_lengths.delete();
      beat = 0;
      aw_waiting = 1'b0;
    end else if (reg_dp_clear) begin
      burst_lengths.delete();
      beat = 0;
      aw_waiting = 1'b0;
    end else begin
      if (m_axi_awvalid && !aw_waiting) burst_lengths.push_back(int'(m_axi_awlen));
      aw_waiting = m_axi_awvalid && !m_axi_awready;
      if (m_axi_wvalid && m_axi_wready) begin
        a_w_after_aw :
        assert (burst_lengths.size() != 0)
        else $error("esm_export_chk: W beat before its AW");
        if (burst_lengths.size() != 0) begin
          a_wlast :
          assert (m_axi_wlast == (beat == burst_lengths[0]))
          else $error("esm_export_chk: WLAST on beat %0d of a %0d-beat burst", beat,
                      burst_lengths[0] + 1);
          if (beat == burst_lengths[0]) begin
            beat = 0;
            void'(burst_lengths.pop_front());
          end else begin
            beat = beat + 1;
          end
        end
      end
    end
  end

endmodule

bind esm_export esm_export_chk u_esm_export_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .reg_flush_req(reg_flush_req),
    .exp_rb_req(exp_rb_req),
    .exp_rb_req_bank(exp_rb_req_bank),
    .exp_rb_req_prb(exp_rb_req_prb),
    .exp_rb_grant(exp_rb_grant),
    .exp_cor_rd_en(exp_cor_rd_en),
    .exp_cor_rd_buf(exp_cor_rd_buf),
    .exp_cor_lock(exp_cor_lock),
    .exp_cor_lock_buf(exp_cor_lock_buf),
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
    .m_axi_bready(m_axi_bready),
    .exp_quiet(exp_quiet)
);
