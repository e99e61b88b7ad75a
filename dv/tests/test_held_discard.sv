module test_held_discard;

  import dsc_tb_pkg::*;

  localparam int FIXED = 4;
  localparam int HELD_REPORTS = 4;         // entry 0's bytes in the list held over the resync
  localparam int HELD_BYTES = 500;
  localparam int SLOT_REPORTS = 705;       // in the discarded build's slot
  localparam int CARRY_REPORTS = 315;      // past the slot, carried to the next frame
  localparam int SMALL_BYTES = 8;
  localparam int UNTAGGED_REPORTS = 4;     // entry 1, default build only
  localparam int UNTAGGED_BYTES = 400;
  localparam int DEADLINE = 6000;
  localparam int SHORT_DEADLINE = 100;     // well before the second build ends
  localparam int READY_DELAY = 8;          // TREADY rises this long after the last strobe
  localparam int OCCUPANCY = 1000000;
  localparam int QUIET_START = 1000;
  localparam int QUIET_LENGTH = 8;
  localparam int QUIET_ALLOC_ID = 4000;

  int entries;
  int slot_word[2];

  // LISTS SENT AND HOLDS SEEN AT THE PORTS
  bit watching = 0;

  always @(posedge tb_dsc_top.clk) if (watching) tb_dsc_top.sent.sample();
  always @(posedge tb_dsc_top.clk) if (watching) tb_dsc_top.holds.sample();

  // RECORDS OF A LIST
  // The entry's record in list k, which must be for `frame`, with `words`,
  // and with REPEAT and MISS as `repeated`
  function automatic void expect_record(int k, bit [31:0] frame, int words, bit repeated,
                                        int entry = 0);
    tb_record_t record;
    bit [7:0] flags;
    if (!tb_dsc_top.expect_sent_record(k, frame, entry, record)) return;
    flags = rec_flags(record);
    if (int'(rec_size(record)) != words || flags[FLAG_REPEAT] != repeated ||
        flags[FLAG_MISS] != repeated)
      tb_dsc_top.tb_fail($sformatf("list %0d of frame %0d: entry %0d has %0d words, REPEAT %b, MISS %b; the test expected %0d words, REPEAT and MISS %b",
                                   k, frame, entry, rec_size(record), flags[FLAG_REPEAT],
                                   flags[FLAG_MISS], words, repeated));
  endfunction

  function automatic void expect_no_record(int k, int entry);
    tb_record_t record;
    if (tb_dsc_top.sent.entry_record(k, entry, record))
      tb_dsc_top.tb_fail($sformatf("list %0d has a record of entry %0d, the test expected none: %s",
                                   k, entry, record_text(record)));
  endfunction

  // SET-UP
  // Entry 0 has one slot in the last quarter of the frame, FIXED words and no
  // regrant limit. On the default build entry 1 has one slot in mid-frame and
  // no fixed words, so it has no record in a list without its bytes. Every
  // best-effort entry is enabled, and gets demand only once the test sends
  // its status report. Outcomes come only from the test.
  task automatic set_up(input bit [31:0] first, input bit quiet);
    int fl;
    entries = (tb_dsc_top.FH_ALLOCS > 1) ? 2 : 1;
    tb_dsc_top.reset_deadline_zero();
    tb_dsc_top.default_config(entries, 1, first);
    fl = int'(tb_dsc_top.cfg.timing.fl);
    slot_word[0] = 3 * fl / 4;
    slot_word[1] = fl / 2;
    for (int i = 0; i < entries; i++) begin
      tb_dsc_top.cfg.fh_phase[i] = 16'(slot_word[i]);
      tb_dsc_top.cfg.fh_regrant[i] = 24'hFFFFFF;
      tb_dsc_top.cfg.fh_fixed[i] = (i == 0) ? 16'(FIXED) : 16'd0;
    end
    if (quiet) begin
      tb_dsc_top.cfg.quiet_enable[0] = 1;
      tb_dsc_top.cfg.quiet_start[0] = 16'(QUIET_START);
      tb_dsc_top.cfg.quiet_length[0] = 16'(QUIET_LENGTH);
      tb_dsc_top.cfg.quiet_alloc_id[0] = 14'(QUIET_ALLOC_ID);
    end
    tb_dsc_top.write_config(1);
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.ALLOCS; a++) begin
      tb_dsc_top.write_alloc(a, 14'(3000 + a), 8'(a % tb_dsc_top.ONUS), 2'(a % 4), 2'd0, 1, 16'd16,
                             16'd64, 8'd1);
      tb_dsc_top.receiver.onus.arrive_best_effort(a, OCCUPANCY);
    end
    tb_dsc_top.commit(first);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = first - 1;
    tb_dsc_top.receiver.send_outcomes = 0;
    tb_dsc_top.receiver.send_status = 0;
    watching = 1;
  endtask

  // REPORTS
  // `count` reports of `bytes` for `frame`, spread evenly over the words
  // [low, high)
  task automatic spread_reports(int entry, bit [31:0] frame, int count, int bytes, int low,
                                int high);
    for (int k = 0; k < count; k++)
      tb_dsc_top.report_at(entry, frame, low + int'(longint'(k) * (high - low) / count), bytes);
  endtask

  task automatic held_reports(bit [31:0] frame);
    spread_reports(0, frame, HELD_REPORTS, HELD_BYTES, 64, slot_word[0] - 64);
  endtask

  // The list of `frame`, built with entry 0's bytes, waits at its first beat
  task automatic hold_built_list(bit [31:0] frame, output int base);
    set_up(frame - 3, 0);
    tb_dsc_top.next_frame();
    tb_dsc_top.next_frame();
    held_reports(frame);
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    base = tb_dsc_top.sent.lists.size();
    tb_dsc_top.hold_next_list();
  endtask

  // The advance hold after the latest strobe has ended
  task automatic wait_release();
    while (tb_dsc_top.scoreboard.strobes_seen != tb_dsc_top.framer.strobes ||
           !tb_dsc_top.scoreboard.adv_released)
      @(posedge tb_dsc_top.clk);
  endtask

  // STRONG DEMAND
  // A full bank for the frame after the resync, and a status report for
  // every best-effort entry, so that the builds from there on are long
  task automatic fill_after_resync(bit [31:0] frame);
    wait_release();
    spread_reports(0, frame, SLOT_REPORTS, SMALL_BYTES, 64, slot_word[0] - 64);
    spread_reports(0, frame, CARRY_REPORTS, SMALL_BYTES, slot_word[0] + 64,
                   int'(tb_dsc_top.cfg.timing.fl) - 64);
    if (entries > 1)
      spread_reports(1, frame, UNTAGGED_REPORTS, UNTAGGED_BYTES, 64, slot_word[1] - 64);
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.ALLOCS; a++)
      tb_dsc_top.receiver.send_status_report(16'(a << 7), tb_dsc_top.current_frame,
                                             24'(OCCUPANCY));
    tb_dsc_top.wait_reports_sent();
    while (!tb_dsc_top.receiver.stream.idle()) @(posedge tb_dsc_top.clk);
  endtask

  // A strobe over the held list, once the build after the last strobe has
  // surely ended
  task automatic strobe_after_build(bit [31:0] number, bit open_timing);
    longint target;
    wait_release();
    target = tb_dsc_top.scoreboard.adv_release_cycle + BUILD_BOUND + 64;
    tb_dsc_top.strobe_while_held(number, 0, int'(target - tb_dsc_top.last_strobe_cycle),
                                 open_timing);
  endtask

  // THE CASE AFTER THE RESYNC
  // A list of `frame` is held when this starts. A resync to frame - 2 comes
  // over it, then the strobe of frame - 1 once the build of frame - 1 has
  // ended, and the strobe of `frame` at the least spacing. The framer takes
  // the rest of the held list READY_DELAY cycles later. The second build of
  // `frame`, long with a full bank and every best-effort entry in demand,
  // ends after its strobe and is discarded before the list chosen for the
  // strobe has ended. That list is a repeat, which takes the build's bytes,
  // and the build of frame + 1 starts before the repeat ends and regrants
  // none of them.
  //
  // With a long `deadline` the build is discarded because it had no
  // buffer, the held list and the ended build of frame - 1 taking both. With
  // `held_beats` set, the beats left of the held list, the deadline is short
  // and comes before the build ends, and the framer holds the repeat at its
  // first beat until the build after it has started.
  task automatic resync_back(bit [31:0] frame, int deadline, int held_beats,
                             output int repeat_list);
    int held_lists;
    int unsigned strobes;
    held_lists = tb_dsc_top.sent.lists.size();
    tb_dsc_top.strobe_while_held(frame - 2, 0, MIN_STROBE_SPACING + 64, 0);
    fill_after_resync(frame);
    tb_dsc_top.strobe_while_held(frame - 1, 0,
                                 int'(tb_dsc_top.now() + 64 - tb_dsc_top.last_strobe_cycle), 0);

    // A status beat waits at the held status stream from strobe frame - 1
    // on, and stays waiting until the next strobe only if the second build
    // of `frame` has not ended by then
    @(posedge tb_dsc_top.clk);
    tb_dsc_top.receiver.send_status_report(16'(tb_dsc_top.FH_ALLOCS << 7), frame, 24'(OCCUPANCY));
    tb_dsc_top.holds.restart();
    strobes = tb_dsc_top.holds.strobes;
    tb_dsc_top.strobe_while_held(frame, deadline, MIN_STROBE_SPACING, 0);
    tb_dsc_top.framer.ready_from = tb_dsc_top.last_strobe_cycle + READY_DELAY;
    tb_dsc_top.framer.ready_beats = (held_beats > 0) ? held_beats : 1 << 30;
    tb_dsc_top.framer.ready_mode = READY_COUNT;
    repeat (2) @(posedge tb_dsc_top.clk);
    $display("strobes %0d and %0d: status stream ready in %0d cycles, a status beat waiting in %0d",
             frame - 1, frame, tb_dsc_top.holds.previous_status_ready,
             tb_dsc_top.holds.previous_status_waiting);
    if (tb_dsc_top.holds.strobes == strobes || tb_dsc_top.holds.previous_status_ready != 0 ||
        tb_dsc_top.holds.previous_status_waiting < MIN_STROBE_SPACING - 64)
      tb_dsc_top.tb_fail($sformatf("the status stream did not stay held with a beat waiting from strobe %0d to strobe %0d, so the second build of %0d ended before its strobe and the case was not reached",
                                   frame - 1, frame, frame));

    if (held_beats > 0) begin
      while (tb_dsc_top.sent.lists.size() == held_lists) @(posedge tb_dsc_top.clk);
      wait_release();
      if (tb_dsc_top.sent.lists.size() != held_lists + 1 || tb_dsc_top.sent.begun())
        tb_dsc_top.tb_fail($sformatf("the list of strobe %0d moved before the build of %0d started",
                                     frame, frame + 1));
      tb_dsc_top.framer.ready_mode = READY_RANDOM;
      tb_dsc_top.framer.ready_percent = 100;
    end
    while (tb_dsc_top.sent.lists.size() < held_lists + 2) @(posedge tb_dsc_top.clk);
    repeat_list = held_lists + 1;
    tb_dsc_top.framer.ready_mode = READY_RANDOM;
    tb_dsc_top.framer.ready_percent = 50;
  endtask

  // THE DISCARD JUST BEFORE THE STROBE
  // As in resync_back, but the held list is taken up to its last beat, and
  // the strobe of `frame` and that last beat both come in the cycle after the
  // second build of `frame` ends with no buffer. The build is discarded
  // before the strobe, so the repeat chosen for the strobe takes none of its
  // bytes and the build of frame + 1 regrants them.
  task automatic discard_before_strobe(bit [31:0] frame);
    longint ended;
    tb_dsc_top.strobe_while_held(frame - 2, 0, MIN_STROBE_SPACING + 64, 0);
    fill_after_resync(frame);
    tb_dsc_top.strobe_while_held(frame - 1, 0,
                                 int'(tb_dsc_top.now() + 64 - tb_dsc_top.last_strobe_cycle), 0);

    // held list up to its last beat
    tb_dsc_top.framer.ready_mode = READY_COUNT;
    forever begin
      @(negedge tb_dsc_top.clk);
      if (tb_dsc_top.rec_tvalid !== 1'b1) continue;
      if (tb_dsc_top.rec_tlast === 1'b1) break;
      tb_dsc_top.framer.ready_from = tb_dsc_top.now();
      tb_dsc_top.framer.ready_beats = 1;
      while (tb_dsc_top.framer.ready_beats != 0) @(posedge tb_dsc_top.clk);
    end

    // second build of `frame` ends
    do @(negedge tb_dsc_top.clk);
    while (!(tb_dsc_top.dut.build_done === 1'b1 && tb_dsc_top.dut.build_frame == frame));
    ended = tb_dsc_top.now();
    if (ended + 1 < tb_dsc_top.last_strobe_cycle + MIN_STROBE_SPACING)
      tb_dsc_top.tb_fail($sformatf("the second build of %0d ended %0d cycles after strobe %0d, too soon for its strobe to follow, so the case was not reached",
                                   frame, ended - tb_dsc_top.last_strobe_cycle, frame - 1));
    tb_dsc_top.framer.ready_from = ended;
    tb_dsc_top.framer.ready_beats = 1;
    tb_dsc_top.strobe_while_held(frame, DEADLINE, int'(ended + 1 - tb_dsc_top.last_strobe_cycle), 0);
    if (tb_dsc_top.last_strobe_cycle != ended + 1)
      tb_dsc_top.tb_fail($sformatf("strobe %0d came %0d cycles after the build of %0d ended, not 1, so the case was not reached",
                                   frame, tb_dsc_top.last_strobe_cycle - ended, frame));
    $display("second build of %0d ended in cycle %0d, strobe %0d and the held list's last beat in cycle %0d",
             frame, ended, frame, tb_dsc_top.last_strobe_cycle);
    tb_dsc_top.framer.ready_mode = READY_RANDOM;
    tb_dsc_top.framer.ready_percent = 100;
  endtask

  // OUTCOMES AND CHECKS
  task automatic outcome(int entry, bit [31:0] frame, int granted, int used);
    tb_dsc_top.receiver.send_outcome(16'(entry << 7), frame, 1, 16'(granted), 16'(used));
    while (!tb_dsc_top.receiver.stream.idle()) @(posedge tb_dsc_top.clk);
  endtask

  // GRANTED words of an entry, against the words the test expects, which
  // grant every reported byte once
  task automatic expect_granted(int entry, longint words);
    longint granted;
    tb_dsc_top.read_granted(entry, granted);
    $display("entry %0d: GRANTED %0d words, the test expected %0d", entry, granted, words);
    if (granted != words)
      tb_dsc_top.tb_fail($sformatf("entry %0d: GRANTED %0d words, the test expected %0d, so a byte was granted twice or not at all",
                                   entry, granted, words));
  endtask

  initial if (tb_dsc_top.selected("held_discard")) begin
    bit [31:0] first, frame;
    int base, repeat_list, after, held_words, slot_bytes, carry_bytes, untagged_bytes;
    int regrant_words, misses;
    longint granted;

    slot_bytes = SLOT_REPORTS * SMALL_BYTES;
    carry_bytes = CARRY_REPORTS * SMALL_BYTES;
    untagged_bytes = UNTAGGED_REPORTS * UNTAGGED_BYTES;
    held_words = HELD_REPORTS * HELD_BYTES / 4 + FIXED;
    regrant_words = (slot_bytes - HELD_REPORTS * HELD_BYTES) / 4 + FIXED;
    frame = 103;

    case (tb_dsc_top.variant)
      // The list held over the resync is a repeat of the list of frame - 2.
      // That list waits at its first beat while the strobes of frame - 1 and
      // `frame` come, each once the build after the strobe before has ended,
      // so the build of `frame` has no buffer and frame - 1 gets no list. The
      // framer takes the list of frame - 2 and the quiet record of the repeat
      // that follows it for `frame`, then holds the repeat.
      1: begin
        first = frame - 4;
        set_up(first, 1);
        tb_dsc_top.next_frame();
        held_reports(frame - 2);
        tb_dsc_top.next_frame();
        tb_dsc_top.settle();
        base = tb_dsc_top.sent.lists.size();
        tb_dsc_top.hold_next_list();
        strobe_after_build(frame - 1, 1);
        strobe_after_build(frame, 0);
        tb_dsc_top.framer.ready_from = tb_dsc_top.now();
        tb_dsc_top.framer.ready_beats = 6;
        tb_dsc_top.framer.ready_mode = READY_COUNT;
        while (tb_dsc_top.framer.ready_beats != 0) @(posedge tb_dsc_top.clk);
        @(posedge tb_dsc_top.clk);
        if (tb_dsc_top.sent.lists.size() != base + 1 ||
            tb_dsc_top.sent.current.records.size() != 1 || tb_dsc_top.rec_tvalid !== 1'b1)
          tb_dsc_top.tb_fail($sformatf("the repeat of %0d is not held after its first record (%0d lists, %0d records)",
                                       frame, tb_dsc_top.sent.lists.size() - base,
                                       tb_dsc_top.sent.current.records.size()));
        else if (rec_frame(tb_dsc_top.sent.current.records[0]) != frame ||
                 !rec_flags(tb_dsc_top.sent.current.records[0])[FLAG_REPEAT])
          tb_dsc_top.tb_fail($sformatf("the list after %0d begins with %s, not the repeat of %0d",
                                       frame - 2, record_text(tb_dsc_top.sent.current.records[0]),
                                       frame));
        tb_dsc_top.framer.ready_mode = READY_STALL;
        resync_back(frame, SHORT_DEADLINE, 2, repeat_list);
        expect_record(base, frame - 2, held_words, 0);
        expect_record(base + 1, frame, held_words, 1);
        misses = 5;
        granted = FIXED + 2 * held_words;
      end

      // The second build of `frame` is discarded one cycle before the strobe
      // of `frame`. The list of frame - 1 follows the held list, and the
      // repeat chosen for `frame` at its deadline takes none of the build's
      // bytes, which the build of frame + 1 regrants with the carry.
      2: begin
        hold_built_list(frame, base);
        discard_before_strobe(frame);
        while (tb_dsc_top.sent.lists.size() < base + 3) @(posedge tb_dsc_top.clk);
        expect_record(base, frame, held_words, 0);
        expect_record(base + 1, frame - 1, FIXED, 0);
        expect_record(base + 2, frame, FIXED, 1);
        tb_dsc_top.next_frame();
        tb_dsc_top.settle();
        expect_record(base + 3, frame + 1, (carry_bytes + slot_bytes) / 4 + FIXED, 0);
        tb_dsc_top.finish_test();
      end

      // The built list of `frame` is held at its first beat over the resync
      default: begin
        hold_built_list(frame, base);
        resync_back(frame, DEADLINE, 0, repeat_list);
        expect_record(base, frame, held_words, 0);
        misses = 3;
        granted = 2 * FIXED + held_words;
      end
    endcase

    // The discard-before-strobe case has finished above. Verilator ends the
    // run only at the end of the time step, so the checks below must not start.
    if (tb_dsc_top.variant != 2) begin
      expect_record(repeat_list, frame, held_words, 1);
      if (entries > 1) expect_no_record(repeat_list, 1);

      // The list of frame + 1 carries the carry alone
      tb_dsc_top.next_frame();
      tb_dsc_top.settle();
      after = repeat_list + 1;
      expect_record(after, frame + 1, carry_bytes / 4 + FIXED, 0);
      if (entries > 1) expect_no_record(after, 1);

      // The repeat's outcome credits the bytes of its tag, and the rest of its
      // exposure goes to the backlog
      outcome(0, frame, held_words, HELD_REPORTS * HELD_BYTES / 4);
      outcome(0, frame + 1, carry_bytes / 4 + FIXED, carry_bytes / 4);

      // Entry 1 had no tag in the repeat, so its bytes reached the backlog at
      // the repeat's end and the build of frame + 2 regrants them
      tb_dsc_top.next_frame();
      tb_dsc_top.settle();
      expect_record(after + 1, frame + 2, FIXED, 0);
      if (entries > 1) begin
        expect_record(after + 1, frame + 2, untagged_bytes / 4, 0, 1);
        outcome(1, frame + 2, untagged_bytes / 4, untagged_bytes / 4);
      end

      // The build after the next strobe regrants that rest
      tb_dsc_top.next_frame();
      tb_dsc_top.settle();
      expect_record(after + 2, frame + 3, regrant_words, 0);
      outcome(0, frame + 3, regrant_words, regrant_words - FIXED);
      tb_dsc_top.next_frame();
      tb_dsc_top.next_frame();
      tb_dsc_top.settle();
      expect_record(after + 3, frame + 4, FIXED, 0);
      expect_record(after + 4, frame + 5, FIXED, 0);

      // NO BYTE GRANTED TWICE
      // Bytes granted are delivered by the outcomes once each. The held list's
      // exposure is replaced by the repeat, or times out when the held list
      // is a repeat of an earlier frame, so its bytes are flushed.
      granted += held_words + (carry_bytes / 4 + FIXED) + FIXED + regrant_words + 2 * FIXED;
      tb_dsc_top.expect_ledger(0, slot_bytes + carry_bytes, HELD_REPORTS * HELD_BYTES, 0,
                               "at the end", HELD_REPORTS * HELD_BYTES + slot_bytes + carry_bytes);
      expect_granted(0, granted);
      if (entries > 1) begin
        tb_dsc_top.expect_ledger(1, untagged_bytes, 0, 0, "at the end", untagged_bytes);
        expect_granted(1, untagged_bytes / 4);
      end
      tb_dsc_top.expect_counter(CNT_DEADLINE_MISS, 32'(misses));
      tb_dsc_top.expect_counter(CNT_RESYNC, 32'd1);
      tb_dsc_top.expect_counter(CNT_ADV_BANK_FULL, 32'd0);
      tb_dsc_top.expect_counter(CNT_OUT_DUPLICATE, 32'd0);
      tb_dsc_top.expect_counter(CNT_OUT_UNKNOWN, 32'd0);
      tb_dsc_top.print_ledger_totals(entries);
      tb_dsc_top.expect_queues_empty(entries);
      tb_dsc_top.finish_test();
    end
  end

endmodule
