module test_held_orphan;

  import dsc_tb_pkg::*;

  localparam int FIXED = 4;           // entry 0 has a pinned record in every list
  localparam int NEW_BYTES = 4;       // each report of the build of n after the resync back
  localparam int OLD_BYTES = 1;       // each report of the first build of n, which misses
  localparam int NEXT_BYTES = 1;      // each report of n + 1 where n gets no list
  localparam int HELD_BYTES = 500;    // each of four reports of a held list of n
  localparam int HELD_REPORTS = 4;
  localparam int QUIET_START = 36000;
  localparam int QUIET_LENGTH = 8;
  localparam int QUIET_ALLOC_ID = 2000;
  localparam int LATE_DEADLINE = BUILD_BOUND;  // a build started before its strobe is in time
  localparam int SHORT_DEADLINE = 64;
  localparam int RELEASE_DELAY = 8;
  localparam int MARGIN = 64;

  bit [31:0] first;
  bit [31:0] n;          // the frame number built twice
  int        reports;    // a full bank, less a few
  int        bank_bytes; // in a full bank of NEW_BYTES reports
  int        slot_word;

  // LISTS SENT AND HOLDS SEEN AT THE PORTS
  bit watching = 0;

  always @(posedge tb_dsc_top.clk) if (watching) tb_dsc_top.sent.sample();
  always @(posedge tb_dsc_top.clk) if (watching) tb_dsc_top.holds.sample();

  // SET-UP
  // One fronthaul entry with one slot in the last quarter of the frame,
  // FIXED words and no regrant limit, and a quiet window after the slot, so
  // that a repeat has two records. Every best-effort Alloc-ID is backlogged,
  // which makes the lists long and a build with a full bank outlast the
  // strobe spacing. Outcomes are sent by the test alone.
  task automatic set_up();
    first = 100;
    n = first + 4;
    reports = tb_dsc_top.REPORT_DEPTH - 4;
    bank_bytes = reports * NEW_BYTES;
    tb_dsc_top.receiver.send_outcomes = 0;
    tb_dsc_top.receiver.send_status = 0;
    tb_dsc_top.reset_deadline_zero();
    tb_dsc_top.default_config(1, 1, first);
    slot_word = 3 * int'(tb_dsc_top.cfg.timing.fl) / 4;
    tb_dsc_top.cfg.fh_phase[0] = 16'(slot_word);
    tb_dsc_top.cfg.fh_fixed[0] = 16'(FIXED);
    tb_dsc_top.cfg.fh_regrant[0] = 24'hFFFFFF;
    tb_dsc_top.cfg.quiet_enable[0] = 1;
    tb_dsc_top.cfg.quiet_start[0] = 16'(QUIET_START);
    tb_dsc_top.cfg.quiet_length[0] = 16'(QUIET_LENGTH);
    tb_dsc_top.cfg.quiet_alloc_id[0] = 14'(QUIET_ALLOC_ID);
    tb_dsc_top.write_config(1);
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.ALLOCS; a++) begin
      tb_dsc_top.write_alloc(a, 14'(3000 + a), 8'(a % tb_dsc_top.ONUS), 2'(a % 4), 2'd0, 1,
                             16'd16, 16'd64, 8'd1);
      tb_dsc_top.receiver.onus.arrive_best_effort(a, 1000000);
    end
    tb_dsc_top.start_from(first);
    watching = 1;
  endtask

  // Strobes from `first` to `last`, with the backlog reported after the
  // second, and where `held_bytes` is not 0, HELD_REPORTS reports of
  // `held_bytes` for frame `last` + 1 before strobe `last`
  task automatic warm_up(input bit [31:0] last, input int held_bytes = 0);
    tb_dsc_top.next_frame();
    tb_dsc_top.next_frame();
    tb_dsc_top.backlog_status();
    while (frame_diff(last, tb_dsc_top.current_frame) > 0) begin
      if (held_bytes != 0 && tb_dsc_top.current_frame + 1 == last)
        repeat (HELD_REPORTS)
          tb_dsc_top.report_at(0, last + 1, $urandom_range(slot_word - 16), held_bytes);
      tb_dsc_top.next_frame();
    end
    tb_dsc_top.settle();
  endtask

  // `count` reports of `bytes` for frame f, each early enough in the frame
  // to fall in slot 0
  task automatic fill_bank(input bit [31:0] frame, input int count, input int bytes);
    repeat (count) tb_dsc_top.report_at(0, frame, $urandom_range(slot_word - 16), bytes);
  endtask

  // HELD FRAMER
  // The framer takes `beats` beats and then holds the rest
  task automatic take_beats(input int beats);
    @(negedge tb_dsc_top.clk);
    tb_dsc_top.framer.ready_from = 0;
    tb_dsc_top.framer.ready_beats = beats;
    tb_dsc_top.framer.ready_mode = dsc_tb_pkg::READY_COUNT;
  endtask

  task automatic release_after_strobe(input int delay);
    while (tb_dsc_top.now() < tb_dsc_top.last_strobe_cycle + delay) @(posedge tb_dsc_top.clk);
    tb_dsc_top.release_framer();
  endtask

  // STROBES
  task automatic wait_strobe_counted();
    while (tb_dsc_top.holds.strobes != tb_dsc_top.framer.strobes) @(posedge tb_dsc_top.clk);
  endtask

  // A strobe BUILD_BOUND after the advance hold before it has ended, so that
  // the build started in that hold has surely ended before it
  task automatic strobe_after_build(input bit [31:0] number, input int deadline);
    longint target;
    wait_strobe_counted();
    while (tb_dsc_top.holds.advance_release < 0) @(posedge tb_dsc_top.clk);
    target = tb_dsc_top.holds.advance_release + BUILD_BOUND + MARGIN;
    tb_dsc_top.strobe_while_held(number, deadline, int'(target - tb_dsc_top.last_strobe_cycle), 0);
  endtask

  // Strobe n at MIN_STROBE_SPACING, while the build of n started after
  // strobe n - 1 is still running. The scoreboard cannot tell that from the
  // bounds, so the test tells it and checks the holds. The status stream is
  // released only once the build started after a strobe has ended, so an
  // interval with the advance hold ended and no status cycle shows that
  // build still running at the next strobe.
  task automatic late_strobe(input bit [31:0] number, input int deadline);
    while (tb_dsc_top.scoreboard.strobes_seen != tb_dsc_top.framer.strobes)
      @(posedge tb_dsc_top.clk);
    tb_dsc_top.scoreboard.expect_late_build(number);
    tb_dsc_top.strobe_while_held(number, deadline, MIN_STROBE_SPACING, 0);
    wait_strobe_counted();
    $display("strobe %0d: advance hold ended %0d cycles after strobe %0d, status stream ready in %0d cycles before strobe %0d",
             number,
             tb_dsc_top.holds.previous_advance_release -
                 (tb_dsc_top.last_strobe_cycle - MIN_STROBE_SPACING),
             number - 1, tb_dsc_top.holds.previous_status_ready, number);
    if (tb_dsc_top.holds.previous_advance_release < 0)
      tb_dsc_top.tb_fail($sformatf("the advance hold after strobe %0d lasted to strobe %0d",
                                   number - 1, number));
    if (tb_dsc_top.holds.previous_status_ready != 0)
      tb_dsc_top.tb_fail($sformatf("the status stream was ready in %0d cycles before strobe %0d, so the build of %0d ended before its strobe and the test needs a longer build",
                                   tb_dsc_top.holds.previous_status_ready, number, number));
  endtask

  // The build of n + 1 starts once the build of n has ended, so the advance
  // hold after strobe n ends after that
  task automatic wait_build_ended(input bit [31:0] number);
    wait_strobe_counted();
    while (tb_dsc_top.holds.advance_release < 0) @(posedge tb_dsc_top.clk);
    $display("the build of %0d ended within %0d cycles of its strobe", number,
             tb_dsc_top.holds.advance_release - tb_dsc_top.last_strobe_cycle);
  endtask

  // CHECKS
  function automatic void expect_count(int base, int count, string when);
    if (tb_dsc_top.sent.lists.size() != base + count)
      tb_dsc_top.tb_fail($sformatf("%s: %0d lists, the test expected %0d", when,
                                   tb_dsc_top.sent.lists.size() - base, count));
  endfunction

  // Entry 0's record of list k has `words` words and carries frame f, with
  // REPEAT and MISS exactly when `repeated`. A repeat holds that record and
  // the quiet window's.
  function automatic void expect_entry(int k, bit [31:0] frame, int words, bit repeated);
    tb_record_t record;
    if (!tb_dsc_top.expect_sent_record(k, frame, 0, record)) return;
    if (int'(rec_size(record)) != words || rec_start(record) != slot_word ||
        rec_flags(record)[FLAG_REPEAT] != repeated || rec_flags(record)[FLAG_MISS] != repeated)
      tb_dsc_top.tb_fail($sformatf("list %0d of frame %0d: entry 0 has %0d words at %0d%s, the test expected %0d words at %0d%s",
                                   k, frame, rec_size(record), rec_start(record),
                                   rec_flags(record)[FLAG_REPEAT] ? " repeated" : "", words,
                                   slot_word, repeated ? " repeated" : ""));
    if (repeated && tb_dsc_top.sent.lists[k].records.size() != 2)
      tb_dsc_top.tb_fail($sformatf("list %0d of frame %0d: a repeat of %0d records, the test expected entry 0 and the quiet window",
                                   k, frame, tb_dsc_top.sent.lists[k].records.size()));
  endfunction

  task automatic expect_misses(input int misses, input int resyncs);
    tb_dsc_top.expect_counter(CNT_DEADLINE_MISS, 32'(misses));
    tb_dsc_top.expect_counter(CNT_RESYNC, 32'(resyncs));
  endtask

  // The outcome of slot 0 of the repeat of f, received with FIXED words
  // used. The repeated record carried no reported bytes, so the outcome
  // credits nothing and the exposure moves to the backlog.
  task automatic outcome_of_repeat(input bit [31:0] frame);
    tb_dsc_top.receiver.send_outcome(16'd0, frame, 1, 16'(FIXED), 16'(FIXED));
    while (!tb_dsc_top.receiver.stream.idle()) @(posedge tb_dsc_top.clk);
    tb_dsc_top.settle();
  endtask

  // The backlog moved by that outcome is regranted once, by the build that
  // starts after the next strobe
  task automatic regrant_after_outcome();
    int base;
    outcome_of_repeat(n);
    base = tb_dsc_top.sent.lists.size();
    repeat (3) begin
      tb_dsc_top.next_frame();
      tb_dsc_top.settle();
    end
    expect_count(base, 3, "after the outcome");
    expect_entry(base, n + 2, FIXED, 0);
    expect_entry(base + 1, n + 3, FIXED + (bank_bytes + 3) / 4, 0);
    expect_entry(base + 2, n + 4, FIXED, 0);
  endtask

  // THE NEW STROBE N OVER AN OLDER LIST OF N
  // Strobe n comes at MIN_STROBE_SPACING with deadline SHORT_DEADLINE while
  // the build of n still runs. The older list, held at its last record, ends
  // RELEASE_DELAY cycles after the strobe, or with `late_release` only once
  // the build of n has ended. Strobe n then gets the repeat, which waits at
  // its quiet window's record until the build of n has ended. That build is
  // discarded after strobe n and before the repeat has ended, so the repeat
  // takes its bytes.
  task automatic repeat_over_late_build(input bit late_release, output longint strobe_cycle);
    late_strobe(n, SHORT_DEADLINE);
    strobe_cycle = tb_dsc_top.last_strobe_cycle;
    if (late_release) wait_build_ended(n);
    while (tb_dsc_top.now() < strobe_cycle + RELEASE_DELAY) @(posedge tb_dsc_top.clk);
    take_beats(4);
    wait_build_ended(n);
    tb_dsc_top.release_framer();
    tb_dsc_top.settle();
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
  endtask

  // The resync back to n - 2 over the held list, a full bank of NEW_BYTES
  // reports for n, and strobe n - 1 once the build of n - 1 has ended
  task automatic resync_back();
    tb_dsc_top.strobe_while_held(n - 2, 0, -1, 0);
    fill_bank(n, reports, NEW_BYTES);
    tb_dsc_top.wait_reports_sent();
    strobe_after_build(n - 1, 0);
  endtask

  // A resync to n sends the empty record of n, which the framer holds from
  // its first beat
  task automatic hold_empty_record(output int base);
    warm_up(first + 2);
    base = tb_dsc_top.sent.lists.size();
    tb_dsc_top.hold_framer();
    tb_dsc_top.strobe_frame(n, 0);
    while (tb_dsc_top.rec_tvalid !== 1'b1) @(posedge tb_dsc_top.clk);
  endtask

  // AN OLDER EMPTY RECORD OF N
  task automatic older_empty(input bit late_release);
    int base;
    longint strobe_cycle;
    set_up();
    hold_empty_record(base);
    resync_back();
    repeat_over_late_build(late_release, strobe_cycle);

    expect_count(base, 3, "after strobe n + 1");
    tb_dsc_top.expect_sent_empty(base, n);
    expect_entry(base + 1, n, FIXED, 1);
    expect_entry(base + 2, n + 1, FIXED, 0);
    $display("the empty record of %0d ended %0d cycles after the new strobe %0d, the repeat began %0d cycles after it",
             n, tb_dsc_top.sent.lists[base].end_cycle - strobe_cycle, n,
             tb_dsc_top.sent.lists[base+1].first_beat_cycle - strobe_cycle);
    tb_dsc_top.expect_ledger(0, 0, 0, bank_bytes, "after the list of n + 1");
    expect_misses(3, 2);
    regrant_after_outcome();
  endtask

  // AN OLDER REPEAT OF N
  // The first strobe n comes at MIN_STROBE_SPACING with deadline 0 while
  // the first build of n, with a full bank of OLD_BYTES reports, still runs,
  // so it gets the repeat of n - 1. The framer takes entry 0's record of it
  // and holds the quiet window's.
  task automatic hold_repeat(output int base, output bit held);
    int ended;
    held = 0;
    warm_up(first + 2);
    fill_bank(n, reports, OLD_BYTES);
    tb_dsc_top.wait_reports_sent();

    ended = tb_dsc_top.sent.lists.size();
    tb_dsc_top.next_frame();
    while (tb_dsc_top.sent.lists.size() == ended) @(posedge tb_dsc_top.clk);
    base = tb_dsc_top.sent.lists.size();
    take_beats(2);
    tb_dsc_top.strobe_frame(n, 0, MIN_STROBE_SPACING, 0, 1);
    while (tb_dsc_top.sent.current.records.size() == 0) @(posedge tb_dsc_top.clk);
    repeat (4) @(posedge tb_dsc_top.clk);
    if (!rec_flags(tb_dsc_top.sent.current.records[0])[FLAG_REPEAT] ||
        tb_dsc_top.rec_tvalid !== 1'b1 || tb_dsc_top.rec_tlast !== 1'b0) begin
      tb_dsc_top.tb_fail($sformatf("strobe %0d did not miss at MIN_STROBE_SPACING, its first record is %s; the test needs a longer build",
                                   n, record_text(tb_dsc_top.sent.current.records[0])));
      tb_dsc_top.release_framer();
      return;
    end
    held = 1;
  endtask

  // The first build of n is discarded after its strobe and its bytes wait
  // for the held repeat, which takes them when it ends after the new strobe
  // n. The new repeat's exposure replaces that one. With `late_release` the
  // older repeat ends only after the new build of n has been discarded.
  task automatic older_repeat(input bit late_release);
    int base, old_bytes;
    bit held;
    longint strobe_cycle;
    set_up();
    old_bytes = reports * OLD_BYTES;
    hold_repeat(base, held);
    if (!held) return;

    resync_back();
    repeat_over_late_build(late_release, strobe_cycle);

    expect_count(base, 3, "after strobe n + 1");
    expect_entry(base, n, FIXED, 1);
    expect_entry(base + 1, n, FIXED, 1);
    expect_entry(base + 2, n + 1, FIXED, 0);
    tb_dsc_top.expect_ledger(0, 0, old_bytes, bank_bytes, "after the list of n + 1");
    expect_misses(4, 1);
    regrant_after_outcome();
  endtask

  // A BUILD OF N WITH A BUFFER BEHIND A HELD EMPTY RECORD OR REPEAT
  // The build of n starts after strobe n - 1 while the held empty record of
  // the older n, or with `repeat_held` the older repeat of n, is being sent
  // and the build of n - 1 waits for its list. Neither list holds a buffer,
  // so the build of n takes the free one. It runs past strobe n, whose
  // deadline is LATE_DEADLINE, or with `ended_early` ends before it, and its
  // list is sent when the held list has ended. Strobe n - 1 gets no list.
  task automatic buffer_behind_held(input bit repeat_held, input bit ended_early);
    int base;
    bit held;
    set_up();
    if (repeat_held) begin
      hold_repeat(base, held);
      if (!held) return;
    end else begin
      hold_empty_record(base);
    end
    resync_back();

    if (ended_early) begin
      strobe_after_build(n, 0);
      wait_strobe_counted();
      if (tb_dsc_top.holds.previous_status_ready == 0)
        tb_dsc_top.tb_fail($sformatf("the status stream was held from strobe %0d to strobe %0d, so the build of %0d may not have ended before its strobe",
                                     n - 1, n, n));
    end else begin
      late_strobe(n, LATE_DEADLINE);
    end
    release_after_strobe(RELEASE_DELAY);
    tb_dsc_top.settle();
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();

    expect_count(base, 3, "after strobe n + 1");
    if (repeat_held) expect_entry(base, n, FIXED, 1);
    else tb_dsc_top.expect_sent_empty(base, n);
    expect_entry(base + 1, n, FIXED + (bank_bytes + 3) / 4, 0);
    expect_entry(base + 2, n + 1, FIXED, 0);
    if (repeat_held) begin
      tb_dsc_top.expect_ledger(0, 0, reports * OLD_BYTES, bank_bytes, "after the list of n + 1");
      expect_misses(3, 1);
    end else begin
      tb_dsc_top.expect_ledger(0, 0, 0, bank_bytes, "after the list of n + 1");
      expect_misses(2, 2);
    end
  endtask

  // STROBE N WITHOUT A LIST, THE OLDER LIST OF N STILL OPEN
  // The list of the first build of n waits at its last beat. A resync back
  // to n - 2 and strobes up to n follow, with full banks for n and n + 1.
  // The build of n has no buffer, runs past strobe n and is discarded when
  // it ends. Strobe n + 1 comes once the build of n + 1 has started and
  // while it runs, before the held list has ended, so strobe n gets no list
  // and the bytes that the build of n kept go to the backlog at strobe
  // n + 1. The held list ends RELEASE_DELAY cycles after that strobe, before
  // the build of n + 1 ends, so that the build of n + 2 starts with a buffer
  // and its list regrants them, and neither the list of n + 1 nor that of
  // n + 3 does.
  task automatic no_list();
    int base, next_bytes;
    longint gap, next_start;
    set_up();
    next_bytes = reports * NEXT_BYTES;
    warm_up(first + 3);

    base = tb_dsc_top.sent.lists.size();
    tb_dsc_top.hold_framer();
    tb_dsc_top.next_frame();
    tb_dsc_top.take_all_but_last();
    tb_dsc_top.strobe_while_held(n - 2, 0, -1, 0);
    fill_bank(n, reports, NEW_BYTES);
    fill_bank(n + 1, reports, NEXT_BYTES);  // so that the build of n + 1 runs long
    tb_dsc_top.wait_reports_sent();
    strobe_after_build(n - 1, 0);
    late_strobe(n, 0);
    wait_build_ended(n);
    gap = tb_dsc_top.holds.advance_release + MARGIN - tb_dsc_top.last_strobe_cycle;
    if (gap < MIN_STROBE_SPACING) gap = MIN_STROBE_SPACING;
    tb_dsc_top.strobe_while_held(n + 1, LATE_DEADLINE, int'(gap), 0);
    wait_strobe_counted();
    if (tb_dsc_top.holds.previous_status_ready != 0)
      tb_dsc_top.tb_fail($sformatf("the status stream was ready in %0d cycles before strobe %0d, so the build of %0d had ended; the test needs a longer build",
                                   tb_dsc_top.holds.previous_status_ready, n + 1, n + 1));
    release_after_strobe(RELEASE_DELAY);
    tb_dsc_top.settle();
    if (tb_dsc_top.sent.lists.size() == base + 2) begin
      next_start = tb_dsc_top.sent.lists[base+1].first_beat_cycle - tb_dsc_top.sent.lists[base].end_cycle;
      $display("the held list of %0d ended %0d cycles after strobe %0d, the list of %0d began %0d cycles after it",
               n, tb_dsc_top.sent.lists[base].end_cycle - tb_dsc_top.last_strobe_cycle, n + 1,
               n + 1, next_start);
      if (next_start <= FIRST_BEAT_BOUND)
        tb_dsc_top.tb_fail($sformatf("the list of %0d began with the end of the held list, so the build of %0d had ended and the build of %0d had no buffer; the test needs a longer build of %0d",
                                     n + 1, n + 1, n + 2, n + 1));
    end
    repeat (2) begin
      tb_dsc_top.next_frame();
      tb_dsc_top.settle();
    end

    expect_count(base, 4, "after strobe n + 3");
    expect_entry(base, n, FIXED, 0);
    expect_entry(base + 1, n + 1, FIXED + (next_bytes + 3) / 4, 0);
    expect_entry(base + 2, n + 2, FIXED + (bank_bytes + 3) / 4, 0);
    expect_entry(base + 3, n + 3, FIXED, 0);
    tb_dsc_top.expect_ledger(0, 0, 0, bank_bytes + next_bytes, "after the list of n + 3");
    expect_misses(3, 1);
  endtask

  // A NEW BUILD OF N DISCARDED BEFORE STROBE N, THE OLDER LIST OF N HELD
  // The list of the first build of n, with HELD_REPORTS reports of
  // HELD_BYTES, waits at its first beat. A resync back to n - 2 and strobes
  // up to n follow, with a full bank for n. The build of n has no buffer and
  // ends before strobe n, so its bytes go to the backlog at once. The held
  // list ends after strobe n, and strobe n then gets the repeat of that
  // list, which takes no build: the build of n that existed at strobe n was
  // discarded before it. The build of n + 1 regrants the bytes, and the
  // repeat's exposure of 0 bytes replaces that of the held list.
  task automatic early_discard();
    int base, held_bytes;
    set_up();
    held_bytes = HELD_REPORTS * HELD_BYTES;
    warm_up(first + 3, HELD_BYTES);

    base = tb_dsc_top.sent.lists.size();
    tb_dsc_top.hold_framer();
    tb_dsc_top.next_frame();
    while (tb_dsc_top.rec_tvalid !== 1'b1) @(posedge tb_dsc_top.clk);
    resync_back();
    strobe_after_build(n, 0);
    release_after_strobe(RELEASE_DELAY);
    tb_dsc_top.settle();
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();

    expect_count(base, 3, "after strobe n + 1");
    expect_entry(base, n, FIXED + held_bytes / 4, 0);
    expect_entry(base + 1, n, FIXED + held_bytes / 4, 1);
    expect_entry(base + 2, n + 1, FIXED + (bank_bytes + 3) / 4, 0);
    tb_dsc_top.expect_ledger(0, 0, held_bytes, bank_bytes, "after the list of n + 1");
    expect_misses(3, 1);
  endtask

  initial if (tb_dsc_top.selected("held_orphan")) begin
    case (tb_dsc_top.variant)
      0: older_empty(0);
      1: older_empty(1);
      2: older_repeat(0);
      3: older_repeat(1);
      4: no_list();
      5: early_discard();
      6: buffer_behind_held(0, 0);
      7: buffer_behind_held(1, 0);
      default: buffer_behind_held(0, 1);
    endcase
    tb_dsc_top.finish_test();
  end

endmodule
