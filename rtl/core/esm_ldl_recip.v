// LDL^H pivot reciprocal

module esm_ldl_recip #(
    parameter ENGINE_W = 6
) (
    input clk,
    input rst_n,
    input reg_dp_clear,
    input req_valid,
    input [ENGINE_W-1:0] req_engine,
    input [24:0] req_pivot,
    output resp_valid,
    output [ENGINE_W-1:0] resp_engine,
    output [23:0] resp_recip,
    output [4:0] resp_bitlen
);

  localparam integer STAGES = 13;
  localparam [23:0] RECIP_MAX = 24'hffffff;

  reg [STAGES-1:0] valid_q;
  reg [ENGINE_W-1:0] engine_q[0:STAGES-1];
  reg [4:0] bitlen_q[1:STAGES-1];

  reg [24:0] pivot_s1;
  reg [24:0] norm_s2;
  reg [24:0] norm_s3;
  reg [24:0] norm_s4;
  reg [24:0] norm_s5;
  reg [24:0] norm_s6;
  reg [24:0] norm_s7;
  reg [11:0] seed_s3;
  reg [11:0] seed_s4;
  reg [11:0] seed_s5;
  reg [36:0] prod1_s4;
  reg [24:0] err1_s5;
  // Rounded-away bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg [36:0] prod2_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [24:0] y1_s7;
  reg [24:0] y1_s8;
  reg [24:0] y1_s9;
  reg [24:0] y1_s10;
  reg [37:0] part_lo_s8;
  reg [36:0] part_hi_s8;
  reg [49:0] prod3_s9;
  reg [25:0] err2_s10;
  reg [38:0] part_lo_s11;
  reg [37:0] part_hi_s11;
  // Rounded-away bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg [50:0] prod4_s12;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [23:0] recip_s13;

  wire [11:0] seed_value;
  wire [16:0] unused_count_recip;

  integer stage;
  integer bit_index;
  reg [4:0] bitlen_s1;
  // Rounded-away bits and the sign, which is never set
  /* verilator lint_off UNUSEDSIGNAL */
  reg [37:0] err1_full;
  reg [50:0] err2_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [26:0] y2_full;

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
    bitlen_s1 = 5'd0;
    for (bit_index = 0; bit_index < 25; bit_index = bit_index + 1) begin
      if (pivot_s1[bit_index]) bitlen_s1 = bit_index[4:0] + 5'd1;
    end
  end

  // Look up the seed
  esm_recip_seed_rom u_seed_rom (
      .seed_index(norm_s2[23:17]),
      .seed(seed_value),
      .count(7'd0),
      .count_recip(unused_count_recip)
  );

  // Round the Newton errors and the result
  always @(*) begin
    err1_full = (38'd1 << 37) - {1'b0, prod1_s4} + 38'd2048;
    err2_full = (51'd1 << 49) - {1'b0, prod3_s9} + (51'd1 << 23);
    y2_full   = prod4_s12[50:24] + {26'd0, prod4_s12[23]};
  end

  // Normalize, seed and two Newton steps
  always @(posedge clk) begin
    pivot_s1    <= req_pivot;
    norm_s2     <= pivot_s1 << (5'd25 - bitlen_s1);
    norm_s3     <= norm_s2;
    seed_s3     <= seed_value;
    norm_s4     <= norm_s3;
    seed_s4     <= seed_s3;
    prod1_s4    <= norm_s3 * seed_s3;
    norm_s5     <= norm_s4;
    seed_s5     <= seed_s4;
    err1_s5     <= err1_full[36:12];
    norm_s6     <= norm_s5;
    prod2_s6    <= seed_s5 * err1_s5;
    norm_s7     <= norm_s6;
    y1_s7       <= prod2_s6[36:12] + {24'd0, prod2_s6[11]};
    y1_s8       <= y1_s7;
    part_lo_s8  <= norm_s7 * y1_s7[12:0];
    part_hi_s8  <= norm_s7 * y1_s7[24:13];
    y1_s9       <= y1_s8;
    prod3_s9    <= {12'd0, part_lo_s8} + {part_hi_s8, 13'd0};
    y1_s10      <= y1_s9;
    err2_s10    <= err2_full[49:24];
    part_lo_s11 <= y1_s10 * err2_s10[12:0];
    part_hi_s11 <= y1_s10 * err2_s10[25:13];
    prod4_s12   <= {12'd0, part_lo_s11} + {part_hi_s11, 13'd0};
    recip_s13   <= (y2_full > {3'd0, RECIP_MAX}) ? RECIP_MAX : y2_full[23:0];
  end

  assign resp_valid  = valid_q[STAGES-1];
  assign resp_engine = engine_q[STAGES-1];
  assign resp_recip  = recip_s13;
  assign resp_bitlen = bitlen_q[STAGES-1];

endmodule
