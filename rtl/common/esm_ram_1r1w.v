// One-read one-write RAM wrapper

module esm_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter FLOP_MAX_BITS = 4096
) (
    input clk,
    input ren,
    input [ADDR_WIDTH-1:0] raddr,
    output [WIDTH-1:0] rdata,
    input wen,
    input [ADDR_WIDTH-1:0] waddr,
    input [WIDTH-1:0] wdata
);

  // Arrays above FLOP_MAX_BITS go to register-file macros
  localparam USE_MACRO = (DEPTH * WIDTH > FLOP_MAX_BITS) ? 1 : 0;
  localparam MACRO_COUNT = 3;

  // Macro table
  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0: macro_depth = 128;
        1: macro_depth = 64;
        default: macro_depth = 32;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 64;
        1: macro_width = 64;
        default: macro_width = 46;
      endcase
    end
  endfunction

  // Macro footprint in units of 0.01 um2, from the LEF sizes
  function integer macro_area;
    input integer index;
    begin
      case (index)
        0: macro_area = 28090;
        1: macro_area = 23408;
        default: macro_area = 10214;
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

  // A read and a write of the same address in the same cycle return the old
  // word, in the flop array and in the register-file macros alike.
  generate
    if (USE_MACRO == 0) begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_s1;

      // Write and read, the read taking the word before the write
      always @(posedge clk) begin
        if (wen) mem[waddr] <= wdata;
        if (ren) rdata_s1 <= ({1'b0, raddr} < DEPTH_LIMIT) ? mem[raddr] : {WIDTH{1'b0}};
      end

      assign rdata = rdata_s1;
    end else begin : g_macro
      wire [MACRO_ADDR_WIDTH-1:0] macro_raddr;
      wire [MACRO_ADDR_WIDTH-1:0] macro_waddr;
      wire [ROW_BITS-1:0] raddr_row;
      wire [ROW_BITS-1:0] waddr_row;
      wire [ROW_DATA_WIDTH-1:0] wdata_row;
      wire [ROW_DATA_WIDTH-1:0] row_rdata[0:ROWS-1];
      // Pad bits of the last column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ROW_DATA_WIDTH-1:0] rdata_row;
      /* verilator lint_on UNUSEDSIGNAL */

      // Split the addresses into row and word
      if (ROWS > 1) begin : g_row_addr
        assign macro_raddr = raddr[MACRO_ADDR_WIDTH-1:0];
        assign macro_waddr = waddr[MACRO_ADDR_WIDTH-1:0];
        assign raddr_row   = raddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
        assign waddr_row   = waddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      end else if (ADDR_WIDTH < MACRO_ADDR_WIDTH) begin : g_short_addr
        assign macro_raddr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, raddr};
        assign macro_waddr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, waddr};
        assign raddr_row   = 1'b0;
        assign waddr_row   = 1'b0;
      end else begin : g_full_addr
        assign macro_raddr = raddr;
        assign macro_waddr = waddr;
        assign raddr_row   = 1'b0;
        assign waddr_row   = 1'b0;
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
        wire row_ren = ren && (raddr_row == ROW_INDEX);
        wire row_wen = wen && (waddr_row == ROW_INDEX);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] tile_wdata = wdata_row[col*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_rdata;

          if (MACRO == 0) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .ren_in(row_ren),
                .raddr_in(macro_raddr),
                .rdata_out(tile_rdata),
                .wclk(clk),
                .wen_in(row_wen),
                .waddr_in(macro_waddr),
                .wdata_in(tile_wdata),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end else if (MACRO == 1) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .ren_in(row_ren),
                .raddr_in(macro_raddr),
                .rdata_out(tile_rdata),
                .wclk(clk),
                .wen_in(row_wen),
                .waddr_in(macro_waddr),
                .wdata_in(tile_wdata),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk),
                .ren_in(row_ren),
                .raddr_in(macro_raddr),
                .rdata_out(tile_rdata),
                .wclk(clk),
                .wen_in(row_wen),
                .waddr_in(macro_waddr),
                .wdata_in(tile_wdata),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end

          assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
        end
      end

      // Select the row of the last read
      if (ROWS > 1) begin : g_row_select
        reg [ROW_BITS-1:0] row_s1;

        always @(posedge clk) begin
          if (ren) row_s1 <= raddr_row;
        end

        assign rdata_row = ({1'b0, row_s1} < ROW_LIMIT) ? row_rdata[row_s1] : {ROW_DATA_WIDTH{1'b0}};
      end else begin : g_one_row
        assign rdata_row = row_rdata[0];
      end

      assign rdata = rdata_row[WIDTH-1:0];
    end
  endgenerate

endmodule
