// SINR stream scoreboard

class esm_sinr_board;
  esm_case cfg;
  virtual esm_sys_if sys;
  mailbox #(esm_beat) beats;

  // Expected beats in model order
  logic [SINR_TUSER_W-1:0] exp_tuser[$];
  logic [SINR_TKEEP_W-1:0] exp_tkeep[$];
  logic exp_tlast[$];
  logic [SINR_TDATA_W-1:0] exp_tdata[$];

  // Occasions: first beat, beat count, slot index, beats delivered, state
  typedef enum {
    PENDING,
    OPEN,
    DONE,
    CUT,
    GIVEN_UP
  } occasion_state_e;
  int occ_first[$];
  int occ_beats[$];
  int occ_slot[$];
  int occ_delivered[$];
  occasion_state_e occ_state[$];
  int current;

  // Rules of this run
  bit drops_allowed;
  bit flush_allowed;
  bit expect_drop;

  // Results
  int errors;
  int reports;
  longint beats_seen;
  longint beats_matched;
  longint null_beats;
  longint dropped_beats;
  int cut_occasions;
  longint last_cycle;

  function new(esm_case cfg, virtual esm_sys_if sys, mailbox#(esm_beat) beats);
    this.cfg   = cfg;
    this.sys   = sys;
    this.beats = beats;
  endfunction

  function void error(string text);
    errors++;
    if (reports < 4 * MAX_REPORTS) begin
      $display("sinr_board: ERROR cycle %0d: %s", sys.cycle, text);
      reports++;
    end
  endfunction

  static function int beat_key(logic [SINR_TUSER_W-1:0] tuser);
    return int'({tuser[STU_SLOT_LSB+:SLOT_W], tuser[STU_OCCASION_BIT], tuser[STU_PRB_LSB+:PRB_W]});
  endfunction

  static function int occasion_key(logic [SINR_TUSER_W-1:0] tuser);
    return int'({tuser[STU_SLOT_LSB+:SLOT_W], tuser[STU_OCCASION_BIT]});
  endfunction

  static function string describe(logic [SINR_TUSER_W-1:0] tuser);
    return $sformatf(
        "slot %0d occasion %0d PRB %0d",
        tuser[STU_SLOT_LSB+:SLOT_W],
        tuser[STU_OCCASION_BIT],
        tuser[STU_PRB_LSB+:PRB_W]
    );
  endfunction

  // Read expected_sinr.txt and group it into occasions
  function bit load(string path);
    esm_beat_file #(SINR_TUSER_W, SINR_TKEEP_W, SINR_TDATA_W) expected = new();
    if (!expected.read(path, "sinr_board")) return 0;
    exp_tuser = expected.tuser;
    exp_tkeep = expected.tkeep;
    exp_tlast = expected.tlast;
    exp_tdata = expected.tdata;

    // Occasions end with TLAST
    for (int i = 0; i < exp_tuser.size(); i++) begin
      if (i == 0 || exp_tlast[i-1]) begin
        int slot = cfg.slot_index(int'(exp_tuser[i][STU_SLOT_LSB+:SLOT_W]));
        if (slot < 0) begin
          $display("sinr_board: %s:%0d: slot %0d is not in the case", path, i + 1,
                   exp_tuser[i][STU_SLOT_LSB+:SLOT_W]);
          return 0;
        end
        occ_first.push_back(i);
        occ_beats.push_back(0);
        occ_slot.push_back(slot);
        occ_delivered.push_back(0);
        occ_state.push_back(PENDING);
      end
      if (occasion_key(exp_tuser[i]) != occasion_key(exp_tuser[occ_first[$]])) begin
        $display("sinr_board: %s:%0d: occasion changes without TLAST", path, i + 1);
        return 0;
      end
      occ_beats[$]++;
    end
    if (exp_tuser.size() > 0 && !exp_tlast[exp_tuser.size()-1]) begin
      $display("sinr_board: %s ends inside an occasion", path);
      return 0;
    end
    $display("sinr_board: %0d expected SINR beats in %0d occasions", exp_tuser.size(),
             occ_first.size());
    return 1;
  endfunction

  // Beats of the first expected occasion of slot index 0
  function int first_occasion_beats();
    return occ_first.size() > 0 ? occ_beats[0] : 0;
  endfunction

  function bit finished(int id);
    return occ_state[id] inside {DONE, CUT, GIVEN_UP};
  endfunction

  // Every occasion delivered, cut or given up
  function bit complete();
    foreach (occ_state[id]) if (!finished(id)) return 0;
    return 1;
  endfunction

  function int open_occasions();
    int count = 0;
    foreach (occ_state[id]) if (!finished(id)) count++;
    return count;
  endfunction

  function void advance();
    while (current < occ_first.size() && finished(current)) current++;
  endfunction

  function void cut(int id);
    if (finished(id)) return;
    dropped_beats += longint'(occ_beats[id]) - longint'(occ_delivered[id]);
    cut_occasions++;
    $display("sinr_board: %s cut after %0d of %0d beats", describe(exp_tuser[occ_first[id]]),
             occ_delivered[id], occ_beats[id]);
    occ_state[id] = CUT;
  endfunction

  // Compare one beat with expected beat e
  function void compare(esm_beat beat, int e);
    logic [SINR_TUSER_W-1:0] tuser = beat.tuser[SINR_TUSER_W-1:0];
    logic [SINR_TKEEP_W-1:0] tkeep = beat.tkeep[SINR_TKEEP_W-1:0];
    logic [SINR_TDATA_W-1:0] tdata = beat.tdata[SINR_TDATA_W-1:0];
    string text;
    if (tuser === exp_tuser[e] && tkeep === exp_tkeep[e] && beat.tlast === exp_tlast[e] &&
        tdata === exp_tdata[e]) begin
      beats_matched++;
      return;
    end
    text = $sformatf("SINR beat of %s differs:", describe(exp_tuser[e]));
    if (tuser !== exp_tuser[e]) begin
      text = {text, $sformatf(" TUSER %010h expected %010h", tuser, exp_tuser[e])};
    end
    if (tkeep !== exp_tkeep[e]) begin
      text = {text, $sformatf(" TKEEP %08h expected %08h", tkeep, exp_tkeep[e])};
    end
    if (beat.tlast !== exp_tlast[e]) begin
      text = {text, $sformatf(" TLAST %b expected %b", beat.tlast, exp_tlast[e])};
    end
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (tdata[16*l+:16] !== exp_tdata[e][16*l+:16]) begin
        text = {
          text,
          $sformatf(" layer %0d %04h expected %04h", l, tdata[16*l+:16], exp_tdata[e][16*l+:16])
        };
        break;
      end
    end
    error(text);
  endfunction

  // Count a beat against occasion id
  function void deliver(esm_beat beat, int id);
    compare(beat, occ_first[id] + occ_delivered[id]);
    occ_delivered[id]++;
    occ_state[id] = occ_delivered[id] == occ_beats[id] ? DONE : OPEN;
    advance();
  endfunction

  // Flush null beat: closes the open occasion
  function void null_beat(esm_beat beat);
    logic [SINR_TUSER_W-1:0] tuser = beat.tuser[SINR_TUSER_W-1:0];
    null_beats++;
    if (!flush_allowed) error($sformatf("flush null beat at %s", describe(tuser)));
    if (beat.tlast !== 1'b1) error("flush null beat without TLAST");
    if (beat.tdata[SINR_TDATA_W-1:0] !== '0) error("flush null beat with TDATA not zero");
    if (current >= occ_first.size() || occ_state[current] != OPEN) begin
      error($sformatf("flush null beat outside an occasion: %s", describe(tuser)));
      return;
    end
    if (occasion_key(tuser) != occasion_key(exp_tuser[occ_first[current]])) begin
      error($sformatf(
            "flush null beat of %s closes an occasion of %s",
            describe(
                tuser
            ),
            describe(
                exp_tuser[occ_first[current]]
            )
            ));
    end
    $display("sinr_board: flush null beat after %0d beats of %s", occ_delivered[current], describe(
             exp_tuser[occ_first[current]]));
    occ_state[current] = GIVEN_UP;
    advance();
  endfunction

  // Expected position of a beat: the next beat of the current occasion, or with drops
  // allowed the first beat of a later occasion
  function void data_beat(esm_beat beat);
    int key = beat_key(beat.tuser[SINR_TUSER_W-1:0]);
    advance();
    if (current < occ_first.size() && key == beat_key(
            exp_tuser[occ_first[current]+occ_delivered[current]]
        )) begin
      deliver(beat, current);
      return;
    end

    // A null beat with the key of the last beat sent closes an occasion cut by a drop
    if (drops_allowed && beat.tkeep[SINR_TKEEP_W-1:0] === '0 && current < occ_first.size() &&
        occ_state[current] == OPEN && occ_delivered[current] > 0 &&
        key == beat_key(exp_tuser[occ_first[current]+occ_delivered[current]-1])) begin
      if (beat.tlast !== 1'b1) error("drop null beat without TLAST");
      if (beat.tdata[SINR_TDATA_W-1:0] !== '0) error("drop null beat with TDATA not zero");
      null_beats++;
      cut(current);
      advance();
      return;
    end

    // Cut occasions before a later one that starts whole
    if (drops_allowed) begin
      for (int id = current; id < occ_first.size(); id++) begin
        if (!finished(
                id
            ) && occ_delivered[id] == 0 && key == beat_key(
                exp_tuser[occ_first[id]]
            )) begin
          for (int skipped = current; skipped < id; skipped++) cut(skipped);
          deliver(beat, id);
          return;
        end
      end
    end

    // Out of order: report the beats passed over as missing
    for (int id = current; id < occ_first.size(); id++) begin
      if (finished(id)) continue;
      for (int b = occ_delivered[id]; b < occ_beats[id]; b++) begin
        if (key == beat_key(exp_tuser[occ_first[id]+b])) begin
          error($sformatf(
                "SINR beat of %s came where %s was due",
                describe(
                    beat.tuser[SINR_TUSER_W-1:0]
                ),
                describe(
                    exp_tuser[occ_first[current]+occ_delivered[current]]
                )
                ));
          for (int skipped = current; skipped < id; skipped++) occ_state[skipped] = GIVEN_UP;
          occ_delivered[id] = b;
          deliver(beat, id);
          return;
        end
      end
    end
    error($sformatf(
          "unexpected SINR beat: %s, TKEEP %08h",
          describe(
              beat.tuser[SINR_TUSER_W-1:0]
          ),
          beat.tkeep[SINR_TKEEP_W-1:0]
          ));
  endfunction

  // Reset: the open occasion and the occasions of slots before keep_from_slot are given up
  function void reset_marker(esm_beat marker);
    int given = 0;
    foreach (occ_state[id]) begin
      if (finished(id)) continue;
      if (occ_state[id] == OPEN || occ_slot[id] < marker.keep_from_slot) begin
        occ_state[id] = GIVEN_UP;
        given++;
      end
    end
    advance();
    $display("sinr_board: reset in cycle %0d, %0d expected occasions given up", marker.cycle,
             given);
  endfunction

  task run();
    forever begin
      esm_beat beat;
      beats.get(beat);
      if (beat.marker) begin
        reset_marker(beat);
        continue;
      end
      beats_seen++;
      last_cycle = beat.cycle;
      if ($isunknown(
              {
                beat.tdata[SINR_TDATA_W-1:0],
                beat.tkeep[SINR_TKEEP_W-1:0],
                beat.tuser[SINR_TUSER_W-1:0],
                beat.tlast
              }
          )) begin
        error($sformatf("SINR beat with unknown bits, TUSER %010h", beat.tuser[SINR_TUSER_W-1:0]));
      end
      if (beat.tkeep[SINR_TKEEP_W-1:0] === '0 && beat.tuser[STU_FLUSH_BIT] === 1'b1)
        null_beat(beat);
      else data_beat(beat);
    end
  endtask

  // Final account, returns the error count
  function int finish();
    int missing = 0;
    foreach (occ_state[id]) begin
      if (finished(id)) continue;
      missing++;
      if (missing <= MAX_REPORTS) begin
        error($sformatf(
              "SINR occasion %s sent %0d of %0d beats",
              describe(
                  exp_tuser[occ_first[id]]
              ),
              occ_delivered[id],
              occ_beats[id]
              ));
      end
    end
    if (missing > 0) error($sformatf("%0d expected SINR occasions not sent whole", missing));

    if (expect_drop && cut_occasions == 0) error("the SINR hold-off cut no occasion");
    $display(
        "sinr_board: %0d beats, %0d matched, %0d null beats, %0d occasions cut, %0d beats dropped",
        beats_seen, beats_matched, null_beats, cut_occasions, dropped_beats);
    return errors;
  endfunction
endclass
