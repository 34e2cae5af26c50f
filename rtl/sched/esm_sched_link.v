// Expected link words

module esm_sched_link #(
    parameter TIME_W = 20
) (
    clk,
    rst_n,
    reg_dp_clear,
    now,
    re_valid,
    re_tag,
    re_ctl,
    sch_cmb_valid,
    sch_cmb_tag,
    sch_cmb_part,
    sch_cmb_mask,
    re_due,
    gram_due,
    re_full,
    gram_full,
    link_busy
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_timing.vh"
  `include "esm_link.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input reg_dp_clear;
  input [TIME_W-1:0] now;

  input re_valid;
  input [TAG_W-1:0] re_tag;
  input [RECTL_W-1:0] re_ctl;

  output reg sch_cmb_valid;
  output reg [TAG_W-1:0] sch_cmb_tag;
  output reg [LINK_PART_W-1:0] sch_cmb_part;
  output reg [NUM_LAYERS-1:0] sch_cmb_mask;

  output re_due;
  output gram_due;
  output re_full;
  output gram_full;
  output [1:0] link_busy;

  localparam integer ENTRY_W = TIME_W + TAG_W + NUM_LAYERS;
  localparam integer RE_DELAY = LAT_DMP + LAT_MF_RE - 1;
  localparam integer GRAM_DELAY = LAT_DMP + LAT_CHE_H + LAT_MF_GRAM - 1;
  localparam [LINK_PART_W-1:0] LAST_GRAM_PART = GRAM_CYCLES[LINK_PART_W-1:0] - 1'b1;

  wire [KIND_W-1:0] re_kind = re_tag[TAG_KIND_LSB+:KIND_W];
  wire [NUM_LAYERS-1:0] re_mask = re_ctl[RECTL_MASK_LSB+:NUM_LAYERS];
  wire re_is_data = re_valid && ((re_kind == KIND_LIVE) || (re_kind == KIND_BACKLOG));
  wire re_is_gram = re_valid && (re_kind == KIND_PILOT_LAST) && re_ctl[RECTL_PRB_FIRST_BIT];

  // Queue RE words until they reach the link
  wire [ENTRY_W-1:0] re_head;
  wire re_empty;
  wire [TIME_W-1:0] re_head_due = re_head[ENTRY_W-1-:TIME_W];
  assign re_due = !re_empty && (re_head_due == now);

  esm_sched_queue #(
      .DEPTH(8),
      .WIDTH(ENTRY_W)
  ) u_re_words (
      .clk(clk),
      .rst_n(rst_n),
      .clear(reg_dp_clear),
      .push(re_is_data),
      .push_data({now + RE_DELAY[TIME_W-1:0], re_tag, re_mask}),
      .pop(re_due),
      .head_data(re_head),
      .empty(re_empty),
      .full(re_full)
  );

  // Queue Gram words until they reach the link
  wire [ENTRY_W-1:0] gram_head;
  wire gram_empty;
  wire [TIME_W-1:0] gram_head_due = gram_head[ENTRY_W-1-:TIME_W];
  wire [TAG_W-1:0] gram_tag = {
    re_tag[TAG_W-1:TAG_KIND_LSB+KIND_W], KIND_GRAM, re_tag[TAG_KIND_LSB-1:0]
  };
  assign gram_due = !gram_empty && (gram_head_due == now);

  esm_sched_queue #(
      .DEPTH(8),
      .WIDTH(ENTRY_W)
  ) u_gram_words (
      .clk(clk),
      .rst_n(rst_n),
      .clear(reg_dp_clear),
      .push(re_is_gram),
      .push_data({now + GRAM_DELAY[TIME_W-1:0], gram_tag, re_mask}),
      .pop(gram_due),
      .head_data(gram_head),
      .empty(gram_empty),
      .full(gram_full)
  );

  // Drive the expected word and its parts
  reg re_second_q;
  reg gram_active_q;
  reg [LINK_PART_W-1:0] gram_part_q;
  reg [TAG_W-1:0] hold_tag_q;
  reg [NUM_LAYERS-1:0] hold_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_second_q <= 1'b0;
      gram_active_q <= 1'b0;
      gram_part_q <= {LINK_PART_W{1'b0}};
      hold_tag_q <= {TAG_W{1'b0}};
      hold_mask_q <= {NUM_LAYERS{1'b0}};
      sch_cmb_valid <= 1'b0;
      sch_cmb_tag <= {TAG_W{1'b0}};
      sch_cmb_part <= {LINK_PART_W{1'b0}};
      sch_cmb_mask <= {NUM_LAYERS{1'b0}};
    end else if (reg_dp_clear) begin
      re_second_q <= 1'b0;
      gram_active_q <= 1'b0;
      gram_part_q <= {LINK_PART_W{1'b0}};
      hold_tag_q <= {TAG_W{1'b0}};
      hold_mask_q <= {NUM_LAYERS{1'b0}};
      sch_cmb_valid <= 1'b0;
      sch_cmb_tag <= {TAG_W{1'b0}};
      sch_cmb_part <= {LINK_PART_W{1'b0}};
      sch_cmb_mask <= {NUM_LAYERS{1'b0}};
    end else begin
      re_second_q <= re_due;
      if (re_due) begin
        hold_tag_q  <= re_head[NUM_LAYERS+:TAG_W];
        hold_mask_q <= re_head[NUM_LAYERS-1:0];
      end else if (gram_due) begin
        hold_tag_q  <= gram_head[NUM_LAYERS+:TAG_W];
        hold_mask_q <= gram_head[NUM_LAYERS-1:0];
      end

      if (gram_due) begin
        gram_active_q <= 1'b1;
        gram_part_q   <= {LINK_PART_W{1'b0}};
      end else if (gram_active_q) begin
        gram_active_q <= (gram_part_q != LAST_GRAM_PART - 1'b1);
        gram_part_q   <= gram_part_q + 1'b1;
      end

      if (re_due) begin
        sch_cmb_valid <= 1'b1;
        sch_cmb_tag   <= re_head[NUM_LAYERS+:TAG_W];
        sch_cmb_part  <= {LINK_PART_W{1'b0}};
        sch_cmb_mask  <= re_head[NUM_LAYERS-1:0];
      end else if (re_second_q) begin
        sch_cmb_valid <= 1'b1;
        sch_cmb_tag   <= hold_tag_q;
        sch_cmb_part  <= {{(LINK_PART_W - 1) {1'b0}}, 1'b1};
        sch_cmb_mask  <= hold_mask_q;
      end else if (gram_due) begin
        sch_cmb_valid <= 1'b1;
        sch_cmb_tag   <= gram_head[NUM_LAYERS+:TAG_W];
        sch_cmb_part  <= {LINK_PART_W{1'b0}};
        sch_cmb_mask  <= gram_head[NUM_LAYERS-1:0];
      end else if (gram_active_q) begin
        sch_cmb_valid <= 1'b1;
        sch_cmb_tag   <= hold_tag_q;
        sch_cmb_part  <= gram_part_q + 1'b1;
        sch_cmb_mask  <= hold_mask_q;
      end else begin
        sch_cmb_valid <= 1'b0;
        sch_cmb_tag   <= {TAG_W{1'b0}};
        sch_cmb_part  <= {LINK_PART_W{1'b0}};
        sch_cmb_mask  <= {NUM_LAYERS{1'b0}};
      end
    end
  end

  // Count the words of each descriptor bank until the combining network has passed them on
  localparam integer PENDING_W = 5;
  localparam integer FLIGHT_W = 4;
  localparam [FLIGHT_W-1:0] FLIGHT_LOAD = LAT_CMB[FLIGHT_W-1:0];

  wire re_push_bank = re_tag[TAG_DBANK_BIT];
  wire re_pop_bank = re_head[NUM_LAYERS+TAG_DBANK_BIT];
  wire gram_pop_bank = gram_head[NUM_LAYERS+TAG_DBANK_BIT];
  wire out_bank = sch_cmb_tag[TAG_DBANK_BIT];

  reg [PENDING_W-1:0] pending_q[0:1];
  reg [FLIGHT_W-1:0] flight_q[0:1];
  reg [PENDING_W-1:0] pending_add[0:1];
  reg [PENDING_W-1:0] pending_sub[0:1];
  integer b;

  always @(*) begin
    for (b = 0; b < 2; b = b + 1) begin
      pending_add[b] = {{(PENDING_W - 1) {1'b0}}, re_is_data && (re_push_bank == b[0])} +
          {{(PENDING_W - 1) {1'b0}}, re_is_gram && (re_push_bank == b[0])};
      pending_sub[b] = {{(PENDING_W - 1) {1'b0}}, re_due && (re_pop_bank == b[0])} +
          {{(PENDING_W - 1) {1'b0}}, gram_due && (gram_pop_bank == b[0])};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < 2; b = b + 1) begin
        pending_q[b] <= {PENDING_W{1'b0}};
        flight_q[b]  <= {FLIGHT_W{1'b0}};
      end
    end else if (reg_dp_clear) begin
      for (b = 0; b < 2; b = b + 1) begin
        pending_q[b] <= {PENDING_W{1'b0}};
        flight_q[b]  <= {FLIGHT_W{1'b0}};
      end
    end else begin
      for (b = 0; b < 2; b = b + 1) begin
        pending_q[b] <= pending_q[b] + pending_add[b] - pending_sub[b];
        if (sch_cmb_valid && (out_bank == b[0])) begin
          flight_q[b] <= FLIGHT_LOAD;
        end else if (flight_q[b] != {FLIGHT_W{1'b0}}) begin
          flight_q[b] <= flight_q[b] - 1'b1;
        end
      end
    end
  end

  // Words between a queue pop and their expected output are held by the output registers
  assign link_busy[0] = (pending_q[0] != {PENDING_W{1'b0}}) || (flight_q[0] != {FLIGHT_W{1'b0}}) ||
      sch_cmb_valid && !out_bank || re_second_q && !hold_tag_q[TAG_DBANK_BIT] ||
      gram_active_q && !hold_tag_q[TAG_DBANK_BIT];
  assign link_busy[1] = (pending_q[1] != {PENDING_W{1'b0}}) || (flight_q[1] != {FLIGHT_W{1'b0}}) ||
      sch_cmb_valid && out_bank || re_second_q && hold_tag_q[TAG_DBANK_BIT] ||
      gram_active_q && hold_tag_q[TAG_DBANK_BIT];

endmodule
