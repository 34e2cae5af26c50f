// Calibration accumulator checker

module esm_calacc_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic take,
    input logic [1:0] step,
    input logic [11:0] re_index,
    input logic acc_read,
    input logic [5:0] read_addr,
    input logic [4:0] acc_valid,
    input logic [29:0] addr_pipe,
    input logic acc_write,
    input logic rd_command,
    input logic [1:0] rd_queued,
    input logic rd_grant,
    input logic rd_valid,
    input logic [7:0] rd_exp
);

  // Calibration REs come at most every second cycle
  a_re_rate :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear) take |=> !take);

  // The step stays constant within a symbol
  logic [1:0] symbol_step_q;
  logic symbol_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_seen_q <= 1'b0;
      symbol_step_q <= 2'd0;
    end else if (reg_dp_clear) begin
      symbol_seen_q <= 1'b0;
    end else if (take) begin
      symbol_seen_q <= 1'b1;
      symbol_step_q <= step;
    end
  end

  a_step_constant :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      take && re_index != 12'd0 && symbol_seen_q |-> step == symbol_step_q);

  // An entry is never read while its previous sum is still on the way to the RAM
  a_no_read_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      acc_read |-> !(acc_valid[2] && addr_pipe[12+:6] == read_addr) &&
          !(acc_valid[3] && addr_pipe[18+:6] == read_addr) &&
          !(acc_valid[4] && addr_pipe[24+:6] == read_addr));

  // The read command queue never overflows
  a_command_room :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      rd_command |-> rd_queued < 2'd2 || rd_grant);

  // A readback read takes only cycles that the accumulation leaves free
  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear) rd_grant |-> !acc_read);

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear) rd_grant |-> ##4 rd_valid);

  a_read_source :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear) rd_valid |-> $past(rd_grant, 4));

  // A 64-bit sum never needs more than a 40-bit shift
  a_exp_range :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear) rd_valid |-> rd_exp <= 8'd40);

endmodule

bind esm_calacc esm_calacc_chk u_esm_calacc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .take(take_s1),
    .step(step_s1),
    .re_index(re_s1),
    .acc_read(acc_read),
    .read_addr(acc_read_addr),
    .acc_valid(acc_valid_q),
    .addr_pipe(addr_q),
    .acc_write(acc_write),
    .rd_command(rbs_crd_valid),
    .rd_queued(rb_count_q),
    .rd_grant(cac_rd_grant),
    .rd_valid(cac_rd_valid),
    .rd_exp(cac_rd_exp)
);
