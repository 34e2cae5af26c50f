// Event counters, status and interrupt

module esm_regs_events (
    clk,
    rst_n,
    evt_misalign,
    evt_sat,
    evt_reset_discard,
    evt_strobe_err,
    evt_tag_err,
    evt_incomplete,
    evt_floor,
    evt_live_drop,
    evt_no_factor,
    evt_backlog_discard,
    evt_out_sat,
    evt_sinr_drop,
    evt_export_abort,
    evt_export_err,
    evt_cal_done,
    evt_cal_skip,
    evt_cal_sat,
    dp_done,
    cnt_clear,
    status_clear,
    mask_write,
    mask_data,
    rd_word,
    rd_data,
    status,
    irq_mask,
    irq
);

  // Include files are shared by every unit, so most of their names go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_build.vh"
  `include "esm_regmap.vh"
  `include "esm_regs_words.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SINGLE_BASE = 0;
  localparam integer MISALIGN_BASE = REG_CNT_SINGLES;
  localparam integer DISCARD_BASE = MISALIGN_BASE + NUM_SLICES;
  localparam integer SAT_BASE = DISCARD_BASE + NUM_SLICES;
  localparam integer COUNTERS = SAT_BASE + NUM_ANT;
  localparam integer SINGLE_CLASSES = REG_STATUS_DP_DONE_BIT - REG_STATUS_STROBE_ERR_BIT;
  localparam [WORD_W-1:0] W_DISCARD = REG_CNT_RESET_DISCARD_BASE[ADDR_REGION_LSB-1:ADDR_WORD_LSB];

  input clk;
  input rst_n;
  input [NUM_SLICES-1:0] evt_misalign;
  input [NUM_ANT-1:0] evt_sat;
  input [NUM_SLICES-1:0] evt_reset_discard;
  input evt_strobe_err;
  input evt_tag_err;
  input evt_incomplete;
  input evt_floor;
  input evt_live_drop;
  input evt_no_factor;
  input evt_backlog_discard;
  input evt_out_sat;
  input evt_sinr_drop;
  input evt_export_abort;
  input evt_export_err;
  input evt_cal_done;
  input evt_cal_skip;
  input evt_cal_sat;
  input dp_done;
  input cnt_clear;
  input [REG_STATUS_W-1:0] status_clear;
  input mask_write;
  input [REG_STATUS_W-1:0] mask_data;
  input [WORD_W-1:0] rd_word;
  output reg [REG_DATA_W-1:0] rd_data;
  output reg [REG_STATUS_W-1:0] status;
  output reg [REG_STATUS_W-1:0] irq_mask;
  output reg irq;

  reg [COUNTERS-1:0] event_q;
  reg [REG_DATA_W-1:0] count_q[0:COUNTERS-1];
  reg [REG_DATA_W-1:0] read_value;
  integer index;

  // Leave out the events of units that the build does not have
  wire sinr_drop = evt_sinr_drop && (OPT_SINR != 0);
  wire export_abort = evt_export_abort && (OPT_EXPORT != 0);
  wire export_err = evt_export_err && (OPT_EXPORT != 0);
  wire cal_done = evt_cal_done && (OPT_CAL != 0);
  wire cal_skip = evt_cal_skip && (OPT_CAL != 0);
  wire cal_sat = evt_cal_sat && (OPT_CAL != 0);

  // Register the event pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= {COUNTERS{1'b0}};
    end else begin
      event_q <= {
        evt_sat,
        evt_reset_discard,
        evt_misalign,
        cal_sat,
        cal_skip,
        cal_done,
        export_err,
        export_abort,
        sinr_drop,
        evt_out_sat,
        evt_backlog_discard,
        evt_no_factor,
        evt_live_drop,
        evt_floor,
        evt_incomplete,
        evt_tag_err,
        evt_strobe_err
      };
    end
  end

  // Count, saturating, and restart from the current event on a clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < COUNTERS; index = index + 1) count_q[index] <= {REG_DATA_W{1'b0}};
    end else begin
      for (index = 0; index < COUNTERS; index = index + 1) begin
        if (cnt_clear) begin
          count_q[index] <= {{(REG_DATA_W - 1) {1'b0}}, event_q[index]};
        end else if (event_q[index] && (count_q[index] != {REG_DATA_W{1'b1}})) begin
          count_q[index] <= count_q[index] + 1'b1;
        end
      end
    end
  end

  // Gather the event classes
  wire [REG_STATUS_W-1:0] class_event = {
    dp_done,
    event_q[SINGLE_BASE+:SINGLE_CLASSES],
    |event_q[DISCARD_BASE+:NUM_SLICES],
    |event_q[SAT_BASE+:NUM_ANT],
    |event_q[MISALIGN_BASE+:NUM_SLICES]
  };

  // Keep sticky status, mask and interrupt
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= {REG_STATUS_W{1'b0}};
      irq_mask <= REG_IRQ_MASK_RESET[REG_STATUS_W-1:0];
      irq <= 1'b0;
    end else begin
      status <= (status & ~status_clear) | class_event;
      if (mask_write) irq_mask <= mask_data;
      irq <= |(status & irq_mask);
    end
  end

  // Select a counter for the read path
  always @(*) begin
    read_value = {REG_DATA_W{1'b0}};
    for (index = 0; index < REG_CNT_SINGLES; index = index + 1) begin
      if (rd_word == W_CNT_SINGLE + index[WORD_W-1:0]) read_value = count_q[SINGLE_BASE+index];
    end
    for (index = 0; index < NUM_SLICES; index = index + 1) begin
      if (rd_word == W_CNT_MISALIGN + index[WORD_W-1:0]) read_value = count_q[MISALIGN_BASE+index];
      if (rd_word == W_DISCARD + index[WORD_W-1:0]) read_value = count_q[DISCARD_BASE+index];
    end
    for (index = 0; index < NUM_ANT; index = index + 1) begin
      if (rd_word == W_CNT_SAT + index[WORD_W-1:0]) read_value = count_q[SAT_BASE+index];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data <= {REG_DATA_W{1'b0}};
    end else begin
      rd_data <= read_value;
    end
  end

endmodule
