module test_held_lists;

  import dsc_tb_pkg::*;

  localparam int FIXED = 4;  // entry 0 has a pinned record in every list
  localparam int HELD_BYTES = 8000;
  localparam int DISCARDED_BYTES = 8300;
  localparam int TIMED_OUT_BYTES = 1000;
  localparam int BUSY_ENTRIES = 4;
  localparam int NEW_ALLOC_ID = 2222;
  localparam int WAITED_BYTES = 3000;
  localparam int DELAY_RISE = 500;

  // LISTS SENT AND HOLDS SEEN AT THE PORTS
  bit watching = 0;

  always @(posedge tb_dsc_top.clk) if (watching) tb_dsc_top.sent.sample();
  always @(posedge tb_dsc_top.clk) if (watching) tb_dsc_top.holds.sample();

  function automatic bit entry_in_current();
    foreach (tb_dsc_top.sent.current.records[r])
      if (rec_flags(tb_dsc_top.sent.current.records[r])[FLAG_PINNED] &&
          rec_entry(tb_dsc_top.sent.current.records[r]) == 0)
        return 1;
    return 0;
  endfunction

  function automatic bit ends_with_entry(int k, bit [31:0] frame);
    tb_record_t last;
    bit [31:0] seen;
    if (!tb_dsc_top.sent.list_frame(k, seen) || seen != frame) return 0;
    last = tb_dsc_top.sent.lists[k].records[tb_dsc_top.sent.lists[k].records.size()-1];
    return rec_flags(last)[FLAG_PINNED] && rec_entry(last) == 0;
  endfunction

  // SET-UP
  // One fronthaul entry with one slot, FIXED words and no regrant limit. With
  // `busy` four best-effort entries with a deep backlog get a grant in every
  // build once a status report has come, and entry 0's slot moves to the
  // middle of the frame. Each list then starts with the best-effort records
  // and sends entry 0's record last.
  task automatic set_up(input bit [31:0] first, input bit busy);
    tb_dsc_top.ledger_checks = 1;
    tb_dsc_top.framer.ready_mode = dsc_tb_pkg::READY_RANDOM;
    tb_dsc_top.framer.ready_percent = 100;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(1, 1, first);
    tb_dsc_top.cfg.fh_fixed[0] = 16'(FIXED);
    tb_dsc_top.cfg.fh_regrant[0] = 24'hFFFFFF;
    if (busy) tb_dsc_top.cfg.fh_phase[0] = tb_dsc_top.cfg.timing.fl / 2;
    tb_dsc_top.write_config(1);
    if (busy)
      for (int k = 0; k < BUSY_ENTRIES; k++) begin
        tb_dsc_top.write_alloc(tb_dsc_top.FH_ALLOCS + k, 14'(3000 + k), 8'(1 + k), 2'd0, 2'd0, 1,
                               16'd16, 16'd64, 8'd1);
        tb_dsc_top.receiver.onus.arrive_best_effort(tb_dsc_top.FH_ALLOCS + k, 1000000);
      end
    tb_dsc_top.start_from(first);
    watching = 1;
  endtask

  // HELD FRAMER
  // Once the inputs are quiet, the list of the next strobe waits at its first
  // beat. `first_list` is the index it will take.
  task automatic hold_list(output int first_list);
    tb_dsc_top.settle();
    tb_dsc_top.hold_framer();
    first_list = tb_dsc_top.sent.lists.size();
    tb_dsc_top.hold_next_list();
  endtask

  // The list that waits at the first beat must not have moved
  task automatic check_nothing_moved(input int lists_before, input string when);
    if (tb_dsc_top.sent.lists.size() != lists_before || tb_dsc_top.sent.begun() ||
        tb_dsc_top.rec_tvalid !== 1'b1)
      tb_dsc_top.tb_fail($sformatf("%s: the held list was not waiting at its first beat (%0d lists, %0d records moved, TVALID %b)",
                                   when, tb_dsc_top.sent.lists.size() - lists_before,
                                   tb_dsc_top.sent.current.records.size(), tb_dsc_top.rec_tvalid));
  endtask

  task automatic release_list(input int first_list);
    check_nothing_moved(first_list, "before the release");
    tb_dsc_top.release_framer();
    tb_dsc_top.settle();
  endtask

  // Three strobes from `first`, with `bytes` reported for slot 0 of
  // first + 3 and no outcome sent
  task automatic start_with_report(input bit [31:0] first, input int bytes);
    set_up(first, 0);
    tb_dsc_top.receiver.send_outcomes = 0;
    tb_dsc_top.next_frame();
    tb_dsc_top.next_frame();
    tb_dsc_top.report_at(0, first + 3, 0, bytes);
    tb_dsc_top.next_frame();
  endtask

  // The outcome of entry 0 in `frame`, with every word received and used
  task automatic outcome_used(input bit [31:0] frame, input int words);
    tb_dsc_top.receiver.send_outcome(16'd0, frame, 1, 16'(words), 16'(words));
    wait_outcomes_sent();
    tb_dsc_top.settle();
  endtask

  // CHECKS
  function automatic void expect_record(input int k, input bit [31:0] frame, input int words,
                                        input bit [13:0] alloc_id);
    tb_record_t record;
    if (!tb_dsc_top.expect_sent_record(k, frame, 0, record)) return;
    if (int'(rec_size(record)) != words || rec_alloc_id(record) != alloc_id)
      tb_dsc_top.tb_fail($sformatf("list %0d of frame %0d: entry 0 has %0d words for Alloc-ID %0d, the test expected %0d for %0d",
                                   k, frame, rec_size(record), rec_alloc_id(record), words,
                                   alloc_id));
  endfunction

  task automatic wait_outcomes_sent();
    while (!tb_dsc_top.receiver.stream.idle()) @(posedge tb_dsc_top.clk);
  endtask

  // A LIST HELD ACROSS A RESYNC BACK
  // The list of 103 is chosen from the first build of 103 and held. A
  // resync to 102 builds 103 again with no bytes, and the next strobe 103
  // takes that build while strobe 102 gets no list. Each list takes the bytes
  // of its own build: the first exposes HELD_BYTES, the second replaces that
  // exposure and flushes them, and the outcome meets an exposure of 0 bytes.
  // With `generation` the build of 104 switches in a new Alloc-ID for the
  // entry, so the second build of 103 is of a newer generation.
  task automatic resync_back(input bit generation);
    bit [31:0] first;
    bit [13:0] old_alloc_id;
    int first_list;
    first = 100;
    start_with_report(first, HELD_BYTES);
    old_alloc_id = tb_dsc_top.cfg.fh_alloc_id[0];
    if (generation) begin
      tb_dsc_top.cfg.fh_alloc_id[0] = 14'(NEW_ALLOC_ID);
      tb_dsc_top.write_config();
      tb_dsc_top.commit(first + 4);
    end

    hold_list(first_list);
    tb_dsc_top.strobe_while_held(first + 2, -1, MIN_STROBE_SPACING + 64, 0);
    tb_dsc_top.strobe_while_held(first + 3, -1, HOLD_BOUND + BUILD_BOUND + 64, 0);
    repeat (64) @(posedge tb_dsc_top.clk);
    release_list(first_list);

    if (tb_dsc_top.sent.lists.size() != first_list + 2)
      tb_dsc_top.tb_fail($sformatf("%0d lists after the release, the test expected two of frame %0d",
                                   tb_dsc_top.sent.lists.size() - first_list, first + 3));
    expect_record(first_list, first + 3, (HELD_BYTES + 3) / 4 + FIXED, old_alloc_id);
    expect_record(first_list + 1, first + 3, FIXED,
                  generation ? 14'(NEW_ALLOC_ID) : old_alloc_id);
    tb_dsc_top.expect_ledger(0, 0, HELD_BYTES, 0, "after both lists");

    outcome_used(first + 3, (HELD_BYTES + 3) / 4 + FIXED);
    tb_dsc_top.expect_ledger(0, 0, HELD_BYTES, 0, "after the outcome");
    tb_dsc_top.expect_counter(CNT_DEADLINE_MISS, 32'd1);
    tb_dsc_top.expect_counter(CNT_RESYNC, 32'd1);
    tb_dsc_top.expect_counter(CNT_OUT_DUPLICATE, 32'd0);
    tb_dsc_top.expect_counter(CNT_OUT_UNKNOWN, 32'd0);
  endtask

  // A DISCARD JUST BEFORE A BUILD
  // The framer holds list n after two of its best-effort records, until the
  // build of n + 1 has ended. A resync to n + 10 comes `gap` cycles after the
  // last beat of list n, entry 0's record, and discards that build. Its
  // DISCARDED_BYTES go to the backlog before the build of n + 11 starts, so
  // slot 0 of n + 11 regrants them.
  task automatic discard_regrant(input int gap);
    bit [31:0] first, frame;
    int beats, late;
    longint last_end;
    first = 200;
    set_up(first, 1);
    tb_dsc_top.next_frame();
    for (int k = 0; k < BUSY_ENTRIES; k++)
      tb_dsc_top.receiver.send_status_report(16'((tb_dsc_top.FH_ALLOCS + k) << 7), first + 1,
          24'(tb_dsc_top.receiver.onus.backlog[tb_dsc_top.FH_ALLOCS + k]));
    tb_dsc_top.next_frame();
    tb_dsc_top.next_frame();
    frame = tb_dsc_top.current_frame + 1;
    tb_dsc_top.report_at(0, frame + 1, 0, DISCARDED_BYTES);
    tb_dsc_top.settle();

    // Two records of list n move, then the framer holds the rest until the
    // build of n + 1 has surely ended
    tb_dsc_top.next_frame();
    beats = 0;
    while (beats < 4) begin
      @(posedge tb_dsc_top.clk);
      if (tb_dsc_top.rec_tvalid && tb_dsc_top.rec_tready) beats++;
    end
    tb_dsc_top.hold_framer();
    repeat (HOLD_BOUND + BUILD_BOUND + 64) @(posedge tb_dsc_top.clk);
    if (!tb_dsc_top.framer.list_open || tb_dsc_top.sent.current.records.size() == 0 ||
        entry_in_current())
      tb_dsc_top.tb_fail("list n was not held part-way with entry 0's record still to send");

    // The resync strobe is high exactly `gap` cycles after the last beat
    last_end = tb_dsc_top.framer.last_list_end_cycle;
    tb_dsc_top.release_framer();
    while (tb_dsc_top.framer.last_list_end_cycle == last_end) @(negedge tb_dsc_top.clk);
    last_end = tb_dsc_top.framer.last_list_end_cycle;
    while (tb_dsc_top.framer.cycle < last_end + gap - 1) @(negedge tb_dsc_top.clk);
    tb_dsc_top.strobe_frame(frame + 10, -1, int'(last_end + gap - tb_dsc_top.last_strobe_cycle));
    late = int'(tb_dsc_top.framer.last_strobe_cycle - last_end);
    $display("resync to frame %0d strobed %0d cycles after the last beat of list %0d", frame + 10,
             late, frame);
    if (late != gap)
      tb_dsc_top.tb_fail($sformatf("the resync came %0d cycles after the list, not %0d", late, gap));
    if (!ends_with_entry(tb_dsc_top.sent.lists.size() - 1, frame))
      tb_dsc_top.tb_fail($sformatf("list %0d did not end with entry 0's record", frame));

    tb_dsc_top.settle();
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    expect_record(tb_dsc_top.sent.lists.size() - 1, frame + 11,
                  (DISCARDED_BYTES + 3) / 4 + FIXED, tb_dsc_top.cfg.fh_alloc_id[0]);
    tb_dsc_top.run_frames(2, 0);
    tb_dsc_top.settle();
    tb_dsc_top.check_ledger();
  endtask

  // A HELD LIST PAST THE OUTCOME TIMEOUT
  // The list of 103 waits at its first beat while strobe 104 comes and a
  // resync to 108 closes 103 by the timeout. The frame closes at the end of
  // its list, so the outcome that follows is stale. No outcome comes for
  // 101 and 102 either, so 101, 102 and 103 time out.
  task automatic timeout_while_held();
    bit [31:0] first, frame;
    int first_list, words;
    first = 100;
    words = (TIMED_OUT_BYTES + 3) / 4 + FIXED;
    start_with_report(first, TIMED_OUT_BYTES);

    hold_list(first_list);
    // Strobe 104 gets no list, which the scoreboard learns at the resync
    tb_dsc_top.strobe_while_held(first + 4, -1, MIN_STROBE_SPACING + 64, 1);
    tb_dsc_top.strobe_while_held(first + 8, -1, MIN_STROBE_SPACING + 64, 0);
    repeat (64) @(posedge tb_dsc_top.clk);
    release_list(first_list);

    if (tb_dsc_top.sent.lists.size() != first_list + 2)
      tb_dsc_top.tb_fail($sformatf("%0d lists after the release, the test expected frames %0d and %0d",
                                   tb_dsc_top.sent.lists.size() - first_list, first + 3,
                                   first + 8));
    expect_record(first_list, first + 3, words, tb_dsc_top.cfg.fh_alloc_id[0]);
    if (!tb_dsc_top.sent.list_frame(first_list + 1, frame) || frame != first + 8 ||
        tb_dsc_top.sent.lists[first_list+1].records.size() != 1 ||
        !rec_flags(tb_dsc_top.sent.lists[first_list+1].records[0])[FLAG_EMPTY])
      tb_dsc_top.tb_fail($sformatf("the list after frame %0d is not the empty record of %0d",
                                   first + 3, first + 8));

    outcome_used(first + 3, words);
    tb_dsc_top.expect_counter(CNT_OUT_TIMEOUT, 32'd3);
    tb_dsc_top.expect_counter(CNT_OUT_STALE, 32'd1);
    tb_dsc_top.expect_counter(CNT_DEADLINE_MISS, 32'd1);
    tb_dsc_top.expect_counter(CNT_RESYNC, 32'd1);
    tb_dsc_top.expect_ledger(0, 0, TIMED_OUT_BYTES, 0, "after the outcome");
  endtask

  // A BUILD THAT WAITS FOR A CHOICE, DISCARDED AFTER ITS STROBE
  // The list of n waits at its first beat while the strobes of n + 1 to
  // n + 3 come. A commit raises the delay of the last ONU at n + 2, so the
  // build of n + 2, which has no buffer, waits for the choice of strobe
  // n + 1. That choice comes at strobe n + 2, which n + 1 gets no list, and
  // the build ends after strobe n + 2 with WAITED_BYTES. Its frame gets no
  // list either, so the bytes reach the backlog at strobe n + 3. The build of
  // n + 3 started before that strobe and takes none of them, and the build
  // of n + 4 regrants them. That build has no buffer in turn and is
  // discarded before its strobe, so n + 4 gets the repeat of n + 3 and the
  // build of n + 5 regrants the bytes again.
  task automatic choice_wait_discard();
    bit [31:0] first, frame;
    int first_list, onu, bytes;
    int unsigned strobes;
    tb_record_t record;
    first = 100;
    frame = first + 3;
    set_up(first, 0);
    tb_dsc_top.receiver.send_outcomes = 0;
    tb_dsc_top.deadline_mode = 1;
    tb_dsc_top.fixed_deadline = 16'd0;
    tb_dsc_top.next_frame();
    tb_dsc_top.next_frame();
    tb_dsc_top.next_frame();
    tb_dsc_top.report_at(0, frame + 2, 0, WAITED_BYTES);
    onu = tb_dsc_top.ONUS - 1;
    tb_dsc_top.cfg.onu_eqd[onu] = tb_dsc_top.cfg.onu_eqd[onu] + 16'(DELAY_RISE);
    tb_dsc_top.write_config();
    tb_dsc_top.commit(frame + 2);

    hold_list(first_list);
    tb_dsc_top.strobe_while_held(frame + 1, -1, -1, 1);

    // The status stream stays held while a build waits for a list choice
    @(posedge tb_dsc_top.clk);
    tb_dsc_top.holds.restart();
    strobes = tb_dsc_top.holds.strobes;
    tb_dsc_top.strobe_while_held(frame + 2, -1, -1, 0);
    repeat (2) @(posedge tb_dsc_top.clk);
    if (tb_dsc_top.holds.strobes == strobes)
      tb_dsc_top.tb_fail($sformatf("strobe %0d was not seen", frame + 2));
    else if (tb_dsc_top.holds.previous_status_ready != 0)
      tb_dsc_top.tb_fail($sformatf("the status stream was ready in %0d cycles between strobes %0d and %0d, so the build of %0d did not wait for the choice of %0d",
                                   tb_dsc_top.holds.previous_status_ready, frame + 1, frame + 2,
                                   frame + 2, frame + 1));

    // The build of n + 3 starts once the build of n + 2 has ended, so the
    // strobe of n + 3 waits for two builds and the hold
    tb_dsc_top.strobe_while_held(frame + 3, -1,
                                 2 * BUILD_BOUND + HOLD_BOUND + tb_dsc_top.COPY_BOUND + 64, 0);
    tb_dsc_top.wait_held_builds();
    release_list(first_list);

    // The model's build of n + 4 holds the bytes
    if (!tb_dsc_top.scoreboard.undecided) tb_dsc_top.scoreboard.model.run_waiting_build();
    bytes = -1;
    if (tb_dsc_top.scoreboard.model.latest_build != null &&
        tb_dsc_top.scoreboard.model.latest_build.frame == frame + 4)
      bytes = int'(tb_dsc_top.scoreboard.model.latest_build.scheduled[0]);
    $display("model: the build of %0d schedules %0d bytes of entry 0", frame + 4, bytes);
    if (bytes != WAITED_BYTES)
      tb_dsc_top.tb_fail($sformatf("the model's build of %0d schedules %0d bytes of entry 0, the test expected %0d",
                                   frame + 4, bytes, WAITED_BYTES));

    tb_dsc_top.next_frame();
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    if (tb_dsc_top.sent.lists.size() != first_list + 4)
      tb_dsc_top.tb_fail($sformatf("%0d lists after the release, the test expected frames %0d, %0d, %0d and %0d",
                                   tb_dsc_top.sent.lists.size() - first_list, frame, frame + 3,
                                   frame + 4, frame + 5));
    expect_record(first_list, frame, FIXED, tb_dsc_top.cfg.fh_alloc_id[0]);
    expect_record(first_list + 1, frame + 3, FIXED, tb_dsc_top.cfg.fh_alloc_id[0]);
    expect_record(first_list + 2, frame + 4, FIXED, tb_dsc_top.cfg.fh_alloc_id[0]);
    if (tb_dsc_top.sent.entry_record(first_list + 2, 0, record) &&
        !rec_flags(record)[FLAG_REPEAT])
      tb_dsc_top.tb_fail($sformatf("the list of %0d is not the repeat of %0d", frame + 4, frame + 3));
    expect_record(first_list + 3, frame + 5, (WAITED_BYTES + 3) / 4 + FIXED,
                  tb_dsc_top.cfg.fh_alloc_id[0]);
    tb_dsc_top.expect_ledger(0, 0, 0, WAITED_BYTES, "after the list of n + 5");
    tb_dsc_top.expect_counter(CNT_DEADLINE_MISS, 32'd3);
    tb_dsc_top.expect_counter(CNT_RESYNC, 32'd0);
  endtask

  initial if (tb_dsc_top.selected("held_lists")) begin
    case (tb_dsc_top.variant)
      0: resync_back(0);
      1: resync_back(1);
      2: discard_regrant(4);
      3: discard_regrant(1000);
      5: choice_wait_discard();
      default: timeout_while_held();
    endcase
    tb_dsc_top.finish_test();
  end

endmodule
