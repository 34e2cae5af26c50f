// Slot scheduler checker

module esm_sched_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic sch_re_valid,
    input logic [31:0] sch_re_tag,
    input logic [94:0] sch_re_ctl,
    input logic sch_pf_valid,
    input logic [31:0] sch_pf_tag,
    input logic sch_prb_rd_en,
    input logic sch_pilot_rd_en,
    input logic re_due,
    input logic gram_due,
    input logic re_full,
    input logic gram_full,
    input logic record_full,
    input logic window_active,
    input logic [8:0] credit
);

  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_timing.vh"

  wire [KIND_W-1:0] re_kind = sch_re_tag[TAG_KIND_LSB+:KIND_W];
  wire [KIND_W-1:0] pf_kind = sch_pf_tag[TAG_KIND_LSB+:KIND_W];
  wire backlog_issue = sch_re_valid && re_kind == KIND_BACKLOG;
  wire window_open = sch_re_valid && re_kind != KIND_BACKLOG && sch_re_ctl[RECTL_RE_LSB+:RE_W] == 0;
  wire window_close = sch_re_valid && sch_re_ctl[RECTL_SYM_LAST_BIT] &&
      (re_kind == KIND_PILOT_LAST || re_kind == KIND_CAL);

  // Track link claims and backlog distances
  int re_claim;
  int gram_claim;
  int since_backlog;
  int since_guarded;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || reg_dp_clear) begin
      re_claim <= 0;
      gram_claim <= 0;
      since_backlog <= 1 << 20;
      since_guarded <= 1 << 20;
    end else begin
      re_claim <= re_due ? 2 : (re_claim > 0 ? re_claim - 1 : 0);
      gram_claim <= gram_due ? GRAM_CYCLES : (gram_claim > 0 ? gram_claim - 1 : 0);
      since_backlog <= backlog_issue ? 0 : since_backlog + 1;
      since_guarded <= window_close ? 0 : since_guarded + 1;
    end
  end

  // Link claimed once per cycle
  a_link_once :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      !((re_due || re_claim > 1) && (gram_due || gram_claim > 1)))
  else $error("RE and Gram words expected on the link in one cycle");

  a_re_words_apart :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      !(re_due && re_claim > 1));

  a_gram_words_apart :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      !(gram_due && gram_claim > 1));

  // RE issue spacing
  a_re_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      sch_re_valid |=> !sch_re_valid)
  else $error("RE issued in two consecutive cycles");

  // Table reads at most one cycle in two
  a_prb_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      sch_prb_rd_en |=> !sch_prb_rd_en);

  a_pilot_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      sch_pilot_rd_en |=> !sch_pilot_rd_en);

  // Backlog stays out of windows
  a_backlog_outside_window :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      backlog_issue |-> !window_active)
  else $error("backlog RE issued inside a window");

  a_backlog_stop_lead :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      window_open |-> since_backlog >= PRB_PERIOD + LAT_PREFETCH)
  else $error("window opened %0d cycles after a backlog RE", since_backlog);

  a_backlog_guard :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      backlog_issue |-> since_guarded >= BACKLOG_GUARD)
  else $error("backlog RE within the guard of a pilot or calibration window");

  // Prefetch only for data PRBs
  a_prefetch_kind :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      sch_pf_valid |-> (pf_kind == KIND_LIVE || pf_kind == KIND_BACKLOG));

  // Credits and queues
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      int'(credit) <= BACKLOG_QUEUE_DEPTH);

  a_queues_not_full :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      !re_full && !gram_full && !record_full);

endmodule

bind esm_sched esm_sched_chk u_esm_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .sch_re_valid(sch_re_valid),
    .sch_re_tag(sch_re_tag),
    .sch_re_ctl(sch_re_ctl),
    .sch_pf_valid(sch_pf_valid),
    .sch_pf_tag(sch_pf_tag),
    .sch_prb_rd_en(sch_prb_rd_en),
    .sch_pilot_rd_en(sch_pilot_rd_en),
    .re_due(re_due),
    .gram_due(gram_due),
    .re_full(re_full),
    .gram_full(gram_full),
    .record_full(record_full),
    .window_active(window_active),
    .credit(credit)
);

// Pre-pilot RE buffer release checker

