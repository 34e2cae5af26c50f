// LDL^H engine

module esm_ldl #(
    parameter ENGINES  = 42,
    parameter ENGINE_W = 6
) (
    clk,
    rst_n,
    reg_dp_clear,
    reg_desc0,
    reg_desc1,
    cmb_gram_valid,
    cmb_gram_part,
    cmb_gram_tag,
    cmb_gram_lanes,
    cmb_gram_exp,
    cmb_gram_incomplete,
    cmb_gram_mask,
    cmb_noise_mant,
    cmb_noise_exp,
    cmb_noise_cnt,
    det_fac_rd_en,
    det_fac_rd_bank,
    det_fac_rd_prb,
    ldl_fac_valid,
    ldl_fac_idx,
    ldl_fac_word,
    sinr_fac_rd_valid,
    sinr_fac_rd_bank,
    sinr_fac_rd_prb,
    sinr_fac_rd_idx,
    ldl_sinr_rd_ready,
    ldl_sinr_valid,
    ldl_sinr_idx,
    ldl_sinr_word,
    ldl_ready_start,
    ldl_ready_bank,
    ldl_ready_count,
    evt_floor,
    ldl_dbank_busy
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  `include "esm_desc.vh"
  `include "esm_factor.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;
  input wire [DESC_W-1:0] reg_desc0;
  input wire [DESC_W-1:0] reg_desc1;
  input wire cmb_gram_valid;
  input wire [LINK_PART_W-1:0] cmb_gram_part;
  input wire [TAG_W-1:0] cmb_gram_tag;
  input wire [CMB_LANES_W-1:0] cmb_gram_lanes;
  input wire [EXP_W-1:0] cmb_gram_exp;
  input wire cmb_gram_incomplete;
  input wire [NUM_LAYERS-1:0] cmb_gram_mask;
  input wire [MANT_W-1:0] cmb_noise_mant;
  input wire [EXP_W-1:0] cmb_noise_exp;
  input wire [ANT_CNT_W-1:0] cmb_noise_cnt;
  input wire det_fac_rd_en;
  input wire det_fac_rd_bank;
  input wire [PRB_W-1:0] det_fac_rd_prb;
  output wire ldl_fac_valid;
  output wire [FAC_WORD_IDX_W-1:0] ldl_fac_idx;
  output wire [FAC_WORD_W-1:0] ldl_fac_word;
  input wire sinr_fac_rd_valid;
  input wire sinr_fac_rd_bank;
  input wire [PRB_W-1:0] sinr_fac_rd_prb;
  input wire [FAC_WORD_IDX_W-1:0] sinr_fac_rd_idx;
  output wire ldl_sinr_rd_ready;
  output wire ldl_sinr_valid;
  output wire [FAC_WORD_IDX_W-1:0] ldl_sinr_idx;
  output wire [FAC_WORD_W-1:0] ldl_sinr_word;
  output wire ldl_ready_start;
  output wire ldl_ready_bank;
  output wire [PRB_W:0] ldl_ready_count;
  output wire evt_floor;
  output wire [1:0] ldl_dbank_busy;

  localparam [4:0] GRID_LAST = PRB_PERIOD[4:0] - 5'd1;
  localparam integer GROUP_SIZE = 6;
  localparam integer GROUPS = (ENGINES + GROUP_SIZE - 1) / GROUP_SIZE;

  // Take the tag of part 0 a cycle later, with the descriptor read
  reg desc_read_q;
  reg gram_busy_q;
  reg gram_dbank_q;
  reg [SYM_W-1:0] gram_symbol_q;
  reg [SLOT_W-1:0] gram_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_read_q <= 1'b0;
      gram_busy_q <= 1'b0;
    end else if (reg_dp_clear) begin
      desc_read_q <= 1'b0;
      gram_busy_q <= 1'b0;
    end else begin
      desc_read_q <= cmb_gram_valid && (cmb_gram_part == {LINK_PART_W{1'b0}});
      gram_busy_q <= cmb_gram_valid;
    end
  end

  always @(posedge clk) begin
    gram_dbank_q  <= cmb_gram_tag[TAG_DBANK_BIT];
    gram_symbol_q <= cmb_gram_tag[TAG_SYM_LSB+:SYM_W];
    gram_slot_q   <= cmb_gram_tag[TAG_SLOT_LSB+:SLOT_W];
  end

  // Select the descriptor bank of the word
  wire [DESC_W-1:0] desc = gram_dbank_q ? reg_desc1 : reg_desc0;
  wire ovr_en = desc[DESC_NOISE_OVR_EN_BIT];
  wire [DESC_SCALE_W-1:0] noise_scale = desc[DESC_NOISE_SCALE_LSB+:DESC_SCALE_W];
  wire [DESC_NOISE_MANT_W-1:0] ovr_mant = desc[DESC_NOISE_OVR_MANT_LSB+:DESC_NOISE_MANT_W];
  wire [EXP_W-1:0] ovr_exp = desc[DESC_NOISE_OVR_EXP_LSB+:EXP_W];
  wire [DESC_FLOOR_W-1:0] pivot_floor = desc[DESC_FLOOR_LSB+:DESC_FLOOR_W];
  wire [PRB_W-1:0] desc_prbs = desc[DESC_NPRB_LSB+:PRB_W];

  // Report the bank read in this cycle
  // The bit follows each Gram word by a cycle. The normalizer copies the
  // descriptor fields in the cycle after part 0, so the read lasts one cycle.
  assign ldl_dbank_busy[0] = gram_busy_q && !gram_dbank_q;
  assign ldl_dbank_busy[1] = gram_busy_q && gram_dbank_q;

  // Find the occasion within the slot: a pilot symbol two or more symbols
  // before the Gram symbol belongs to an earlier occasion
  reg earlier_pilot;
  integer symbol;

  always @(*) begin
    earlier_pilot = 1'b0;
    for (symbol = 0; symbol < SYM_PER_SLOT; symbol = symbol + 1) begin
      if ((symbol + 2 <= gram_symbol_q) &&
          (desc[DESC_SYMT_LSB+symbol*SYMT_W+:SYMT_W] == SYMT_PILOT)) begin
        earlier_pilot = 1'b1;
      end
    end
  end

  wire [19:0] gram_occasion = {desc_prbs, earlier_pilot, gram_slot_q};

  // Count the grid
  reg  [ 4:0] grid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_q <= 5'd0;
    end else if (reg_dp_clear || grid_q == GRID_LAST) begin
      grid_q <= 5'd0;
    end else begin
      grid_q <= grid_q + 5'd1;
    end
  end

  // Regularize and normalize
  wire load_valid;
  wire [ENGINE_W-1:0] load_engine;
  wire [4:0] load_addr;
  wire [415:0] load_data;
  wire start_valid;
  wire [ENGINE_W-1:0] start_engine;
  wire [24:0] start_floor;
  wire [7:0] start_exp;
  wire [15:0] start_mask;
  wire start_incomplete;
  wire [8:0] start_prb;
  wire start_hbank;
  wire [51:0] start_record_extra;

  esm_ldl_norm #(
      .ENGINES (ENGINES),
      .ENGINE_W(ENGINE_W)
  ) u_norm (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .in_valid(cmb_gram_valid),
      .in_part(cmb_gram_part),
      .in_lanes(cmb_gram_lanes),
      .in_exp(cmb_gram_exp),
      .in_incomplete(cmb_gram_incomplete),
      .in_mask(cmb_gram_mask),
      .in_noise_mant(cmb_noise_mant),
      .in_noise_exp(cmb_noise_exp),
      .in_noise_cnt(cmb_noise_cnt),
      .in_prb(cmb_gram_tag[TAG_PRB_LSB+:PRB_W]),
      .in_hbank(cmb_gram_tag[TAG_HBANK_BIT]),
      .in_desc_valid(desc_read_q),
      .in_ovr_en(ovr_en),
      .in_scale(noise_scale),
      .in_ovr_mant(ovr_mant),
      .in_ovr_exp(ovr_exp),
      .in_floor(pivot_floor),
      .in_occasion(gram_occasion),
      .load_valid(load_valid),
      .load_engine(load_engine),
      .load_addr(load_addr),
      .load_data(load_data),
      .start_valid(start_valid),
      .start_engine(start_engine),
      .start_floor(start_floor),
      .start_exp(start_exp),
      .start_mask(start_mask),
      .start_incomplete(start_incomplete),
      .start_prb(start_prb),
      .start_hbank(start_hbank),
      .start_record_extra(start_record_extra)
  );

  // Hold a started PRB until grid phase 0, then let its engine go
  reg start_wait_q;
  reg [ENGINE_W-1:0] wait_engine_q;
  wire go_now = start_wait_q && (grid_q == GRID_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_wait_q  <= 1'b0;
      wait_engine_q <= {ENGINE_W{1'b0}};
    end else if (reg_dp_clear) begin
      start_wait_q  <= 1'b0;
      wait_engine_q <= {ENGINE_W{1'b0}};
    end else if (start_valid) begin
      start_wait_q  <= 1'b1;
      wait_engine_q <= start_engine;
    end else if (go_now) begin
      start_wait_q <= 1'b0;
    end
  end

  // Reciprocal unit ports
  wire resp_valid;
  wire [ENGINE_W-1:0] resp_engine;
  wire [23:0] resp_recip;
  wire [4:0] resp_bitlen;

  // Give each engine its own strobes, registered next to the array
  reg [ENGINES-1:0] engine_go_q;
  reg [ENGINES-1:0] engine_load_q;
  reg [ENGINES-1:0] engine_start_q;
  reg [ENGINES-1:0] engine_resp_q;
  integer member;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_go_q    <= {ENGINES{1'b0}};
      engine_load_q  <= {ENGINES{1'b0}};
      engine_start_q <= {ENGINES{1'b0}};
      engine_resp_q  <= {ENGINES{1'b0}};
    end else if (reg_dp_clear) begin
      engine_go_q    <= {ENGINES{1'b0}};
      engine_load_q  <= {ENGINES{1'b0}};
      engine_start_q <= {ENGINES{1'b0}};
      engine_resp_q  <= {ENGINES{1'b0}};
    end else begin
      for (member = 0; member < ENGINES; member = member + 1) begin
        engine_go_q[member]    <= go_now && (wait_engine_q == member[ENGINE_W-1:0]);
        engine_load_q[member]  <= load_valid && (load_engine == member[ENGINE_W-1:0]);
        engine_start_q[member] <= start_valid && (start_engine == member[ENGINE_W-1:0]);
        engine_resp_q[member]  <= resp_valid && (resp_engine == member[ENGINE_W-1:0]);
      end
    end
  end

  // Engine array
  // Observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENGINES-1:0] engine_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ENGINES-1:0] engine_req_valid;
  wire [ENGINES*25-1:0] engine_req_pivot;
  wire [ENGINES-1:0] engine_out_valid;
  wire [ENGINES*4-1:0] engine_out_idx;
  wire [ENGINES*512-1:0] engine_out_word;
  wire [ENGINES*9-1:0] engine_out_prb;
  wire [ENGINES-1:0] engine_out_hbank;
  wire [ENGINES-1:0] engine_out_floored;
  wire [GROUPS-1:0] group_req_valid;
  wire [GROUPS*25-1:0] group_req_pivot;
  wire [GROUPS*ENGINE_W-1:0] group_req_engine;
  wire [GROUPS-1:0] group_out_valid;
  wire [GROUPS*4-1:0] group_out_idx;
  wire [GROUPS*512-1:0] group_out_word;
  wire [GROUPS*9-1:0] group_out_prb;
  wire [GROUPS-1:0] group_out_hbank;
  wire [GROUPS-1:0] group_out_floored;
  wire [GROUPS*52-1:0] group_out_extra;

  genvar group;
  genvar engine;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam integer FIRST = group * GROUP_SIZE;
      localparam integer COUNT = (ENGINES - FIRST < GROUP_SIZE) ? ENGINES - FIRST : GROUP_SIZE;
      localparam integer LAST = FIRST + COUNT - 1;
      localparam [ENGINE_W-1:0] FIRST_ID = FIRST[ENGINE_W-1:0];
      localparam [ENGINE_W-1:0] COUNT_ID = COUNT[ENGINE_W-1:0];

      // Copy the broadcast fields for this group only, so that no two
      // groups hold the same registers
      wire load_here = load_valid && (load_engine - FIRST_ID < COUNT_ID);
      wire start_here = start_valid && (start_engine - FIRST_ID < COUNT_ID);
      wire resp_here = resp_valid && (resp_engine - FIRST_ID < COUNT_ID);
      reg [4:0] load_addr_q;
      reg [415:0] load_data_q;
      reg [24:0] start_floor_q;
      reg [7:0] start_exp_q;
      reg [15:0] start_mask_q;
      reg start_incomplete_q;
      reg [8:0] start_prb_q;
      reg start_hbank_q;
      reg [23:0] resp_recip_q;
      reg [4:0] resp_bitlen_q;
      reg [51:0] extra_q[0:COUNT-1];

      always @(posedge clk) begin
        if (load_here) begin
          load_addr_q <= load_addr;
          load_data_q <= load_data;
        end
        if (start_here) begin
          start_floor_q      <= start_floor;
          start_exp_q        <= start_exp;
          start_mask_q       <= start_mask;
          start_incomplete_q <= start_incomplete;
          start_prb_q        <= start_prb;
          start_hbank_q      <= start_hbank;
        end
        if (resp_here) begin
          resp_recip_q  <= resp_recip;
          resp_bitlen_q <= resp_bitlen;
        end
      end

      // Keep the SINR fields of each engine's PRB until its meta word leaves
      integer slot;

      always @(posedge clk) begin
        for (slot = 0; slot < COUNT; slot = slot + 1) begin
          if (start_valid && (start_engine == FIRST_ID + slot[ENGINE_W-1:0])) begin
            extra_q[slot] <= start_record_extra;
          end
        end
      end

      for (engine = FIRST; engine <= LAST; engine = engine + 1) begin : g_engine
        esm_ldl_engine u_engine (
            .clk(clk),
            .rst_n(rst_n),
            .reg_dp_clear(reg_dp_clear),
            .go(engine_go_q[engine]),
            .load_wen(engine_load_q[engine]),
            .load_addr(load_addr_q),
            .load_data(load_data_q),
            .start(engine_start_q[engine]),
            .start_floor(start_floor_q),
            .start_exp(start_exp_q),
            .start_mask(start_mask_q),
            .start_incomplete(start_incomplete_q),
            .start_prb(start_prb_q),
            .start_hbank(start_hbank_q),
            .busy(engine_busy[engine]),
            .req_valid(engine_req_valid[engine]),
            .req_pivot(engine_req_pivot[engine*25+:25]),
            .resp_valid(engine_resp_q[engine]),
            .resp_recip(resp_recip_q),
            .resp_bitlen(resp_bitlen_q),
            .out_valid(engine_out_valid[engine]),
            .out_idx(engine_out_idx[engine*4+:4]),
            .out_word(engine_out_word[engine*512+:512]),
            .out_prb(engine_out_prb[engine*9+:9]),
            .out_hbank(engine_out_hbank[engine]),
            .out_floored(engine_out_floored[engine])
        );
      end

      // Merge the engine buses of the group, which are zero while idle
      reg [24:0] req_pivot;
      reg [ENGINE_W-1:0] req_engine;
      reg [3:0] out_idx;
      reg [511:0] out_word;
      reg [8:0] out_prb;
      reg [51:0] out_extra;
      integer source;

      always @(*) begin
        req_pivot  = 25'd0;
        req_engine = {ENGINE_W{1'b0}};
        out_idx    = 4'd0;
        out_word   = 512'd0;
        out_prb    = 9'd0;
        out_extra  = 52'd0;
        for (source = 0; source < COUNT; source = source + 1) begin
          req_pivot = req_pivot | engine_req_pivot[(FIRST+source)*25+:25];
          if (engine_req_valid[FIRST+source]) begin
            req_engine = req_engine | (FIRST_ID + source[ENGINE_W-1:0]);
          end
          out_idx  = out_idx | engine_out_idx[(FIRST+source)*4+:4];
          out_word = out_word | engine_out_word[(FIRST+source)*512+:512];
          out_prb  = out_prb | engine_out_prb[(FIRST+source)*9+:9];
          if (engine_out_valid[FIRST+source] &&
              (engine_out_idx[(FIRST+source)*4+:4] == FAC_META_WORD[3:0])) begin
            out_extra = out_extra | extra_q[source];
          end
        end
      end

      // Register the merged buses of the group
      reg req_valid_q;
      reg out_valid_q;
      reg out_floored_q;
      reg [24:0] req_pivot_q;
      reg [ENGINE_W-1:0] req_engine_q;
      reg [3:0] out_idx_q;
      reg [511:0] out_word_q;
      reg [8:0] out_prb_q;
      reg out_hbank_q;
      reg [51:0] out_extra_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          req_valid_q   <= 1'b0;
          out_valid_q   <= 1'b0;
          out_floored_q <= 1'b0;
        end else if (reg_dp_clear) begin
          req_valid_q   <= 1'b0;
          out_valid_q   <= 1'b0;
          out_floored_q <= 1'b0;
        end else begin
          req_valid_q   <= |engine_req_valid[LAST:FIRST];
          out_valid_q   <= |engine_out_valid[LAST:FIRST];
          out_floored_q <= |engine_out_floored[LAST:FIRST];
        end
      end

      always @(posedge clk) begin
        req_pivot_q  <= req_pivot;
        req_engine_q <= req_engine;
        out_idx_q    <= out_idx;
        out_word_q   <= out_word;
        out_prb_q    <= out_prb;
        out_hbank_q  <= |engine_out_hbank[LAST:FIRST];
        out_extra_q  <= out_extra;
      end

      assign group_req_valid[group] = req_valid_q;
      assign group_req_pivot[group*25+:25] = req_pivot_q;
      assign group_req_engine[group*ENGINE_W+:ENGINE_W] = req_engine_q;
      assign group_out_valid[group] = out_valid_q;
      assign group_out_idx[group*4+:4] = out_idx_q;
      assign group_out_word[group*512+:512] = out_word_q;
      assign group_out_prb[group*9+:9] = out_prb_q;
      assign group_out_hbank[group] = out_hbank_q;
      assign group_out_floored[group] = out_floored_q;
      assign group_out_extra[group*52+:52] = out_extra_q;
    end
  endgenerate

  // Merge the group buses, which are zero while idle
  reg [24:0] req_pivot;
  reg [ENGINE_W-1:0] req_engine;
  reg [3:0] out_idx;
  reg [511:0] out_word;
  reg [8:0] out_prb;
  reg [51:0] out_extra;
  integer source;

  always @(*) begin
    req_pivot  = 25'd0;
    req_engine = {ENGINE_W{1'b0}};
    out_idx    = 4'd0;
    out_word   = 512'd0;
    out_prb    = 9'd0;
    out_extra  = 52'd0;
    for (source = 0; source < GROUPS; source = source + 1) begin
      req_pivot = req_pivot | group_req_pivot[source*25+:25];
      if (group_req_valid[source])
        req_engine = req_engine | group_req_engine[source*ENGINE_W+:ENGINE_W];
      out_idx   = out_idx | group_out_idx[source*4+:4];
      out_word  = out_word | group_out_word[source*512+:512];
      out_prb   = out_prb | group_out_prb[source*9+:9];
      out_extra = out_extra | group_out_extra[source*52+:52];
    end
  end

  // Share the reciprocal
  esm_ldl_recip #(
      .ENGINE_W(ENGINE_W)
  ) u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .req_valid(|group_req_valid),
      .req_engine(req_engine),
      .req_pivot(req_pivot),
      .resp_valid(resp_valid),
      .resp_engine(resp_engine),
      .resp_recip(resp_recip),
      .resp_bitlen(resp_bitlen)
  );

  // Register the record bus
  reg record_valid_q;
  reg [3:0] record_idx_q;
  reg [511:0] record_word_q;
  reg [8:0] record_prb_q;
  reg record_hbank_q;
  reg floor_event_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
      floor_event_q  <= 1'b0;
    end else if (reg_dp_clear) begin
      record_valid_q <= 1'b0;
      floor_event_q  <= 1'b0;
    end else begin
      record_valid_q <= |group_out_valid;
      floor_event_q  <= |group_out_floored;
    end
  end

  always @(posedge clk) begin
    record_idx_q   <= out_idx;
    record_word_q  <= out_word | ({460'd0, out_extra} << FAC_SIGMA_MANT_LSB);
    record_prb_q   <= out_prb;
    record_hbank_q <= |group_out_hbank;
  end

  // Factor RAM
  wire occasion_start = cmb_gram_valid && (cmb_gram_part == {LINK_PART_W{1'b0}}) &&
      (cmb_gram_tag[TAG_PRB_LSB+:PRB_W] == {PRB_W{1'b0}});
  // Observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire even_queue_full;
  wire odd_queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

  esm_ldl_fram u_fram (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .wr_valid(record_valid_q),
      .wr_idx(record_idx_q),
      .wr_word(record_word_q),
      .wr_prb(record_prb_q),
      .wr_hbank(record_hbank_q),
      .occasion_start(occasion_start),
      .occasion_bank(cmb_gram_tag[TAG_HBANK_BIT]),
      .det_fac_rd_en(det_fac_rd_en),
      .det_fac_rd_bank(det_fac_rd_bank),
      .det_fac_rd_prb(det_fac_rd_prb),
      .ldl_fac_valid(ldl_fac_valid),
      .ldl_fac_idx(ldl_fac_idx),
      .ldl_fac_word(ldl_fac_word),
      .sinr_fac_rd_valid(sinr_fac_rd_valid),
      .sinr_fac_rd_bank(sinr_fac_rd_bank),
      .sinr_fac_rd_prb(sinr_fac_rd_prb),
      .sinr_fac_rd_idx(sinr_fac_rd_idx),
      .ldl_sinr_rd_ready(ldl_sinr_rd_ready),
      .ldl_sinr_valid(ldl_sinr_valid),
      .ldl_sinr_idx(ldl_sinr_idx),
      .ldl_sinr_word(ldl_sinr_word),
      .ldl_ready_start(ldl_ready_start),
      .ldl_ready_bank(ldl_ready_bank),
      .ldl_ready_count(ldl_ready_count),
      .even_queue_full(even_queue_full),
      .odd_queue_full(odd_queue_full)
  );

  assign evt_floor = floor_event_q;

endmodule
