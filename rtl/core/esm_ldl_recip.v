// LDL^H pivot reciprocal

module esm_ldl_recip #(
    parameter ENGINE_W = 6
) (
    clk,
    rst_n,
    reg_dp_clear,
    req_valid,
    req_engine,
    req_pivot,
    resp_valid,
    resp_engine,
    resp_recip,
    resp_bitlen
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_factor.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;
  input wire req_valid;
  input wire [ENGINE_W-1:0] req_engine;
  input wire [LDL_PIVOT_W-1:0] req_pivot;
  output wire resp_valid;
  output wire [ENGINE_W-1:0] resp_engine;
  output wire [FAC_DINV_MANT_W-1:0] resp_recip;
  output wire [LDL_BITLEN_W-1:0] resp_bitlen;

  localparam integer STAGES = 13;
  localparam integer SEED_W = RECIP_SEED_W;
  localparam integer ESTIMATE_W = FAC_DINV_MANT_W + 1;
  localparam [FAC_DINV_MANT_W-1:0] RECIP_MAX = {FAC_DINV_MANT_W{1'b1}};

  // Newton step products, each multiplier split in a low and a high part
  localparam integer SPLIT_W = 13;
  localparam integer PROD1_W = LDL_PIVOT_W + SEED_W;
  localparam integer ERR1_DROP = PROD1_W - ESTIMATE_W;
  localparam integer PROD2_W = SEED_W + ESTIMATE_W;
  localparam integer Y1_DROP = PROD2_W - ESTIMATE_W;
  localparam integer PART1_LO_W = LDL_PIVOT_W + SPLIT_W;
  localparam integer PART1_HI_W = LDL_PIVOT_W + ESTIMATE_W - SPLIT_W;
  localparam integer PROD3_W = LDL_PIVOT_W + ESTIMATE_W;
  localparam integer ERR2_W = ESTIMATE_W + 1;
  localparam integer ERR2_DROP = PROD3_W - ERR2_W;
  localparam integer PART2_LO_W = ESTIMATE_W + SPLIT_W;
  localparam integer PART2_HI_W = ESTIMATE_W + ERR2_W - SPLIT_W;
  localparam integer PROD4_W = ESTIMATE_W + ERR2_W;
  localparam integer Y2_W = ESTIMATE_W + 2;
  localparam integer Y2_DROP = PROD4_W - Y2_W;
  localparam [PROD1_W:0] ERR1_TWO = {1'b1, {PROD1_W{1'b0}}};
  localparam [PROD1_W:0] ERR1_HALF = {{PROD1_W{1'b0}}, 1'b1} << (ERR1_DROP - 1);
  localparam [PROD3_W:0] ERR2_TWO = {2'b01, {(PROD3_W - 1) {1'b0}}};
  localparam [PROD3_W:0] ERR2_HALF = {{PROD3_W{1'b0}}, 1'b1} << (ERR2_DROP - 1);

  reg [STAGES-1:0] valid_q;
  reg [ENGINE_W-1:0] engine_q[0:STAGES-1];
  reg [LDL_BITLEN_W-1:0] bitlen_q[1:STAGES-1];

  reg [LDL_PIVOT_W-1:0] pivot_s1;
  reg [LDL_PIVOT_W-1:0] norm_s2;
  reg [LDL_PIVOT_W-1:0] norm_s3;
  reg [LDL_PIVOT_W-1:0] norm_s4;
  reg [LDL_PIVOT_W-1:0] norm_s5;
  reg [LDL_PIVOT_W-1:0] norm_s6;
  reg [LDL_PIVOT_W-1:0] norm_s7;
  reg [SEED_W-1:0] seed_s3;
  reg [SEED_W-1:0] seed_s4;
  reg [SEED_W-1:0] seed_s5;
  reg [PROD1_W-1:0] prod1_s4;
  reg [ESTIMATE_W-1:0] err1_s5;
  // Rounded-away bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PROD2_W-1:0] prod2_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ESTIMATE_W-1:0] y1_s7;
  reg [ESTIMATE_W-1:0] y1_s8;
  reg [ESTIMATE_W-1:0] y1_s9;
  reg [ESTIMATE_W-1:0] y1_s10;
  reg [PART1_LO_W-1:0] part_lo_s8;
  reg [PART1_HI_W-1:0] part_hi_s8;
  reg [PROD3_W-1:0] prod3_s9;
  reg [ERR2_W-1:0] err2_s10;
  reg [PART2_LO_W-1:0] part_lo_s11;
  reg [PART2_HI_W-1:0] part_hi_s11;
  // Rounded-away bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PROD4_W-1:0] prod4_s12;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [FAC_DINV_MANT_W-1:0] recip_s13;

  wire [SEED_W-1:0] seed_value;
  wire [RECIP_COUNT_RECIP_W-1:0] unused_count_recip;

  integer stage;
  integer bit_index;
  reg [LDL_BITLEN_W-1:0] bitlen_s1;
  // Rounded-away bits and the sign, which is never set
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PROD1_W:0] err1_full;
  reg [PROD3_W:0] err2_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [Y2_W-1:0] y2_full;

  // Track valid, engine and bit length down the pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {STAGES{1'b0}};
    end else if (reg_dp_clear) begin
      valid_q <= {STAGES{1'b0}};
    end else begin
      valid_q <= {valid_q[STAGES-2:0], req_valid};
    end
  end

  always @(posedge clk) begin
    engine_q[0] <= req_engine;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      engine_q[stage] <= engine_q[stage-1];
    end
    bitlen_q[1] <= bitlen_s1;
    for (stage = 2; stage < STAGES; stage = stage + 1) begin
      bitlen_q[stage] <= bitlen_q[stage-1];
    end
  end

  // Find the bit length of the pivot
  always @(*) begin
    bitlen_s1 = {LDL_BITLEN_W{1'b0}};
    for (bit_index = 0; bit_index < LDL_PIVOT_W; bit_index = bit_index + 1) begin
      if (pivot_s1[bit_index]) bitlen_s1 = bit_index[LDL_BITLEN_W-1:0] + 1'b1;
    end
  end

  // Look up the seed
  esm_recip_seed_rom u_seed_rom (
      .seed_index(norm_s2[LDL_PIVOT_W-2-:RECIP_SEED_INDEX_W]),
      .seed(seed_value),
      .count({RECIP_SEED_INDEX_W{1'b0}}),
      .count_recip(unused_count_recip)
  );

  // Round the Newton errors and the result
  always @(*) begin
    err1_full = ERR1_TWO - {1'b0, prod1_s4} + ERR1_HALF;
    err2_full = ERR2_TWO - {1'b0, prod3_s9} + ERR2_HALF;
    y2_full   = prod4_s12[PROD4_W-1:Y2_DROP] + {{(Y2_W - 1) {1'b0}}, prod4_s12[Y2_DROP-1]};
  end

  // Normalize, seed and two Newton steps
  always @(posedge clk) begin
    pivot_s1 <= req_pivot;
    norm_s2 <= pivot_s1 << (LDL_PIVOT_W[LDL_BITLEN_W-1:0] - bitlen_s1);
    norm_s3 <= norm_s2;
    seed_s3 <= seed_value;
    norm_s4 <= norm_s3;
    seed_s4 <= seed_s3;
    prod1_s4 <= norm_s3 * seed_s3;
    norm_s5 <= norm_s4;
    seed_s5 <= seed_s4;
    err1_s5 <= err1_full[PROD1_W-1:ERR1_DROP];
    norm_s6 <= norm_s5;
    prod2_s6 <= seed_s5 * err1_s5;
    norm_s7 <= norm_s6;
    y1_s7 <= prod2_s6[PROD2_W-1:Y1_DROP] + {{(ESTIMATE_W - 1) {1'b0}}, prod2_s6[Y1_DROP-1]};
    y1_s8 <= y1_s7;
    part_lo_s8 <= norm_s7 * y1_s7[SPLIT_W-1:0];
    part_hi_s8 <= norm_s7 * y1_s7[ESTIMATE_W-1:SPLIT_W];
    y1_s9 <= y1_s8;
    prod3_s9 <= {{(PROD3_W - PART1_LO_W) {1'b0}}, part_lo_s8} + {part_hi_s8, {SPLIT_W{1'b0}}};
    y1_s10 <= y1_s9;
    err2_s10 <= err2_full[PROD3_W-1:ERR2_DROP];
    part_lo_s11 <= y1_s10 * err2_s10[SPLIT_W-1:0];
    part_hi_s11 <= y1_s10 * err2_s10[ERR2_W-1:SPLIT_W];
    prod4_s12 <= {{(PROD4_W - PART2_LO_W) {1'b0}}, part_lo_s11} + {part_hi_s11, {SPLIT_W{1'b0}}};
    recip_s13   <= (y2_full > {{(Y2_W - FAC_DINV_MANT_W) {1'b0}}, RECIP_MAX}) ? RECIP_MAX :
        y2_full[FAC_DINV_MANT_W-1:0];
  end

  assign resp_valid  = valid_q[STAGES-1];
  assign resp_engine = engine_q[STAGES-1];
  assign resp_recip  = recip_s13;
  assign resp_bitlen = bitlen_q[STAGES-1];

endmodule