module esm_sched_backlog_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic sch_re_valid,
    input logic [31:0] sch_re_tag,
    input logic [94:0] sch_re_ctl,
    input logic evt_backlog_discard
);

  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_timing.vh"

  localparam int REGIONS = MAX_PRE_PILOT;
  localparam logic [RECTL_W-1:0] CTL_KEEP = ~(RECTL_W'({32{1'b1}}) << RECTL_MASK_LSB);
  localparam logic [TAG_W-1:0] TAG_KEEP = ~(TAG_W'({KIND_W{1'b1}}) << TAG_KIND_LSB);

  // Decode the RE stream
  wire [KIND_W-1:0] re_kind = sch_re_tag[TAG_KIND_LSB+:KIND_W];
  wire re_hbank = sch_re_tag[TAG_HBANK_BIT];
  wire [REGION_W-1:0] re_region = sch_re_ctl[RECTL_REGION_LSB+:REGION_W];
  wire [RE_W-1:0] re_index = sch_re_ctl[RECTL_RE_LSB+:RE_W];
  wire re_in_range = int'(re_region) < REGIONS && int'(re_index) < MAX_SC;
  wire write_re = sch_re_valid && re_kind == KIND_PRE_PILOT;
  wire read_re = sch_re_valid && re_kind == KIND_BACKLOG;
  wire fill_start = write_re && re_index == '0;
  wire occ_start = sch_re_valid && re_kind == KIND_PILOT_LAST && re_index == '0;

  // Written and unreleased REs of every region
  logic held_q[REGIONS][MAX_SC];
  logic [TAG_W-1:0] held_tag_q[REGIONS][MAX_SC];
  logic [RECTL_W-1:0] held_ctl_q[REGIONS][MAX_SC];
  int pending_q[REGIONS];
  logic [REGIONS-1:0] armed_q;
  logic [REGIONS-1:0] hbank_q;

  // Find regions whose unreleased REs are lost this cycle
  logic [REGIONS-1:0] lost;
  int lost_count;
  always_comb begin
    lost = '0;
    lost_count = 0;
    for (int r = 0; r < REGIONS; r++) begin
      if (fill_start && int'(re_region) == r && pending_q[r] != 0) lost[r] = 1'b1;
      if (occ_start && pending_q[r] != 0 && armed_q[r] && hbank_q[r] == re_hbank) lost[r] = 1'b1;
      lost_count += int'(lost[r]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || reg_dp_clear) begin
      for (int r = 0; r < REGIONS; r++) begin
        pending_q[r] <= 0;
        for (int k = 0; k < MAX_SC; k++) held_q[r][k] <= 1'b0;
      end
      armed_q <= '0;
      hbank_q <= '0;
    end else begin
      for (int r = 0; r < REGIONS; r++) begin
        if (lost[r]) begin
          pending_q[r] <= 0;
          armed_q[r] <= 1'b0;
          for (int k = 0; k < MAX_SC; k++) held_q[r][k] <= 1'b0;
        end else if (occ_start && pending_q[r] != 0 && hbank_q[r] == re_hbank) begin
          armed_q[r] <= 1'b1;
        end
      end
      if (write_re && re_in_range) begin
        held_q[re_region][re_index] <= 1'b1;
        held_tag_q[re_region][re_index] <= sch_re_tag;
        held_ctl_q[re_region][re_index] <= sch_re_ctl;
        if (fill_start) begin
          pending_q[re_region] <= 1;
          armed_q[re_region] <= 1'b0;
          hbank_q[re_region] <= re_hbank;
        end else begin
          pending_q[re_region] <= pending_q[re_region] + 1;
        end
      end
      if (read_re && re_in_range) begin
        held_q[re_region][re_index] <= 1'b0;
        pending_q[re_region] <= pending_q[re_region] - 1;
      end
    end
  end

  // Balance lost symbols against discard events
  int owed_q;
  int early_q;
  int owed_next;
  always_comb owed_next = owed_q + lost_count - int'(evt_backlog_discard);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || reg_dp_clear) begin
      owed_q  <= 0;
      early_q <= 0;
    end else begin
      owed_q  <= owed_next;
      early_q <= (owed_next < 0) ? early_q + 1 : 0;
    end
  end

  wire read_held = re_in_range && held_q[re_region][re_index];
  wire [TAG_W-1:0] read_tag = re_in_range ? held_tag_q[re_region][re_index] : '0;
  wire [RECTL_W-1:0] read_ctl = re_in_range ? held_ctl_q[re_region][re_index] : '0;
  wire read_armed = int'(re_region) < REGIONS && armed_q[re_region];

  // Backlog releases only written REs, once, after their occasion
  a_backlog_written :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear) read_re |-> read_held)
  else $error("backlog RE region %0d index %0d was not written or was already released",
              re_region, re_index);

  a_backlog_armed :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear) read_re |-> read_armed)
  else $error("backlog RE of region %0d before its occasion", re_region);

  a_backlog_same_re :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      read_re |-> (sch_re_tag & TAG_KEEP) == (read_tag & TAG_KEEP)
      && (sch_re_ctl & CTL_KEEP) == (read_ctl & CTL_KEEP))
  else $error("backlog RE tag or control differs from the RE written");

  // Every lost symbol is counted once
  a_discard_counted :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      (fill_start || occ_start) |-> owed_next == 0)
  else $error("%0d backlog discards counted against the symbols lost", -owed_next);

  a_discard_range :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      owed_next <= 0 && owed_next >= -REGIONS);

  a_discard_early :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear) early_q < LAT_PREFETCH)
  else $error("backlog discard counted without a lost symbol");

endmodule

bind esm_sched esm_sched_backlog_chk u_esm_sched_backlog_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .sch_re_valid(sch_re_valid),
    .sch_re_tag(sch_re_tag),
    .sch_re_ctl(sch_re_ctl),
    .evt_backlog_discard(evt_backlog_discard)
);

// Accepted slot strobe
module esm_sched_strobe_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic reg_intake_stop,
    input logic slot_strobe,
    input logic sch_slot_ready,
    input logic sch_slot_accept,
    input logic tl_busy,
    input logic evt_strobe_err
);

  a_accept_from_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_slot_accept |-> slot_strobe && !reg_intake_stop);

  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sch_slot_ready == !tl_busy);

  // The register file takes slot_strobe && sch_slot_ready && !reg_intake_stop as the accept
  a_accept_agrees_with_regs :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_slot_accept == (slot_strobe && sch_slot_ready && !reg_intake_stop));

  a_accept_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      sch_slot_accept |=> !evt_strobe_err);

  a_refused_counted :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      slot_strobe && !reg_intake_stop && !sch_slot_accept |=> evt_strobe_err);

endmodule

bind esm_sched esm_sched_strobe_chk u_esm_sched_strobe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .reg_intake_stop(reg_intake_stop),
    .slot_strobe(slot_strobe),
    .sch_slot_ready(sch_slot_ready),
    .sch_slot_accept(slot_accept),
    .tl_busy(tl_busy),
    .evt_strobe_err(evt_strobe_err)
);
