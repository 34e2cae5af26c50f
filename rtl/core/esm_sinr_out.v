// SINR stream output and flush

module esm_sinr_out #(
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    clk,
    rst_n,
    reg_dp_clear,
    flush,
    push,
    push_data,
    push_keep,
    push_user,
    push_last,
    level,
    m_sinr_tdata,
    m_sinr_tkeep,
    m_sinr_tuser,
    m_sinr_tlast,
    m_sinr_tvalid,
    m_sinr_tready,
    idle
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_tuser.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BEAT_W = SINR_TDATA_W + SINR_TKEEP_W + SINR_TUSER_W + 1;
  localparam integer PAYLOAD_W = BEAT_W - 1;

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;
  input wire flush;
  input wire push;
  input wire [SINR_TDATA_W-1:0] push_data;
  input wire [SINR_TKEEP_W-1:0] push_keep;
  input wire [SINR_TUSER_W-1:0] push_user;
  input wire push_last;
  output wire [COUNT_W-1:0] level;
  output wire [SINR_TDATA_W-1:0] m_sinr_tdata;
  output wire [SINR_TKEEP_W-1:0] m_sinr_tkeep;
  output wire [SINR_TUSER_W-1:0] m_sinr_tuser;
  output wire m_sinr_tlast;
  output wire m_sinr_tvalid;
  input wire m_sinr_tready;
  output wire idle;

  // Beat queue, emptied one entry a cycle during a flush or clear
  wire [BEAT_W-1:0] head;
  wire empty;
  wire out_free;
  wire load = !empty && out_free && !flush && !reg_dp_clear;

  esm_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(BEAT_W),
      .COUNT_WIDTH(COUNT_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(push && !flush && !reg_dp_clear),
      .wr_data({push_last, push_user, push_keep, push_data}),
      /* verilator lint_off PINCONNECTEMPTY */
      // The collector reserves room before it pushes
      .full(),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop(load || ((flush || reg_dp_clear) && !empty)),
      .rd_data(head),
      .empty(empty),
      .count(level)
  );

  // Output register and the packet state on the port
  reg valid_q;
  reg [PAYLOAD_W-1:0] beat_q;
  reg last_q;
  reg open_q;
  reg [SINR_TUSER_W-1:0] last_user_q;
  wire accepted = valid_q && m_sinr_tready;
  wire close_flush = flush && open_q && !valid_q;

  assign out_free = !valid_q || m_sinr_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      open_q  <= 1'b0;
    end else if (reg_dp_clear) begin
      valid_q <= 1'b0;
      open_q  <= 1'b0;
    end else begin
      if (load || close_flush) valid_q <= 1'b1;
      else if (accepted) valid_q <= 1'b0;
      if (accepted) open_q <= !last_q;
    end
  end

  // Null beat with the flush flag and the slot, PRB and occasion of the last beat
  localparam [SINR_TUSER_W-1:0] FLUSH_FLAG = {{(SINR_TUSER_W - 1) {1'b0}}, 1'b1} << STU_FLUSH_BIT;
  localparam [SINR_TUSER_W-1:0] KEEP_FIELDS = FLUSH_FLAG - 1'b1;
  wire [SINR_TUSER_W-1:0] flush_user = (last_user_q & KEEP_FIELDS) | FLUSH_FLAG;

  always @(posedge clk) begin
    if (load) beat_q <= head[PAYLOAD_W-1:0];
    else if (close_flush) beat_q <= {flush_user, {SINR_TKEEP_W{1'b0}}, {SINR_TDATA_W{1'b0}}};
    if (accepted) last_user_q <= beat_q[PAYLOAD_W-1-:SINR_TUSER_W];
  end

  // Keep TLAST in a register with reset, so that it is known before the
  // first beat like the other control outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= 1'b0;
    end else if (load) begin
      last_q <= head[BEAT_W-1];
    end else if (close_flush) begin
      last_q <= 1'b1;
    end
  end

  assign m_sinr_tdata = beat_q[SINR_TDATA_W-1:0];
  assign m_sinr_tkeep = beat_q[SINR_TDATA_W+:SINR_TKEEP_W];
  assign m_sinr_tuser = beat_q[SINR_TDATA_W+SINR_TKEEP_W+:SINR_TUSER_W];
  assign m_sinr_tlast = last_q;
  assign m_sinr_tvalid = valid_q;

  // Report idle from registers alone. The parent ANDs it with its flush
  // register, so that no input of this unit reaches an output through logic.
  assign idle = !valid_q && !open_q && empty;

endmodule
