// Slice readback checker

module esm_rbslice_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic new_h,
    input logic new_cal,
    input logic [5:0] req_words,
    input logic [1:0] hq_count,
    input logic h_done,
    input logic h_busy,
    input logic cal_busy,
    input logic push,
    input logic pop,
    input logic [4:0] count,
    input logic [4:0] credit,
    input logic rb_valid,
    input logic rb_pop,
    input logic h_valid,
    input logic cal_valid,
    input logic hrd_req,
    input logic hrd_grant,
    input logic [12:0] hrd_addr,
    input logic crd_req,
    input logic crd_grant,
    input logic [5:0] crd_addr
);

  // Requests stay within what the readback bus promises
  a_h_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      new_h |-> hq_count < 2'd2 || h_done);

  a_cal_alone :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      new_cal |-> count == 5'd0 && !h_busy && !cal_busy);

  a_cal_words :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      new_cal |-> req_words <= 6'd32);

  // The multiplexer pops only a valid head
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear) rb_pop |-> rb_valid);

  // Reads are issued only against free FIFO entries
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      push |-> count < 5'd16 || pop);

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      {1'b0, credit} + {1'b0, count} <= 6'd16);

  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear) rb_valid == (count != 5'd0));

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear) !(h_valid && cal_valid));

  // A read request holds until it is taken
  a_hrd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      hrd_req && !hrd_grant |=> hrd_req && $stable(hrd_addr));

  a_crd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      crd_req && !crd_grant |=> crd_req && $stable(crd_addr));

endmodule

bind esm_rbslice esm_rbslice_chk u_esm_rbslice_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .new_h(new_h),
    .new_cal(new_cal),
    .req_words(req_words_q),
    .hq_count(hq_count_q),
    .h_done(h_done),
    .h_busy(h_busy),
    .cal_busy(cal_busy),
    .push(push),
    .pop(pop),
    .count(count_q),
    .credit(credit_q),
    .rb_valid(rb_valid),
    .rb_pop(rb_pop),
    .h_valid(che_rbrd_valid),
    .cal_valid(cac_rd_valid),
    .hrd_req(rbs_hrd_req),
    .hrd_grant(che_rbrd_grant),
    .hrd_addr({rbs_hrd_bank, rbs_hrd_prb, rbs_hrd_word}),
    .crd_req(rbs_crd_req),
    .crd_grant(cac_rd_grant),
    .crd_addr({rbs_crd_buf, rbs_crd_entry})
);
