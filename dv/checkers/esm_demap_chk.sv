// RE demapper checker

module esm_demap_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic sch_re_valid,
    input logic [31:0] sch_re_tag,
    input logic dmp_rd_en,
    input logic dmp_pilot_valid,
    input logic dmp_pilot_ok,
    input logic [127:0] dmp_pilot_y,
    input logic [15:0] dmp_pilot_exp,
    input logic [31:0] dmp_pilot_tag,
    input logic dmp_data_valid,
    input logic dmp_data_ok,
    input logic [127:0] dmp_data_y,
    input logic [15:0] dmp_data_exp,
    input logic [31:0] dmp_data_tag,
    input logic buf_write,
    input logic [1:0] buf_write_region,
    input logic buf_read,
    input logic [1:0] buf_read_region
);

  localparam int LATENCY = 6;

  logic [2:0] kind;
  logic read_kind;
  logic pilot_kind;
  logic data_kind;
  logic [LATENCY-1:0] pilot_pipe;
  logic [LATENCY-1:0] data_pipe;
  logic read_pipe;
  logic [31:0] tag_pipe[LATENCY];

  // Expected outputs from the issue
  assign kind = sch_re_tag[19:17];
  assign read_kind = sch_re_valid && (kind inside {3'd0, 3'd2, 3'd3, 3'd4, 3'd6});
  assign pilot_kind = sch_re_valid && (kind inside {3'd2, 3'd3, 3'd4});
  assign data_kind = sch_re_valid && (kind inside {3'd0, 3'd1});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_pipe <= '0;
      data_pipe  <= '0;
      read_pipe  <= 1'b0;
    end else if (reg_dp_clear) begin
      pilot_pipe <= '0;
      data_pipe  <= '0;
      read_pipe  <= 1'b0;
    end else begin
      pilot_pipe <= {pilot_pipe[LATENCY-2:0], pilot_kind};
      data_pipe  <= {data_pipe[LATENCY-2:0], data_kind};
      read_pipe  <= read_kind;
    end
  end

  always_ff @(posedge clk) begin
    tag_pipe[0] <= sch_re_tag;
    for (int i = 1; i < LATENCY; i++) tag_pipe[i] <= tag_pipe[i-1];
  end

  // Issue rate
  a_issue_rate :
  assert property (@(posedge clk) disable iff (!rst_n) sch_re_valid |=> !sch_re_valid);

  // Read request and fixed latency
  a_read_request :
  assert property (@(posedge clk) disable iff (!rst_n) dmp_rd_en == read_pipe);

  a_pilot_latency :
  assert property (@(posedge clk) disable iff (!rst_n) dmp_pilot_valid == pilot_pipe[LATENCY-1]);

  a_data_latency :
  assert property (@(posedge clk) disable iff (!rst_n) dmp_data_valid == data_pipe[LATENCY-1]);

  a_pilot_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmp_pilot_valid |-> dmp_pilot_tag == tag_pipe[LATENCY-1]);

  a_data_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmp_data_valid |-> dmp_data_tag == tag_pipe[LATENCY-1]);

  a_one_path :
  assert property (@(posedge clk) disable iff (!rst_n) !(dmp_pilot_valid && dmp_data_valid));

  // Zero samples without ok
  a_pilot_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dmp_pilot_valid && !dmp_pilot_ok) |-> (dmp_pilot_y == '0) && (dmp_pilot_exp == '0));

  a_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dmp_data_valid && !dmp_data_ok) |-> (dmp_data_y == '0) && (dmp_data_exp == '0));

  // RE buffer regions never read and written together
  a_region_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(buf_write && buf_read && (buf_write_region == buf_read_region)));

endmodule

bind esm_demap esm_demap_chk u_esm_demap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .sch_re_valid(sch_re_valid),
    .sch_re_tag(sch_re_tag),
    .dmp_rd_en(dmp_rd_en),
    .dmp_pilot_valid(dmp_pilot_valid),
    .dmp_pilot_ok(dmp_pilot_ok),
    .dmp_pilot_y(dmp_pilot_y),
    .dmp_pilot_exp(dmp_pilot_exp),
    .dmp_pilot_tag(dmp_pilot_tag),
    .dmp_data_valid(dmp_data_valid),
    .dmp_data_ok(dmp_data_ok),
    .dmp_data_y(dmp_data_y),
    .dmp_data_exp(dmp_data_exp),
    .dmp_data_tag(dmp_data_tag),
    .buf_write(buf_write_s6),
    .buf_write_region(wr_region_s6),
    .buf_read(class_s4[3]),
    .buf_read_region(rd_region_s4)
);
