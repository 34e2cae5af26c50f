// FFT checkers

module esm_fft_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic ing_valid,
    input logic ing_first,
    input logic ing_last,
    input logic even_valid,
    input logic even_first,
    input logic [1:0] even_size,
    input logic odd_valid,
    input logic odd_first,
    input logic [1:0] odd_size
);

  // Marker handshake from ingest
  a_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ing_first |-> ing_valid);

  a_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ing_last |-> ing_valid);

  // Both paths move in lockstep
  a_path_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n || reg_dp_clear)
      (even_valid == odd_valid) && (even_first == odd_first)
      && (!even_valid || even_size == odd_size));

endmodule

module esm_fft_front_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic ing_valid,
    input logic ing_last,
    input logic take,
    input logic at_last,
    input logic real_s3,
    input logic first_s3,
    input logic inject,
    input logic feeding_q,
    input logic [13:0] owed_q,
    input logic [1:0] size_s3,
    input logic [1:0] token_size_q
);

  // ing_last marks the 4N-th sample of the symbol
  a_last_is_count :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (ing_valid && ing_last) |=> (take && at_last));

  a_count_is_last :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (take && at_last) |-> $past(ing_last));

  // A new symbol reaches the paths only after the previous one is fed or padded
  a_no_overlap_feed :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (real_s3 && first_s3) |-> !feeding_q);

  // Overlap with a draining symbol only at the same size
  a_drain_same_size :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (real_s3 && first_s3 && owed_q != 14'd0) |-> (size_s3 == token_size_q));

  // Real tokens only while they are owed
  a_owed_real :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (real_s3 && !first_s3) |-> (feeding_q && owed_q != 14'd0));

  a_inject_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !(inject && real_s3));

endmodule

module esm_fft_store_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic in_valid,
    input logic in_first,
    input logic session_q,
    input logic bank_write_s3,
    input logic dmp_rd_en,
    input logic last_s4,
    input logic ok_q,
    input logic [15:0] exp_q,
    input logic [3:0] rd_sym_q,
    input logic [9:0] rd_slot_q
);

  // Single-buffered banks: no read while a symbol is written
  a_no_read_on_write :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !(bank_write_s3 && dmp_rd_en));

  // A symbol starts at the output only after the previous one ended
  a_first_outside_session :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (in_valid && in_first) |-> !session_q);

  // Status changes only at the end of a write, ok also drops at a start
  a_ok_rise :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      $rose(ok_q) |-> $past(last_s4));

  a_status_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      !$past(last_s4) |-> ($stable(exp_q) && $stable(rd_sym_q) && $stable(rd_slot_q)));

endmodule

bind esm_fft esm_fft_chk u_esm_fft_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_dp_clear(reg_dp_clear),
    .ing_valid(ing_valid),
    .ing_first(ing_first),
    .ing_last(ing_last),
    .even_valid(even_valid),
    .even_first(even_first),
    .even_size(even_size),
    .odd_valid(odd_valid),
    .odd_first(odd_first),
    .odd_size(odd_size)
);

bind esm_fft_front esm_fft_front_chk u_esm_fft_front_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .ing_valid(ing_valid),
    .ing_last(ing_last),
    .take(take),
    .at_last(at_last),
    .real_s3(real_s3),
    .first_s3(first_s3),
    .inject(inject),
    .feeding_q(feeding_q),
    .owed_q(owed_q),
    .size_s3(size_s3),
    .token_size_q(token_size_q)
);

bind esm_fft_store esm_fft_store_chk u_esm_fft_store_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .in_valid(in_valid),
    .in_first(in_first),
    .session_q(session_q),
    .bank_write_s3(bank_write_s3),
    .dmp_rd_en(dmp_rd_en),
    .last_s4(last_s4),
    .ok_q(ok_q),
    .exp_q(exp_q),
    .rd_sym_q(rd_sym_q),
    .rd_slot_q(rd_slot_q)
);
