// Estimator frequency despreading, pair values and raw estimates

module esm_chest_despread (
    clk,
    rst_n,
    reg_dp_clear,
    despread_arm,
    despread_slot,
    occ_two_q,
    occ_comb4,
    occ_tcode_en,
    occ_offsets,
    occ_fcodes,
    occ_tcodes,
    pilot_buf0_q,
    pilot_buf1_q,
    raw_wen,
    raw_slot,
    raw_layer,
    raw_wdata,
    pair_wen,
    pair_waddr,
    pair_wdata
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  `include "esm_desc.vh"
  `include "esm_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer T_W = 19;
  localparam integer S_W = 20;
  localparam integer PAIR_W = 21;
  localparam integer SUM_W = 23;
  localparam integer RAW_W = 22;
  localparam integer PAIRS = 3;
  localparam integer PILOTS = 6;
  localparam integer T_ENTRY_W = ANT_PER_SLICE * 2 * 2 * T_W;
  localparam integer RAW_ENTRY_W = ANT_PER_SLICE * 2 * RAW_W;
  localparam integer PAIR_ENTRY_W = ANT_PER_SLICE * PAIRS * 2 * PAIR_W;
  localparam [15:0] TWO_THIRDS = 16'd43691;
  localparam [LAYER_W-1:0] LAST_LAYER = 4'd15;

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;

  // Start of a PRB's layers and its PRB slot
  input wire despread_arm;
  input wire [2:0] despread_slot;

  // Occasion settings
  input wire occ_two_q;
  input wire occ_comb4;
  input wire occ_tcode_en;
  input wire [NUM_LAYERS*DESC_COMB_OFF_W-1:0] occ_offsets;
  input wire [NUM_LAYERS-1:0] occ_fcodes;
  input wire [NUM_LAYERS-1:0] occ_tcodes;

  // T0 and T1 of the 12 subcarriers, by PRB parity
  input wire [12*T_ENTRY_W-1:0] pilot_buf0_q;
  input wire [12*T_ENTRY_W-1:0] pilot_buf1_q;

  // Raw estimates and pair values of every layer
  output wire raw_wen;
  output wire [2:0] raw_slot;
  output wire [LAYER_W-1:0] raw_layer;
  output wire [RAW_ENTRY_W-1:0] raw_wdata;
  output wire pair_wen;
  output wire [6:0] pair_waddr;
  output wire [PAIR_ENTRY_W-1:0] pair_wdata;

  genvar ant;
  genvar pilot;
  genvar pair;
  genvar sub;

  // ---------------------------------------------------------------------------
  // Frequency despreading, one layer per cycle
  // ---------------------------------------------------------------------------
  reg dsp_run_q;
  reg [LAYER_W-1:0] dsp_layer_q;
  reg [2:0] dsp_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsp_run_q   <= 1'b0;
      dsp_layer_q <= {LAYER_W{1'b0}};
      dsp_slot_q  <= 3'd0;
    end else if (reg_dp_clear) begin
      dsp_run_q   <= 1'b0;
      dsp_layer_q <= {LAYER_W{1'b0}};
    end else if (despread_arm) begin
      dsp_run_q   <= 1'b1;
      dsp_layer_q <= {LAYER_W{1'b0}};
      dsp_slot_q  <= despread_slot;
    end else if (dsp_run_q) begin
      if (dsp_layer_q == LAST_LAYER) dsp_run_q <= 1'b0;
      dsp_layer_q <= dsp_layer_q + 1'b1;
    end
  end

  // Code of the layer
  wire [DESC_COMB_OFF_W-1:0] layer_offset = occ_offsets[dsp_layer_q*DESC_COMB_OFF_W+:DESC_COMB_OFF_W];
  wire layer_fcode = occ_fcodes[dsp_layer_q];
  wire layer_tsel = occ_two_q && occ_tcode_en && occ_tcodes[dsp_layer_q];
  wire layer_parity = occ_comb4 && dsp_slot_q[0];

  // Subcarrier select and sign of every pilot of the layer
  reg [PILOTS*12-1:0] pick_s1;
  reg [PILOTS-1:0] negative_s1;
  reg tsel_s1;
  reg half_s1;

  always @(posedge clk) begin
    tsel_s1 <= layer_tsel;
    half_s1 <= dsp_slot_q[0];
  end

  generate
    for (pilot = 0; pilot < PILOTS; pilot = pilot + 1) begin : g_pick
      localparam [3:0] PILOT_INDEX = pilot;
      wire [3:0] pilot_sc = occ_comb4 ? {2'b00, layer_offset} + {PILOT_INDEX[1:0], 2'b00} :
          {3'b000, layer_offset[0]} + {PILOT_INDEX[2:0], 1'b0};
      wire pilot_used = !occ_comb4 || pilot < 3;

      // Only subcarriers 4n to 4n+3 (comb 4) and 2n, 2n+1 (comb 2) can hold pilot n
      for (sub = 0; sub < 12; sub = sub + 1) begin : g_sc
        localparam [3:0] SC_INDEX = sub;
        if ((sub / 4 == pilot && pilot < 3) || sub / 2 == pilot) begin : g_reach
          always @(posedge clk) pick_s1[pilot*12+sub] <= pilot_used && pilot_sc == SC_INDEX;
        end else begin : g_out
          always @(posedge clk) pick_s1[pilot*12+sub] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        negative_s1[pilot] <= layer_fcode && (layer_parity ^ PILOT_INDEX[0]);
      end
    end
  endgenerate

  // Pick the T values of every pilot
  reg [ANT_PER_SLICE*2*PILOTS*T_W-1:0] value_s2;
  reg [PILOTS-1:0] negative_s2;
  wire [12*2*ANT_PER_SLICE*T_W-1:0] sc_values;

  always @(posedge clk) negative_s2 <= negative_s1;

  generate
    for (pilot = 0; pilot < 12; pilot = pilot + 1) begin : g_sc_value
      wire [T_ENTRY_W-1:0] entry = half_s1 ? pilot_buf1_q[pilot*T_ENTRY_W+:T_ENTRY_W] :
          pilot_buf0_q[pilot*T_ENTRY_W+:T_ENTRY_W];
      assign sc_values[pilot*2*ANT_PER_SLICE*T_W+:2*ANT_PER_SLICE*T_W] = tsel_s1 ?
          entry[2*ANT_PER_SLICE*T_W+:2*ANT_PER_SLICE*T_W] : entry[0+:2*ANT_PER_SLICE*T_W];
    end

    for (pilot = 0; pilot < PILOTS; pilot = pilot + 1) begin : g_value
      integer sc;
      reg [2*ANT_PER_SLICE*T_W-1:0] picked;

      always @(*) begin
        picked = {2 * ANT_PER_SLICE * T_W{1'b0}};
        for (sc = 0; sc < 12; sc = sc + 1) begin
          picked = picked | ({2 * ANT_PER_SLICE * T_W{pick_s1[pilot*12+sc]}} &
              sc_values[sc*2*ANT_PER_SLICE*T_W+:2*ANT_PER_SLICE*T_W]);
        end
      end

      for (ant = 0; ant < 2 * ANT_PER_SLICE; ant = ant + 1) begin : g_comp
        always @(posedge clk) begin
          value_s2[(ant*PILOTS+pilot)*T_W+:T_W] <= picked[ant*T_W+:T_W];
        end
      end
    end
  endgenerate

  // Apply the frequency code signs
  reg [ANT_PER_SLICE*2*PILOTS*S_W-1:0] signed_s3;

  generate
    for (pilot = 0; pilot < PILOTS; pilot = pilot + 1) begin : g_sign
      for (ant = 0; ant < 2 * ANT_PER_SLICE; ant = ant + 1) begin : g_comp
        wire signed [T_W-1:0] value = value_s2[(ant*PILOTS+pilot)*T_W+:T_W];
        wire signed [S_W-1:0] value_wide = {value[T_W-1], value};

        always @(posedge clk) begin
          signed_s3[(ant*PILOTS+pilot)*S_W+:S_W] <= negative_s2[pilot] ? -value_wide : value_wide;
        end
      end
    end
  endgenerate

  // Despreading control pipeline
  reg [5:0] dsp_valid_q;
  reg [6*LAYER_W-1:0] dsp_layer_pipe_q;
  reg [6*3-1:0] dsp_slot_pipe_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsp_valid_q <= 6'd0;
    end else if (reg_dp_clear) begin
      dsp_valid_q <= 6'd0;
    end else begin
      dsp_valid_q <= {dsp_valid_q[4:0], dsp_run_q};
    end
  end

  always @(posedge clk) begin
    dsp_layer_pipe_q <= {dsp_layer_pipe_q[5*LAYER_W-1:0], dsp_layer_q};
    dsp_slot_pipe_q  <= {dsp_slot_pipe_q[14:0], dsp_slot_q};
  end

  // Pair values, raw sum and raw estimate
  reg [PAIR_ENTRY_W-1:0] pair_s4;
  reg [ANT_PER_SLICE*2*SUM_W-1:0] sum_s4;
  reg [ANT_PER_SLICE*2*(SUM_W+17)-1:0] scaled_s5;
  reg [ANT_PER_SLICE*2*SUM_W-1:0] sum_s5;
  reg [RAW_ENTRY_W-1:0] raw_s6;

  generate
    for (ant = 0; ant < 2 * ANT_PER_SLICE; ant = ant + 1) begin : g_pair
      wire signed [S_W-1:0] pilot_value[0:PILOTS-1];
      wire signed [SUM_W-1:0] pilot_wide[0:PILOTS-1];
      wire signed [PAIR_W-1:0] pair_value[0:PAIRS-1];
      wire signed [SUM_W-1:0] sum_value = sum_s4[ant*SUM_W+:SUM_W];
      wire signed [SUM_W+16:0] scaled = sum_value * $signed({1'b0, TWO_THIRDS});
      wire signed [SUM_W+16:0] scaled_value = scaled_s5[ant*(SUM_W+17)+:SUM_W+17];
      /* verilator lint_off UNUSEDSIGNAL */
      // round_shift(.., 16) drops the fraction, and both raw forms fit 22 bits
      wire signed [SUM_W+16:0] scaled_biased = scaled_value + (1 <<< 15);
      wire signed [SUM_W-1:0] direct_value = sum_s5[ant*SUM_W+:SUM_W];
      /* verilator lint_on UNUSEDSIGNAL */

      for (pilot = 0; pilot < PILOTS; pilot = pilot + 1) begin : g_value
        assign pilot_value[pilot] = signed_s3[(ant*PILOTS+pilot)*S_W+:S_W];
        assign pilot_wide[pilot] = {
          {(SUM_W - S_W) {pilot_value[pilot][S_W-1]}}, pilot_value[pilot]
        };
      end

      // Comb 4 pairs overlap, comb 2 pairs do not. Unused comb 4 pilots are zero.
      assign pair_value[0] = pilot_value[0] + pilot_value[1];
      assign pair_value[1] = occ_comb4 ? pilot_value[1] + pilot_value[2] :
          pilot_value[2] + pilot_value[3];
      assign pair_value[2] = pilot_value[4] + pilot_value[5];

      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_store
        always @(posedge clk) begin
          pair_s4[((ant/2*PAIRS+pair)*2+ant%2)*PAIR_W+:PAIR_W] <= pair_value[pair];
        end
      end

      // Sum the pairs straight from the pilots, the overlapping comb 4 pilot twice
      always @(posedge clk) begin
        sum_s4[ant*SUM_W+:SUM_W] <= pilot_wide[0] + pilot_wide[1] + pilot_wide[2] + pilot_wide[3] +
            pilot_wide[4] + pilot_wide[5] + (occ_comb4 ? pilot_wide[1] : {SUM_W{1'b0}});
        scaled_s5[ant*(SUM_W+17)+:SUM_W+17] <= scaled;
        sum_s5[ant*SUM_W+:SUM_W] <= sum_value;
        raw_s6[ant*RAW_W+:RAW_W] <= occ_comb4 ? direct_value[RAW_W-1:0] : scaled_biased[RAW_W+15:16];
      end
    end
  endgenerate


  assign raw_wen    = dsp_valid_q[5];
  assign raw_slot   = dsp_slot_pipe_q[15+:3];
  assign raw_layer  = dsp_layer_pipe_q[5*LAYER_W+:LAYER_W];
  assign raw_wdata  = raw_s6;
  assign pair_wen   = dsp_valid_q[3];
  assign pair_waddr = {dsp_slot_pipe_q[9+:3], dsp_layer_pipe_q[3*LAYER_W+:LAYER_W]};
  assign pair_wdata = pair_s4;

endmodule
