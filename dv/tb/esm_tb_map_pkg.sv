// Register map of the RTL include file

package esm_tb_map_pkg;

  `include "esm_regmap.vh"
  `include "esm_option.vh"

endpackage
