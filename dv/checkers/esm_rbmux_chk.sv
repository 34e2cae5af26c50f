// Readback multiplexer checker

module esm_rbmux_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic cal_rb_req,
    input logic cal_rb_req_buf,
    input logic [5:0] cal_rb_req_words,
    input logic cal_rb_grant,
    input logic exp_rb_req,
    input logic exp_rb_req_bank,
    input logic [8:0] exp_rb_req_prb,
    input logic exp_rb_grant,
    input logic rb_req_valid,
    input logic [5:0] rb_req_words,
    input logic [15:0] rb_valid_all,
    input logic [15:0] rb_pop_all,
    input logic head_done,
    input logic head_kind_q
);

  localparam int FIFO_DEPTH = 16;
  localparam int SLICES = 16;
  localparam logic KIND_CAL = 1'b1;

  // Clients hold a request and its fields until the grant
  a_cal_held :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      cal_rb_req && !cal_rb_grant |=> cal_rb_req && $stable(cal_rb_req_buf)
      && $stable(cal_rb_req_words));

  a_exp_held :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      exp_rb_req && !exp_rb_grant |=> exp_rb_req && $stable(exp_rb_req_bank)
      && $stable(exp_rb_req_prb));

  a_cal_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_rb_req |-> cal_rb_req_words != 6'd0 && cal_rb_req_words <= 6'd32);

  // Grants follow requests, one at a time, each beside its broadcast
  a_cal_grant_req :
  assert property (@(posedge clk) disable iff (!rst_n) cal_rb_grant |-> cal_rb_req);

  a_exp_grant_req :
  assert property (@(posedge clk) disable iff (!rst_n) exp_rb_grant |-> exp_rb_req);

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(cal_rb_grant && exp_rb_grant));

  a_cal_first :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      $past(cal_rb_req) |-> !exp_rb_grant);

  a_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_req_valid == (cal_rb_grant || exp_rb_grant));

  // A pop selects one slice, which takes it with its valid, and stays until taken
  wire [SLICES-1:0] taken = rb_pop_all & rb_valid_all;

  a_pop_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rb_pop_all));

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      rb_pop_all != '0 && taken == '0 |=> rb_pop_all == $past(rb_pop_all));

  // Requests in flight by kind, and the words each slice still owes
  int h_flight;
  int cal_flight;
  int owed[SLICES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || reg_dp_clear) begin
      h_flight = 0;
      cal_flight = 0;
      for (int slice = 0; slice < SLICES; slice++) owed[slice] = 0;
    end else begin
      if (cal_rb_grant) begin
        a_cal_alone :
        assert (h_flight == 0 && cal_flight == 0)
        else $error("esm_rbmux_chk: calibration granted with %0d H requests in flight", h_flight);
      end
      if (exp_rb_grant) begin
        a_h_depth :
        assert (cal_flight == 0 && h_flight <= 1)
        else $error("esm_rbmux_chk: H granted with %0d H and %0d calibration requests in flight",
                    h_flight, cal_flight);
      end
      if (head_done) begin
        if (head_kind_q == KIND_CAL) cal_flight--;
        else h_flight--;
      end
      if (cal_rb_grant) cal_flight++;
      if (exp_rb_grant) h_flight++;
      for (int slice = 0; slice < SLICES; slice++) begin
        if (taken[slice]) owed[slice]--;
        if (rb_req_valid) owed[slice] += int'(rb_req_words);
        // A calibration request may ask more words than the FIFO holds, which the slice
        // produces as it drains, so the bound holds for H requests
        a_fifo_depth :
        assert (cal_flight != 0 || owed[slice] <= FIFO_DEPTH)
        else $error("esm_rbmux_chk: slice %0d owes %0d words", slice, owed[slice]);
      end
    end
  end

endmodule

bind esm_rbmux esm_rbmux_chk u_esm_rbmux_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .cal_rb_req(cal_rb_req),
    .cal_rb_req_buf(cal_rb_req_buf),
    .cal_rb_req_words(cal_rb_req_words),
    .cal_rb_grant(cal_rb_grant),
    .exp_rb_req(exp_rb_req),
    .exp_rb_req_bank(exp_rb_req_bank),
    .exp_rb_req_prb(exp_rb_req_prb),
    .exp_rb_grant(exp_rb_grant),
    .rb_req_valid(rb_req_valid),
    .rb_req_words(rb_req_words),
    .rb_valid_all(rb_valid_all),
    .rb_pop_all(rb_pop_all),
    .head_done(head_done),
    .head_kind_q(head_kind_q)
);
