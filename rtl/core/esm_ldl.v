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
  output wire [DESC_BANKS-1:0] ldl_dbank_busy;

  localparam [PRB_PHASE_W-1:0] GRID_LAST = PRB_PERIOD[PRB_PHASE_W-1:0] - 1'b1;
  localparam integer GROUP_SIZE = 6;
  localparam integer GROUPS = (ENGINES + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam [FAC_WORD_IDX_W-1:0] META_WORD = FAC_META_WORD[FAC_WORD_IDX_W-1:0];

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

  wire [FAC_OCCASION_W-1:0] gram_occasion = {desc_prbs, earlier_pilot, gram_slot_q};

  // Count the grid
  reg [PRB_PHASE_W-1:0] grid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_q <= {PRB_PHASE_W{1'b0}};
    end else if (reg_dp_clear || grid_q == GRID_LAST) begin
      grid_q <= {PRB_PHASE_W{1'b0}};
    end else begin
      grid_q <= grid_q + 1'b1;
    end
  end

  // Regularize and normalize
  wire load_valid;
  wire [ENGINE_W-1:0] load_engine;
  wire [LINK_PART_W-1:0] load_addr;
  wire [LDL_LOAD_W-1:0] load_data;
  wire start_valid;
  wire [ENGINE_W-1:0] start_engine;
  wire [LDL_PIVOT_W-1:0] start_floor;
  wire [EXP_W-1:0] start_exp;
  wire [NUM_LAYERS-1:0] start_mask;
  wire start_incomplete;
  wire [PRB_W-1:0] start_prb;
  wire start_hbank;
  wire [FAC_EXTRA_W-1:0] start_record_extra;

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
  wire [FAC_DINV_MANT_W-1:0] resp_recip;
  wire [LDL_BITLEN_W-1:0] resp_bitlen;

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
  wire [ENGINES*LDL_PIVOT_W-1:0] engine_req_pivot;
  wire [ENGINES-1:0] engine_out_valid;
  wire [ENGINES*FAC_WORD_IDX_W-1:0] engine_out_idx;
  wire [ENGINES*FAC_WORD_W-1:0] engine_out_word;
  wire [ENGINES*PRB_W-1:0] engine_out_prb;
  wire [ENGINES-1:0] engine_out_hbank;
  wire [ENGINES-1:0] engine_out_floored;
  wire [GROUPS-1:0] group_req_valid;
  wire [GROUPS*LDL_PIVOT_W-1:0] group_req_pivot;
  wire [GROUPS*ENGINE_W-1:0] group_req_engine;
  wire [GROUPS-1:0] group_out_valid;
  wire [GROUPS*FAC_WORD_IDX_W-1:0] group_out_idx;
  wire [GROUPS*FAC_WORD_W-1:0] group_out_word;
  wire [GROUPS*PRB_W-1:0] group_out_prb;
  wire [GROUPS-1:0] group_out_hbank;
  wire [GROUPS-1:0] group_out_floored;
  wire [GROUPS*FAC_EXTRA_W-1:0] group_out_extra;

  genvar group;
  genvar engine;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam integer FIRST = group * GROUP_SIZE;
      localparam integer COUNT = (ENGINES - FIRST < GROUP_SIZE) ? ENGINES - FIRST : GROUP_SIZE;
      localparam integer LAST = FIRST + COUNT - 1;
      localparam [ENGINE_W-1:0] FIRST_ID = FIRST[ENGINE_W-1:0];
      localparam [ENGINE_W:0] COUNT_ID = COUNT[ENGINE_W:0];

      // Copy the broadcast fields for this group only, so that no two
      // groups hold the same registers.
      // The group size takes one bit more than an engine number, because a
      // group of 2^ENGINE_W engines (four engines at ENGINE_W = 2) would
      // otherwise compare against zero and never load.
      wire [ENGINE_W-1:0] load_offset = load_engine - FIRST_ID;
      wire [ENGINE_W-1:0] start_offset = start_engine - FIRST_ID;
      wire [ENGINE_W-1:0] resp_offset = resp_engine - FIRST_ID;
      wire load_here = load_valid && ({1'b0, load_offset} < COUNT_ID);
      wire start_here = start_valid && ({1'b0, start_offset} < COUNT_ID);
      wire resp_here = resp_valid && ({1'b0, resp_offset} < COUNT_ID);
      reg [LINK_PART_W-1:0] load_addr_q;
      reg [LDL_LOAD_W-1:0] load_data_q;
      reg [LDL_PIVOT_W-1:0] start_floor_q;
      reg [EXP_W-1:0] start_exp_q;
      reg [NUM_LAYERS-1:0] start_mask_q;
      reg start_incomplete_q;
      reg [PRB_W-1:0] start_prb_q;
      reg start_hbank_q;
      reg [FAC_DINV_MANT_W-1:0] resp_recip_q;
      reg [LDL_BITLEN_W-1:0] resp_bitlen_q;
      reg [FAC_EXTRA_W-1:0] extra_q[0:COUNT-1];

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
            .req_pivot(engine_req_pivot[engine*LDL_PIVOT_W+:LDL_PIVOT_W]),
            .resp_valid(engine_resp_q[engine]),
            .resp_recip(resp_recip_q),
            .resp_bitlen(resp_bitlen_q),
            .out_valid(engine_out_valid[engine]),
            .out_idx(engine_out_idx[engine*FAC_WORD_IDX_W+:FAC_WORD_IDX_W]),
            .out_word(engine_out_word[engine*FAC_WORD_W+:FAC_WORD_W]),
            .out_prb(engine_out_prb[engine*PRB_W+:PRB_W]),
            .out_hbank(engine_out_hbank[engine]),
            .out_floored(engine_out_floored[engine])
        );
      end

      // Give each engine its number and its SINR fields with its meta word
      wire [COUNT*ENGINE_W-1:0] member_engine;
      wire [COUNT-1:0] member_extra_en;
      wire [COUNT*FAC_EXTRA_W-1:0] member_extra;

      for (engine = 0; engine < COUNT; engine = engine + 1) begin : g_member
        localparam [ENGINE_W-1:0] ENGINE_ID = FIRST_ID + engine;

        assign member_engine[engine*ENGINE_W+:ENGINE_W] = ENGINE_ID;
        assign member_extra_en[engine] = engine_out_valid[FIRST+engine] &&
            (engine_out_idx[(FIRST+engine)*FAC_WORD_IDX_W+:FAC_WORD_IDX_W] == META_WORD);
        assign member_extra[engine*FAC_EXTRA_W+:FAC_EXTRA_W] = extra_q[engine];
      end

      // Merge the engine buses of the group
      wire req_valid;
      wire [LDL_PIVOT_W-1:0] req_pivot;
      wire [ENGINE_W-1:0] req_engine;
      wire out_valid;
      wire [FAC_WORD_IDX_W-1:0] out_idx;
      wire [FAC_WORD_W-1:0] out_word;
      wire [PRB_W-1:0] out_prb;
      wire out_hbank;
      wire out_floored;
      wire [FAC_EXTRA_W-1:0] out_extra;

      esm_ldl_merge #(
          .INPUTS  (COUNT),
          .ENGINE_W(ENGINE_W)
      ) u_merge (
          .in_req_valid(engine_req_valid[LAST:FIRST]),
          .in_req_pivot(engine_req_pivot[LAST*LDL_PIVOT_W+LDL_PIVOT_W-1:FIRST*LDL_PIVOT_W]),
          .in_req_engine(member_engine),
          .in_out_valid(engine_out_valid[LAST:FIRST]),
          .in_out_idx(engine_out_idx[LAST*FAC_WORD_IDX_W+FAC_WORD_IDX_W-1:FIRST*FAC_WORD_IDX_W]),
          .in_out_word(engine_out_word[LAST*FAC_WORD_W+FAC_WORD_W-1:FIRST*FAC_WORD_W]),
          .in_out_prb(engine_out_prb[LAST*PRB_W+PRB_W-1:FIRST*PRB_W]),
          .in_out_hbank(engine_out_hbank[LAST:FIRST]),
          .in_out_floored(engine_out_floored[LAST:FIRST]),
          .in_extra_en(member_extra_en),
          .in_out_extra(member_extra),
          .req_valid(req_valid),
          .req_pivot(req_pivot),
          .req_engine(req_engine),
          .out_valid(out_valid),
          .out_idx(out_idx),
          .out_word(out_word),
          .out_prb(out_prb),
          .out_hbank(out_hbank),
          .out_floored(out_floored),
          .out_extra(out_extra)
      );

      // Register the merged buses of the group
      reg req_valid_q;
      reg out_valid_q;
      reg out_floored_q;
      reg [LDL_PIVOT_W-1:0] req_pivot_q;
      reg [ENGINE_W-1:0] req_engine_q;
      reg [FAC_WORD_IDX_W-1:0] out_idx_q;
      reg [FAC_WORD_W-1:0] out_word_q;
      reg [PRB_W-1:0] out_prb_q;
      reg out_hbank_q;
      reg [FAC_EXTRA_W-1:0] out_extra_q;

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
          req_valid_q   <= req_valid;
          out_valid_q   <= out_valid;
          out_floored_q <= out_floored;
        end
      end

      always @(posedge clk) begin
        req_pivot_q  <= req_pivot;
        req_engine_q <= req_engine;
        out_idx_q    <= out_idx;
        out_word_q   <= out_word;
        out_prb_q    <= out_prb;
        out_hbank_q  <= out_hbank;
        out_extra_q  <= out_extra;
      end

      assign group_req_valid[group] = req_valid_q;
      assign group_req_pivot[group*LDL_PIVOT_W+:LDL_PIVOT_W] = req_pivot_q;
      assign group_req_engine[group*ENGINE_W+:ENGINE_W] = req_engine_q;
      assign group_out_valid[group] = out_valid_q;
      assign group_out_idx[group*FAC_WORD_IDX_W+:FAC_WORD_IDX_W] = out_idx_q;
      assign group_out_word[group*FAC_WORD_W+:FAC_WORD_W] = out_word_q;
      assign group_out_prb[group*PRB_W+:PRB_W] = out_prb_q;
      assign group_out_hbank[group] = out_hbank_q;
      assign group_out_floored[group] = out_floored_q;
      assign group_out_extra[group*FAC_EXTRA_W+:FAC_EXTRA_W] = out_extra_q;
    end
  endgenerate

  // Merge the group buses
  wire req_valid;
  wire [LDL_PIVOT_W-1:0] req_pivot;
  wire [ENGINE_W-1:0] req_engine;
  wire out_valid;
  wire [FAC_WORD_IDX_W-1:0] out_idx;
  wire [FAC_WORD_W-1:0] out_word;
  wire [PRB_W-1:0] out_prb;
  wire out_hbank;
  wire out_floored;
  wire [FAC_EXTRA_W-1:0] out_extra;

  esm_ldl_merge #(
      .INPUTS  (GROUPS),
      .ENGINE_W(ENGINE_W)
  ) u_merge (
      .in_req_valid(group_req_valid),
      .in_req_pivot(group_req_pivot),
      .in_req_engine(group_req_engine),
      .in_out_valid(group_out_valid),
      .in_out_idx(group_out_idx),
      .in_out_word(group_out_word),
      .in_out_prb(group_out_prb),
      .in_out_hbank(group_out_hbank),
      .in_out_floored(group_out_floored),
      .in_extra_en({GROUPS{1'b1}}),
      .in_out_extra(group_out_extra),
      .req_valid(req_valid),
      .req_pivot(req_pivot),
      .req_engine(req_engine),
      .out_valid(out_valid),
      .out_idx(out_idx),
      .out_word(out_word),
      .out_prb(out_prb),
      .out_hbank(out_hbank),
      .out_floored(out_floored),
      .out_extra(out_extra)
  );

  // Share the reciprocal
  esm_ldl_recip #(
      .ENGINE_W(ENGINE_W)
  ) u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .req_valid(req_valid),
      .req_engine(req_engine),
      .req_pivot(req_pivot),
      .resp_valid(resp_valid),
      .resp_engine(resp_engine),
      .resp_recip(resp_recip),
      .resp_bitlen(resp_bitlen)
  );

  // Register the record bus
  wire [FAC_WORD_W-1:0] extra_word = {{(FAC_WORD_W - FAC_EXTRA_W) {1'b0}}, out_extra};
  reg record_valid_q;
  reg [FAC_WORD_IDX_W-1:0] record_idx_q;
  reg [FAC_WORD_W-1:0] record_word_q;
  reg [PRB_W-1:0] record_prb_q;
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
      record_valid_q <= out_valid;
      floor_event_q  <= out_floored;
    end
  end

  always @(posedge clk) begin
    record_idx_q   <= out_idx;
    record_word_q  <= out_word | (extra_word << FAC_SIGMA_MANT_LSB);
    record_prb_q   <= out_prb;
    record_hbank_q <= out_hbank;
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
