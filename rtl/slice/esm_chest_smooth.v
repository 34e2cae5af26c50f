// Estimator smoothing, PRB exponent and noise

module esm_chest_smooth (
    clk,
    rst_n,
    reg_dp_clear,
    raw_wen,
    raw_slot,
    raw_layer,
    raw_wdata,
    pair_wen,
    pair_waddr,
    pair_wdata,
    prb_start,
    prb_slot,
    prb_ok,
    meta_present,
    meta_prb,
    meta_mask,
    meta_boundary,
    meta_tag,
    occ_comb4,
    occ_two,
    occ_exp,
    occ_coef,
    occ_ant_mask,
    out_valid,
    out_idx,
    out_word,
    out_exp,
    out_tag,
    out_noise_mant,
    out_noise_exp,
    out_noise_cnt
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS = 8;
  localparam integer RAW_W = 22;
  localparam integer PAIR_W = 21;
  localparam integer PAIRS = 3;
  localparam integer RAW_ENTRY_W = ANT_PER_SLICE * 2 * RAW_W;
  localparam integer PAIR_ENTRY_W = ANT_PER_SLICE * PAIRS * 2 * PAIR_W;
  localparam integer X_W = 6;
  localparam integer COEF_BITS = SMOOTH_SETS * SMOOTH_TAPS * COEF_W;

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;

  // Raw estimates and pair values from the despreader
  input wire raw_wen;
  input wire [2:0] raw_slot;
  input wire [LAYER_W-1:0] raw_layer;
  input wire [RAW_ENTRY_W-1:0] raw_wdata;
  input wire pair_wen;
  input wire [6:0] pair_waddr;
  input wire [PAIR_ENTRY_W-1:0] pair_wdata;

  // PRB to smooth, one cycle before its layer 0
  input wire prb_start;
  input wire [2:0] prb_slot;
  input wire prb_ok;

  // PRB records of the eight slots
  input wire [SLOTS-1:0] meta_present;
  input wire [SLOTS*PRB_W-1:0] meta_prb;
  input wire [SLOTS*NUM_LAYERS-1:0] meta_mask;
  input wire [SLOTS*NUM_LAYERS-1:0] meta_boundary;
  input wire [SLOTS*TAG_W-1:0] meta_tag;

  // Occasion settings
  input wire occ_comb4;
  input wire occ_two;
  input wire [ANT_PER_SLICE*X_W-1:0] occ_exp;
  input wire [COEF_BITS-1:0] occ_coef;
  input wire [ANT_PER_SLICE-1:0] occ_ant_mask;

  // H words
  output wire out_valid;
  output wire [2:0] out_idx;
  output wire [LINK_LANES*CPLX_W-1:0] out_word;
  output wire [EXP_W-1:0] out_exp;
  output wire [TAG_W-1:0] out_tag;
  output wire [MANT_W-1:0] out_noise_mant;
  output wire [EXP_W-1:0] out_noise_exp;
  output wire [NOISE_CNT_W-1:0] out_noise_cnt;

  localparam integer HS_W = 28;
  localparam [LAYER_W-1:0] LAST_LAYER = 4'd15;

  genvar tap;
  genvar slot;
  genvar layer;
  genvar part;

  // ---------------------------------------------------------------------------
  // PRB start: allocation of every layer and the PRB record
  // ---------------------------------------------------------------------------
  wire [PRB_W-1:0] centre_prb = meta_prb[prb_slot*PRB_W+:PRB_W];
  wire [NUM_LAYERS-1:0] tap_mask[0:SMOOTH_TAPS-1];
  wire [NUM_LAYERS-1:0] tap_boundary[0:SMOOTH_TAPS-1];

  reg [SMOOTH_TAPS*NUM_LAYERS-1:0] tap_mask_q;
  reg [SMOOTH_TAPS*NUM_LAYERS-1:NUM_LAYERS] tap_boundary_q;
  reg [SMOOTH_TAPS*3-1:0] tap_slot_q;
  reg alloc_load_q;

  // Look up the neighbour PRBs, whose slot is the centre slot plus the tap offset
  generate
    for (tap = 0; tap < SMOOTH_TAPS; tap = tap + 1) begin : g_tap_meta
      localparam [PRB_W:0] TAP_OFFSET = tap;
      localparam [2:0] SLOT_OFFSET = tap;
      wire [PRB_W:0] neighbour = {1'b0, centre_prb} + TAP_OFFSET - 10'd3;
      wire [2:0] neighbour_slot = prb_slot + SLOT_OFFSET - 3'd3;
      wire neighbour_known = !neighbour[PRB_W] && meta_present[neighbour_slot] &&
          meta_prb[neighbour_slot*PRB_W+:PRB_W] == neighbour[PRB_W-1:0];
      assign tap_mask[tap] = neighbour_known ?
          meta_mask[neighbour_slot*NUM_LAYERS+:NUM_LAYERS] : {NUM_LAYERS{1'b0}};
      assign tap_boundary[tap] = meta_boundary[neighbour_slot*NUM_LAYERS+:NUM_LAYERS];

      always @(posedge clk) begin
        if (prb_start) begin
          tap_mask_q[tap*NUM_LAYERS+:NUM_LAYERS] <= tap_mask[tap];
          tap_slot_q[tap*3+:3] <= neighbour_slot;
        end
      end

      if (tap > 0) begin : g_boundary
        always @(posedge clk) begin
          if (prb_start) tap_boundary_q[tap*NUM_LAYERS+:NUM_LAYERS] <= tap_boundary[tap];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_load_q <= 1'b0;
    end else if (reg_dp_clear) begin
      alloc_load_q <= 1'b0;
    end else begin
      alloc_load_q <= prb_start;
    end
  end

  // Allocation and coefficient set of every layer, one cycle after the start
  reg [SMOOTH_TAPS*NUM_LAYERS-1:0] alloc_q;
  reg [4*NUM_LAYERS-1:0] set_q;
  reg [2:0] run_slot_q;
  reg run_half_q;

  generate
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin : g_alloc
      wire [SMOOTH_TAPS-1:0] mask_of;
      wire [SMOOTH_TAPS-1:1] boundary_of;

      for (tap = 0; tap < SMOOTH_TAPS; tap = tap + 1) begin : g_bit
        assign mask_of[tap] = tap_mask_q[tap*NUM_LAYERS+layer];
      end

      // The boundary bit of the farthest left PRB never splits the window
      for (tap = 1; tap < SMOOTH_TAPS; tap = tap + 1) begin : g_boundary
        assign boundary_of[tap] = tap_boundary_q[tap*NUM_LAYERS+layer];
      end

      wire in3 = mask_of[3];
      wire in4 = in3 && mask_of[4] && !boundary_of[4];
      wire in5 = in4 && mask_of[5] && !boundary_of[5];
      wire in6 = in5 && mask_of[6] && !boundary_of[6];
      wire in2 = in3 && mask_of[2] && !boundary_of[3];
      wire in1 = in2 && mask_of[1] && !boundary_of[2];
      wire in0 = in1 && mask_of[0] && !boundary_of[1];
      wire [1:0] left = {1'b0, in2} + {1'b0, in1} + {1'b0, in0};
      wire [1:0] right = {1'b0, in4} + {1'b0, in5} + {1'b0, in6};

      always @(posedge clk) begin
        if (alloc_load_q) begin
          alloc_q[layer*SMOOTH_TAPS+:SMOOTH_TAPS] <= {in6, in5, in4, in3, in2, in1, in0};
          set_q[layer*4+:4] <= {left, right};
        end
      end
    end
  endgenerate

  // Records per PRB parity, read again at the output
  reg [1:0] rec_ok_q;
  reg [2*TAG_W-1:0] rec_tag_q;
  reg [2*NUM_LAYERS-1:0] rec_mask_q;

  always @(posedge clk) begin
    if (prb_start) begin
      rec_ok_q[prb_slot[0]] <= prb_ok;
      rec_tag_q[prb_slot[0]*TAG_W+:TAG_W] <= meta_tag[prb_slot*TAG_W+:TAG_W];
      rec_mask_q[prb_slot[0]*NUM_LAYERS+:NUM_LAYERS] <= tap_mask[3];
      run_slot_q <= prb_slot;
      run_half_q <= prb_slot[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Layer sequencer and control pipeline
  // ---------------------------------------------------------------------------
  localparam integer CTRL_STAGES = 13;

  reg run_q;
  reg [LAYER_W-1:0] layer_q;
  reg [CTRL_STAGES-1:0] step_valid_q;
  reg [CTRL_STAGES*LAYER_W-1:0] step_layer_q;
  reg [CTRL_STAGES-1:0] step_half_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      layer_q <= {LAYER_W{1'b0}};
      step_valid_q <= {CTRL_STAGES{1'b0}};
    end else if (reg_dp_clear) begin
      run_q <= 1'b0;
      layer_q <= {LAYER_W{1'b0}};
      step_valid_q <= {CTRL_STAGES{1'b0}};
    end else begin
      if (alloc_load_q) begin
        run_q   <= 1'b1;
        layer_q <= {LAYER_W{1'b0}};
      end else if (run_q) begin
        if (layer_q == LAST_LAYER) run_q <= 1'b0;
        layer_q <= layer_q + 1'b1;
      end
      step_valid_q <= {step_valid_q[CTRL_STAGES-2:0], run_q};
    end
  end

  always @(posedge clk) begin
    step_layer_q <= {step_layer_q[(CTRL_STAGES-1)*LAYER_W-1:0], layer_q};
    step_half_q  <= {step_half_q[CTRL_STAGES-2:0], run_half_q};
  end

  // Stage k of the pipeline sees the layer issued k cycles earlier
  wire [LAYER_W-1:0] layer_at6 = step_layer_q[5*LAYER_W+:LAYER_W];
  wire [LAYER_W-1:0] layer_at7 = step_layer_q[6*LAYER_W+:LAYER_W];
  wire [LAYER_W-1:0] layer_at9 = step_layer_q[8*LAYER_W+:LAYER_W];
  wire [LAYER_W-1:0] layer_at10 = step_layer_q[9*LAYER_W+:LAYER_W];
  wire [LAYER_W-1:0] layer_at12 = step_layer_q[11*LAYER_W+:LAYER_W];
  wire [LAYER_W-1:0] layer_at13 = step_layer_q[12*LAYER_W+:LAYER_W];
  wire valid_at6 = step_valid_q[5];
  wire valid_at7 = step_valid_q[6];
  wire valid_at9 = step_valid_q[8];
  wire valid_at10 = step_valid_q[9];
  wire valid_at12 = step_valid_q[11];
  wire valid_at13 = step_valid_q[12];
  wire half_at6 = step_half_q[5];
  wire half_at7 = step_half_q[6];
  wire half_at10 = step_half_q[9];
  wire half_at12 = step_half_q[11];
  wire half_at13 = step_half_q[12];

  // ---------------------------------------------------------------------------
  // Raw store: one RAM per PRB slot
  // ---------------------------------------------------------------------------
  // Each slot is declared with the 32 words of a register-file macro, so that the
  // wrapper places it in macros rather than flops. The upper half is never addressed.
  localparam integer RAW_DEPTH = 2 * NUM_LAYERS;

  wire [RAW_ENTRY_W-1:0] raw_rdata[0:SLOTS-1];
  reg [LAYER_W-1:0] raw_layer_q;

  // Keep a copy of the layer counter for the 32 macros' read addresses, so that
  // their load stays off the coefficient select. It has no reset because it is
  // read only while run_q is set, which follows a load of zero.
  always @(posedge clk) begin
    if (alloc_load_q) raw_layer_q <= {LAYER_W{1'b0}};
    else if (run_q) raw_layer_q <= raw_layer_q + 1'b1;
  end

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_raw
      esm_ram_1r1w #(
          .DEPTH(RAW_DEPTH),
          .WIDTH(RAW_ENTRY_W)
      ) u_raw (
          .clk  (clk),
          .ren  (run_q),
          .raddr({1'b0, raw_layer_q}),
          .rdata(raw_rdata[slot]),
          .wen  (raw_wen && raw_slot == slot),
          .waddr({1'b0, raw_layer}),
          .wdata(raw_wdata)
      );
    end
  endgenerate

  // Select the coefficients while the raw store is read
  wire [SMOOTH_TAPS-1:0] alloc_at0 = alloc_q[layer_q*SMOOTH_TAPS+:SMOOTH_TAPS];
  wire [3:0] set_at0 = set_q[layer_q*4+:4];
  reg [SMOOTH_TAPS-1:0] alloc_s1;
  reg [COEF_W-1:0] coef_s1[0:SMOOTH_TAPS-1];
  reg [RAW_ENTRY_W-1:0] tap_raw_s2[0:SMOOTH_TAPS-1];
  reg signed [COEF_W-1:0] tap_coef_s2[0:SMOOTH_TAPS-1];
  wire [SMOOTH_TAPS*RAW_ENTRY_W-1:0] tap_raws;
  wire [SMOOTH_TAPS*COEF_W-1:0] tap_coefs;

  always @(posedge clk) alloc_s1 <= alloc_at0;

  generate
    for (tap = 0; tap < SMOOTH_TAPS; tap = tap + 1) begin : g_tap
      wire [SMOOTH_SETS*COEF_W-1:0] set_coefs;

      for (part = 0; part < SMOOTH_SETS; part = part + 1) begin : g_set
        assign set_coefs[part*COEF_W+:COEF_W] = occ_coef[(part*SMOOTH_TAPS+tap)*COEF_W+:COEF_W];
      end

      // Select the taps of the allocation, the raw store slot fixed for the PRB
      always @(posedge clk) begin
        coef_s1[tap] <= alloc_at0[tap] ? set_coefs[set_at0*COEF_W+:COEF_W] : {COEF_W{1'b0}};
        tap_raw_s2[tap] <= alloc_s1[tap] ? raw_rdata[tap_slot_q[tap*3+:3]] : {RAW_ENTRY_W{1'b0}};
        tap_coef_s2[tap] <= coef_s1[tap];
      end

      assign tap_raws[tap*RAW_ENTRY_W+:RAW_ENTRY_W] = tap_raw_s2[tap];
      assign tap_coefs[tap*COEF_W+:COEF_W] = tap_coef_s2[tap];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // FIR per antenna and component, PRB peak and exponent
  // ---------------------------------------------------------------------------
  wire [ANT_PER_SLICE*2*HS_W-1:0] hs_s7;
  wire [1:0] rec_peak_empty_q;
  wire [2*EXP_W-1:0] rec_exp_q;

  esm_chest_fir u_fir (
      .clk             (clk),
      .tap_raw_s2      (tap_raws),
      .tap_coef_s2     (tap_coefs),
      .occ_exp         (occ_exp),
      .rec_mask_q      (rec_mask_q),
      .half_at6        (half_at6),
      .layer_at6       (layer_at6),
      .valid_at9       (valid_at9),
      .layer_at9       (layer_at9),
      .valid_at10      (valid_at10),
      .layer_at10      (layer_at10),
      .half_at10       (half_at10),
      .hs_s7           (hs_s7),
      .rec_peak_empty_q(rec_peak_empty_q),
      .rec_exp_q       (rec_exp_q)
  );

  // ---------------------------------------------------------------------------
  // Noise residual and noise partial
  // ---------------------------------------------------------------------------
  wire [ANT_PER_SLICE-1:0] counted_q;
  wire [1:0] rec_noise_zero_q;
  wire [2*MANT_W-1:0] rec_noise_mant_q;
  wire [2*EXP_W-1:0] rec_noise_exp_q;

  esm_chest_noise u_noise (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_dp_clear    (reg_dp_clear),
      .pair_wen        (pair_wen),
      .pair_waddr      (pair_waddr),
      .pair_wdata      (pair_wdata),
      .run_slot_q      (run_slot_q),
      .valid_at6       (valid_at6),
      .layer_at6       (layer_at6),
      .hs_s7           (hs_s7),
      .rec_mask_q      (rec_mask_q),
      .half_at12       (half_at12),
      .valid_at12      (valid_at12),
      .layer_at12      (layer_at12),
      .valid_at13      (valid_at13),
      .layer_at13      (layer_at13),
      .half_at13       (half_at13),
      .occ_comb4       (occ_comb4),
      .occ_two         (occ_two),
      .occ_exp         (occ_exp),
      .occ_ant_mask    (occ_ant_mask),
      .counted_q       (counted_q),
      .rec_noise_zero_q(rec_noise_zero_q),
      .rec_noise_mant_q(rec_noise_mant_q),
      .rec_noise_exp_q (rec_noise_exp_q)
  );

  // ---------------------------------------------------------------------------
  // Smoothed values buffer and output words
  // ---------------------------------------------------------------------------
  esm_chest_out u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_dp_clear    (reg_dp_clear),
      .prb_start       (prb_start),
      .prb_half        (prb_slot[0]),
      .valid_at7       (valid_at7),
      .layer_at7       (layer_at7),
      .half_at7        (half_at7),
      .hs_s7           (hs_s7),
      .occ_exp         (occ_exp),
      .counted_q       (counted_q),
      .rec_ok_q        (rec_ok_q),
      .rec_tag_q       (rec_tag_q),
      .rec_peak_empty_q(rec_peak_empty_q),
      .rec_exp_q       (rec_exp_q),
      .rec_noise_zero_q(rec_noise_zero_q),
      .rec_noise_mant_q(rec_noise_mant_q),
      .rec_noise_exp_q (rec_noise_exp_q),
      .out_valid       (out_valid),
      .out_idx         (out_idx),
      .out_word        (out_word),
      .out_exp         (out_exp),
      .out_tag         (out_tag),
      .out_noise_mant  (out_noise_mant),
      .out_noise_exp   (out_noise_exp),
      .out_noise_cnt   (out_noise_cnt)
  );

endmodule
