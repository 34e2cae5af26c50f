// RE demapper and RE buffer

module esm_demap (
    clk,
    rst_n,
    reg_dp_clear,
    sch_re_valid,
    sch_re_tag,
    sch_re_ctl,
    dmp_rd_en,
    dmp_rd_bin,
    fft_rd_data,
    fft_rd_exp,
    fft_rd_sym,
    fft_rd_slot,
    fft_rd_ok,
    dmp_pilot_valid,
    dmp_pilot_y,
    dmp_pilot_exp,
    dmp_pilot_ok,
    dmp_pilot_tag,
    dmp_pilot_ctl,
    dmp_data_valid,
    dmp_data_y,
    dmp_data_exp,
    dmp_data_ok,
    dmp_data_tag,
    dmp_data_ctl
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input reg_dp_clear;
  input sch_re_valid;
  input [TAG_W-1:0] sch_re_tag;
  input [RECTL_W-1:0] sch_re_ctl;
  output dmp_rd_en;
  output [BIN_W-1:0] dmp_rd_bin;
  input [ANT_PER_SLICE*2*FFT_STORE_W-1:0] fft_rd_data;
  input [ANT_PER_SLICE*FFT_EXP_W-1:0] fft_rd_exp;
  input [SYM_W-1:0] fft_rd_sym;
  input [SLOT_W-1:0] fft_rd_slot;
  input fft_rd_ok;
  output dmp_pilot_valid;
  output [ANT_PER_SLICE*CPLX_W-1:0] dmp_pilot_y;
  output [ANT_PER_SLICE*FFT_EXP_W-1:0] dmp_pilot_exp;
  output dmp_pilot_ok;
  output [TAG_W-1:0] dmp_pilot_tag;
  output [RECTL_W-1:0] dmp_pilot_ctl;
  output dmp_data_valid;
  output [ANT_PER_SLICE*CPLX_W-1:0] dmp_data_y;
  output [ANT_PER_SLICE*FFT_EXP_W-1:0] dmp_data_exp;
  output dmp_data_ok;
  output [TAG_W-1:0] dmp_data_tag;
  output [RECTL_W-1:0] dmp_data_ctl;

  // Widths and RE buffer geometry
  localparam integer COMPONENTS = 2 * ANT_PER_SLICE;
  localparam integer SAMPLES_W = ANT_PER_SLICE * CPLX_W;
  localparam integer EXPS_W = ANT_PER_SLICE * FFT_EXP_W;
  localparam integer STORE_W = ANT_PER_SLICE * 2 * FFT_STORE_W;
  localparam integer REGIONS = MAX_PRE_PILOT;
  localparam integer BUF_W = SAMPLES_W + 1;
  localparam integer BUF_OK_BIT = SAMPLES_W;
  localparam [RE_W-1:0] RE_LIMIT = MAX_SC[RE_W-1:0];
  localparam signed [FFT_STORE_W-1:0] IQ_MAX = 24'sd32767;
  localparam signed [FFT_STORE_W-1:0] IQ_MIN = -24'sd32768;

  // Route classes carried down the pipeline
  localparam integer CLASS_W = 4;
  localparam integer CLASS_LIVE = 0;
  localparam integer CLASS_PILOT = 1;
  localparam integer CLASS_PRE = 2;
  localparam integer CLASS_BACKLOG = 3;

  genvar comp;
  genvar region;

  // Decode the issued kind
  wire [ KIND_W-1:0] kind_s0 = sch_re_tag[TAG_KIND_LSB+:KIND_W];
  wire [CLASS_W-1:0] class_s0;

  assign class_s0[CLASS_LIVE] = sch_re_valid && (kind_s0 == KIND_LIVE);
  assign class_s0[CLASS_PILOT] = sch_re_valid && ((kind_s0 == KIND_PILOT_FIRST) ||
      (kind_s0 == KIND_PILOT_LAST) || (kind_s0 == KIND_CAL));
  assign class_s0[CLASS_PRE] = sch_re_valid && (kind_s0 == KIND_PRE_PILOT);
  assign class_s0[CLASS_BACKLOG] = sch_re_valid && (kind_s0 == KIND_BACKLOG);

  // Pipeline of class, tag and control
  reg [CLASS_W-1:0] class_s1;
  reg [CLASS_W-1:0] class_s2;
  reg [CLASS_W-1:0] class_s3;
  reg [CLASS_W-1:0] class_s4;
  reg [CLASS_W-1:0] class_s5;
  reg [  TAG_W-1:0] tag_s1;
  reg [  TAG_W-1:0] tag_s2;
  reg [  TAG_W-1:0] tag_s3;
  reg [  TAG_W-1:0] tag_s4;
  reg [  TAG_W-1:0] tag_s5;
  reg [  TAG_W-1:0] tag_s6;
  reg [RECTL_W-1:0] ctl_s1;
  reg [RECTL_W-1:0] ctl_s2;
  reg [RECTL_W-1:0] ctl_s3;
  reg [RECTL_W-1:0] ctl_s4;
  reg [RECTL_W-1:0] ctl_s5;
  reg [RECTL_W-1:0] ctl_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_s1 <= {CLASS_W{1'b0}};
      class_s2 <= {CLASS_W{1'b0}};
      class_s3 <= {CLASS_W{1'b0}};
      class_s4 <= {CLASS_W{1'b0}};
      class_s5 <= {CLASS_W{1'b0}};
    end else if (reg_dp_clear) begin
      class_s1 <= {CLASS_W{1'b0}};
      class_s2 <= {CLASS_W{1'b0}};
      class_s3 <= {CLASS_W{1'b0}};
      class_s4 <= {CLASS_W{1'b0}};
      class_s5 <= {CLASS_W{1'b0}};
    end else begin
      class_s1 <= class_s0;
      class_s2 <= class_s1;
      class_s3 <= class_s2;
      class_s4 <= class_s3;
      class_s5 <= class_s4;
    end
  end

  always @(posedge clk) begin
    tag_s1 <= sch_re_tag;
    tag_s2 <= tag_s1;
    tag_s3 <= tag_s2;
    tag_s4 <= tag_s3;
    tag_s5 <= tag_s4;
    tag_s6 <= tag_s5;
    ctl_s1 <= sch_re_ctl;
    ctl_s2 <= ctl_s1;
    ctl_s3 <= ctl_s2;
    ctl_s4 <= ctl_s3;
    ctl_s5 <= ctl_s4;
    ctl_s6 <= ctl_s5;
  end

  // Request the bin and check the symbol held by the FFT
  wire fft_read_s1 = class_s1[CLASS_LIVE] || class_s1[CLASS_PILOT] || class_s1[CLASS_PRE];
  wire fft_match_s1 = fft_rd_ok && (fft_rd_sym == tag_s1[TAG_SYM_LSB+:SYM_W]) &&
      (fft_rd_slot == tag_s1[TAG_SLOT_LSB+:SLOT_W]);

  assign dmp_rd_en  = fft_read_s1;
  assign dmp_rd_bin = ctl_s1[RECTL_BIN_LSB+:BIN_W];

  reg ok_s2;
  reg ok_s3;
  reg ok_s4;
  reg ok_s5;
  reg [EXPS_W-1:0] exp_s2;
  reg [EXPS_W-1:0] exp_s3;
  reg [EXPS_W-1:0] exp_s4;
  reg [EXPS_W-1:0] exp_s5;
  reg [STORE_W-1:0] store_s4;

  always @(posedge clk) begin
    ok_s2 <= fft_match_s1;
    ok_s3 <= ok_s2;
    ok_s4 <= ok_s3;
    ok_s5 <= ok_s4;
    exp_s2 <= fft_rd_exp;
    exp_s3 <= exp_s2;
    exp_s4 <= exp_s3;
    exp_s5 <= exp_s4;
    store_s4 <= fft_rd_data;
  end

  // Normalize every component to 16 bits
  wire [SAMPLES_W-1:0] norm_s5;

  generate
    for (comp = 0; comp < COMPONENTS; comp = comp + 1) begin : g_comp
      localparam integer ANT = comp / 2;
      wire [FFT_EXP_W-1:0] shift_s4 = exp_s4[ANT*FFT_EXP_W+:FFT_EXP_W];
      wire signed [FFT_STORE_W:0] wide_s4 = {store_s4[comp*FFT_STORE_W+:FFT_STORE_W], 1'b0};
      wire signed [FFT_STORE_W:0] moved_s4 = wide_s4 >>> shift_s4;
      reg signed [FFT_STORE_W-1:0] floor_s5;
      reg round_s5;

      // Shift, keeping the first dropped bit
      always @(posedge clk) begin
        floor_s5 <= moved_s4[FFT_STORE_W:1];
        round_s5 <= moved_s4[0];
      end

      // Round half up and saturate
      wire signed [FFT_STORE_W-1:0] sum_s5 = floor_s5 + {{(FFT_STORE_W - 1) {1'b0}}, round_s5};
      wire [IQ_W-1:0] sat_s5 = (sum_s5 > IQ_MAX) ? IQ_MAX[IQ_W-1:0] :
          (sum_s5 < IQ_MIN) ? IQ_MIN[IQ_W-1:0] : sum_s5[IQ_W-1:0];

      assign norm_s5[comp*IQ_W+:IQ_W] = sat_s5;
    end
  endgenerate

  // RE buffer regions, one RAM each
  wire [REGION_W-1:0] rd_region_s4 = ctl_s4[RECTL_REGION_LSB+:REGION_W];
  wire [RE_W-1:0] rd_entry_s4 = ctl_s4[RECTL_RE_LSB+:RE_W];
  wire [REGION_W-1:0] rd_region_s5 = ctl_s5[RECTL_REGION_LSB+:REGION_W];
  wire [REGION_W-1:0] wr_region_s6 = ctl_s6[RECTL_REGION_LSB+:REGION_W];
  wire [RE_W-1:0] wr_entry_s6 = ctl_s6[RECTL_RE_LSB+:RE_W];
  wire rd_in_range_s4 = rd_entry_s4 < RE_LIMIT;
  reg rd_in_range_s5;
  reg buf_write_s6;
  reg [SAMPLES_W-1:0] y_s6;
  reg ok_s6;
  wire [BUF_W-1:0] buf_rdata_s5[0:REGIONS-1];
  wire [REGIONS-1:0] region_ok_s5;
  wire [REGIONS*SAMPLES_W-1:0] region_y_s5;
  wire [REGIONS*EXPS_W-1:0] region_exps_s5;
  reg [SAMPLES_W-1:0] backlog_y_s5;
  reg [EXPS_W-1:0] backlog_exps_s5;

  reg [REGIONS-1:0] region_written_q;
  reg [SYM_W-1:0] region_sym_q[0:REGIONS-1];
  reg [SLOT_W-1:0] region_slot_q[0:REGIONS-1];
  reg [EXPS_W-1:0] region_exp_q[0:REGIONS-1];

  generate
    for (region = 0; region < REGIONS; region = region + 1) begin : g_region
      localparam [REGION_W-1:0] REGION_CODE = region;
      wire write_s6 = buf_write_s6 && (wr_region_s6 == REGION_CODE);
      wire read_s4 = class_s4[CLASS_BACKLOG] && (rd_region_s4 == REGION_CODE) && rd_in_range_s4;

      esm_ram_sp #(
          .DEPTH(MAX_SC),
          .WIDTH(BUF_W)
      ) u_buffer (
          .clk  (clk),
          .ce   (write_s6 || read_s4),
          .we   (write_s6),
          .addr (write_s6 ? wr_entry_s6 : rd_entry_s4),
          .wdata({ok_s6, y_s6}),
          .rdata(buf_rdata_s5[region])
      );

      // Qualify a backlog read of this region
      wire select_s5 = rd_region_s5 == REGION_CODE;
      assign region_ok_s5[region] = select_s5 && buf_rdata_s5[region][BUF_OK_BIT] &&
          region_written_q[region] && (region_sym_q[region] == tag_s5[TAG_SYM_LSB+:SYM_W]) &&
          (region_slot_q[region] == tag_s5[TAG_SLOT_LSB+:SLOT_W]);
      assign region_y_s5[region*SAMPLES_W+:SAMPLES_W] = select_s5 ?
          buf_rdata_s5[region][SAMPLES_W-1:0] : {SAMPLES_W{1'b0}};
      assign region_exps_s5[region*EXPS_W+:EXPS_W] = select_s5 ? region_exp_q[region] :
          {EXPS_W{1'b0}};

      // Record the symbol written to the region
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          region_written_q[region] <= 1'b0;
          region_sym_q[region] <= {SYM_W{1'b0}};
          region_slot_q[region] <= {SLOT_W{1'b0}};
          region_exp_q[region] <= {EXPS_W{1'b0}};
        end else if (reg_dp_clear) begin
          region_written_q[region] <= 1'b0;
        end else if (write_s6) begin
          region_written_q[region] <= 1'b1;
          region_sym_q[region] <= tag_s6[TAG_SYM_LSB+:SYM_W];
          region_slot_q[region] <= tag_s6[TAG_SLOT_LSB+:SLOT_W];
          if (ok_s6) region_exp_q[region] <= dmp_data_exp;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    rd_in_range_s5 <= rd_in_range_s4;
  end

  // Check a backlog RE against its region
  integer index;

  always @* begin
    backlog_y_s5 = {SAMPLES_W{1'b0}};
    backlog_exps_s5 = {EXPS_W{1'b0}};
    for (index = 0; index < REGIONS; index = index + 1) begin
      backlog_y_s5 = backlog_y_s5 | region_y_s5[index*SAMPLES_W+:SAMPLES_W];
      backlog_exps_s5 = backlog_exps_s5 | region_exps_s5[index*EXPS_W+:EXPS_W];
    end
  end

  wire backlog_ok_s5 = rd_in_range_s5 && (|region_ok_s5);

  // Select, zero and route
  wire from_buffer_s5 = class_s5[CLASS_BACKLOG];
  wire ok_pick_s5 = from_buffer_s5 ? backlog_ok_s5 : ok_s5;
  wire [SAMPLES_W-1:0] y_pick_s5 = from_buffer_s5 ? backlog_y_s5 : norm_s5;
  wire [EXPS_W-1:0] exp_pick_s5 = from_buffer_s5 ? backlog_exps_s5 : exp_s5;
  wire pre_in_range_s5 = (ctl_s5[RECTL_REGION_LSB+:REGION_W] < REGIONS[REGION_W-1:0]) &&
      (ctl_s5[RECTL_RE_LSB+:RE_W] < RE_LIMIT);

  reg pilot_valid_s6;
  reg data_valid_s6;
  reg [EXPS_W-1:0] exp_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_valid_s6 <= 1'b0;
      data_valid_s6  <= 1'b0;
      buf_write_s6   <= 1'b0;
    end else if (reg_dp_clear) begin
      pilot_valid_s6 <= 1'b0;
      data_valid_s6  <= 1'b0;
      buf_write_s6   <= 1'b0;
    end else begin
      pilot_valid_s6 <= class_s5[CLASS_PILOT];
      data_valid_s6  <= class_s5[CLASS_LIVE] || class_s5[CLASS_BACKLOG];
      buf_write_s6   <= class_s5[CLASS_PRE] && pre_in_range_s5;
    end
  end

  always @(posedge clk) begin
    ok_s6  <= ok_pick_s5;
    y_s6   <= ok_pick_s5 ? y_pick_s5 : {SAMPLES_W{1'b0}};
    exp_s6 <= ok_pick_s5 ? exp_pick_s5 : {EXPS_W{1'b0}};
  end

  // Outputs
  assign dmp_pilot_valid = pilot_valid_s6;
  assign dmp_pilot_y = y_s6;
  assign dmp_pilot_exp = exp_s6;
  assign dmp_pilot_ok = ok_s6;
  assign dmp_pilot_tag = tag_s6;
  assign dmp_pilot_ctl = ctl_s6;
  assign dmp_data_valid = data_valid_s6;
  assign dmp_data_y = y_s6;
  assign dmp_data_exp = exp_s6;
  assign dmp_data_ok = ok_s6;
  assign dmp_data_tag = tag_s6;
  assign dmp_data_ctl = ctl_s6;

endmodule
