// Calibration unit checkers

module esm_cal_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic cal_rb_req,
    input logic cal_rb_req_buf,
    input logic [5:0] cal_rb_req_words,
    input logic cal_rb_grant,
    input logic rb_rsp_valid,
    input logic rb_rsp_kind,
    input logic rb_rsp_last,
    input logic exp_cor_rd_en,
    input logic exp_cor_rd_buf,
    input logic exp_cor_lock,
    input logic exp_cor_lock_buf,
    input logic reg_cal_rd_en,
    input logic cal_rd_valid,
    input logic cal_cor_buf,
    input logic cal_cor_solved,
    input logic [8:0] cal_cor_sb_prbs,
    input logic evt_cal_done,
    input logic resp_wr_en,
    input logic solve_resp_rd_en,
    input logic solve_pending,
    input logic run_waiting,
    input logic busy,
    input logic cal_run_active,
    input logic solve_start,
    input logic solve_done,
    input logic evt_cal_skip,
    input logic evt_cal_sat,
    input logic reg_cal_enable,
    input logic solve_busy,
    input logic solve_fail,
    input logic solve_silent,
    input logic solve_cor_valid,
    input logic no_anchor,
    input logic silent_ref,
    input logic [63:0] shown_flagged,
    input logic [63:0] shown_saturated,
    input logic [15:0] shown_excluded,
    input logic [255:0] shown_valid,
    input logic sat_burst_left,
    input logic cor_switch,
    input logic [63:0] solve_flagged,
    input logic [5:0] solve_ref,
    input logic [63:0] stale
);

  localparam int HOST_LIMIT = 32;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Readback request: held with its fields until the grant
  assert_request_held :
  assert property (disable iff (!rst_n || reg_dp_clear)
                   cal_rb_req && !cal_rb_grant |=> cal_rb_req && $stable(cal_rb_req_buf) &&
                       $stable(cal_rb_req_words))
  else $error("esm_cal_chk: readback request dropped or changed before its grant");

  assume_grant_requested :
  assert property (cal_rb_grant |-> cal_rb_req)
  else $error("esm_cal_chk: grant without a request");

  assert_request_cleared :
  assert property (reg_dp_clear |=> !cal_rb_req)
  else $error("esm_cal_chk: readback request survives a datapath reset");

  // Responses of this unit come between a grant and the last word
  logic outstanding_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding_q <= 1'b0;
    else if (reg_dp_clear) outstanding_q <= 1'b0;
    else if (cal_rb_grant) outstanding_q <= 1'b1;
    else if (rb_rsp_valid && rb_rsp_kind && rb_rsp_last) outstanding_q <= 1'b0;
  end

  assume_response_granted :
  assert property (disable iff (!rst_n || reg_dp_clear) rb_rsp_valid && rb_rsp_kind |-> outstanding_q)
  else $error("esm_cal_chk: calibration response without a granted request");

  assert_one_readback :
  assert property (disable iff (!rst_n || reg_dp_clear) $rose(cal_rb_req) |-> !outstanding_q)
  else $error("esm_cal_chk: readback requested while the previous one is outstanding");

  // The export reads only a buffer it holds
  assume_export_locked :
  assert property (exp_cor_rd_en |-> exp_cor_lock && (exp_cor_lock_buf == exp_cor_rd_buf))
  else $error("esm_cal_chk: correction read of a buffer the export does not hold");

  // Host reads: one at a time, each answered once within 32 cycles
  logic host_pending_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) host_pending_q <= 1'b0;
    else if (reg_cal_rd_en) host_pending_q <= 1'b1;
    else if (cal_rd_valid) host_pending_q <= 1'b0;
  end

  assume_host_single :
  assert property (reg_cal_rd_en |-> !host_pending_q)
  else $error("esm_cal_chk: host read while another is pending");

  assert_host_answer :
  assert property (reg_cal_rd_en |=> ##[0:HOST_LIMIT] cal_rd_valid)
  else $error("esm_cal_chk: host read not answered within 32 cycles");

  assert_host_pulse :
  assert property (cal_rd_valid |-> host_pending_q)
  else $error("esm_cal_chk: host answer without a read");

  // Buffer, solved flag and subband size change together with the done pulse
  assert_switch_event :
  assert property ((!$stable(cal_cor_buf) || !$stable(cal_cor_sb_prbs) || $rose(cal_cor_solved)) |->
                   evt_cal_done)
  else $error("esm_cal_chk: correction buffer changed without a done pulse");

  assert_done_switch :
  assert property (evt_cal_done |-> $changed(cal_cor_buf) && cal_cor_solved)
  else $error("esm_cal_chk: done pulse without a buffer switch");

  assert_done_pulse :
  assert property (evt_cal_done |=> !evt_cal_done)
  else $error("esm_cal_chk: done pulse longer than one cycle");

  // The response RAM is never written while the precompute reads it
  assert_response_ram_free :
  assert property (!(resp_wr_en && solve_resp_rd_en))
  else $error("esm_cal_chk: readback write during the precompute");

  // No run is armed while a finished run's solve waits
  assert_no_arm_pending :
  assert property (disable iff (!rst_n || reg_dp_clear) solve_pending |=> !$rose(cal_run_active))
  else $error("esm_cal_chk: run armed while a solve waits");

  // A skipped symbol belongs to no run and needs ENABLE, the pulse following its first RE
  assert_skip_unarmed :
  assert property (disable iff (!rst_n || reg_dp_clear) evt_cal_skip |->
                   $past(!cal_run_active && reg_cal_enable))
  else $error("esm_cal_chk: calibration symbol skipped while a run is armed or ENABLE is clear");

  // Saturated corrections are counted in one burst that begins with the done pulse
  assert_sat_after_done :
  assert property (evt_cal_sat |-> evt_cal_done || $past(evt_cal_sat))
  else $error("esm_cal_chk: saturation counted outside the burst of a completed solve");

  assert_sat_burst_done :
  assert property (evt_cal_done |-> !sat_burst_left)
  else $error("esm_cal_chk: a solve completed before the previous saturation count was out");

  // A solve keeps its results until its buffer is current
  logic switch_pending_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) switch_pending_q <= 1'b0;
    else if (reg_dp_clear) switch_pending_q <= 1'b0;
    else if (solve_done) switch_pending_q <= 1'b1;
    else if (evt_cal_done) switch_pending_q <= 1'b0;
  end

  assert_start_after_switch :
  assert property (disable iff (!rst_n || reg_dp_clear)
                   solve_start |-> !(switch_pending_q && !evt_cal_done) && !solve_done)
  else $error("esm_cal_chk: solve started before the previous solve's buffer switch");

  assert_switch_after_done :
  assert property (evt_cal_done |-> switch_pending_q || $past(solve_done))
  else $error("esm_cal_chk: buffer switched without a completed solve");

  // A failed solve writes no correction and switches no buffer
  logic wrote_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wrote_q <= 1'b0;
    else if (solve_start) wrote_q <= 1'b0;
    else if (solve_cor_valid) wrote_q <= 1'b1;
  end

  assert_fail_no_write :
  assert property (solve_fail |-> !wrote_q && !solve_cor_valid)
  else $error("esm_cal_chk: a failed solve wrote a correction");

  assert_fail_no_switch :
  assert property (solve_fail |-> !solve_done && !switch_pending_q && !evt_cal_done)
  else $error("esm_cal_chk: a failed solve switches a buffer");

  assert_fail_ends :
  assert property (solve_fail |=> !solve_busy)
  else $error("esm_cal_chk: a failed solve does not end");

  // The reports change only when a solve ends, and NO_ANCHOR and SILENT_REF follow its outcome
  assert_reports_at_end :
  assert property (!$stable({shown_flagged, shown_saturated, shown_excluded, shown_valid}) |->
                   evt_cal_done || $past(solve_fail))
  else $error("esm_cal_chk: solve reports changed while no solve ended");

  assert_fail_reports :
  assert property (solve_fail |=> (no_anchor == !$past(solve_silent)) &&
                   (silent_ref == $past(solve_silent)) && (shown_flagged == '1) &&
                   (shown_saturated == '0))
  else $error("esm_cal_chk: failed solve not reported");

  assert_done_clears_causes :
  assert property (evt_cal_done |-> !no_anchor && !silent_ref)
  else $error("esm_cal_chk: NO_ANCHOR or SILENT_REF set after a completed solve");

  assert_causes_at_end :
  assert property (!$stable({no_anchor, silent_ref}) |-> $past(solve_fail || cor_switch))
  else $error("esm_cal_chk: NO_ANCHOR or SILENT_REF changed while no solve ended");

  // The stale set changes with the buffer, from inputs that settled before the switch
  assert_stale_at_done :
  assert property (!$stable(stale) |-> evt_cal_done)
  else $error("esm_cal_chk: stale antennas changed without a done pulse");

  assert_stale_flagged :
  assert property (evt_cal_done |-> (stale & ~shown_flagged) == '0)
  else $error("esm_cal_chk: a solved antenna reported as stale");

  assert_stale_settled :
  assert property (cor_switch |-> $stable(solve_flagged) && $stable(solve_ref))
  else $error("esm_cal_chk: buffer switched before the stale set settled");

  // BUSY covers a completed run from its last symbol to the end of its solve without a gap
  assert_busy_handover :
  assert property (disable iff (!rst_n || reg_dp_clear) $fell(run_waiting) |-> solve_pending)
  else $error("esm_cal_chk: a completed run left the readback wait without a pending solve");

  assert_busy_falls_at_end :
  assert property (disable iff (!rst_n || reg_dp_clear)
                   $fell(busy) |-> $past(!run_waiting && !solve_pending))
  else $error("esm_cal_chk: BUSY fell before the solve of a completed run started");

endmodule

bind esm_cal esm_cal_chk u_esm_cal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .cal_rb_req(cal_rb_req),
    .cal_rb_req_buf(cal_rb_req_buf),
    .cal_rb_req_words(cal_rb_req_words),
    .cal_rb_grant(cal_rb_grant),
    .rb_rsp_valid(rb_rsp_valid),
    .rb_rsp_kind(rb_rsp_kind),
    .rb_rsp_last(rb_rsp_last),
    .exp_cor_rd_en(exp_cor_rd_en),
    .exp_cor_rd_buf(exp_cor_rd_buf),
    .exp_cor_lock(exp_cor_lock),
    .exp_cor_lock_buf(exp_cor_lock_buf),
    .reg_cal_rd_en(reg_cal_rd_en),
    .cal_rd_valid(cal_rd_valid),
    .cal_cor_buf(cal_cor_buf),
    .cal_cor_solved(cal_cor_solved),
    .cal_cor_sb_prbs(cal_cor_sb_prbs),
    .evt_cal_done(evt_cal_done),
    .resp_wr_en(resp_wr_en),
    .solve_resp_rd_en(solve_resp_rd_en),
    .solve_pending(pending_q),
    .run_waiting(run_waiting),
    .busy(busy),
    .cal_run_active(cal_run_active),
    .solve_start(solve_start),
    .solve_done(solve_done),
    .evt_cal_skip(evt_cal_skip),
    .evt_cal_sat(evt_cal_sat),
    .reg_cal_enable(reg_cal_enable),
    .solve_busy(solve_busy),
    .solve_fail(solve_fail),
    .solve_silent(solve_silent),
    .solve_cor_valid(solve_cor_valid),
    .no_anchor(no_anchor_q),
    .silent_ref(silent_ref_q),
    .shown_flagged(shown_flagged_q),
    .shown_saturated(shown_saturated_q),
    .shown_excluded(shown_excluded_q),
    .shown_valid(shown_valid_q),
    .sat_burst_left(sat_drain_q != '0),
    .cor_switch(cor_switch),
    .solve_flagged(solve_flagged),
    .solve_ref(solve_ref),
    .stale(stale_q)
);

// Run control
module esm_cal_run_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic symbol_busy,
    input logic advance,
    input logic cal_run_active,
    input logic [1:0] cal_run_step,
    input logic cal_run_buf,
    input logic reg_cal_enable,
    input logic reg_cal_ctrl_change,
    input logic reg_cal_skipped_clear,
    input logic run_done,
    input logic skip,
    input logic skipped,
    input logic [5:0] pos,
    input logic [5:0] last_pos,
    input logic request_due,
    input logic cal_rb_req,
    input logic solve_resp_busy
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reg_dp_clear);

  // A run arms only at position 0, and the position moves only at a symbol's end or a change
  assert_arm_at_zero :
  assert property ($rose(cal_run_active) |-> (pos == '0))
  else $error("esm_cal_run_chk: run armed away from position 0");

  assert_position_moves :
  assert property (!$stable(pos) |-> $past(advance || reg_cal_ctrl_change || reg_dp_clear))
  else $error("esm_cal_run_chk: position changed outside a symbol end or a CAL_CTRL change");

  // A run ends only when it completes, ENABLE is clear or CAL_CTRL changes
  assert_disarm_cause :
  assert property ($fell(cal_run_active) |->
                   $past(run_done || !reg_cal_enable || reg_cal_ctrl_change || reg_dp_clear))
  else $error("esm_cal_run_chk: run disarmed without a cause");

  // SKIPPED is set by a skip, cleared by a write of 1, and a skip wins over a clear
  assert_skipped_set :
  assert property (skip |=> skipped)
  else $error("esm_cal_run_chk: a skip did not set SKIPPED");

  assert_skipped_rise :
  assert property ($rose(skipped) |-> $past(skip))
  else $error("esm_cal_run_chk: SKIPPED set without a skip");

  assert_skipped_clear :
  assert property (reg_cal_skipped_clear && !skip |=> !skipped)
  else $error("esm_cal_run_chk: a write of 1 did not clear SKIPPED");

  assert_skipped_fall :
  assert property ($fell(skipped) |-> $past(reg_cal_skipped_clear))
  else $error("esm_cal_run_chk: SKIPPED cleared without a write of 1");

  assert_position_range :
  assert property (pos <= last_pos)
  else $error("esm_cal_run_chk: position beyond the group cycle");

  // The broadcast holds while a calibration symbol is in flight. A change of CAL_CTRL that
  // abandons the run sends it idle at once, and the slices ignore step and buffer while it is.
  assert_broadcast_stable :
  assert property (symbol_busy && !advance |=> !$rose(cal_run_active) &&
                   ($fell(cal_run_active) ? $past(reg_cal_ctrl_change) :
                    (!cal_run_active || ($stable(cal_run_step) && $stable(cal_run_buf)))))
  else
    $error(
        "esm_cal_run_chk: run state changed within a calibration symbol: active %b to %b, step %0d to %0d, buffer %b to %b, CAL_CTRL change %b",
        $past(
            cal_run_active
        ),
        cal_run_active,
        $past(
            cal_run_step
        ),
        cal_run_step,
        $past(
            cal_run_buf
        ),
        cal_run_buf,
        $past(
            reg_cal_ctrl_change
        )
    );

  // The readback guard holds a request until the precompute has left the response RAM
  assert_guard_request :
  assert property ($rose(cal_rb_req) |-> $past(!solve_resp_busy))
  else $error("esm_cal_run_chk: readback requested while the precompute reads the response RAM");

  cover_guard_holds :
  cover property (request_due && solve_resp_busy);

endmodule

bind esm_cal_run esm_cal_run_chk u_esm_cal_run_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .symbol_busy(symbol_busy_q),
    .advance(advance),
    .cal_run_active(cal_run_active),
    .cal_run_step(cal_run_step),
    .cal_run_buf(cal_run_buf),
    .reg_cal_enable(reg_cal_enable),
    .reg_cal_ctrl_change(reg_cal_ctrl_change),
    .reg_cal_skipped_clear(reg_cal_skipped_clear),
    .run_done(run_done),
    .skip(skip),
    .skipped(skipped_q),
    .pos(pos_q),
    .last_pos(last_pos_q),
    .request_due(request_due_q),
    .cal_rb_req(cal_rb_req),
    .solve_resp_busy(solve_resp_busy)
);

// Correction RAM
module esm_cal_cor_chk (
    input logic clk,
    input logic rst_n,
    input logic write_issue,
    input logic target,
    input logic current,
    input logic exp_cor_lock,
    input logic exp_cor_lock_buf,
    input logic exp_cor_rd_en,
    input logic exp_cor_rd_buf,
    input logic switch_due,
    input logic solve_cor_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The parent forms the switch from the due bit without the write enable
  assert_switch_without_write :
  assert property (switch_due |-> !solve_cor_valid)
  else $error("esm_cal_cor_chk: correction written while the buffer switch is due");

  // A write goes to the buffer that is not current, never one the export holds or reads
  assert_write_target :
  assert property (write_issue |-> (target != current) &&
                   !(exp_cor_lock && (exp_cor_lock_buf == target)) &&
                   !(exp_cor_rd_en && (exp_cor_rd_buf == target)))
  else $error("esm_cal_cor_chk: correction write to a current, held or read buffer");

endmodule

bind esm_cal_cor esm_cal_cor_chk u_esm_cal_cor_chk (
    .clk(clk),
    .rst_n(rst_n),
    .write_issue(write_issue),
    .target(target),
    .current(current_q),
    .exp_cor_lock(exp_cor_lock),
    .exp_cor_lock_buf(exp_cor_lock_buf),
    .exp_cor_rd_en(exp_cor_rd_en),
    .exp_cor_rd_buf(exp_cor_rd_buf),
    .switch_due(switch_due),
    .solve_cor_valid(solve_cor_valid)
);

// Common-mode correction of the sweeps
module esm_cal_sweep_chk #(
    parameter integer PIPE_STAGES = 11,
    parameter integer FACTOR_LIMIT = 64
) (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic [PIPE_STAGES-1:0] pipe_valid,
    input logic cm_factor_wait,
    input logic cm_scaling,
    input logic cm_alpha_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reg_dp_clear);

  // No row is in flight while the rows are scaled, so no write-back is lost
  assert_scale_alone :
  assert property (cm_scaling |-> (pipe_valid == '0))
  else $error("esm_cal_sweep_chk: row in flight during the common-mode scaling");

  // The factor comes only while it is awaited, and within the bound
  assert_factor_expected :
  assert property (cm_alpha_valid |-> cm_factor_wait)
  else $error("esm_cal_sweep_chk: common-mode factor outside its wait");

  assert_factor_bound :
  assert property ($rose(cm_factor_wait) |-> ##[1:FACTOR_LIMIT] cm_alpha_valid)
  else $error("esm_cal_sweep_chk: common-mode factor late");

endmodule

bind esm_cal_sweep esm_cal_sweep_chk #(
    .PIPE_STAGES(PIPE_STAGES)
) u_esm_cal_sweep_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .pipe_valid(pipe_valid_q),
    .cm_factor_wait(cm_factor_wait),
    .cm_scaling(cm_scaling),
    .cm_alpha_valid(cm_alpha_valid)
);

// Solve sequencer
module esm_cal_solve_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic idle,
    input logic [255:0] valid,
    input logic [767:0] xmax,
    input logic [63:0] mask,
    input logic [5:0] ref_ant,
    input logic [3:0] sweeps,
    input logic [3:0] subbands,
    input logic [8:0] sb_prbs,
    input logic solve_fail,
    input logic solve_silent,
    input logic pre_done,
    input logic first_band,
    input logic last_band
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || reg_dp_clear);

  // The solve uses only the copies taken at its start
  assert_copies_stable :
  assert property (!idle |=> idle || $stable({valid, xmax, mask, ref_ant, sweeps, subbands, sb_prbs}))
  else $error("esm_cal_solve_chk: a copied field changed during a solve");

  // A solve without an anchor fails after the first precompute, a silent one after the last
  assert_fail_band :
  assert property (solve_fail |-> pre_done && (solve_silent ? last_band : first_band))
  else $error("esm_cal_solve_chk: a solve failed at the wrong precompute");

endmodule

bind esm_cal_solve esm_cal_solve_chk u_esm_cal_solve_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .idle(state_q == ST_IDLE),
    .valid(valid_q),
    .xmax(xmax_q),
    .mask(mask_q),
    .ref_ant(ref_q),
    .sweeps(sweeps_q),
    .subbands(subbands_q),
    .sb_prbs(sb_prbs_q),
    .solve_fail(solve_fail),
    .solve_silent(solve_silent),
    .pre_done(pre_done),
    .first_band(band_q == '0),
    .last_band(last_band)
);

// Precompute
module esm_cal_pre_chk (
    input logic clk,
    input logic rst_n,
    input logic busy,
    input logic [5:0] ref_copy,
    input logic [5:0] sol_ref,
    input logic [63:0] sol_phase1,
    input logic q_wr_en,
    input logic q_wr_bank,
    input logic [11:0] q_wr_addr,
    input logic [191:0] q_wr_data,
    input logic pre_done,
    input logic pre_silent
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The copy of the reference taken at the start matches the solve's for the whole precompute
  assert_reference_copy :
  assert property (busy |-> (ref_copy == sol_ref))
  else $error("esm_cal_pre_chk: the reference changed during a precompute");

  // Decode the Q RAM writes of the subband and look for a nonzero Q entry of the reference in a
  // row of P, as the silent-reference check must
  wire [5:0] write_row = q_wr_addr[8:3];
  wire [3:0] write_group = {q_wr_addr[2:0], q_wr_bank};
  wire [47:0] write_ref_entry = q_wr_data[48*sol_ref[1:0]+:48];
  logic heard_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) heard_q <= 1'b0;
    else if (!busy) heard_q <= 1'b0;
    else if (q_wr_en && sol_phase1[write_row] && (write_group == sol_ref[5:2]) &&
             (write_ref_entry != '0))
      heard_q <= 1'b1;
  end

  assert_silent_flag :
  assert property (pre_done |-> (pre_silent == !heard_q))
  else $error("esm_cal_pre_chk: silent-reference flag %b, Q RAM writes show %b", pre_silent,
              !heard_q);

endmodule

bind esm_cal_pre esm_cal_pre_chk u_esm_cal_pre_chk (
    .clk(clk),
    .rst_n(rst_n),
    .busy(state_q != ST_IDLE),
    .ref_copy(ref_q),
    .sol_ref(sol_ref),
    .sol_phase1(sol_phase1),
    .q_wr_en(pre_q_wr_en),
    .q_wr_bank(pre_q_wr_bank),
    .q_wr_addr(pre_q_wr_addr),
    .q_wr_data(pre_q_wr_data),
    .pre_done(pre_done),
    .pre_silent(pre_silent)
);
