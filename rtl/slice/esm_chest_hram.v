// Estimator H RAM and readback port

module esm_chest_hram (
    clk,
    rst_n,
    reg_dp_clear,
    out_valid,
    out_idx,
    out_word,
    out_exp,
    out_tag,
    mf_h_rd_en,
    mf_h_rd_bank,
    mf_h_rd_prb,
    che_hrd_valid,
    che_hrd_idx,
    che_hrd_word,
    che_hrd_exp,
    rbs_hrd_valid,
    rbs_hrd_bank,
    rbs_hrd_prb,
    rbs_hrd_word,
    che_rbrd_grant,
    che_rbrd_valid,
    che_rbrd_word,
    che_rbrd_exp
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  `include "esm_desc.vh"
  `include "esm_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_BITS = LINK_LANES * CPLX_W;
  localparam integer HRAM_DEPTH = 2 * MAX_PRB * 8;
  localparam integer HRAM_W = WORD_BITS + EXP_W;
  localparam [PRB_W:0] BANK_PRBS = 10'd273;

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;

  // H words to write
  input wire out_valid;
  input wire [2:0] out_idx;
  input wire [WORD_BITS-1:0] out_word;
  input wire [EXP_W-1:0] out_exp;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the PRB and the H bank of the tag address the RAM
  input wire [TAG_W-1:0] out_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // H RAM read port
  input wire mf_h_rd_en;
  input wire mf_h_rd_bank;
  input wire [PRB_W-1:0] mf_h_rd_prb;
  output reg che_hrd_valid;
  output reg [2:0] che_hrd_idx;
  output wire [WORD_BITS-1:0] che_hrd_word;
  output wire [EXP_W-1:0] che_hrd_exp;

  // Readback read commands, served in cycles the H RAM is otherwise idle
  input wire rbs_hrd_valid;
  input wire rbs_hrd_bank;
  input wire [PRB_W-1:0] rbs_hrd_prb;
  input wire [2:0] rbs_hrd_word;
  output wire che_rbrd_grant;
  output reg che_rbrd_valid;
  output reg [WORD_BITS-1:0] che_rbrd_word;
  output reg [EXP_W-1:0] che_rbrd_exp;

  // ---------------------------------------------------------------------------
  // H RAM
  // ---------------------------------------------------------------------------
  reg rd_run_q;
  reg [2:0] rd_word_q;
  reg [PRB_W:0] rd_base_q;
  wire [PRB_W:0] wr_base = {1'b0, out_tag[TAG_PRB_LSB+:PRB_W]} +
      (out_tag[TAG_HBANK_BIT] ? BANK_PRBS : {(PRB_W + 1) {1'b0}});
  wire [HRAM_W-1:0] hram_rdata;

  // Step through the eight words of a read request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_run_q <= 1'b0;
      rd_word_q <= 3'd0;
      rd_base_q <= {(PRB_W + 1) {1'b0}};
      che_hrd_valid <= 1'b0;
      che_hrd_idx <= 3'd0;
    end else if (reg_dp_clear) begin
      rd_run_q <= 1'b0;
      rd_word_q <= 3'd0;
      che_hrd_valid <= 1'b0;
      che_hrd_idx <= 3'd0;
    end else begin
      if (mf_h_rd_en) begin
        rd_run_q  <= 1'b1;
        rd_word_q <= 3'd0;
        rd_base_q <= {1'b0, mf_h_rd_prb} + (mf_h_rd_bank ? BANK_PRBS : {(PRB_W + 1) {1'b0}});
      end else if (rd_run_q) begin
        if (rd_word_q == 3'd7) rd_run_q <= 1'b0;
        rd_word_q <= rd_word_q + 1'b1;
      end
      che_hrd_valid <= rd_run_q;
      che_hrd_idx   <= rd_word_q;
    end
  end

  // Queue up to two readback commands, each with its RAM address
  reg [1:0] rb_count_q;
  reg [2*(PRB_W+4)-1:0] rb_addr_q;
  wire [PRB_W:0] rb_base = {1'b0, rbs_hrd_prb} + (rbs_hrd_bank ? BANK_PRBS : {(PRB_W + 1) {1'b0}});

  // Take a readback read only where neither the output words nor the matched filter use the RAM
  wire rb_read = rb_count_q != 2'd0 && !out_valid && !rd_run_q;
  wire [1:0] rb_slot = rb_count_q - {1'b0, rb_read};
  wire [PRB_W+3:0] hram_addr = out_valid ? {wr_base, out_idx} :
      rd_run_q ? {rd_base_q, rd_word_q} : rb_addr_q[PRB_W+3:0];
  reg rb_read_r1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_count_q <= 2'd0;
    end else if (reg_dp_clear) begin
      rb_count_q <= 2'd0;
    end else begin
      rb_count_q <= rb_slot + {1'b0, rbs_hrd_valid};
    end
  end

  always @(posedge clk) begin
    if (rb_read) rb_addr_q[PRB_W+3:0] <= rb_addr_q[PRB_W+4+:PRB_W+4];
    if (rbs_hrd_valid) rb_addr_q[rb_slot[0]*(PRB_W+4)+:PRB_W+4] <= {rb_base, rbs_hrd_word};
  end

  esm_ram_sp #(
      .DEPTH(HRAM_DEPTH),
      .WIDTH(HRAM_W)
  ) u_hram (
      .clk  (clk),
      .ce   (out_valid || rd_run_q || rb_read),
      .we   (out_valid),
      .addr (hram_addr),
      .wdata({out_exp, out_word}),
      .rdata(hram_rdata)
  );

  assign che_hrd_word = hram_rdata[WORD_BITS-1:0];
  assign che_hrd_exp = hram_rdata[WORD_BITS+:EXP_W];
  assign che_rbrd_grant = rb_read;

  // Return a readback word two cycles after its read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_read_r1 <= 1'b0;
      che_rbrd_valid <= 1'b0;
    end else if (reg_dp_clear) begin
      rb_read_r1 <= 1'b0;
      che_rbrd_valid <= 1'b0;
    end else begin
      rb_read_r1 <= rb_read;
      che_rbrd_valid <= rb_read_r1;
    end
  end

  always @(posedge clk) begin
    if (rb_read_r1) begin
      che_rbrd_word <= hram_rdata[WORD_BITS-1:0];
      che_rbrd_exp  <= hram_rdata[WORD_BITS+:EXP_W];
    end
  end

endmodule
