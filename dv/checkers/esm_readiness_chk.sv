// Factor readiness checker

module esm_readiness_chk #(
    parameter int LIMIT = 2500
) (
    input logic        clk,
    input logic        rst_n,
    input logic        sch_re_valid,
    input logic [31:0] sch_re_tag,
    input logic [94:0] sch_re_ctl,
    input logic [ 9:0] ldl_ready_count
);

  localparam int KIND_LSB = 17;
  localparam int PRB_LSB = 4;
  localparam int PRB_LAST_BIT = 93;
  localparam logic [2:0] KIND_PILOT_LAST = 3'd3;
  localparam int MAX_PRB = 273;

  longint cycle;
  longint last_pilot[MAX_PRB];
  logic [9:0] counted;
  longint worst;
  int measured;

  // Record when the last pilot RE of each PRB is read out
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      counted <= '0;
      worst <= 0;
      measured <= 0;
      foreach (last_pilot[prb]) last_pilot[prb] <= -1;
    end else begin
      cycle <= cycle + 1;
      if (sch_re_valid && sch_re_tag[KIND_LSB+:3] == KIND_PILOT_LAST && sch_re_ctl[PRB_LAST_BIT]) begin
        last_pilot[sch_re_tag[PRB_LSB+:9]] <= cycle;
      end

      // Measure each PRB as the ready count passes it
      if (ldl_ready_count < counted) begin
        counted <= ldl_ready_count;
      end else if (ldl_ready_count > counted) begin
        for (int prb = int'(counted); prb < int'(ldl_ready_count); prb++) begin
          automatic longint lag = cycle - last_pilot[prb];
          if (last_pilot[prb] < 0) continue;
          measured <= measured + 1;
          if (lag > worst) worst <= lag;
          a_ready_in_time :
          assert (lag <= LIMIT)
          else $error("readiness: factor of PRB %0d ready %0d cycles after its last pilot", prb, lag);
        end
        counted <= ldl_ready_count;
      end
    end
  end

  final begin
    if (measured > 0) $display("readiness: %0d PRB factors measured, worst %0d cycles", measured, worst);
  end

endmodule

bind esm_top esm_readiness_chk u_readiness_chk (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .sch_re_valid   (sch_re_valid),
    .sch_re_tag     (sch_re_tag),
    .sch_re_ctl     (sch_re_ctl),
    .ldl_ready_count(ldl_ready_count)
);
