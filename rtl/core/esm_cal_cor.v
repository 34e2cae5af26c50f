// Calibration correction RAM

module esm_cal_cor (
    clk,
    rst_n,
    reg_dp_clear,
    solve_cor_valid,
    solve_cor_sb,
    solve_cor_ant,
    solve_cor_value,
    solve_cor_copy,
    cor_ready,
    solve_done,
    solve_sb_prbs,
    cor_switch_due,
    cor_switched,
    cor_busy,
    exp_cor_rd_en,
    exp_cor_rd_buf,
    exp_cor_rd_sb,
    exp_cor_rd_ant,
    cal_cor_rd_data,
    exp_cor_lock,
    exp_cor_lock_buf,
    host_rd_en,
    host_rd_index,
    host_rd_valid,
    host_rd_data,
    cal_cor_buf,
    cal_cor_solved,
    cal_cor_sb_prbs
);

  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_desc.vh"
  `include "esm_option.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRY_W = CAL_SB_W + ANT_W;
  localparam integer ENTRIES = CAL_MAX_SUBBANDS * NUM_ANT;

  localparam [1:0] WR_IDLE = 2'd0;
  localparam [1:0] WR_READ = 2'd1;
  localparam [1:0] WR_HOLD = 2'd2;
  localparam [1:0] WR_WRITE = 2'd3;

  input clk;
  input rst_n;
  input reg_dp_clear;
  input solve_cor_valid;
  input [CAL_SB_W-1:0] solve_cor_sb;
  input [ANT_W-1:0] solve_cor_ant;
  input [COR_W-1:0] solve_cor_value;
  input solve_cor_copy;
  output cor_ready;
  input solve_done;
  input [DESC_SB_PRBS_W-1:0] solve_sb_prbs;
  output cor_switch_due;
  output cor_switched;
  output cor_busy;
  input exp_cor_rd_en;
  input exp_cor_rd_buf;
  input [CAL_SB_W-1:0] exp_cor_rd_sb;
  input [ANT_W-1:0] exp_cor_rd_ant;
  output [COR_W-1:0] cal_cor_rd_data;
  input exp_cor_lock;
  input exp_cor_lock_buf;
  input host_rd_en;
  input [ENTRY_W-1:0] host_rd_index;
  output host_rd_valid;
  output [COR_W-1:0] host_rd_data;
  output cal_cor_buf;
  output cal_cor_solved;
  output [DESC_SB_PRBS_W-1:0] cal_cor_sb_prbs;

  reg current_q;
  reg solved_q;
  reg [1:0] written_q;
  reg [DESC_SB_PRBS_W-1:0] sb_prbs_q;
  reg [1:0] state_q;
  reg [ENTRY_W-1:0] entry_q;
  reg [COR_W-1:0] value_q;
  reg finish_q;
  reg switched_q;

  wire target = ~current_q;
  // The solve writes nothing while the switch is due, so the due bit leaves without the write
  // enable and without the datapath reset, which the parent applies to it.
  wire switch_due = finish_q && (state_q == WR_IDLE);
  wire switch_now = switch_due && !solve_cor_valid;
  wire target_locked = exp_cor_lock && (exp_cor_lock_buf == target);
  wire export_on_target = exp_cor_rd_en && (exp_cor_rd_buf == target);

  // Give host reads the host copy first
  // The writer waits for a free cycle, at most one per read.
  reg host_pending_q;
  reg [ENTRY_W-1:0] host_index_q;
  reg host_valid_q;
  reg host_read_s1;
  reg host_buf_s1;
  wire host_issue = host_pending_q;
  wire copy_issue = (state_q == WR_READ) && !host_issue;
  wire write_issue = (state_q == WR_WRITE) && !host_issue && !target_locked && !export_on_target;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_pending_q <= 1'b0;
      host_index_q <= {ENTRY_W{1'b0}};
      host_read_s1 <= 1'b0;
      host_buf_s1 <= 1'b0;
      host_valid_q <= 1'b0;
    end else begin
      host_read_s1 <= host_issue;
      host_buf_s1  <= current_q;
      host_valid_q <= host_read_s1;
      if (host_rd_en) begin
        host_pending_q <= 1'b1;
        host_index_q   <= host_rd_index;
      end else if (host_issue) begin
        host_pending_q <= 1'b0;
      end
    end
  end

  // Write one entry at a time, fetching the previous correction of a flagged antenna
  wire [COR_W-1:0] host_copy_data;
  reg  [COR_W-1:0] host_data_q;
  wire [COR_W-1:0] current_value = written_q[host_buf_s1] ? host_copy_data : COR_UNITY;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WR_IDLE;
      entry_q <= {ENTRY_W{1'b0}};
      value_q <= {COR_W{1'b0}};
      finish_q <= 1'b0;
      switched_q <= 1'b0;
      current_q <= 1'b0;
      solved_q <= 1'b0;
      written_q <= 2'b00;
      sb_prbs_q <= {DESC_SB_PRBS_W{1'b0}};
    end else if (reg_dp_clear) begin
      state_q <= WR_IDLE;
      finish_q <= 1'b0;
      switched_q <= 1'b0;
    end else begin
      switched_q <= 1'b0;
      case (state_q)
        WR_IDLE: begin
          if (solve_cor_valid) begin
            entry_q <= {solve_cor_sb, solve_cor_ant};
            value_q <= solve_cor_value;
            state_q <= solve_cor_copy ? WR_READ : WR_WRITE;
          end
        end
        WR_READ: begin
          if (copy_issue) state_q <= WR_HOLD;
        end
        WR_HOLD: begin
          value_q <= current_value;
          state_q <= WR_WRITE;
        end
        WR_WRITE: begin
          if (write_issue) state_q <= WR_IDLE;
        end
        default: state_q <= WR_IDLE;
      endcase

      // Make the written buffer current once the last entry is in
      if (solve_done) finish_q <= 1'b1;
      if (switch_now) begin
        finish_q <= 1'b0;
        switched_q <= 1'b1;
        current_q <= target;
        written_q[target] <= 1'b1;
        solved_q <= 1'b1;
        sb_prbs_q <= solve_sb_prbs;
      end
    end
  end

  always @(posedge clk) begin
    if (host_read_s1) host_data_q <= current_value;
  end

  // Keep both buffers in the host copy, buffer c at 512 c + 64 sb + ant
  wire host_ce = host_issue || copy_issue || write_issue;
  wire [ENTRY_W:0] host_addr = host_issue ? {current_q, host_index_q} :
      (copy_issue ? {current_q, entry_q} : {target, entry_q});

  esm_ram_sp #(
      .DEPTH(2 * ENTRIES),
      .WIDTH(COR_W)
  ) u_host_copy (
      .clk(clk),
      .ce(host_ce),
      .we(write_issue),
      .addr(host_addr),
      .wdata(value_q),
      .rdata(host_copy_data)
  );

  // Keep one export copy per buffer
  // A buffer is written only while the export neither holds nor reads it.
  reg export_read_s1;
  reg export_buf_s1;
  reg [COR_W-1:0] export_data_s2;
  wire [COR_W-1:0] export_rdata[0:1];

  genvar copy;
  generate
    for (copy = 0; copy < 2; copy = copy + 1) begin : g_export_copy
      wire read = exp_cor_rd_en && (exp_cor_rd_buf == copy[0]);
      wire write = write_issue && (target == copy[0]);

      esm_ram_sp #(
          .DEPTH(ENTRIES),
          .WIDTH(COR_W)
      ) u_export_copy (
          .clk(clk),
          .ce(read || write),
          .we(write),
          .addr(write ? entry_q : {exp_cor_rd_sb, exp_cor_rd_ant}),
          .wdata(value_q),
          .rdata(export_rdata[copy])
      );
    end
  endgenerate

  always @(posedge clk) begin
    export_read_s1 <= exp_cor_rd_en;
    export_buf_s1  <= exp_cor_rd_buf;
    if (export_read_s1) begin
      export_data_s2 <= written_q[export_buf_s1] ? export_rdata[export_buf_s1] : COR_UNITY;
    end
  end

  assign cor_ready = (state_q == WR_IDLE);
  assign cor_switch_due = switch_due;
  assign cor_switched = switched_q;
  // The solve counts its own done pulse as busy, so this bit starts a cycle later. Taking the
  // pulse in here would pass it from an input to an output without a register.
  assign cor_busy = (state_q != WR_IDLE) || finish_q;
  assign cal_cor_rd_data = export_data_s2;
  assign host_rd_valid = host_valid_q;
  assign host_rd_data = host_data_q;
  assign cal_cor_buf = current_q;
  assign cal_cor_solved = solved_q;
  assign cal_cor_sb_prbs = sb_prbs_q;

endmodule
