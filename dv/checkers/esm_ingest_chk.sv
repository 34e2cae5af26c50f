// Ingest checker

module esm_ingest_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic reg_intake_stop,
    input logic s_tvalid,
    input logic ing_valid,
    input logic ing_first,
    input logic ing_last,
    input logic ing_abort,
    input logic [1:0] ing_size,
    input logic evt_misalign,
    input logic [3:0] evt_sat,
    input logic evt_reset_discard,
    input logic timeout_s0,
    input logic sym_active_q
);

  localparam int MERGE_GAP = 130;

  logic in_symbol;
  logic [14:0] index;
  logic [14:0] body_len;
  logic [14:0] index_now;
  int since_misalign;
  logic timeout_q;

  // Track the symbol on the output
  assign body_len  = (ing_size == 2'd2) ? 15'd16384 : (ing_size == 2'd1) ? 15'd8192 : 15'd4096;
  assign index_now = ing_first ? 15'd0 : index + 15'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_symbol <= 1'b0;
      index <= '0;
      since_misalign <= MERGE_GAP;
      timeout_q <= 1'b0;
    end else begin
      timeout_q <= timeout_s0;
      if (ing_abort || reg_dp_clear) in_symbol <= 1'b0;
      else if (ing_valid && ing_last) in_symbol <= 1'b0;
      else if (ing_valid && ing_first) in_symbol <= 1'b1;
      if (ing_valid) index <= index_now;
      if (evt_misalign && !timeout_q) since_misalign <= 1;
      else if (since_misalign < MERGE_GAP) since_misalign <= since_misalign + 1;
    end
  end

  // Output stream framing
  a_abort_alone :
  assert property (@(posedge clk) disable iff (!rst_n) ing_abort |-> !ing_valid);

  a_abort_in_symbol :
  assert property (@(posedge clk) disable iff (!rst_n) ing_abort |-> in_symbol);

  a_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ing_first |-> ing_valid);

  a_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ing_last |-> ing_valid);

  a_first_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) ing_first |-> !in_symbol);

  a_sample_in_symbol :
  assert property (@(posedge clk) disable iff (!rst_n) (ing_valid && !ing_first) |-> in_symbol);

  a_last_at_body_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_valid |-> (ing_last == (index_now == body_len - 15'd1)));

  // Events
  a_sat_one_antenna :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(evt_sat));

  a_sat_with_sample :
  assert property (@(posedge clk) disable iff (!rst_n) (evt_sat != 4'd0) |-> ing_valid);

  a_misalign_merged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (evt_misalign && !timeout_q) |-> since_misalign >= MERGE_GAP);

  // Timeout of an overdue symbol
  a_timeout_counted :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear) timeout_s0 |=> evt_misalign);

  a_timeout_closes :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear) timeout_s0 |=> !sym_active_q);

  a_discard_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_reset_discard |-> $past(s_tvalid, 2) && $past(reg_intake_stop || reg_dp_clear, 2));

  a_quiet_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(reg_dp_clear) |-> !ing_valid && !ing_abort && !evt_misalign);

endmodule

bind esm_ingest esm_ingest_chk u_esm_ingest_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .reg_intake_stop(reg_intake_stop),
    .s_tvalid(s_tvalid),
    .ing_valid(ing_valid),
    .ing_first(ing_first),
    .ing_last(ing_last),
    .ing_abort(ing_abort),
    .ing_size(ing_size),
    .evt_misalign(evt_misalign),
    .evt_sat(evt_sat),
    .evt_reset_discard(evt_reset_discard),
    .timeout_s0(timeout_s0),
    .sym_active_q(sym_active_q)
);
