// Single-port RAM wrapper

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

  // Arrays above this size go to SRAM macros
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACRO = (DEPTH * WIDTH > FLOP_MAX_BITS) ? 1 : 0;
  localparam MACRO_COUNT = 5;

  // Macro table
  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0: macro_depth = 2048;
        1: macro_depth = 256;
        2: macro_depth = 256;
        3: macro_depth = 256;
        default: macro_depth = 128;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 39;
        1: macro_width = 256;
        2: macro_width = 34;
        3: macro_width = 32;
        default: macro_width = 64;
      endcase
    end
  endfunction

  // Macro footprint in units of 0.01 um2, from the LEF sizes
  function integer macro_area;
    input integer index;
    begin
      case (index)
        0: macro_area = 338698;
        1: macro_area = 279300;
        2: macro_area = 37506;
        3: macro_area = 35112;
        default: macro_area = 36115;
      endcase
    end
  endfunction

  // Pick the macro whose tiling takes the least area
  function integer macro_pick;
    input integer depth;
    input integer width;
    integer index;
    integer tiles;
    integer cost;
    integer best_cost;
    begin
      macro_pick = 0;
      best_cost  = -1;
      for (index = 0; index < MACRO_COUNT; index = index + 1) begin
        tiles = ((depth + macro_depth(index) - 1) / macro_depth(index)) *
            ((width + macro_width(index) - 1) / macro_width(index));
        cost = tiles * macro_area(index);
        if (best_cost < 0 || cost < best_cost) begin
          best_cost  = cost;
          macro_pick = index;
        end
      end
    end
  endfunction

  localparam MACRO = macro_pick(DEPTH, WIDTH);
  localparam MACRO_DEPTH = macro_depth(MACRO);
  localparam MACRO_WIDTH = macro_width(MACRO);
  localparam MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_BITS = (ROWS > 1) ? ADDR_WIDTH - MACRO_ADDR_WIDTH : 1;
  localparam ROW_DATA_WIDTH = COLS * MACRO_WIDTH;
  localparam PAD_WIDTH = ROW_DATA_WIDTH - WIDTH;
  localparam [ADDR_WIDTH:0] DEPTH_LIMIT = DEPTH[ADDR_WIDTH:0];
  localparam [ROW_BITS:0] ROW_LIMIT = ROWS[ROW_BITS:0];

  genvar row;
  genvar col;

  generate
    if (USE_MACRO == 0) begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_s1;

      // Write, or read into the output register
      always @(posedge clk) begin
        if (ce && we) mem[addr] <= wdata;
        if (ce && !we) rdata_s1 <= ({1'b0, addr} < DEPTH_LIMIT) ? mem[addr] : {WIDTH{1'b0}};
      end

      assign rdata = rdata_s1;
    end else begin : g_macro
      wire [MACRO_ADDR_WIDTH-1:0] macro_addr;
      wire [ROW_BITS-1:0] addr_row;
      wire [ROW_DATA_WIDTH-1:0] wdata_row;
      wire [ROW_DATA_WIDTH-1:0] row_rdata[0:ROWS-1];
      // Pad bits of the last column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ROW_DATA_WIDTH-1:0] rdata_row;
      /* verilator lint_on UNUSEDSIGNAL */

      // Split the address into row and word
      if (ROWS > 1) begin : g_row_addr
        assign macro_addr = addr[MACRO_ADDR_WIDTH-1:0];
        assign addr_row   = addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      end else if (ADDR_WIDTH < MACRO_ADDR_WIDTH) begin : g_short_addr
        assign macro_addr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, addr};
        assign addr_row   = 1'b0;
      end else begin : g_full_addr
        assign macro_addr = addr;
        assign addr_row   = 1'b0;
      end

      // Pad write data to whole macros
      if (PAD_WIDTH > 0) begin : g_pad
        assign wdata_row = {{PAD_WIDTH{1'b0}}, wdata};
      end else begin : g_no_pad
        assign wdata_row = wdata;
      end

      // Tile macros by row and column
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_BITS-1:0] ROW_INDEX = row;
        wire row_ce = ce && (addr_row == ROW_INDEX);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] tile_wdata = wdata_row[col*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_rdata;

          if (MACRO == 0) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end else if (MACRO == 1) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end else if (MACRO == 2) begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end else if (MACRO == 3) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end else begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end

          assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
        end
      end

      // Select the row of the last read
      if (ROWS > 1) begin : g_row_select
        reg [ROW_BITS-1:0] row_s1;

        always @(posedge clk) begin
          if (ce && !we) row_s1 <= addr_row;
        end

        assign rdata_row = ({1'b0, row_s1} < ROW_LIMIT) ? row_rdata[row_s1] : {ROW_DATA_WIDTH{1'b0}};
      end else begin : g_one_row
        assign rdata_row = row_rdata[0];
      end

      assign rdata = rdata_row[WIDTH-1:0];
    end
  endgenerate

endmodule
