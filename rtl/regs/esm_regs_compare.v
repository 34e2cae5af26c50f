// PRB table comparison between the banks

module esm_regs_compare (
    clk,
    rst_n,
    update,
    update_index,
    update_differs,
    nprb,
    table_differs
);

  // Include files are shared by every unit, so most of their names go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GROUP = 16;
  localparam integer GROUPS = (MAX_PRB + GROUP - 1) / GROUP;
  localparam integer PADDED = GROUPS * GROUP;

  input clk;
  input rst_n;
  input update;
  input [PRB_W-1:0] update_index;
  input update_differs;
  input [PRB_W-1:0] nprb;
  output reg table_differs;

  // One flag per entry, set while the layer masks of the two banks differ there
  reg [MAX_PRB-1:0] differ_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      differ_q <= {MAX_PRB{1'b0}};
    end else if (update) begin
      differ_q[update_index] <= update_differs;
    end
  end

  // Keep the flags of entries below n_PRB, sixteen per group
  wire [PADDED-1:0] differ_padded = {{(PADDED - MAX_PRB) {1'b0}}, differ_q};
  reg [PADDED-1:0] in_range;
  wire [PADDED-1:0] differ_in_range = differ_padded & in_range;
  reg [GROUPS-1:0] group_differs_s1;
  integer entry;
  integer group;

  always @(*) begin
    for (entry = 0; entry < PADDED; entry = entry + 1) begin
      in_range[entry] = (entry < nprb);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_differs_s1 <= {GROUPS{1'b0}};
    end else begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_differs_s1[group] <= |differ_in_range[group*GROUP+:GROUP];
      end
    end
  end

  // Reduce the groups
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_differs <= 1'b0;
    end else begin
      table_differs <= |group_differs_s1;
    end
  end

endmodule
