module test_moves;

  import dsc_tb_pkg::*;

  localparam int MOVER = 0;  // entry 0 and its ONU 0 move; entry 0 wins every collision
  localparam int FIXED = 40;

  int fl;
  int splits;
  int phase;
  int spacing;
  int overhead;
  int eqd;
  int wavelength;

  // RECORD HELPERS
  function automatic bit is_grant(tb_record_t record);
    return !rec_flags(record)[FLAG_QUIET] && !rec_flags(record)[FLAG_EMPTY];
  endfunction

  function automatic int span_start(tb_record_t record);
    if (!rec_flags(record)[FLAG_FIRST]) return int'(rec_start(record));
    return int'(rec_start(record)) - profile_overhead(tb_dsc_top.cfg, rec_profile(record));
  endfunction

  function automatic int slot_word(int j);
    return phase + j * spacing;
  endfunction

  // End of the ONU's last grant in the list sent for a frame, 0 without one
  function automatic int last_end(bit [31:0] frame, int onu);
    tb_record_t records[$];
    int last;
    last = 0;
    if (!tb_dsc_top.sent_records(frame, records))
      tb_dsc_top.tb_fail($sformatf("no list seen for frame %0d", frame));
    foreach (records[r])
      if (is_grant(records[r]) && rec_onu(records[r]) == onu &&
          int'(rec_start(records[r])) + int'(rec_size(records[r])) > last)
        last = int'(rec_start(records[r])) + int'(rec_size(records[r]));
    return last;
  endfunction

  function automatic bit list_repeated(bit [31:0] frame);
    tb_record_t records[$];
    void'(tb_dsc_top.sent_records(frame, records));
    return records.size() != 0 && rec_flags(records[0])[FLAG_REPEAT];
  endfunction

  // BLACKOUT ARITHMETIC
  function automatic int blackout(int tune_words, int eqd_before, int eqd_after, int distance);
    int words;
    words = tune_words + eqd_after - eqd_before - distance;
    return (words > 0) ? words : 0;
  endfunction

  // Entry 0 holds only its fixed words without reports, so its end in a frame
  // follows from the blackout alone.
  function automatic int predicted_end(int blackout_end);
    int last;
    last = blackout_end;
    for (int j = 0; j < splits; j++)
      if (slot_word(j) - overhead >= blackout_end && slot_word(j) + FIXED > last)
        last = slot_word(j) + FIXED;
    return last;
  endfunction

  // LIST CHECKS
  // Every grant of the ONU in frame f lies on its wavelength at or after the
  // blackout end, its tuning gap counted at the ONU is kept, and, when asked,
  // each slot of entry 0 is placed exactly when its overhead clears the blackout.
  task automatic check_move(bit [31:0] frame, int onu, int new_wavelength, int blackout_end,
                            int distance, int tune_words, int eqd_before, int eqd_after,
                            bit check_slots);
    tb_record_t records[$];
    tb_record_t found;
    int first_span;
    if (!tb_dsc_top.sent_records(frame, records)) begin
      tb_dsc_top.tb_fail($sformatf("no list seen for frame %0d", frame));
      return;
    end
    first_span = -1;
    foreach (records[r]) begin
      if (!is_grant(records[r]) || rec_onu(records[r]) != onu) continue;
      if (rec_wavelength(records[r]) != new_wavelength)
        tb_dsc_top.tb_fail($sformatf("frame %0d: ONU %0d granted on wavelength %0d, it moved to %0d: %s",
                                     frame, onu, rec_wavelength(records[r]), new_wavelength,
                                     record_text(records[r])));
      if (span_start(records[r]) < blackout_end)
        tb_dsc_top.tb_fail($sformatf("frame %0d: span at %0d inside the blackout to %0d: %s",
                                     frame, span_start(records[r]), blackout_end,
                                     record_text(records[r])));
      if (first_span < 0 || span_start(records[r]) < first_span) first_span = span_start(records[r]);
    end
    if (first_span >= 0 && distance + first_span - (eqd_after - eqd_before) < tune_words)
      tb_dsc_top.tb_fail($sformatf("frame %0d: ONU %0d tunes %0d words at the ONU, it needs %0d",
                                   frame, onu, distance + first_span - (eqd_after - eqd_before),
                                   tune_words));
    if (!check_slots) return;
    for (int j = 0; j < splits; j++) begin
      bit placed, wanted;
      placed = tb_dsc_top.find_pinned(frame, MOVER, j, found);
      wanted = (slot_word(j) - overhead >= blackout_end);
      if (placed != wanted)
        tb_dsc_top.tb_fail($sformatf("frame %0d: slot %0d at %0d (overhead from %0d) %s with the blackout to %0d",
                                     frame, j, slot_word(j), slot_word(j) - overhead,
                                     placed ? "placed" : "not placed", blackout_end));
    end
  endtask

  task automatic expect_slots_placed(bit [31:0] frame);
    check_move(frame, MOVER, wavelength, 0, int'(fl), 0, eqd, eqd, 1);
  endtask

  // STEPS
  // Entry 0 gets its own slots, the last one ending 340 words before the
  // frame end (or a single slot mid-frame on builds with one split).
  task automatic set_up(int entries, int other_splits = 4);
    entries = (entries < tb_dsc_top.FH_ALLOCS) ? entries : tb_dsc_top.FH_ALLOCS;
    splits = (tb_dsc_top.MAX_SPLITS < 4) ? tb_dsc_top.MAX_SPLITS : 4;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, other_splits, $urandom());
    tb_dsc_top.cfg.fh_splits[MOVER] = 5'(splits);
    fl = int'(tb_dsc_top.cfg.timing.fl);
    phase = (splits > 1) ? 1000 : 20000;
    spacing = (splits > 1) ? 12500 : 0;
    tb_dsc_top.cfg.fh_phase[MOVER] = 16'(phase);
    tb_dsc_top.cfg.fh_spacing[MOVER] = 16'(spacing);
    tb_dsc_top.cfg.fh_profile[MOVER] = 2'd0;
    overhead = profile_overhead(tb_dsc_top.cfg, 0);
    for (int i = 0; i < entries; i++) tb_dsc_top.cfg.fh_fixed[i] = 16'(FIXED);
    for (int o = 0; o < tb_dsc_top.ONUS; o++)
      tb_dsc_top.cfg.onu_wavelength[o] = 2'(o % tb_dsc_top.WAVELENGTHS);
    eqd = 1000;
    wavelength = 0;
    tb_dsc_top.cfg.onu_eqd[MOVER] = 16'(eqd);
    tb_dsc_top.commit_at_start();
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 2, 0);
  endtask

  // A move of ONU 0 committed for frame `first`
  task automatic commit_move(bit [31:0] first, int new_wavelength, int tune_words, int new_eqd,
                             bit expect_refused = 0);
    tb_dsc_top.cfg.onu_wavelength[MOVER] = 2'(new_wavelength);
    tb_dsc_top.cfg.onu_tune[MOVER] = 16'(tune_words);
    tb_dsc_top.cfg.onu_eqd[MOVER] = 16'(new_eqd);
    tb_dsc_top.write_config();
    tb_dsc_top.commit(first, expect_refused);
  endtask

  function automatic int other_wavelength(int step);
    return (wavelength + step) % tb_dsc_top.WAVELENGTHS;
  endfunction

  // Reports that fill the last slot of entry 0 in frame f to the frame end
  task automatic fill_to_frame_end(bit [31:0] frame);
    int last, bytes;
    last = slot_word(splits - 1);
    bytes = 4 * (fl - last - FIXED) + 400;
    while (bytes > 0) begin
      tb_dsc_top.report_at(MOVER, frame, last - 10, (bytes > 60000) ? 60000 : bytes);
      bytes -= 60000;
    end
  endtask

  task automatic expect_reason(int reason_bit, string reason);
    bit [31:0] status;
    tb_dsc_top.read(REG_COMMIT_STATUS, status);
    if (!status[reason_bit])
      tb_dsc_top.tb_fail($sformatf("refused commit without the %s reason: status 0x%08h", reason,
                                   status));
  endtask

  // A full bank for frame f, drained at no more than one report per cycle
  task automatic fill_bank(bit [31:0] frame, int entries);
    for (int r = 0; r < tb_dsc_top.REPORT_DEPTH; r++)
      tb_dsc_top.report_at(r % entries, frame, $urandom_range(fl - 1), $urandom_range(64, 1), 0);
  endtask

  // CASES
  // The last burst before the move ends exactly at FL, so D is 0
  task automatic old_burst_at_frame_end();
    bit [31:0] frame;
    int distance, blackout_end;
    frame = tb_dsc_top.current_frame + 3;
    fill_to_frame_end(frame - 1);
    commit_move(frame, other_wavelength(2), 3000, eqd);
    repeat (2) tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    distance = fl - last_end(frame - 1, MOVER);
    if (distance != 0)
      tb_dsc_top.tb_fail($sformatf("the last burst of frame %0d ends %0d words before FL", frame - 1,
                                   distance));
    blackout_end = blackout(3000, eqd, eqd, distance);
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    check_move(frame, MOVER, other_wavelength(2), blackout_end, distance, 3000, eqd, eqd, 0);
    wavelength = other_wavelength(2);
  endtask

  // TUNE_WORDS equal to FL after a burst ending at FL blacks out the whole
  // frame; the next frame has no move and gets every slot
  task automatic tune_full_frame();
    bit [31:0] frame;
    int distance;
    frame = tb_dsc_top.current_frame + 3;
    fill_to_frame_end(frame - 1);
    commit_move(frame, other_wavelength(1), fl, eqd);
    repeat (3) tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    distance = fl - last_end(frame - 1, MOVER);
    check_move(frame, MOVER, other_wavelength(1), blackout(fl, eqd, eqd, distance), distance, fl,
               eqd, eqd, 0);
    if (last_end(frame, MOVER) != 0)
      tb_dsc_top.tb_fail($sformatf("ONU 0 granted in frame %0d, blacked out to FL", frame));
    wavelength = other_wavelength(1);
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    expect_slots_placed(frame + 1);
  endtask

  // The blackout ends inside a slot's overhead, then exactly at one
  task automatic slot_across_blackout();
    bit [31:0] frame;
    int distance, blackout_end, k, next_distance, next_blackout;
    k = (splits > 1) ? 1 : 0;
    frame = tb_dsc_top.current_frame + 2;
    distance = fl - predicted_end(0);
    blackout_end = slot_word(k) - overhead + 1;
    commit_move(frame, other_wavelength(1), blackout_end + distance, eqd);
    tb_dsc_top.next_frame();

    // The move back one frame later puts the blackout end on a slot's overhead
    next_distance = fl - predicted_end(blackout_end);
    next_blackout = slot_word((splits > 1) ? 2 : 0) - overhead;
    commit_move(frame + 1, wavelength, next_blackout + next_distance, eqd);
    tb_dsc_top.settle();
    if (fl - last_end(frame - 1, MOVER) != distance)
      tb_dsc_top.tb_fail($sformatf("frame %0d: end distance %0d, the test expected %0d", frame - 1,
                                   fl - last_end(frame - 1, MOVER), distance));
    tb_dsc_top.next_frame();
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    check_move(frame, MOVER, other_wavelength(1), blackout_end, distance,
               blackout_end + distance, eqd, eqd, 1);
    check_move(frame + 1, MOVER, wavelength, next_blackout, next_distance,
               next_blackout + next_distance, eqd, eqd, 1);
  endtask

  // A repeated list counts as busy to FL, so the blackout is TUNE_WORDS
  task automatic after_repeat();
    bit [31:0] frame;
    bit missed;
    frame = tb_dsc_top.current_frame;
    commit_move(frame + 3, other_wavelength(3), 5000, eqd);
    fill_bank(frame + 2, tb_dsc_top.FH_ALLOCS);
    tb_dsc_top.wait_reports_sent();
    tb_dsc_top.next_frame();
    tb_dsc_top.open_strobe(missed);
    if (!missed)
      tb_dsc_top.tb_fail("the build of a full bank ended within MIN_STROBE_SPACING, so the repeat this case needs did not happen");
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    if (missed && !list_repeated(frame + 2))
      tb_dsc_top.tb_fail($sformatf("the list of frame %0d is not a repeat", frame + 2));
    check_move(frame + 3, MOVER, other_wavelength(3), blackout(5000, eqd, eqd, 0), 0, 5000, eqd,
               eqd, 1);
    wavelength = other_wavelength(3);
  endtask

  // After a resync the empty record ends nothing, so D is FL and there is no
  // blackout, although the last list before it ran to FL
  task automatic after_resync();
    bit [31:0] frame, resync_frame;
    frame = tb_dsc_top.current_frame;
    resync_frame = frame + 5;
    fill_to_frame_end(frame + 2);
    commit_move(resync_frame + 1, other_wavelength(1), fl - 100, eqd);
    tb_dsc_top.next_frame();
    tb_dsc_top.next_frame();
    tb_dsc_top.strobe_frame(resync_frame);
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    if (last_end(frame + 2, MOVER) != fl)
      tb_dsc_top.tb_fail($sformatf("the last burst of frame %0d does not end at FL", frame + 2));
    wavelength = other_wavelength(1);
    check_move(resync_frame + 1, MOVER, wavelength, 0, fl, fl - 100, eqd, eqd, 1);
  endtask

  // A move back while the first move's blackout still runs and the ONU had no
  // grant after it: the blackout end counts as its last busy word
  task automatic move_back();
    bit [31:0] frame;
    int distance, blackout_end, next_distance, next_blackout, next_tune;
    frame = tb_dsc_top.current_frame + 2;
    distance = fl - predicted_end(0);
    blackout_end = slot_word(splits - 1) - overhead + 1;
    commit_move(frame, other_wavelength(1), blackout_end + distance, eqd);
    tb_dsc_top.next_frame();
    next_distance = fl - blackout_end;
    next_blackout = slot_word((splits > 1) ? 1 : 0) - overhead + 1;
    next_tune = next_blackout + next_distance;
    if (next_tune > fl) next_tune = fl;
    next_blackout = blackout(next_tune, eqd, eqd, next_distance);
    commit_move(frame + 1, wavelength, next_tune, eqd);
    tb_dsc_top.next_frame();
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    check_move(frame, MOVER, other_wavelength(1), blackout_end, distance,
               blackout_end + distance, eqd, eqd, 1);
    if (last_end(frame, MOVER) != 0)
      tb_dsc_top.tb_fail($sformatf("frame %0d: ONU 0 has a grant after its blackout", frame));
    check_move(frame + 1, MOVER, wavelength, next_blackout, next_distance, next_tune, eqd, eqd, 1);
  endtask

  // A rise of the delay by 300 words at the move lengthens the blackout by
  // as much; a fall on the way back shortens it
  task automatic delay_rise();
    bit [31:0] frame;
    int distance, blackout_end, k, tune_words;
    k = (splits > 1) ? 1 : 0;
    frame = tb_dsc_top.current_frame + 2;
    distance = fl - predicted_end(0);
    blackout_end = slot_word(k) - overhead + 1;
    tune_words = blackout_end - 300 + distance;
    commit_move(frame, other_wavelength(1), tune_words, eqd + 300);
    tb_dsc_top.next_frame();
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    check_move(frame, MOVER, other_wavelength(1), blackout_end, distance, tune_words, eqd,
               eqd + 300, 1);

    frame = tb_dsc_top.current_frame + 2;
    distance = fl - predicted_end(0);
    commit_move(frame, wavelength, tune_words, eqd);
    tb_dsc_top.next_frame();
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    check_move(frame, MOVER, wavelength, blackout(tune_words, eqd + 300, eqd, distance), distance,
               tune_words, eqd + 300, eqd, 1);
  endtask

  // FL grows by 1,120 words in the commit of the move. D is taken with the
  // old FL, and TUNE_WORDS is checked against the smaller one.
  task automatic frame_length_change();
    bit [31:0] frame;
    int distance, blackout_end, k, tune_words, old_fl;
    k = (splits > 1) ? 1 : 0;
    frame = tb_dsc_top.current_frame + 2;
    old_fl = fl;
    distance = old_fl - predicted_end(0);
    blackout_end = slot_word(k) - overhead + 1;
    tune_words = blackout_end + distance;
    tb_dsc_top.change_ratio(tb_dsc_top.cfg.timing.num, tb_dsc_top.cfg.timing.den, frame);
    tb_dsc_top.cfg.timing.fl = 16'(old_fl + 1120);
    commit_move(frame, other_wavelength(1), old_fl + 1, eqd, 1);
    expect_reason(COMMIT_REASON_TUNING, "TUNING");
    commit_move(frame, other_wavelength(1), tune_words, eqd);
    tb_dsc_top.next_frame();
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    fl = old_fl + 1120;
    check_move(frame, MOVER, other_wavelength(1), blackout_end, distance, tune_words, eqd, eqd, 1);
    wavelength = other_wavelength(1);
  endtask

  // Inactive for a frame, then active on another wavelength: a move by the
  // field with nothing sent in the frame before. Then a move while inactive,
  // and reactivation on the same wavelength, which is no move.
  task automatic reactivate();
    bit [31:0] frame;
    frame = tb_dsc_top.current_frame + 2;
    tb_dsc_top.cfg.onu_active[MOVER] = 0;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(frame);
    tb_dsc_top.next_frame();
    tb_dsc_top.cfg.onu_active[MOVER] = 1;
    commit_move(frame + 1, other_wavelength(2), fl, eqd);
    repeat (3) tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    if (last_end(frame, MOVER) != 0) tb_dsc_top.tb_fail($sformatf("inactive ONU 0 granted in frame %0d", frame));
    wavelength = other_wavelength(2);
    check_move(frame + 1, MOVER, wavelength, 0, fl, fl, eqd, eqd, 1);

    frame = tb_dsc_top.current_frame + 2;
    tb_dsc_top.cfg.onu_active[MOVER] = 0;
    commit_move(frame, other_wavelength(1), fl, eqd);
    tb_dsc_top.next_frame();
    tb_dsc_top.cfg.onu_active[MOVER] = 1;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(frame + 1);
    repeat (3) tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    wavelength = other_wavelength(1);
    if (last_end(frame, MOVER) != 0) tb_dsc_top.tb_fail($sformatf("inactive ONU 0 granted in frame %0d", frame));
    expect_slots_placed(frame + 1);
  endtask

  // A move and a deactivation in one commit: nothing to place and nothing
  // dropped for the blackout; reactivated on the new wavelength, no blackout
  task automatic move_and_deactivate();
    bit [31:0] frame, drops_before, drops_after;
    frame = tb_dsc_top.current_frame + 2;
    tb_dsc_top.read_counter(CNT_BLACKOUT_DROP, drops_before);
    tb_dsc_top.cfg.onu_active[MOVER] = 0;
    commit_move(frame, other_wavelength(2), fl, eqd);
    tb_dsc_top.next_frame();
    tb_dsc_top.cfg.onu_active[MOVER] = 1;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(frame + 1);
    repeat (3) tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    tb_dsc_top.read_counter(CNT_BLACKOUT_DROP, drops_after);
    if (drops_after != drops_before)
      tb_dsc_top.tb_fail($sformatf("BLACKOUT_DROP went from %0d to %0d for an inactive ONU",
                                   drops_before, drops_after));
    if (last_end(frame, MOVER) != 0) tb_dsc_top.tb_fail($sformatf("inactive ONU 0 granted in frame %0d", frame));
    wavelength = other_wavelength(2);
    expect_slots_placed(frame + 1);
  endtask

  // Entry 0 moves onto the wavelength of entry 1, whose slots start 100 words
  // earlier with 200 fixed words. The blacked-out first slot cuts nothing;
  // every later one cuts entry 1's grant at its overhead.
  task automatic collision_on_new_wavelength();
    bit [31:0] frame;
    int distance, blackout_end, target;
    tb_record_t found, winner;
    target = tb_dsc_top.cfg.onu_wavelength[1];
    frame = tb_dsc_top.current_frame + 2;
    tb_dsc_top.cfg.fh_phase[1] = 16'(phase - 100);
    tb_dsc_top.cfg.fh_spacing[1] = 16'(spacing);
    tb_dsc_top.cfg.fh_profile[1] = 2'd0;
    tb_dsc_top.cfg.fh_fixed[1] = 16'd200;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(frame);
    tb_dsc_top.run_frames(3, 0);
    tb_dsc_top.settle();
    for (int j = 0; j < splits; j++)
      if (!tb_dsc_top.find_pinned(tb_dsc_top.current_frame, 1, j, found) ||
          rec_size(found) != 200 || rec_flags(found)[FLAG_COLLISION])
        tb_dsc_top.tb_fail($sformatf("entry 1 slot %0d collides with another wavelength", j));

    frame = tb_dsc_top.current_frame + 2;
    distance = fl - predicted_end(0);
    blackout_end = 5000;
    commit_move(frame, target, blackout_end + distance, eqd);
    repeat (2) tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    check_move(frame, MOVER, target, blackout_end, distance, blackout_end + distance, eqd, eqd, 1);
    for (int j = 0; j < splits; j++) begin
      bit blacked_out;
      blacked_out = slot_word(j) - overhead < blackout_end;
      if (!tb_dsc_top.find_pinned(frame, 1, j, found)) begin
        tb_dsc_top.tb_fail($sformatf("frame %0d: entry 1 slot %0d missing", frame, j));
        continue;
      end
      if (blacked_out && (rec_size(found) != 200 || rec_flags(found)[FLAG_COLLISION]))
        tb_dsc_top.tb_fail($sformatf("frame %0d: a blacked-out grant cut entry 1: %s", frame,
                                     record_text(found)));
      if (!blacked_out && (rec_size(found) != 100 - overhead || !rec_flags(found)[FLAG_COLLISION]))
        tb_dsc_top.tb_fail($sformatf("frame %0d: entry 1 not cut at entry 0's overhead: %s", frame,
                                     record_text(found)));
      if (!blacked_out && (!tb_dsc_top.find_pinned(frame, MOVER, j, winner) ||
                           !rec_flags(winner)[FLAG_COLLISION]))
        tb_dsc_top.tb_fail($sformatf("frame %0d: entry 0 slot %0d not placed with COLLISION", frame, j));
    end
    wavelength = target;
  endtask

  // Bytes predicted before the blackout end wait for a grant within one
  // spacing plus one overhead of the blackout end, not of their arrival
  task automatic wait_from_blackout();
    bit [31:0] frame;
    int distance, blackout_end, limit, words[5], total;
    tb_record_t records[$];
    spacing = 2000;
    splits = tb_dsc_top.MAX_SPLITS;
    tb_dsc_top.cfg.fh_spacing[MOVER] = 16'(spacing);
    tb_dsc_top.cfg.fh_splits[MOVER] = 5'(splits);
    tb_dsc_top.cfg.fh_fixed[MOVER] = 16'd0;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(tb_dsc_top.current_frame + 2);
    tb_dsc_top.next_frame();

    // One grant at the last slot of the frame before the move sets D
    frame = tb_dsc_top.current_frame + 3;
    tb_dsc_top.report_at(MOVER, frame - 1, slot_word(splits - 1) - 10, 400);
    distance = fl - (slot_word(splits - 1) + 100);
    blackout_end = 4500;
    commit_move(frame, other_wavelength(1), blackout_end + distance, eqd, 0);
    words = '{100, 2500, 4400, 4600, 9000};
    foreach (words[c]) tb_dsc_top.report_at(MOVER, frame, words[c], 300);
    repeat (3) tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    if (fl - last_end(frame - 1, MOVER) != distance)
      tb_dsc_top.tb_fail($sformatf("frame %0d: end distance %0d, the test expected %0d", frame - 1,
                                   fl - last_end(frame - 1, MOVER), distance));
    wavelength = other_wavelength(1);
    check_move(frame, MOVER, wavelength, blackout_end, distance, blackout_end + distance, eqd, eqd,
               0);

    // Each report's bytes against the grants of entry 0 from its bound on
    limit = spacing + overhead;
    void'(tb_dsc_top.sent_records(frame, records));
    total = 0;
    foreach (words[c]) begin
      int bound_word, granted;
      bound_word = (words[c] > blackout_end) ? words[c] : blackout_end;
      total += 300;
      granted = 0;
      foreach (records[r])
        if (rec_flags(records[r])[FLAG_PINNED] && rec_entry(records[r]) == MOVER &&
            int'(rec_start(records[r])) >= words[0] && int'(rec_start(records[r])) <= bound_word + limit)
          granted += 4 * int'(rec_size(records[r]));
      if (granted < total)
        tb_dsc_top.tb_fail($sformatf("frame %0d: %0d bytes up to word %0d granted by word %0d, %0d reported",
                                     frame, granted, words[c], bound_word + limit, total));
    end
    tb_dsc_top.run_frames(2, 0);
    tb_dsc_top.settle();
    if (tb_dsc_top.receiver.onus.queued(MOVER) != 0)
      tb_dsc_top.tb_fail($sformatf("entry 0 still holds %0d bytes",
                                   tb_dsc_top.receiver.onus.queued(MOVER)));
  endtask

  // The list before a resync streams under slow backpressure while the build
  // of the move starts, so the build waits for the choice of the resync's
  // empty record before it places the pinned items.
  task automatic slow_list();
    bit [31:0] frame, resync_frame;
    frame = tb_dsc_top.current_frame + 2;
    fill_to_frame_end(frame);
    resync_frame = frame + 2;
    commit_move(resync_frame + 1, other_wavelength(1), 20000, eqd);
    tb_dsc_top.next_frame();
    tb_dsc_top.next_frame();
    tb_dsc_top.framer.ready_percent = 1;
    while (!tb_dsc_top.rec_tvalid) @(posedge tb_dsc_top.clk);
    tb_dsc_top.strobe_frame(resync_frame, -1, MIN_STROBE_SPACING);
    if (!tb_dsc_top.framer.list_open)
      tb_dsc_top.tb_fail("the list before the resync ended before its strobe, so the case did not happen");
    tb_dsc_top.settle();
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    if (last_end(frame, MOVER) != fl)
      tb_dsc_top.tb_fail($sformatf("the last burst of frame %0d does not end at FL", frame));
    wavelength = other_wavelength(1);
    check_move(resync_frame + 1, MOVER, wavelength, 0, fl, 20000, eqd, eqd, 1);
  endtask

  initial if (tb_dsc_top.selected("moves")) begin
    case (tb_dsc_top.variant)
      0: begin
        set_up(8);
        old_burst_at_frame_end();
      end
      1: begin
        set_up(8);
        tune_full_frame();
      end
      2: begin
        set_up(8);
        slot_across_blackout();
      end
      3: begin
        tb_dsc_top.deadline_mode = 1;
        tb_dsc_top.fixed_deadline = 16'd0;
        set_up(tb_dsc_top.FH_ALLOCS, tb_dsc_top.MAX_SPLITS);
        after_repeat();
      end
      4: begin
        set_up(8);
        after_resync();
      end
      5: begin
        set_up(8);
        move_back();
      end
      6: begin
        set_up(8);
        delay_rise();
      end
      7: begin
        set_up(8);
        frame_length_change();
      end
      8: begin
        set_up(8);
        reactivate();
      end
      9: begin
        set_up(8);
        move_and_deactivate();
      end
      10: begin
        set_up(8);
        collision_on_new_wavelength();
      end
      11: begin
        set_up(8);
        wait_from_blackout();
      end
      default: begin
        set_up(32);
        slow_list();
      end
    endcase
    tb_dsc_top.run_frames(3, 0);
    tb_dsc_top.finish_test();
  end

endmodule
