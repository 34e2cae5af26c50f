// Descriptor bank hold proof harness

module regs_desc_formal (
    input logic clk,
    input logic rst_n,
    input logic wr_en,
    input logic [9:0] wr_word,
    input logic [31:0] wr_data,
    input logic [31:0] wr_mask,
    input logic [9:0] rd_word,
    input logic [15:0] layers_used
);

  `include "esm_params.vh"
  `include "esm_desc.vh"

  logic [31:0] rd_data;
  logic [DESC_W-1:0] desc;

  esm_regs_desc u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(wr_en),
      .wr_word(wr_word),
      .wr_data(wr_data),
      .wr_mask(wr_mask),
      .rd_word(rd_word),
      .layers_used(layers_used),
      .rd_data(rd_data),
      .desc(desc)
  );

  // Start in reset, then keep the hard reset released
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb begin
    if (first_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // Watch one arbitrary bit of the bank
  logic [11:0] pick;
  always_ff @(posedge clk) pick <= pick;
  always_comb assume (pick < DESC_W);

  logic bit_q;
  logic wr_en_q;
  always_ff @(posedge clk) begin
    bit_q   <= desc[pick];
    wr_en_q <= wr_en;
  end

  // A bank changes only in the cycle after a write
  always_comb begin
    if (!first_q && desc[pick] != bit_q) assert (wr_en_q);
  end

  // Reach a change of the watched bit
  always_comb begin
    if (!first_q) cover (desc[pick] != bit_q);
  end

endmodule
