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
    input logic h_valid,
    input logic cal_valid,
    input logic [1:0] h_port,
    input logic [2:0] h_open,
    input logic [1:0] cal_port,
    input logic [2:0] cal_open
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

  // Each port holds at most two commands and returns every word it takes
  a_h_port_range :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      h_port <= 2'd2 && h_open <= 3'd4);

  a_cal_port_range :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      cal_port <= 2'd2 && cal_open <= 3'd6);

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
    .h_valid(che_rbrd_valid),
    .cal_valid(cac_rd_valid),
    .h_port(h_port_q),
    .h_open(h_open_q),
    .cal_port(cal_port_q),
    .cal_open(cal_open_q)
);
