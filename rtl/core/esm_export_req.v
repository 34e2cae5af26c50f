// Export request sequencer

module esm_export_req (
    clk,
    rst_n,
    reg_dp_clear,
    reg_flush_req,
    reg_exp_enable,
    reg_exp_base,
    reg_exp_regions,
    reg_exp_size,
    reg_exp_exp_base,
    occ_ready,
    occ_slot,
    occ_index,
    occ_hbank,
    occ_prbs,
    occ_take,
    run_start,
    run_hbank,
    ovt_seen,
    ovt_prb,
    drop_valid,
    drop_prbs,
    cal_cor_buf,
    cal_cor_solved,
    cal_cor_sb_prbs,
    exp_cor_lock,
    exp_cor_lock_buf,
    exp_rb_req,
    exp_rb_req_bank,
    exp_rb_req_prb,
    exp_rb_grant,
    buf_room,
    rx_pop,
    rx_discard,
    rx_subband,
    rx_slot,
    rx_index,
    rx_hbank,
    rx_cal,
    rx_seq,
    keep_valid,
    keep_rec_addr,
    keep_ent_addr,
    exp_pos_prb,
    exp_pos_region,
    exp_busy,
    req_quiet,
    evt_export_abort
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_option.vh"
  `include "esm_desc.vh"
  `include "esm_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNT_W = PRB_W + 1;
  localparam integer INDEX_W = REG_EXPORT_SIZE_W + REG_EXPORT_REGIONS_W;
  localparam integer DEBT_W = 12;
  localparam integer RX_DEPTH = 4;
  localparam integer RX_COUNT_W = $clog2(RX_DEPTH + 1);
  localparam integer RX_SEQ_LSB = 0;
  localparam integer RX_CAL_BIT = RX_SEQ_LSB + EXP_SEQ_W;
  localparam integer RX_HBANK_BIT = RX_CAL_BIT + 1;
  localparam integer RX_INDEX_BIT = RX_HBANK_BIT + 1;
  localparam integer RX_SLOT_LSB = RX_INDEX_BIT + 1;
  localparam integer RX_SUBBAND_LSB = RX_SLOT_LSB + SLOT_W;
  localparam integer RX_DISCARD_BIT = RX_SUBBAND_LSB + CAL_SB_W;
  localparam integer RX_W = RX_DISCARD_BIT + 1;
  localparam integer TAIL_CYCLES = COR_RD_LAT + 2;
  localparam integer TAIL_W = $clog2(TAIL_CYCLES + 1);
  localparam [TAIL_W-1:0] TAIL_LOAD = TAIL_CYCLES[TAIL_W-1:0];
  localparam [CAL_SB_W-1:0] LAST_SUBBAND = CAL_MAX_SUBBANDS[CAL_SB_W-1:0] - 1'b1;
  localparam [DESC_SB_PRBS_W-1:0] SB_ONE = 1;
  localparam [EXP_ADDR_W-1:0] RECORD_STEP = EXP_RECORD_BYTES;
  localparam [EXP_ADDR_W-1:0] ENTRY_STEP = EXP_BEAT_BYTES;

  // Sequencer states
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_REGION = 3'd1;
  localparam [STATE_W-1:0] ST_ADDRESS = 3'd2;
  localparam [STATE_W-1:0] ST_RUN = 3'd3;

  input clk;
  input rst_n;
  input reg_dp_clear;
  input reg_flush_req;
  input reg_exp_enable;
  input [EXP_ADDR_W-1:0] reg_exp_base;
  input [REG_EXPORT_REGIONS_W-1:0] reg_exp_regions;
  input [REG_EXPORT_SIZE_W-1:0] reg_exp_size;
  input [EXP_ADDR_W-1:0] reg_exp_exp_base;
  input occ_ready;
  input [SLOT_W-1:0] occ_slot;
  input occ_index;
  input occ_hbank;
  input [COUNT_W-1:0] occ_prbs;
  output occ_take;
  output run_start;
  output run_hbank;
  input ovt_seen;
  input [PRB_W-1:0] ovt_prb;
  input drop_valid;
  input [COUNT_W-1:0] drop_prbs;
  input cal_cor_buf;
  input cal_cor_solved;
  input [DESC_SB_PRBS_W-1:0] cal_cor_sb_prbs;
  output exp_cor_lock;
  output exp_cor_lock_buf;
  output exp_rb_req;
  output exp_rb_req_bank;
  output [PRB_W-1:0] exp_rb_req_prb;
  input exp_rb_grant;
  input buf_room;
  input rx_pop;
  output rx_discard;
  output [CAL_SB_W-1:0] rx_subband;
  output [SLOT_W-1:0] rx_slot;
  output rx_index;
  output rx_hbank;
  output rx_cal;
  output [EXP_SEQ_W-1:0] rx_seq;
  output keep_valid;
  output [EXP_ADDR_W-1:0] keep_rec_addr;
  output [EXP_ADDR_W-1:0] keep_ent_addr;
  output [PRB_W-1:0] exp_pos_prb;
  output [REG_EXPORT_REGIONS_W-1:0] exp_pos_region;
  output exp_busy;
  output req_quiet;
  output evt_export_abort;

  reg [STATE_W-1:0] state_q;
  reg busy_q;
  reg lock_buf_q;
  reg req_q;
  reg [TAIL_W-1:0] tail_q;

  // Ring pointer and sequence number, kept over the datapath reset
  reg [REG_EXPORT_REGIONS_W-1:0] ring_q;
  reg [EXP_SEQ_W-1:0] seq_q;

  // Export being run
  reg [REG_EXPORT_REGIONS_W-1:0] region_q;
  reg [SLOT_W-1:0] slot_q;
  reg index_q;
  reg hbank_q;
  reg cal_q;
  reg [EXP_SEQ_W-1:0] run_seq_q;
  reg [COUNT_W-1:0] prbs_q;
  reg [REG_EXPORT_SIZE_W-1:0] size_q;
  reg [EXP_ADDR_W-1:0] base_q;
  reg [EXP_ADDR_W-1:0] exp_base_q;
  reg [DESC_SB_PRBS_W-1:0] sb_prbs_q;

  // Position of the next PRB
  reg [COUNT_W-1:0] prb_q;
  reg [EXP_ADDR_W-1:0] rec_addr_q;
  reg [EXP_ADDR_W-1:0] ent_addr_q;
  reg [DESC_SB_PRBS_W-1:0] sb_count_q;
  reg [CAL_SB_W-1:0] subband_q;

  reg [DEBT_W-1:0] debt_q;

  wire rx_empty;
  wire rx_full;
  wire [RX_COUNT_W-1:0] rx_count;
  wire [RX_W-1:0] rx_head;

  // Region of the export about to start
  wire [REG_EXPORT_REGIONS_W-1:0] ring_size = (reg_exp_regions == {REG_EXPORT_REGIONS_W{1'b0}})
      ? {{(REG_EXPORT_REGIONS_W - 1) {1'b0}}, 1'b1} : reg_exp_regions;
  wire [REG_EXPORT_REGIONS_W-1:0] start_region = (ring_q < ring_size) ? ring_q
      : {REG_EXPORT_REGIONS_W{1'b0}};
  wire [REG_EXPORT_REGIONS_W-1:0] next_ring = (start_region + 1'b1 == ring_size)
      ? {REG_EXPORT_REGIONS_W{1'b0}} : start_region + 1'b1;

  // First record index of the region
  reg [INDEX_W-1:0] region_first_q;

  always @(posedge clk) begin
    if (state_q == ST_REGION) region_first_q <= size_q * region_q;
  end

  wire [COUNT_W-1:0] size_prbs = {1'b0, reg_exp_size};

  // Start while the previous export's words still arrive only when both use the same buffer
  wire reads_pending = !rx_empty || (tail_q != {TAIL_W{1'b0}});
  wire buffer_free = !reads_pending || (cal_cor_buf == lock_buf_q);
  wire take = (state_q == ST_IDLE) && occ_ready && !reg_flush_req && buffer_free;
  wire start = take && reg_exp_enable;
  wire [PRB_W-1:0] prb = prb_q[PRB_W-1:0];
  wire overtaken = ovt_seen && (prb <= ovt_prb);
  wire running = (state_q == ST_RUN);
  wire more = (prb_q != prbs_q);
  wire skip = running && more && !req_q && !reg_flush_req && overtaken;
  wire raise = running && more && !req_q && !reg_flush_req && !overtaken && buf_room;
  wire granted = req_q && exp_rb_grant;
  wire discard = granted && overtaken;
  wire advance = skip || granted;

  // Receive queue, one entry per granted request
  esm_det_regfifo #(
      .DEPTH(RX_DEPTH),
      .WIDTH(RX_W)
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .clear(reg_dp_clear),
      .push(granted),
      .push_data({discard, subband_q, slot_q, index_q, hbank_q, cal_q, run_seq_q}),
      .pop(rx_pop),
      .head_data(rx_head),
      .empty(rx_empty),
      .full(rx_full),
      .count(rx_count)
  );

  // Step through the export
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      busy_q <= 1'b0;
      lock_buf_q <= 1'b0;
      req_q <= 1'b0;
      tail_q <= {TAIL_W{1'b0}};
    end else if (reg_dp_clear) begin
      state_q <= ST_IDLE;
      busy_q <= 1'b0;
      lock_buf_q <= 1'b0;
      req_q <= 1'b0;
      tail_q <= {TAIL_W{1'b0}};
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q <= ST_REGION;
            busy_q <= 1'b1;
            lock_buf_q <= cal_cor_buf;
          end
        end
        ST_REGION: begin
          state_q <= ST_ADDRESS;
        end
        ST_ADDRESS: begin
          state_q <= ST_RUN;
        end
        default: begin
          if (raise) req_q <= 1'b1;
          if (granted) req_q <= 1'b0;
          if (!req_q && (!more || reg_flush_req) && !raise) begin
            state_q <= ST_IDLE;
            busy_q  <= 1'b0;
          end
        end
      endcase

      // Hold the lock until the last correction read has returned
      if (rx_pop) tail_q <= TAIL_LOAD;
      else if (tail_q != {TAIL_W{1'b0}}) tail_q <= tail_q - 1'b1;
    end
  end

  // Take the ring position and the configuration at the start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q <= {REG_EXPORT_REGIONS_W{1'b0}};
      seq_q  <= {EXP_SEQ_W{1'b0}};
    end else if (start) begin
      ring_q <= next_ring;
      seq_q  <= seq_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_q <= {REG_EXPORT_REGIONS_W{1'b0}};
      slot_q <= {SLOT_W{1'b0}};
      index_q <= 1'b0;
      hbank_q <= 1'b0;
      cal_q <= 1'b0;
      run_seq_q <= {EXP_SEQ_W{1'b0}};
      prbs_q <= {COUNT_W{1'b0}};
      size_q <= {REG_EXPORT_SIZE_W{1'b0}};
      base_q <= {EXP_ADDR_W{1'b0}};
      exp_base_q <= {EXP_ADDR_W{1'b0}};
      sb_prbs_q <= {DESC_SB_PRBS_W{1'b0}};
    end else if (start) begin
      region_q <= start_region;
      slot_q <= occ_slot;
      index_q <= occ_index;
      hbank_q <= occ_hbank;
      cal_q <= cal_cor_solved;
      run_seq_q <= seq_q;
      prbs_q <= (occ_prbs < size_prbs) ? occ_prbs : size_prbs;
      size_q <= reg_exp_size;
      base_q <= {reg_exp_base[EXP_ADDR_W-1:REG_EXPORT_BASE_LSB], {REG_EXPORT_BASE_LSB{1'b0}}};
      exp_base_q <= {
        reg_exp_exp_base[EXP_ADDR_W-1:REG_EXPORT_BASE_LSB], {REG_EXPORT_BASE_LSB{1'b0}}
      };
      sb_prbs_q <= cal_cor_sb_prbs;
    end
  end

  // Advance the PRB, its addresses and its subband
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_q <= {COUNT_W{1'b0}};
      rec_addr_q <= {EXP_ADDR_W{1'b0}};
      ent_addr_q <= {EXP_ADDR_W{1'b0}};
      sb_count_q <= {DESC_SB_PRBS_W{1'b0}};
      subband_q <= {CAL_SB_W{1'b0}};
    end else if (reg_dp_clear) begin
      prb_q <= {COUNT_W{1'b0}};
      rec_addr_q <= {EXP_ADDR_W{1'b0}};
      ent_addr_q <= {EXP_ADDR_W{1'b0}};
      sb_count_q <= {DESC_SB_PRBS_W{1'b0}};
      subband_q <= {CAL_SB_W{1'b0}};
    end else if (state_q == ST_ADDRESS) begin
      prb_q <= {COUNT_W{1'b0}};
      rec_addr_q <= base_q + {
        {(EXP_ADDR_W - EXP_RECORD_ADDR_LSB - INDEX_W) {1'b0}},
        region_first_q,
        {EXP_RECORD_ADDR_LSB{1'b0}}
      };
      ent_addr_q <= exp_base_q + {
        {(EXP_ADDR_W - EXP_ENTRY_ADDR_LSB - INDEX_W) {1'b0}},
        region_first_q,
        {EXP_ENTRY_ADDR_LSB{1'b0}}
      };
      sb_count_q <= {DESC_SB_PRBS_W{1'b0}};
      subband_q <= {CAL_SB_W{1'b0}};
    end else if (advance) begin
      prb_q <= prb_q + 1'b1;
      rec_addr_q <= rec_addr_q + RECORD_STEP;
      ent_addr_q <= ent_addr_q + ENTRY_STEP;
      if (sb_prbs_q != {DESC_SB_PRBS_W{1'b0}}) begin
        if (sb_count_q + SB_ONE == sb_prbs_q) begin
          sb_count_q <= {DESC_SB_PRBS_W{1'b0}};
          if (subband_q != LAST_SUBBAND) subband_q <= subband_q + 1'b1;
        end else begin
          sb_count_q <= sb_count_q + 1'b1;
        end
      end
    end
  end

  // Owe one abort pulse per skipped, discarded or dropped PRB
  // The skip or discard is registered first, off the grant's path
  reg abort_q;
  wire [DEBT_W-1:0] debt_add = {{(DEBT_W - COUNT_W) {1'b0}}, drop_valid ? drop_prbs : {COUNT_W{1'b0}}}
      + {{(DEBT_W - 1) {1'b0}}, abort_q};
  wire debt_due = (debt_q != {DEBT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
      debt_q  <= {DEBT_W{1'b0}};
    end else if (reg_dp_clear) begin
      abort_q <= 1'b0;
      debt_q  <= {DEBT_W{1'b0}};
    end else begin
      abort_q <= skip || discard;
      debt_q  <= debt_q + debt_add - {{(DEBT_W - 1) {1'b0}}, debt_due};
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The rule of at most two granted requests keeps the receive queue from filling
  wire unused_rx = rx_full || (rx_count != {RX_COUNT_W{1'b0}});
  // Both bases are 4 KB aligned
  wire unused_base = |{
    reg_exp_base[REG_EXPORT_BASE_LSB-1:0], reg_exp_exp_base[REG_EXPORT_BASE_LSB-1:0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  assign occ_take = take;
  assign run_start = start;
  assign run_hbank = hbank_q;
  assign exp_cor_lock = busy_q || reads_pending;
  assign exp_cor_lock_buf = lock_buf_q;
  assign exp_rb_req = req_q;
  assign exp_rb_req_bank = hbank_q;
  assign exp_rb_req_prb = prb;
  assign rx_discard = rx_head[RX_DISCARD_BIT];
  assign rx_subband = rx_head[RX_SUBBAND_LSB+:CAL_SB_W];
  assign rx_slot = rx_head[RX_SLOT_LSB+:SLOT_W];
  assign rx_index = rx_head[RX_INDEX_BIT];
  assign rx_hbank = rx_head[RX_HBANK_BIT];
  assign rx_cal = rx_head[RX_CAL_BIT];
  assign rx_seq = rx_head[RX_SEQ_LSB+:EXP_SEQ_W];
  assign keep_valid = granted && !overtaken;
  assign keep_rec_addr = rec_addr_q;
  assign keep_ent_addr = ent_addr_q;
  assign exp_pos_prb = prb;
  assign exp_pos_region = region_q;
  assign exp_busy = busy_q;
  assign req_quiet = (state_q == ST_IDLE) && !abort_q && !debt_due && !reads_pending;
  assign evt_export_abort = debt_due;

endmodule
