// Port ingest

module esm_ingest (
    clk,
    rst_n,
    reg_dp_clear,
    s_tdata,
    s_tuser,
    s_tvalid,
    sch_sym_valid,
    sch_sym_num,
    sch_sym_slot,
    sch_sym_cp,
    sch_sym_size,
    sch_sym_cadence,
    sch_sym_dbank,
    sch_sym_type,
    reg_slice_gain0,
    reg_slice_gain1,
    reg_slice_mask0,
    reg_slice_mask1,
    reg_intake_stop,
    ing_valid,
    ing_data,
    ing_first,
    ing_last,
    ing_abort,
    ing_size,
    ing_sym,
    ing_slot,
    evt_misalign,
    evt_sat,
    evt_reset_discard
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input reg_dp_clear;
  input [CPLX_W-1:0] s_tdata;
  input [4:0] s_tuser;
  input s_tvalid;
  input sch_sym_valid;
  input [SYM_W-1:0] sch_sym_num;
  input [SLOT_W-1:0] sch_sym_slot;
  input [CP_W-1:0] sch_sym_cp;
  input [FFT_SIZE_W-1:0] sch_sym_size;
  input [CADENCE_W-1:0] sch_sym_cadence;
  input sch_sym_dbank;
  input [SYMT_W-1:0] sch_sym_type;
  input [ANT_PER_SLICE*GAIN_W-1:0] reg_slice_gain0;
  input [ANT_PER_SLICE*GAIN_W-1:0] reg_slice_gain1;
  input [ANT_PER_SLICE-1:0] reg_slice_mask0;
  input [ANT_PER_SLICE-1:0] reg_slice_mask1;
  input reg_intake_stop;
  output reg ing_valid;
  output reg [CPLX_W-1:0] ing_data;
  output reg ing_first;
  output reg ing_last;
  output reg ing_abort;
  output reg [FFT_SIZE_W-1:0] ing_size;
  output reg [SYM_W-1:0] ing_sym;
  output reg [SLOT_W-1:0] ing_slot;
  output reg evt_misalign;
  output reg [ANT_PER_SLICE-1:0] evt_sat;
  output reg evt_reset_discard;

  // Counter widths and number formats
  localparam integer AGE_W = 7;
  localparam integer INDEX_W = 15;
  localparam integer MERGE_W = 8;
  localparam [AGE_W-1:0] SKEW_LIMIT = PORT_SKEW_MAX[AGE_W-1:0];
  localparam integer MERGE_GAP = 2 * PORT_SKEW_MAX + 2;
  localparam [MERGE_W-1:0] MERGE_CYCLES = MERGE_GAP[MERGE_W-1:0];
  localparam integer PRODUCT_W = IQ_W + GAIN_W + 1;
  localparam integer ROUNDED_W = PRODUCT_W - GAIN_FRAC;
  localparam [INDEX_W-1:0] BODY_1024 = 15'd4096;
  localparam [INDEX_W-1:0] BODY_2048 = 15'd8192;
  localparam [INDEX_W-1:0] BODY_4096 = 15'd16384;
  localparam integer META_W = FFT_SIZE_W + SYM_W + SLOT_W;
  localparam integer SPAN_W = 18;
  localparam [SPAN_W-1:0] SKEW_SPAN = PORT_SKEW_MAX[SPAN_W-1:0];
  localparam [ROUNDED_W-1:0] IQ_MAX = {{(ROUNDED_W - IQ_W + 1) {1'b0}}, {(IQ_W - 1) {1'b1}}};
  localparam [ROUNDED_W-1:0] IQ_MIN = {{(ROUNDED_W - IQ_W + 1) {1'b1}}, {(IQ_W - 1) {1'b0}}};
  localparam [PRODUCT_W-1:0] ROUND_HALF = {
    {(PRODUCT_W - GAIN_FRAC) {1'b0}}, 1'b1, {(GAIN_FRAC - 1) {1'b0}}
  };

  integer ant;

  // Input registers
  reg tvalid_s0;
  reg [CPLX_W-1:0] tdata_s0;
  reg [4:0] tuser_s0;
  reg stop_s0;
  reg pulse_s0;
  reg [SYM_W-1:0] pulse_num_s0;
  reg [SLOT_W-1:0] pulse_slot_s0;
  reg [CP_W-1:0] pulse_cp_s0;
  reg [FFT_SIZE_W-1:0] pulse_size_s0;
  reg pulse_bank_s0;
  reg [SYMT_W-1:0] pulse_type_s0;
  reg [CADENCE_W-1:0] pulse_cadence_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid_s0 <= 1'b0;
      tuser_s0  <= 5'd0;
      stop_s0   <= 1'b0;
      pulse_s0  <= 1'b0;
    end else begin
      tvalid_s0 <= s_tvalid;
      tuser_s0  <= s_tuser;
      stop_s0   <= reg_intake_stop || reg_dp_clear;
      pulse_s0  <= sch_sym_valid;
    end
  end

  always @(posedge clk) begin
    tdata_s0 <= s_tdata;
    pulse_num_s0 <= sch_sym_num;
    pulse_slot_s0 <= sch_sym_slot;
    pulse_cp_s0 <= sch_sym_cp;
    pulse_size_s0 <= sch_sym_size;
    pulse_bank_s0 <= sch_sym_dbank;
    pulse_type_s0 <= sch_sym_type;
    pulse_cadence_s0 <= sch_sym_cadence;
  end

  // Window, waiting marker and symbol state
  reg win_open_q;
  reg [AGE_W-1:0] win_age_q;
  reg [SYM_W-1:0] win_num_q;
  reg [SLOT_W-1:0] win_slot_q;
  reg [CP_W-1:0] win_cp_q;
  reg [FFT_SIZE_W-1:0] win_size_q;
  reg win_bank_q;
  reg [SYMT_W-1:0] win_type_q;
  reg [CADENCE_W-1:0] win_cadence_q;
  reg mark_wait_q;
  reg [AGE_W-1:0] mark_age_q;
  reg [SYM_W-1:0] mark_num_q;
  reg [INDEX_W-1:0] index_q;
  reg sym_active_q;
  reg sym_pass_q;
  reg sym_sent_q;
  reg [INDEX_W-1:0] sym_cp_end_q;
  reg [INDEX_W-1:0] sym_last_q;
  reg [META_W-1:0] sym_meta_q;
  reg [GAIN_W-1:0] gain_q[0:ANT_PER_SLICE-1];
  reg [ANT_PER_SLICE-1:0] mask_q;
  reg [MERGE_W-1:0] merge_q;
  reg [CADENCE_W-1:0] sym_cadence_q;
  reg [SPAN_W-1:0] sym_elapsed_q;
  reg [SPAN_W-1:0] sym_limit_q;
  reg sym_settled_q;

  // Classify the cycle
  wire marker_s0 = tvalid_s0 && tuser_s0[0] && !stop_s0;
  wire pulse_live_s0 = pulse_s0 && !stop_s0;
  wire [SYM_W-1:0] marker_num_s0 = tuser_s0[4:1];
  wire [INDEX_W-1:0] index_now_s0 = marker_s0 ? {INDEX_W{1'b0}} : index_q;
  wire [INDEX_W-1:0] seen_s0 = index_now_s0 + {{(INDEX_W - 1) {1'b0}}, tvalid_s0};

  // Window seen by a marker in this cycle, a new pulse first
  wire [SYM_W-1:0] cur_num_s0 = pulse_live_s0 ? pulse_num_s0 : win_num_q;
  wire [CP_W-1:0] cur_cp_s0 = pulse_live_s0 ? pulse_cp_s0 : win_cp_q;
  wire [SLOT_W-1:0] cur_slot_s0 = pulse_live_s0 ? pulse_slot_s0 : win_slot_q;
  wire [FFT_SIZE_W-1:0] cur_size_s0 = pulse_live_s0 ? pulse_size_s0 : win_size_q;
  wire cur_bank_s0 = pulse_live_s0 ? pulse_bank_s0 : win_bank_q;
  wire [SYMT_W-1:0] cur_type_s0 = pulse_live_s0 ? pulse_type_s0 : win_type_q;
  wire [CADENCE_W-1:0] cur_cadence_s0 = pulse_live_s0 ? pulse_cadence_s0 : win_cadence_q;
  wire [AGE_W-1:0] cur_age_s0 = pulse_live_s0 ? {AGE_W{1'b0}} : win_age_q;
  wire [INDEX_W-1:0] cur_cp_end_s0 = {{(INDEX_W - CP_W - 2) {1'b0}}, cur_cp_s0, 2'b00};
  wire cp_ok_s0 = seen_s0 <= cur_cp_end_s0;

  // Match a new marker against the open window
  wire window_s0 = pulse_live_s0 || win_open_q;
  wire mark_hit_s0 = marker_s0 && window_s0 && (marker_num_s0 == cur_num_s0) && cp_ok_s0;
  wire mark_miss_s0 = marker_s0 && window_s0 && !mark_hit_s0;

  // Match a new pulse against the waiting marker
  wire wait_hit_s0 = !marker_s0 && pulse_live_s0 && mark_wait_q && (mark_num_q == pulse_num_s0) &&
      cp_ok_s0;
  wire wait_miss_s0 = !marker_s0 && pulse_live_s0 && mark_wait_q && !wait_hit_s0;
  wire accept_s0 = mark_hit_s0 || wait_hit_s0;

  // Age out the window and the waiting marker
  wire win_expire_s0 = win_open_q && (win_age_q == SKEW_LIMIT) && !pulse_live_s0 && !mark_hit_s0;
  wire win_replace_s0 = win_open_q && pulse_live_s0;
  wire win_drop_s0 = (win_expire_s0 || win_replace_s0) && (win_type_q != SYMT_EMPTY);
  wire mark_expire_s0 = mark_wait_q && !marker_s0 && !pulse_live_s0 && (mark_age_q == SKEW_LIMIT);
  wire mark_replace_s0 = mark_wait_q && marker_s0;

  // Close a symbol whose last body sample is overdue
  // The deadline is the latest cycle at which a port lagging by PORT_SKEW_MAX delivers the
  // last body sample, so a port that stops inside a symbol cannot hold it open.
  wire deadline_s0 = sym_settled_q && (sym_elapsed_q == sym_limit_q);
  wire last_due_s0 = tvalid_s0 && (index_q == sym_last_q);
  wire timeout_s0 = sym_active_q && deadline_s0 && !marker_s0 && !stop_s0 && !last_due_s0;

  // Cut the symbol in progress
  wire cut_s0 = sym_active_q && (marker_s0 || stop_s0 || timeout_s0);
  wire abort_s0 = cut_s0 && sym_sent_q;
  wire cut_event_s0 = sym_active_q && marker_s0;

  // Merge events of one symbol into one count
  wire event_s0 = cut_event_s0 || mark_miss_s0 || wait_miss_s0 || win_drop_s0 || mark_expire_s0 ||
      mark_replace_s0;
  wire count_s0 = event_s0 && (merge_q == MERGE_CYCLES);

  // Sample of the running symbol, never a body sample in the cycle of its match
  wire running_s0 = sym_active_q && !cut_s0;
  wire [INDEX_W-1:0] body_len_s0 = (cur_size_s0 == FFT_SIZE_4096) ? BODY_4096 :
      (cur_size_s0 == FFT_SIZE_2048) ? BODY_2048 : BODY_1024;
  wire body_s0 = tvalid_s0 && running_s0 && (index_q >= sym_cp_end_q);
  wire send_s0 = body_s0 && sym_pass_q;
  wire first_s0 = send_s0 && (index_q == sym_cp_end_q);
  wire last_s0 = tvalid_s0 && running_s0 && (index_q == sym_last_q);

  // Update the window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_open_q <= 1'b0;
      win_age_q <= {AGE_W{1'b0}};
      win_num_q <= {SYM_W{1'b0}};
      win_slot_q <= {SLOT_W{1'b0}};
      win_cp_q <= {CP_W{1'b0}};
      win_size_q <= {FFT_SIZE_W{1'b0}};
      win_bank_q <= 1'b0;
      win_type_q <= SYMT_EMPTY;
      win_cadence_q <= {CADENCE_W{1'b0}};
    end else if (reg_dp_clear || stop_s0) begin
      win_open_q <= 1'b0;
      win_age_q  <= {AGE_W{1'b0}};
    end else begin
      if (pulse_live_s0 && !mark_hit_s0 && !wait_hit_s0) begin
        win_open_q <= 1'b1;
        win_age_q  <= {{(AGE_W - 1) {1'b0}}, 1'b1};
      end else if (mark_hit_s0 || wait_hit_s0 || win_expire_s0) begin
        win_open_q <= 1'b0;
      end else if (win_open_q) begin
        win_age_q <= win_age_q + 1'b1;
      end
      if (pulse_live_s0) begin
        win_num_q <= pulse_num_s0;
        win_slot_q <= pulse_slot_s0;
        win_cp_q <= pulse_cp_s0;
        win_size_q <= pulse_size_s0;
        win_bank_q <= pulse_bank_s0;
        win_type_q <= pulse_type_s0;
        win_cadence_q <= pulse_cadence_s0;
      end
    end
  end

  // Update the waiting marker and the sample index
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_wait_q <= 1'b0;
      mark_age_q  <= {AGE_W{1'b0}};
      mark_num_q  <= {SYM_W{1'b0}};
      index_q     <= {INDEX_W{1'b0}};
    end else if (reg_dp_clear || stop_s0) begin
      mark_wait_q <= 1'b0;
      mark_age_q  <= {AGE_W{1'b0}};
      index_q     <= {INDEX_W{1'b0}};
    end else begin
      if (marker_s0 && !window_s0) begin
        mark_wait_q <= 1'b1;
        mark_age_q  <= {{(AGE_W - 1) {1'b0}}, 1'b1};
        mark_num_q  <= marker_num_s0;
      end else if (marker_s0 || wait_hit_s0 || wait_miss_s0 || mark_expire_s0) begin
        mark_wait_q <= 1'b0;
      end else if (mark_wait_q) begin
        mark_age_q <= mark_age_q + 1'b1;
      end
      if (marker_s0 || ((mark_wait_q || sym_active_q) && tvalid_s0)) begin
        index_q <= seen_s0;
      end
    end
  end

  // Update the symbol
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_active_q <= 1'b0;
      sym_pass_q   <= 1'b0;
      sym_sent_q   <= 1'b0;
      sym_cp_end_q <= {INDEX_W{1'b0}};
      sym_last_q   <= {INDEX_W{1'b0}};
      sym_meta_q   <= {META_W{1'b0}};
      mask_q       <= {ANT_PER_SLICE{1'b0}};
      for (ant = 0; ant < ANT_PER_SLICE; ant = ant + 1) gain_q[ant] <= {GAIN_W{1'b0}};
      sym_cadence_q <= {CADENCE_W{1'b0}};
    end else if (reg_dp_clear) begin
      sym_active_q <= 1'b0;
      sym_sent_q   <= 1'b0;
    end else begin
      sym_active_q <= accept_s0 || (running_s0 && !last_s0);
      sym_sent_q   <= running_s0 && !last_s0 && (first_s0 || sym_sent_q);
      if (accept_s0) begin
        sym_cadence_q <= cur_cadence_s0;
        sym_pass_q <= cur_type_s0 != SYMT_EMPTY;
        sym_cp_end_q <= cur_cp_end_s0;
        sym_last_q <= cur_cp_end_s0 + body_len_s0 - 1'b1;
        sym_meta_q <= {cur_size_s0, cur_num_s0, cur_slot_s0};
        for (ant = 0; ant < ANT_PER_SLICE; ant = ant + 1) begin
          gain_q[ant] <= cur_bank_s0 ? reg_slice_gain1[ant*GAIN_W+:GAIN_W] :
              reg_slice_gain0[ant*GAIN_W+:GAIN_W];
          mask_q[ant] <= cur_bank_s0 ? reg_slice_mask1[ant] : reg_slice_mask0[ant];
        end
      end
    end
  end

  // Count the cycles since the window pulse of the symbol
  // The limit is rebuilt from the symbol registers every cycle, so it is stale in the cycle
  // after a match and the deadline is held off until it has settled.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_elapsed_q <= {SPAN_W{1'b0}};
      sym_limit_q   <= {SPAN_W{1'b1}};
      sym_settled_q <= 1'b0;
    end else if (reg_dp_clear) begin
      sym_elapsed_q <= {SPAN_W{1'b0}};
      sym_limit_q   <= {SPAN_W{1'b1}};
      sym_settled_q <= 1'b0;
    end else begin
      sym_settled_q <= !accept_s0;
      if (accept_s0) begin
        sym_elapsed_q <= {{(SPAN_W - AGE_W) {1'b0}}, cur_age_s0} + 1'b1;
      end else if (sym_active_q) begin
        sym_elapsed_q <= sym_elapsed_q + 1'b1;
      end
      case (sym_cadence_q)
        3'd4: sym_limit_q <= {1'b0, sym_last_q, 2'b00} + SKEW_SPAN;
        3'd2: sym_limit_q <= {2'b00, sym_last_q, 1'b0} + SKEW_SPAN;
        default: sym_limit_q <= {3'b000, sym_last_q} + SKEW_SPAN;
      endcase
    end
  end

  // Count events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_q <= MERGE_CYCLES;
      evt_misalign <= 1'b0;
      evt_reset_discard <= 1'b0;
    end else if (reg_dp_clear) begin
      merge_q <= MERGE_CYCLES;
      evt_misalign <= 1'b0;
      evt_reset_discard <= tvalid_s0 && stop_s0;
    end else begin
      if (count_s0) merge_q <= {MERGE_W{1'b0}};
      else if (merge_q != MERGE_CYCLES) merge_q <= merge_q + 1'b1;
      // Count a timeout on its own: it falls next to the events of the following symbol
      evt_misalign <= count_s0 || timeout_s0;
      evt_reset_discard <= tvalid_s0 && stop_s0;
    end
  end

  // Select gain and mask
  reg send_s1;
  reg first_s1;
  reg last_s1;
  reg abort_s1;
  reg [1:0] ant_s1;
  reg [META_W-1:0] meta_s1;
  reg [CPLX_W-1:0] data_s1;
  reg [GAIN_W-1:0] gain_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_s1  <= 1'b0;
      first_s1 <= 1'b0;
      last_s1  <= 1'b0;
      abort_s1 <= 1'b0;
    end else if (reg_dp_clear) begin
      send_s1  <= 1'b0;
      first_s1 <= 1'b0;
      last_s1  <= 1'b0;
      abort_s1 <= 1'b0;
    end else begin
      send_s1  <= send_s0;
      first_s1 <= first_s0;
      last_s1  <= send_s0 && last_s0;
      abort_s1 <= abort_s0;
    end
  end

  always @(posedge clk) begin
    ant_s1  <= index_q[1:0];
    data_s1 <= tdata_s0;
    meta_s1 <= sym_meta_q;
    gain_s1 <= mask_q[index_q[1:0]] ? {GAIN_W{1'b0}} : gain_q[index_q[1:0]];
  end

  // Multiply I and Q by the gain
  reg send_s2;
  reg first_s2;
  reg last_s2;
  reg abort_s2;
  reg [1:0] ant_s2;
  reg [META_W-1:0] meta_s2;
  reg signed [PRODUCT_W-1:0] prod_re_s2;
  reg signed [PRODUCT_W-1:0] prod_im_s2;

  wire signed [GAIN_W:0] gain_signed_s1 = {1'b0, gain_s1};
  wire signed [IQ_W-1:0] data_re_s1 = data_s1[IQ_W-1:0];
  wire signed [IQ_W-1:0] data_im_s1 = data_s1[CPLX_W-1:IQ_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_s2  <= 1'b0;
      first_s2 <= 1'b0;
      last_s2  <= 1'b0;
      abort_s2 <= 1'b0;
    end else if (reg_dp_clear) begin
      send_s2  <= 1'b0;
      first_s2 <= 1'b0;
      last_s2  <= 1'b0;
      abort_s2 <= 1'b0;
    end else begin
      send_s2  <= send_s1;
      first_s2 <= first_s1;
      last_s2  <= last_s1;
      abort_s2 <= abort_s1;
    end
  end

  always @(posedge clk) begin
    ant_s2 <= ant_s1;
    meta_s2 <= meta_s1;
    prod_re_s2 <= data_re_s1 * gain_signed_s1;
    prod_im_s2 <= data_im_s1 * gain_signed_s1;
  end

  // Round and saturate, the fraction bits of the sums are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] sum_re_s2 = prod_re_s2 + ROUND_HALF;
  wire signed [PRODUCT_W-1:0] sum_im_s2 = prod_im_s2 + ROUND_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ROUNDED_W-1:0] round_re_s2 = sum_re_s2[PRODUCT_W-1:GAIN_FRAC];
  wire signed [ROUNDED_W-1:0] round_im_s2 = sum_im_s2[PRODUCT_W-1:GAIN_FRAC];
  wire high_re_s2 = round_re_s2 > $signed(IQ_MAX);
  wire low_re_s2 = round_re_s2 < $signed(IQ_MIN);
  wire high_im_s2 = round_im_s2 > $signed(IQ_MAX);
  wire low_im_s2 = round_im_s2 < $signed(IQ_MIN);
  wire [IQ_W-1:0] sat_re_s2 = high_re_s2 ? IQ_MAX[IQ_W-1:0] :
      low_re_s2 ? IQ_MIN[IQ_W-1:0] : round_re_s2[IQ_W-1:0];
  wire [IQ_W-1:0] sat_im_s2 = high_im_s2 ? IQ_MAX[IQ_W-1:0] :
      low_im_s2 ? IQ_MIN[IQ_W-1:0] : round_im_s2[IQ_W-1:0];
  wire clip_s2 = send_s2 && (high_re_s2 || low_re_s2 || high_im_s2 || low_im_s2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid <= 1'b0;
      ing_first <= 1'b0;
      ing_last  <= 1'b0;
      ing_abort <= 1'b0;
      ing_size  <= {FFT_SIZE_W{1'b0}};
      ing_sym   <= {SYM_W{1'b0}};
      ing_slot  <= {SLOT_W{1'b0}};
      evt_sat   <= {ANT_PER_SLICE{1'b0}};
    end else if (reg_dp_clear) begin
      ing_valid <= 1'b0;
      ing_first <= 1'b0;
      ing_last  <= 1'b0;
      ing_abort <= 1'b0;
      evt_sat   <= {ANT_PER_SLICE{1'b0}};
    end else begin
      ing_valid <= send_s2;
      ing_first <= first_s2;
      ing_last  <= last_s2;
      ing_abort <= abort_s2;
      if (first_s2) {ing_size, ing_sym, ing_slot} <= meta_s2;
      for (ant = 0; ant < ANT_PER_SLICE; ant = ant + 1) begin
        evt_sat[ant] <= clip_s2 && (ant_s2 == ant[1:0]);
      end
    end
  end

  always @(posedge clk) begin
    ing_data <= {sat_im_s2, sat_re_s2};
  end

endmodule
