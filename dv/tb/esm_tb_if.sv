// Top-level testbench interfaces

interface esm_sys_if (
    input logic clk
);

  logic rst_n;
  longint unsigned cycle = 0;

  // Count clock cycles, the value during cycle C is C
  always @(posedge clk) cycle <= cycle + 1;

endinterface

interface esm_radio_if (
    input logic clk
);

  logic [15:0][31:0] tdata;
  logic [15:0][4:0] tuser;
  logic [15:0] tvalid;
  logic slot_strobe;
  logic [9:0] slot_number;

endinterface

interface esm_layer_if (
    input logic clk
);

  logic [511:0] tdata;
  logic [63:0] tkeep;
  logic [39:0] tuser;
  logic tlast;
  logic tvalid;
  logic tready;

endinterface

interface esm_sinr_if (
    input logic clk
);

  logic [255:0] tdata;
  logic [31:0] tkeep;
  logic [36:0] tuser;
  logic tlast;
  logic tvalid;
  logic tready;

endinterface

interface esm_axil_if (
    input logic clk
);

  logic [19:0] awaddr;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [19:0] araddr;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;

endinterface

interface esm_axi_if (
    input logic clk
);

  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [255:0] wdata;
  logic [31:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;

endinterface
