// Estimator checker

module esm_chest_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic dmp_pilot_valid,
    input logic dmp_pilot_ok,
    input logic pilot_first,
    input logic pilot_last,
    input logic symbol_start,
    input logic che_h_valid,
    input logic [2:0] che_h_idx
);

  // Pilot REs come at most every second cycle
  a_pilot_rate :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      dmp_pilot_valid |=> !dmp_pilot_valid);

  // Track the ok of RE 0 of the latest pilot symbol of each kind
  logic first_seen_q;
  logic last_seen_q;
  logic first_ok_q;
  logic last_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seen_q <= 1'b0;
      last_seen_q <= 1'b0;
      first_ok_q <= 1'b0;
      last_ok_q <= 1'b0;
    end else if (reg_dp_clear) begin
      first_seen_q <= 1'b0;
      last_seen_q <= 1'b0;
    end else begin
      if (pilot_first && symbol_start) begin
        first_seen_q <= 1'b1;
        first_ok_q <= dmp_pilot_ok;
      end
      if (pilot_last && symbol_start) begin
        last_seen_q <= 1'b1;
        last_ok_q <= dmp_pilot_ok;
      end
    end
  end

  // The demapper's ok is constant over a pilot symbol, which the occasion ok relies on
  a_first_ok_constant :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      pilot_first && !symbol_start && first_seen_q |-> dmp_pilot_ok == first_ok_q);

  a_last_ok_constant :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      pilot_last && !symbol_start && last_seen_q |-> dmp_pilot_ok == last_ok_q);

  // H words leave in order on consecutive cycles
  a_h_word_order :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      che_h_valid && che_h_idx != 3'd7 |=> che_h_valid && che_h_idx == $past(che_h_idx) + 3'd1);

  a_h_word_start :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      che_h_valid && !$past(che_h_valid) |-> che_h_idx == 3'd0);

endmodule

bind esm_chest esm_chest_chk u_esm_chest_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .dmp_pilot_valid(dmp_pilot_valid),
    .dmp_pilot_ok(dmp_pilot_ok),
    .pilot_first(in_first),
    .pilot_last(in_last),
    .symbol_start(in_symbol_start),
    .che_h_valid(che_h_valid),
    .che_h_idx(che_h_idx)
);

// Estimator pilot buffer checker
module esm_chest_pilot_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic buffer_write,
    input logic [3:0] buffer_sc
);

  // Pilot buffer writes name one of the twelve subcarriers
  a_buffer_sc :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      buffer_write |-> buffer_sc < 4'd12);

endmodule

bind esm_chest_pilot esm_chest_pilot_chk u_esm_chest_pilot_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .buffer_write(u_valid_s4),
    .buffer_sc(u_sc_s4)
);

// Estimator despreader checker
module esm_chest_despread_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic despread_arm,
    input logic despread_run,
    input logic [3:0] despread_layer,
    input logic [71:0] despread_pick
);

  // PRBs are at least a PRB period apart, so the despreader never restarts mid-run
  a_despread_free :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      despread_arm |-> !despread_run || despread_layer == 4'd15);

  // Every pilot takes at most one subcarrier of the PRB
  for (genvar pilot = 0; pilot < 6; pilot++) begin : g_pick
    a_pick_onehot :
    assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
        $onehot0(despread_pick[pilot*12+:12]));
  end

endmodule

bind esm_chest_despread esm_chest_despread_chk u_esm_chest_despread_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .despread_arm(despread_arm),
    .despread_run(dsp_run_q),
    .despread_layer(dsp_layer_q),
    .despread_pick(pick_s1)
);

// Estimator H RAM checker
module esm_chest_hram_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic che_h_valid,
    input logic mf_h_rd_en,
    input logic che_hrd_valid,
    input logic [2:0] che_hrd_idx,
    input logic hram_read,
    input logic rb_command,
    input logic [1:0] rb_queued,
    input logic rb_read,
    input logic che_rbrd_valid
);

  // The scheduler keeps H RAM writes and matched-filter reads apart
  a_hram_one_user :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear) !(che_h_valid && hram_read));

  a_hram_request_idle :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      mf_h_rd_en |-> !hram_read || $past(mf_h_rd_en) == 1'b0 && che_hrd_idx == 3'd7);

  // Read words follow the request by the port latency
  a_hram_latency :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      mf_h_rd_en |-> ##2 che_hrd_valid && che_hrd_idx == 3'd0);

  // The readback command queue never overflows
  a_rb_command_room :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      rb_command |-> rb_queued < 2'd2 || rb_read);

  // A readback read takes only cycles that the output words and the matched filter leave free
  a_rb_read_free :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      rb_read |-> !che_h_valid && !hram_read);

  a_rb_latency :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      rb_read |-> ##2 che_rbrd_valid);

  a_rb_word_source :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      che_rbrd_valid |-> $past(rb_read, 2));

endmodule

bind esm_chest_hram esm_chest_hram_chk u_esm_chest_hram_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .che_h_valid(out_valid),
    .mf_h_rd_en(mf_h_rd_en),
    .che_hrd_valid(che_hrd_valid),
    .che_hrd_idx(che_hrd_idx),
    .hram_read(rd_run_q),
    .rb_command(rbs_hrd_valid),
    .rb_queued(rb_count_q),
    .rb_read(rb_read),
    .che_rbrd_valid(che_rbrd_valid)
);

// Estimator smoothing checker
module esm_chest_smooth_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic run,
    input logic [3:0] layer,
    input logic [3:0] raw_layer
);

  // The raw store reads the layer of the sequencer
  a_raw_read_layer :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      run |-> raw_layer == layer);

endmodule

bind esm_chest_smooth esm_chest_smooth_chk u_esm_chest_smooth_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .run(run_q),
    .layer(layer_q),
    .raw_layer(raw_layer_q)
);

// Estimator output words checker
module esm_chest_out_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic smooth_write,
    input logic smooth_write_half,
    input logic output_read,
    input logic output_read_half,
    input logic group_done,
    input logic store_write,
    input logic store_write_half,
    input logic [1:0] store_ant
);

  // The smoothed values of a PRB stay in place until its eight words are read
  a_smooth_buffer_free :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      !(smooth_write && output_read && smooth_write_half == output_read_half));

  a_smooth_store_free :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      !(store_write && output_read && store_write_half == output_read_half));

  // A group is written out before the next group is complete
  a_smooth_store_burst :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      group_done |-> !store_write || store_ant == 2'd3);

endmodule

bind esm_chest_out esm_chest_out_chk u_esm_chest_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .smooth_write(valid_at7),
    .smooth_write_half(half_at7),
    .output_read(out_run_q),
    .output_read_half(out_buf_q),
    .group_done(group_done),
    .store_write(store_run_q),
    .store_write_half(store_half_q),
    .store_ant(store_ant_q)
);
