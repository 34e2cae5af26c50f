// Free-running stand-ins for the table RAMs, the commit checks and the table comparison

module esm_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input clk,
    input ce,
    input we,
    input [ADDR_WIDTH-1:0] addr,
    input [WIDTH-1:0] wdata,
    output [WIDTH-1:0] rdata
);

  // Read data is any value, every cycle
  assign rdata = regs_formal.ram_rdata[WIDTH-1:0];

endmodule

module esm_regs_check (
    clk,
    rst_n,
    new_desc,
    old_desc,
    new_layers_used,
    old_valid,
    table_differs,
    fails
);

  `include "esm_params.vh"
  `include "esm_desc.vh"
  `include "esm_regmap.vh"

  input clk;
  input rst_n;
  input [DESC_W-1:0] new_desc;
  input [DESC_W-1:0] old_desc;
  input [NUM_LAYERS-1:0] new_layers_used;
  input old_valid;
  input table_differs;
  output [REG_COMMIT_FAILS_W-1:0] fails;

  // Any check outcome, every cycle
  assign fails = regs_formal.check_fails;

endmodule

module esm_regs_compare (
    clk,
    rst_n,
    update,
    update_index,
    update_differs,
    nprb,
    table_differs
);

  `include "esm_params.vh"

  input clk;
  input rst_n;
  input update;
  input [PRB_W-1:0] update_index;
  input update_differs;
  input [PRB_W-1:0] nprb;
  output table_differs;

  // Only the check stand-in reads the result, and it ignores it
  assign table_differs = 1'b0;

endmodule
