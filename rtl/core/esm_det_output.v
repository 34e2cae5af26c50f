// Detection output exponent, rounding and queue writes

module esm_det_output (
    clk,
    rst_n,
    reg_dp_clear,
    flush,
    sol_valid,
    sol_vec,
    sol_exp,
    sol_tag,
    sol_incomplete,
    sol_mask,
    sol_floored,
    live_count,
    live_pop,
    live_push,
    backlog_push,
    push_data,
    evt_live_drop,
    evt_out_sat
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_tuser.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ELEMENTS = NUM_LAYERS;
  localparam integer VAL_W = 32;
  localparam integer ELEM_W = 2 * VAL_W;
  localparam integer VEC_W = ELEMENTS * ELEM_W;
  localparam integer XEXP_W = 11;
  localparam integer NEED_W = 12;
  localparam integer SHIFT_W = 7;
  localparam integer HOLD_W = 1 + TAG_W + XEXP_W + VEC_W;
  localparam integer HOLD_DEPTH = 32;
  localparam integer QUEUE_W = 1 + LAYER_TUSER_W + NUM_LAYERS + LAYER_TDATA_W;
  localparam integer LIVE_COUNT_W = 8;
  localparam integer SYMBOL_ID_W = SLOT_W + SYM_W;
  localparam [SC_IN_PRB_W-1:0] LAST_SC = SC_PER_PRB[SC_IN_PRB_W-1:0] - 1'b1;
  localparam signed [NEED_W-1:0] EXP_LOW = -12'sd128;
  localparam signed [NEED_W-1:0] EXP_HIGH = 12'sd127;
  localparam signed [NEED_W-1:0] PEAK_BIAS = 12'sd15;
  localparam signed [SHIFT_W-1:0] RIGHT_LIMIT = 7'sd40;
  localparam signed [SHIFT_W-1:0] LEFT_LIMIT = -7'sd17;
  localparam [LIVE_COUNT_W-1:0] LIVE_LIMIT = LIVE_QUEUE_DEPTH[LIVE_COUNT_W-1:0];

  input clk;
  input rst_n;
  input reg_dp_clear;
  input flush;
  input sol_valid;
  input [VEC_W-1:0] sol_vec;
  input [XEXP_W-1:0] sol_exp;
  input [TAG_W-1:0] sol_tag;
  input sol_incomplete;
  input [NUM_LAYERS-1:0] sol_mask;
  input sol_floored;
  input [LIVE_COUNT_W-1:0] live_count;
  input live_pop;
  output live_push;
  output backlog_push;
  output [QUEUE_W-1:0] push_data;
  output evt_live_drop;
  output evt_out_sat;

  // Bit length of a magnitude
  function [5:0] bit_length;
    input [VAL_W-1:0] value;
    integer bit_index;
    begin
      bit_length = 6'd0;
      for (bit_index = 0; bit_index < VAL_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) bit_length = bit_index[5:0] + 6'd1;
      end
    end
  endfunction

  // Magnitude of one component
  function [VAL_W-1:0] magnitude;
    input signed [VAL_W-1:0] value;
    begin
      magnitude = value[VAL_W-1] ? (~value + 1'b1) : value;
    end
  endfunction

  // Write the RE into the hold RAM
  reg write_half_q;
  wire [SC_IN_PRB_W-1:0] sol_sc = sol_tag[TAG_SC_LSB+:SC_IN_PRB_W];
  wire sol_last = (sol_sc == LAST_SC);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_half_q <= 1'b0;
    else if (reg_dp_clear) write_half_q <= 1'b0;
    else if (sol_valid && sol_last) write_half_q <= !write_half_q;
  end

  // Find the peak magnitude of every layer
  reg peak_valid_q[1:4];
  reg [VAL_W-1:0] layer_peak_p1[0:ELEMENTS-1];
  reg [VAL_W-1:0] group_peak_p2[0:3];
  reg [VAL_W-1:0] peak_p3;
  reg signed [NEED_W-1:0] need_p4;
  reg signed [XEXP_W-1:0] exp_q[1:3];
  reg last_q[1:4];
  reg half_q[1:4];
  reg [NUM_LAYERS-1:0] mask_q[1:4];
  reg floored_q[1:4];

  integer layer;
  integer group;
  integer stage;
  reg [VAL_W-1:0] re_mag;
  reg [VAL_W-1:0] im_mag;
  reg [VAL_W-1:0] layer_peak[0:ELEMENTS-1];
  reg [VAL_W-1:0] group_peak[0:3];
  reg [VAL_W-1:0] total_peak;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= 4; stage = stage + 1) peak_valid_q[stage] <= 1'b0;
    end else if (reg_dp_clear) begin
      for (stage = 1; stage <= 4; stage = stage + 1) peak_valid_q[stage] <= 1'b0;
    end else begin
      peak_valid_q[1] <= sol_valid;
      for (stage = 2; stage <= 4; stage = stage + 1) peak_valid_q[stage] <= peak_valid_q[stage-1];
    end
  end

  // Reduce the magnitudes in three steps
  always @(*) begin
    for (layer = 0; layer < ELEMENTS; layer = layer + 1) begin
      re_mag = magnitude(sol_vec[layer*ELEM_W+:VAL_W]);
      im_mag = magnitude(sol_vec[layer*ELEM_W+VAL_W+:VAL_W]);
      if (!sol_mask[layer]) layer_peak[layer] = {VAL_W{1'b0}};
      else layer_peak[layer] = (re_mag > im_mag) ? re_mag : im_mag;
    end
    for (group = 0; group < 4; group = group + 1) begin
      group_peak[group] = layer_peak_p1[4*group];
      for (layer = 1; layer < 4; layer = layer + 1) begin
        if (layer_peak_p1[4*group+layer] > group_peak[group])
          group_peak[group] = layer_peak_p1[4*group+layer];
      end
    end
    total_peak = group_peak_p2[0];
    for (group = 1; group < 4; group = group + 1) begin
      if (group_peak_p2[group] > total_peak) total_peak = group_peak_p2[group];
    end
  end

  always @(posedge clk) begin
    for (layer = 0; layer < ELEMENTS; layer = layer + 1) layer_peak_p1[layer] <= layer_peak[layer];
    for (group = 0; group < 4; group = group + 1) group_peak_p2[group] <= group_peak[group];
    peak_p3 <= total_peak;
    need_p4 <= {exp_q[3][XEXP_W-1], exp_q[3]} + {{(NEED_W - 6) {1'b0}}, bit_length(
        peak_p3
    )} - PEAK_BIAS;

    exp_q[1] <= sol_exp;
    last_q[1] <= sol_last;
    half_q[1] <= write_half_q;
    mask_q[1] <= sol_mask;
    floored_q[1] <= sol_floored;
    for (stage = 2; stage <= 4; stage = stage + 1) begin
      last_q[stage] <= last_q[stage-1];
      half_q[stage] <= half_q[stage-1];
      mask_q[stage] <= mask_q[stage-1];
      floored_q[stage] <= floored_q[stage-1];
    end
    exp_q[2] <= exp_q[1];
    exp_q[3] <= exp_q[2];
  end

  // Track the PRB exponent and launch the readout
  reg signed [NEED_W-1:0] prb_need_q;
  reg first_seen_q;
  reg read_active_q;
  reg [SC_IN_PRB_W-1:0] read_index_q;
  reg read_half_q;
  reg signed [EXP_W-1:0] read_exp_q;
  reg [NUM_LAYERS-1:0] read_mask_q;
  reg read_floored_q;

  wire signed [NEED_W-1:0] running_need = (first_seen_q && (need_p4 < prb_need_q)) ? prb_need_q : need_p4;
  /* verilator lint_off UNUSEDSIGNAL */
  // The clamped exponent fits its low byte
  wire signed [NEED_W-1:0] clamped_need = (running_need < EXP_LOW) ? EXP_LOW :
      (running_need > EXP_HIGH) ? EXP_HIGH : running_need;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_need_q <= EXP_LOW;
      first_seen_q <= 1'b0;
      read_active_q <= 1'b0;
      read_index_q <= {SC_IN_PRB_W{1'b0}};
      read_half_q <= 1'b0;
      read_exp_q <= {EXP_W{1'b0}};
      read_mask_q <= {NUM_LAYERS{1'b0}};
      read_floored_q <= 1'b0;
    end else if (reg_dp_clear) begin
      prb_need_q <= EXP_LOW;
      first_seen_q <= 1'b0;
      read_active_q <= 1'b0;
      read_index_q <= {SC_IN_PRB_W{1'b0}};
      read_half_q <= 1'b0;
      read_exp_q <= {EXP_W{1'b0}};
      read_mask_q <= {NUM_LAYERS{1'b0}};
      read_floored_q <= 1'b0;
    end else begin
      if (peak_valid_q[4]) begin
        prb_need_q   <= running_need;
        first_seen_q <= !last_q[4];
      end
      if (peak_valid_q[4] && last_q[4]) begin
        read_active_q <= 1'b1;
        read_index_q <= {SC_IN_PRB_W{1'b0}};
        read_half_q <= half_q[4];
        read_exp_q <= clamped_need[EXP_W-1:0];
        read_mask_q <= mask_q[4];
        read_floored_q <= floored_q[4];
      end else if (read_active_q) begin
        read_index_q <= read_index_q + 1'b1;
        if (read_index_q == LAST_SC) read_active_q <= 1'b0;
      end
    end
  end

  wire [HOLD_W-1:0] hold_rdata;

  esm_ram_1r1w #(
      .DEPTH(HOLD_DEPTH),
      .WIDTH(HOLD_W)
  ) u_hold (
      .clk  (clk),
      .ren  (read_active_q),
      .raddr({read_half_q, read_index_q}),
      .rdata(hold_rdata),
      .wen  (sol_valid),
      .waddr({write_half_q, sol_sc}),
      .wdata({sol_incomplete, sol_tag, sol_exp, sol_vec})
  );

  // Compute the shift of every RE
  reg read_valid_r1;
  reg [SC_IN_PRB_W-1:0] index_r1;
  reg signed [EXP_W-1:0] exp_r1;
  reg [NUM_LAYERS-1:0] mask_r1;
  reg floored_r1;
  reg valid_r2;
  reg [SC_IN_PRB_W-1:0] index_r2;
  reg signed [EXP_W-1:0] exp_r2;
  reg [NUM_LAYERS-1:0] mask_r2;
  reg floored_r2;
  reg incomplete_r2;
  /* verilator lint_off UNUSEDSIGNAL */
  // The banks and the subcarrier of the tag are not part of the beat
  reg [TAG_W-1:0] tag_r2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [VEC_W-1:0] vec_r2;
  reg signed [SHIFT_W-1:0] shift_r2;

  wire signed [XEXP_W-1:0] hold_exp = hold_rdata[VEC_W+:XEXP_W];
  wire signed [NEED_W-1:0] shift_wide = {{(NEED_W - EXP_W) {exp_r1[EXP_W-1]}}, exp_r1}
      - {hold_exp[XEXP_W-1], hold_exp};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_r1 <= 1'b0;
      valid_r2 <= 1'b0;
    end else if (reg_dp_clear) begin
      read_valid_r1 <= 1'b0;
      valid_r2 <= 1'b0;
    end else begin
      read_valid_r1 <= read_active_q;
      valid_r2 <= read_valid_r1;
    end
  end

  always @(posedge clk) begin
    index_r1 <= read_index_q;
    exp_r1 <= read_exp_q;
    mask_r1 <= read_mask_q;
    floored_r1 <= read_floored_q;
    index_r2 <= index_r1;
    exp_r2 <= exp_r1;
    mask_r2 <= mask_r1;
    floored_r2 <= floored_r1;
    incomplete_r2 <= hold_rdata[HOLD_W-1];
    tag_r2 <= hold_rdata[VEC_W+XEXP_W+:TAG_W];
    vec_r2 <= hold_rdata[VEC_W-1:0];
    if (shift_wide > $signed({{(NEED_W - SHIFT_W) {1'b0}}, RIGHT_LIMIT})) shift_r2 <= RIGHT_LIMIT;
    else if (shift_wide < $signed({{(NEED_W - SHIFT_W) {1'b1}}, LEFT_LIMIT}))
      shift_r2 <= LEFT_LIMIT;
    else shift_r2 <= shift_wide[SHIFT_W-1:0];
  end

  // Round and saturate every active component
  reg beat_valid_q;
  reg [LAYER_TDATA_W-1:0] beat_data_q;
  reg [NUM_LAYERS-1:0] beat_mask_q;
  reg [LAYER_TUSER_W-1:0] beat_user_q;
  reg beat_last_q;
  reg beat_backlog_q;
  reg beat_sat_q;
  reg [SYMBOL_ID_W-1:0] beat_symbol_q;

  wire [2*ELEMENTS-1:0] component_sat;
  wire [LAYER_TDATA_W-1:0] rounded;
  genvar component;
  generate
    for (component = 0; component < 2 * ELEMENTS; component = component + 1) begin : g_round
      wire signed [VAL_W-1:0] value = vec_r2[component*VAL_W+:VAL_W];
      wire signed [VAL_W-1:0] quotient = value >>> (shift_r2 - 7'sd1);
      wire signed [VAL_W:0] right = {{2{quotient[VAL_W-1]}}, quotient[VAL_W-1:1]} + {{VAL_W{1'b0}}, quotient[0]};
      wire signed [VAL_W+16:0] left = {{17{value[VAL_W-1]}}, value} <<< (-shift_r2);
      wire signed [VAL_W+16:0] result = (shift_r2 > 7'sd0) ? {{16{right[VAL_W]}}, right} : left;
      wire over = (result > 49'sd32767);
      wire under = (result < -49'sd32768);
      wire active = mask_r2[component/2];
      assign component_sat[component] = active && (over || under);
      assign rounded[component*IQ_W+:IQ_W] = !active ? {IQ_W{1'b0}} :
          over ? 16'h7fff : under ? 16'h8000 : result[IQ_W-1:0];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_valid_q <= 1'b0;
    else if (reg_dp_clear) beat_valid_q <= 1'b0;
    else beat_valid_q <= valid_r2;
  end

  always @(posedge clk) begin
    beat_data_q <= rounded;
    beat_mask_q <= mask_r2;
    beat_user_q <= {
      (tag_r2[TAG_KIND_LSB+:KIND_W] == KIND_BACKLOG),
      2'b00,
      incomplete_r2,
      floored_r2,
      exp_r2,
      index_r2,
      tag_r2[TAG_PRB_LSB+:PRB_W],
      tag_r2[TAG_SYM_LSB+:SYM_W],
      tag_r2[TAG_SLOT_LSB+:SLOT_W]
    };
    beat_last_q <= (index_r2 == LAST_SC);
    beat_backlog_q <= (tag_r2[TAG_KIND_LSB+:KIND_W] == KIND_BACKLOG);
    beat_sat_q <= |component_sat;
    beat_symbol_q <= {tag_r2[TAG_SLOT_LSB+:SLOT_W], tag_r2[TAG_SYM_LSB+:SYM_W]};
  end

  // Write the queues, dropping the rest of an overflowing live symbol
  // The queue writes and their data come from registers alone. The parent holds them back while
  // the flush is high, and the live queue's full flag is found a cycle ahead from its count and
  // this cycle's write and pop.
  reg dropping_q;
  reg [SYMBOL_ID_W-1:0] drop_symbol_q;
  reg live_full_q;
  reg evt_drop_q;
  reg evt_sat_q;

  wire beat_live = beat_valid_q && !beat_backlog_q;
  wire in_dropped_symbol = dropping_q && (drop_symbol_q == beat_symbol_q);
  wire drop_beat = beat_live && !in_dropped_symbol && live_full_q;
  wire drop_now = drop_beat && !flush;
  wire first_beat = (beat_user_q[LTU_SC_LSB+:SC_IN_PRB_W] == {SC_IN_PRB_W{1'b0}});
  wire null_beat = drop_beat && !first_beat;
  wire live_pushed = live_push && !flush;
  wire [LIVE_COUNT_W-1:0] live_count_next = live_count + {{(LIVE_COUNT_W - 1) {1'b0}}, live_pushed}
      - {{(LIVE_COUNT_W - 1) {1'b0}}, live_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropping_q <= 1'b0;
      drop_symbol_q <= {SYMBOL_ID_W{1'b0}};
      live_full_q <= 1'b0;
      evt_drop_q <= 1'b0;
      evt_sat_q <= 1'b0;
    end else if (reg_dp_clear) begin
      dropping_q <= 1'b0;
      drop_symbol_q <= {SYMBOL_ID_W{1'b0}};
      live_full_q <= 1'b0;
      evt_drop_q <= 1'b0;
      evt_sat_q <= 1'b0;
    end else begin
      if (drop_now) begin
        dropping_q <= 1'b1;
        drop_symbol_q <= beat_symbol_q;
      end
      live_full_q <= (live_count_next >= LIVE_LIMIT);
      evt_drop_q  <= drop_now;
      evt_sat_q   <= beat_valid_q && beat_sat_q;
    end
  end

  wire [LAYER_TUSER_W-1:0] null_user = beat_user_q | ({{(LAYER_TUSER_W - 1) {1'b0}}, 1'b1} << LTU_DROPPED_BIT);

  assign live_push = beat_live && !in_dropped_symbol && (!live_full_q || null_beat);
  assign backlog_push = beat_valid_q && beat_backlog_q;
  assign push_data = null_beat ? {1'b1, null_user, {NUM_LAYERS{1'b0}}, {LAYER_TDATA_W{1'b0}}} :
      {beat_last_q, beat_user_q, beat_mask_q, beat_data_q};
  assign evt_live_drop = evt_drop_q;
  assign evt_out_sat = evt_sat_q;

endmodule
