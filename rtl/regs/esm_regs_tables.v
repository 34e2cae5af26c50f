// PRB table and pilot RAM of one bank

module esm_regs_tables #(
    parameter integer SCH_PILOT_RESET_OWNER = 0
) (
    clk,
    rst_n,
    sch_prb_rd,
    sch_prb_addr,
    sch_pilot_rd,
    sch_pilot_page,
    sch_pilot_addr,
    sch_pilot_owner_next,
    prb_rd_data,
    pilot_rd_data,
    sch_pilot_rd_data,
    wr_req,
    wr_pilot,
    wr_page,
    wr_index,
    wr_data,
    wr_done,
    rd_req,
    rd_pilot,
    rd_page,
    rd_index,
    rd_grant,
    cross_req,
    cross_grant,
    cross_mask,
    serve_req,
    serve_grant,
    serve_mask,
    compare_update,
    compare_differs,
    layers_used
);

  // Include files are shared by every unit, so most of their names go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_desc.vh"
  `include "esm_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PILOT_PAGES = 1 << DESC_PAGE_W;
  localparam integer USE_W = PRB_W;

  // States of a PRB table write
  localparam integer RMW_STATE_W = 3;
  localparam [RMW_STATE_W-1:0] RMW_IDLE = 3'd0;
  localparam [RMW_STATE_W-1:0] RMW_READ = 3'd1;
  localparam [RMW_STATE_W-1:0] RMW_CAPTURE = 3'd2;
  localparam [RMW_STATE_W-1:0] RMW_CROSS = 3'd3;
  localparam [RMW_STATE_W-1:0] RMW_CROSS_CAPTURE = 3'd4;
  localparam [RMW_STATE_W-1:0] RMW_WRITE = 3'd5;

  input clk;
  input rst_n;
  input sch_prb_rd;
  input [PRB_W-1:0] sch_prb_addr;
  input sch_pilot_rd;
  input [DESC_PAGE_W-1:0] sch_pilot_page;
  input [RE_W-1:0] sch_pilot_addr;
  input sch_pilot_owner_next;
  output [REG_DATA_W-1:0] prb_rd_data;
  output [PILOT_W-1:0] pilot_rd_data;
  output [PILOT_W-1:0] sch_pilot_rd_data;
  input wr_req;
  input wr_pilot;
  input [DESC_PAGE_W-1:0] wr_page;
  input [RE_W-1:0] wr_index;
  input [REG_DATA_W-1:0] wr_data;
  output reg wr_done;
  input rd_req;
  input rd_pilot;
  input [DESC_PAGE_W-1:0] rd_page;
  input [RE_W-1:0] rd_index;
  output rd_grant;
  output cross_req;
  input cross_grant;
  input [NUM_LAYERS-1:0] cross_mask;
  input serve_req;
  output serve_grant;
  output [NUM_LAYERS-1:0] serve_mask;
  output compare_update;
  output compare_differs;
  output [NUM_LAYERS-1:0] layers_used;

  reg [RMW_STATE_W-1:0] rmw_state_q;
  reg [NUM_LAYERS-1:0] old_mask_q;
  reg [NUM_LAYERS-1:0] other_mask_q;
  reg entry_written_s1;
  wire [REG_DATA_W-1:0] prb_ram_data;
  reg [MAX_PRB-1:0] written_q;
  reg [USE_W-1:0] use_count_q[0:NUM_LAYERS-1];
  integer layer;

  // Arbitrate the PRB table: scheduler, then the other bank's write, then host write, then host
  // read
  wire serve_take = serve_req && !sch_prb_rd;
  wire prb_wr_read = (rmw_state_q == RMW_READ) && !sch_prb_rd && !serve_take;
  wire prb_wr_write = (rmw_state_q == RMW_WRITE) && !sch_prb_rd && !serve_take;
  wire prb_rd_take = rd_req && !rd_pilot && !sch_prb_rd && !serve_take && !prb_wr_read &&
      !prb_wr_write;
  wire prb_ce = sch_prb_rd || serve_take || prb_wr_read || prb_wr_write || prb_rd_take;
  wire prb_we = !sch_prb_rd && prb_wr_write;
  wire other_wr_addr = serve_req || (rmw_state_q == RMW_READ) || (rmw_state_q == RMW_WRITE);
  wire [PRB_W-1:0] other_addr = other_wr_addr ? wr_index[PRB_W-1:0] : rd_index[PRB_W-1:0];
  wire [PRB_W-1:0] prb_addr = sch_prb_rd ? sch_prb_addr : other_addr;

  // Arbitrate the pilot RAM the same way
  wire pilot_wr_take = wr_req && wr_pilot && !wr_done && !sch_pilot_rd;
  wire pilot_rd_take = rd_req && rd_pilot && !sch_pilot_rd && !pilot_wr_take;
  wire pilot_ce = sch_pilot_rd || pilot_wr_take || pilot_rd_take;
  wire pilot_we = pilot_wr_take && !sch_pilot_rd;
  wire [DESC_PAGE_W-1:0] pilot_page = sch_pilot_rd ? sch_pilot_page :
      pilot_wr_take ? wr_page : rd_page;
  wire [RE_W-1:0] pilot_addr = sch_pilot_rd ? sch_pilot_addr : pilot_wr_take ? wr_index : rd_index;

  assign rd_grant = prb_rd_take || pilot_rd_take;
  assign serve_grant = serve_take;
  assign cross_req = (rmw_state_q == RMW_CROSS);

  // Pad the written flags to the index range so that no read passes their end
  wire [(1<<PRB_W)-1:0] written_padded = {{((1 << PRB_W) - MAX_PRB) {1'b0}}, written_q};

  // Read an entry never written since the hard reset as zero, whoever reads it.
  // The scheduler's entry is looked up beside the others' and picked last, so
  // that its read strobe does not pass through the address multiplexer.
  wire sch_entry_written = written_padded[sch_prb_addr];
  wire other_entry_written = written_padded[other_addr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_written_s1 <= 1'b0;
    end else if (prb_ce) begin
      entry_written_s1 <= sch_prb_rd ? sch_entry_written : other_entry_written;
    end
  end

  assign prb_rd_data = entry_written_s1 ? prb_ram_data : {REG_DATA_W{1'b0}};
  assign serve_mask  = prb_rd_data[NUM_LAYERS-1:0];

  // Sequence a PRB table write: read the old entry, read the other bank's entry, then write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_state_q <= RMW_IDLE;
      old_mask_q <= {NUM_LAYERS{1'b0}};
      other_mask_q <= {NUM_LAYERS{1'b0}};
      wr_done <= 1'b0;
    end else begin
      wr_done <= 1'b0;
      case (rmw_state_q)
        RMW_IDLE: begin
          if (wr_req && !wr_pilot && !wr_done) rmw_state_q <= RMW_READ;
        end
        RMW_READ: begin
          if (prb_wr_read) rmw_state_q <= RMW_CAPTURE;
        end
        RMW_CAPTURE: begin
          old_mask_q  <= prb_rd_data[NUM_LAYERS-1:0];
          rmw_state_q <= RMW_CROSS;
        end
        RMW_CROSS: begin
          if (cross_grant) rmw_state_q <= RMW_CROSS_CAPTURE;
        end
        RMW_CROSS_CAPTURE: begin
          other_mask_q <= cross_mask;
          rmw_state_q  <= RMW_WRITE;
        end
        RMW_WRITE: begin
          if (prb_wr_write) begin
            rmw_state_q <= RMW_IDLE;
            wr_done <= 1'b1;
          end
        end
        default: begin
          rmw_state_q <= RMW_IDLE;
        end
      endcase
      if (pilot_wr_take) wr_done <= 1'b1;
    end
  end

  // Report whether the two banks differ at the written entry
  assign compare_update  = prb_wr_write;
  assign compare_differs = (wr_data[NUM_LAYERS-1:0] != other_mask_q);

  // Track written entries and the number of entries using each layer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= {MAX_PRB{1'b0}};
      for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin
        use_count_q[layer] <= {USE_W{1'b0}};
      end
    end else if (prb_wr_write) begin
      written_q[wr_index[PRB_W-1:0]] <= 1'b1;
      for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin
        if (wr_data[layer] && !old_mask_q[layer]) begin
          use_count_q[layer] <= use_count_q[layer] + 1'b1;
        end else if (!wr_data[layer] && old_mask_q[layer]) begin
          use_count_q[layer] <= use_count_q[layer] - 1'b1;
        end
      end
    end
  end

  genvar used_index;
  generate
    for (used_index = 0; used_index < NUM_LAYERS; used_index = used_index + 1) begin : g_used
      assign layers_used[used_index] = (use_count_q[used_index] != {USE_W{1'b0}});
    end
  endgenerate

  esm_ram_sp #(
      .DEPTH(MAX_PRB),
      .WIDTH(REG_DATA_W)
  ) u_prb_ram (
      .clk  (clk),
      .ce   (prb_ce),
      .we   (prb_we),
      .addr (prb_addr),
      .wdata(wr_data),
      .rdata(prb_ram_data)
  );

  // One RAM per pilot page, so that the page selects a RAM instead of adding an offset
  reg [DESC_PAGE_W-1:0] pilot_page_s1;
  wire [PILOT_W-1:0] page_rd_data[0:PILOT_PAGES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_page_s1 <= {DESC_PAGE_W{1'b0}};
    end else if (pilot_ce && !pilot_we) begin
      pilot_page_s1 <= pilot_page;
    end
  end

  genvar page;
  generate
    for (page = 0; page < PILOT_PAGES; page = page + 1) begin : g_page
      esm_ram_sp #(
          .DEPTH(MAX_SC),
          .WIDTH(PILOT_W)
      ) u_pilot_ram (
          .clk  (clk),
          .ce   (pilot_ce && (pilot_page == page)),
          .we   (pilot_we),
          .addr (pilot_addr),
          .wdata(wr_data),
          .rdata(page_rd_data[page])
      );
    end
  endgenerate

  assign pilot_rd_data = page_rd_data[pilot_page_s1];

  // Register the scheduler's page and bank select one-hot with the request, so
  // that its read data passes one AND-OR level to the port. A page read by the
  // host also moves the select, as it moves pilot_page_s1.
  localparam [PILOT_PAGES-1:0] FIRST_PAGE = {{(PILOT_PAGES - 1) {1'b0}}, 1'b1};
  localparam [PILOT_PAGES-1:0] OWNER_RESET_PICK = (SCH_PILOT_RESET_OWNER != 0) ? FIRST_PAGE :
      {PILOT_PAGES{1'b0}};
  wire [DESC_PAGE_W-1:0] pilot_page_next = (pilot_ce && !pilot_we) ? pilot_page : pilot_page_s1;
  reg [PILOT_PAGES-1:0] sch_pick_s1;
  reg [PILOT_W-1:0] sch_pick_data;
  integer pick_page;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_pick_s1 <= OWNER_RESET_PICK;
    end else begin
      sch_pick_s1 <= {PILOT_PAGES{sch_pilot_owner_next}} & (FIRST_PAGE << pilot_page_next);
    end
  end

  always @(*) begin
    sch_pick_data = {PILOT_W{1'b0}};
    for (pick_page = 0; pick_page < PILOT_PAGES; pick_page = pick_page + 1) begin
      sch_pick_data = sch_pick_data | ({PILOT_W{sch_pick_s1[pick_page]}} & page_rd_data[pick_page]);
    end
  end

  assign sch_pilot_rd_data = sch_pick_data;

endmodule
