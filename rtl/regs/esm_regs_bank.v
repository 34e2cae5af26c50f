// Register file bank state and datapath reset sequence

module esm_regs_bank (
    clk,
    rst_n,
    swap_now,
    commit_cmd,
    commit_point,
    commit_pass,
    check_fails,
    uncommit_ok,
    release_now,
    shadow_writable,
    dp_request,
    dp_idle,
    dp_finish,
    det_quiet,
    sinr_quiet,
    exp_quiet,
    active_q,
    shadow_state_q,
    active_valid_q,
    swap_count_q,
    commit_code_q,
    commit_fails_q,
    swap_q,
    dp_state_q,
    dp_count_q,
    dp_done_q,
    dp_clear_next
);

  // Include files are shared by every unit, so most of their names go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_desc.vh"
  `include "esm_build.vh"
  `include "esm_regmap.vh"
  `include "esm_regs_words.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DP_CLEAR_CYCLES = 16;
  localparam integer DP_CLEAR_LAST = DP_CLEAR_CYCLES - 1;
  localparam [DP_COUNT_W-1:0] DP_CLEAR_LOAD = DP_CLEAR_LAST[DP_COUNT_W-1:0];
  localparam [REG_COMMIT_FAILS_W-1:0] BANK_BUSY_FAIL = 1 << REG_COMMIT_BANK_BUSY;

  input clk;
  input rst_n;

  // Bank events of this cycle
  input swap_now;
  input commit_cmd;
  input commit_point;
  input commit_pass;
  input [REG_COMMIT_FAILS_W-1:0] check_fails;
  input uncommit_ok;
  input release_now;
  input shadow_writable;

  // Datapath reset request and state
  input dp_request;
  input dp_idle;
  input dp_finish;
  input det_quiet;
  input sinr_quiet;
  input exp_quiet;

  // Bank state
  output reg active_q;
  output reg [REG_BANK_SHADOW_STATE_W-1:0] shadow_state_q;
  output reg active_valid_q;
  output reg [REG_BANK_SWAP_COUNT_W-1:0] swap_count_q;
  output reg [REG_COMMIT_CODE_W-1:0] commit_code_q;
  output reg [REG_COMMIT_FAILS_W-1:0] commit_fails_q;
  output reg swap_q;

  // Datapath reset state
  output reg [DP_STATE_W-1:0] dp_state_q;
  output reg [DP_COUNT_W-1:0] dp_count_q;
  output reg dp_done_q;
  output dp_clear_next;

  reg dp_quiet_q;

  // Lowest failing code
  function [REG_COMMIT_CODE_W-1:0] lowest_code;
    input [REG_COMMIT_FAILS_W-1:0] fails;
    integer code;
    begin
      lowest_code = REG_COMMIT_OK;
      for (code = REG_COMMIT_FAILS_W - 1; code > 0; code = code - 1) begin
        if (fails[code]) lowest_code = code[REG_COMMIT_CODE_W-1:0];
      end
    end
  endfunction

  // Move the banks between states
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      shadow_state_q <= REG_BANK_WRITABLE;
      active_valid_q <= 1'b0;
      swap_count_q <= {REG_BANK_SWAP_COUNT_W{1'b0}};
      commit_code_q <= REG_COMMIT_OK;
      commit_fails_q <= {REG_COMMIT_FAILS_W{1'b0}};
    end else begin
      if (swap_now) begin
        active_q <= !active_q;
        shadow_state_q <= REG_BANK_RETIRING;
        active_valid_q <= 1'b1;
        swap_count_q <= swap_count_q + 1'b1;
      end else if (commit_pass) begin
        shadow_state_q <= REG_BANK_COMMITTED;
      end else if (uncommit_ok) begin
        shadow_state_q <= REG_BANK_WRITABLE;
      end else if (release_now) begin
        shadow_state_q <= REG_BANK_WRITABLE;
      end

      // Record the commit result
      if (commit_cmd && !shadow_writable) begin
        commit_code_q  <= REG_COMMIT_BANK_BUSY;
        commit_fails_q <= BANK_BUSY_FAIL;
      end else if (commit_point) begin
        commit_code_q  <= lowest_code(check_fails);
        commit_fails_q <= check_fails;
      end
    end
  end

  // Announce the swap from registers, one cycle after its strobe

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_q <= 1'b0;
    end else begin
      swap_q <= swap_now;
    end
  end

  // Run the datapath reset sequence
  wire all_quiet = det_quiet && (sinr_quiet || (OPT_SINR == 0)) && (exp_quiet || (OPT_EXPORT == 0));

  // Decode the clear state of the next cycle, for registered copies of the clear flag
  assign dp_clear_next = ((dp_state_q == DP_STOP) && dp_quiet_q) ||
      ((dp_state_q == DP_CLEAR) && !dp_finish);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_state_q <= DP_IDLE;
      dp_count_q <= {DP_COUNT_W{1'b0}};
      dp_quiet_q <= 1'b0;
      dp_done_q  <= 1'b0;
    end else begin
      dp_quiet_q <= !dp_idle && all_quiet;
      case (dp_state_q)
        DP_IDLE: begin
          if (dp_request) begin
            dp_state_q <= DP_STOP;
            dp_done_q  <= 1'b0;
          end
        end
        DP_STOP: begin
          if (dp_quiet_q) begin
            dp_state_q <= DP_CLEAR;
            dp_count_q <= DP_CLEAR_LOAD;
          end
        end
        default: begin
          dp_count_q <= dp_count_q - 1'b1;
          if (dp_finish) begin
            dp_state_q <= DP_IDLE;
            dp_done_q  <= 1'b1;
          end
        end
      endcase
    end
  end

endmodule
