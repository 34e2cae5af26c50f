// Slice descriptor bank use

module esm_slice_bank (
    clk,
    rst_n,
    reg_dp_clear,
    sch_sym_valid,
    sch_sym_dbank,
    sch_re_valid,
    sch_re_tag,
    dmp_pilot_valid,
    dmp_pilot_tag,
    che_h_valid,
    che_h_tag,
    slice_dbank_busy
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;
  input wire sch_sym_valid;
  input wire sch_sym_dbank;
  input wire sch_re_valid;
  // Only the bank bit of the tags is used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TAG_W-1:0] sch_re_tag;
  input wire dmp_pilot_valid;
  input wire [TAG_W-1:0] dmp_pilot_tag;
  input wire che_h_valid;
  input wire [TAG_W-1:0] che_h_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [1:0] slice_dbank_busy;

  // Ingest reads gain and mask when the marker arrives, at most PORT_SKEW_MAX cycles after the
  // window opens. The calibration accumulator reads its fields at the demapper output, and the
  // estimator reads its occasion's fields until the last H word leaves, which is LAT_CHE_H
  // cycles after the first pilot RE of the PRB reaches it.
  localparam integer WINDOW_SPAN = PORT_SKEW_MAX + 4;
  localparam integer RE_SPAN = LAT_DMP + 4;
  localparam integer PILOT_SPAN = LAT_DMP + LAT_CHE_H + 16;
  localparam integer SPAN_W = 8;
  localparam [SPAN_W-1:0] WINDOW_LOAD = WINDOW_SPAN[SPAN_W-1:0];
  localparam [SPAN_W-1:0] RE_LOAD = RE_SPAN[SPAN_W-1:0];
  localparam [SPAN_W-1:0] PILOT_LOAD = PILOT_SPAN[SPAN_W-1:0];

  wire [KIND_W-1:0] re_kind = sch_re_tag[TAG_KIND_LSB+:KIND_W];
  wire re_pilot = (re_kind == KIND_PILOT_FIRST) || (re_kind == KIND_PILOT_LAST);

  reg [SPAN_W-1:0] window_q[0:1];
  reg [SPAN_W-1:0] re_q[0:1];
  reg [SPAN_W-1:0] pilot_q[0:1];
  integer b;

  // Follow the symbol windows and the REs of each bank through the slice
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < 2; b = b + 1) begin
        window_q[b] <= {SPAN_W{1'b0}};
        re_q[b] <= {SPAN_W{1'b0}};
        pilot_q[b] <= {SPAN_W{1'b0}};
      end
    end else if (reg_dp_clear) begin
      for (b = 0; b < 2; b = b + 1) begin
        window_q[b] <= {SPAN_W{1'b0}};
        re_q[b] <= {SPAN_W{1'b0}};
        pilot_q[b] <= {SPAN_W{1'b0}};
      end
    end else begin
      for (b = 0; b < 2; b = b + 1) begin
        if (sch_sym_valid && (sch_sym_dbank == b[0])) begin
          window_q[b] <= WINDOW_LOAD;
        end else if (window_q[b] != {SPAN_W{1'b0}}) begin
          window_q[b] <= window_q[b] - 1'b1;
        end
        if (sch_re_valid && (sch_re_tag[TAG_DBANK_BIT] == b[0])) begin
          re_q[b] <= RE_LOAD;
        end else if (re_q[b] != {SPAN_W{1'b0}}) begin
          re_q[b] <= re_q[b] - 1'b1;
        end
        if (sch_re_valid && re_pilot && (sch_re_tag[TAG_DBANK_BIT] == b[0])) begin
          pilot_q[b] <= PILOT_LOAD;
        end else if (pilot_q[b] != {SPAN_W{1'b0}}) begin
          pilot_q[b] <= pilot_q[b] - 1'b1;
        end
      end
    end
  end

  // Register the bank of each pilot and H word
  // The spans already cover every word (the bound checker asserts it), so the registered bits only
  // hold a bank for one cycle past its last word, and no input of the unit reaches an output.
  wire pilot_bank = dmp_pilot_tag[TAG_DBANK_BIT];
  wire h_bank = che_h_tag[TAG_DBANK_BIT];
  reg [1:0] word_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_busy_q <= 2'b00;
    end else if (reg_dp_clear) begin
      word_busy_q <= 2'b00;
    end else begin
      word_busy_q[0] <= dmp_pilot_valid && !pilot_bank || che_h_valid && !h_bank;
      word_busy_q[1] <= dmp_pilot_valid && pilot_bank || che_h_valid && h_bank;
    end
  end

  // Report a bank while a window, an RE or an H word of it is in the slice
  assign slice_dbank_busy[0] = (window_q[0] != {SPAN_W{1'b0}}) || (re_q[0] != {SPAN_W{1'b0}}) ||
      (pilot_q[0] != {SPAN_W{1'b0}}) || word_busy_q[0];
  assign slice_dbank_busy[1] = (window_q[1] != {SPAN_W{1'b0}}) || (re_q[1] != {SPAN_W{1'b0}}) ||
      (pilot_q[1] != {SPAN_W{1'b0}}) || word_busy_q[1];

endmodule
