module test_held_strobes;

  import dsc_tb_pkg::*;

  int entries;

  // LISTS SENT
  bit watching = 0;

  always @(posedge tb_dsc_top.clk) if (watching) tb_dsc_top.sent.sample();

  // REPORTS
  // Reports for frames up to `last` only, each early enough in its frame to
  // fit a slot of that frame, so the builds after `last` schedule no bytes
  task automatic reports_up_to(bit [31:0] last, int count);
    tb_config_t c;
    int k_low, ahead, entry, last_start;
    c = tb_dsc_top.active_config();
    k_low = (tb_dsc_top.LOOKAHEAD + 1 < 3) ? tb_dsc_top.LOOKAHEAD + 1 : 3;
    ahead = frame_diff(last, tb_dsc_top.current_frame);
    if (ahead > tb_dsc_top.LOOKAHEAD + 1) ahead = tb_dsc_top.LOOKAHEAD + 1;
    if (ahead < k_low) return;
    repeat (count) begin
      entry = $urandom_range(entries - 1);
      last_start = int'(c.fh_phase[entry]) + (int'(c.fh_splits[entry]) - 1) * int'(c.fh_spacing[entry]);
      tb_dsc_top.report_at(entry, tb_dsc_top.current_frame + $urandom_range(ahead, k_low),
                           $urandom_range(last_start - 8), $urandom_range(400, 1));
    end
  endtask

  // STROBES OVER THE HELD LIST
  // The spacing is the usual one. The first of these strobes is open because
  // no list was owed at the strobe before it, and the scoreboard treats the
  // later normal ones as open on its own.
  task automatic held_strobe(bit [31:0] number, bit open_timing);
    tb_dsc_top.strobe_while_held(number, 0, -1, open_timing);
    if (tb_dsc_top.rec_tvalid !== 1'b1 || tb_dsc_top.rec_tready !== 1'b0)
      tb_dsc_top.tb_fail($sformatf("strobe %0d: the held list's beat is not waiting (TVALID %b TREADY %b)",
                                   number, tb_dsc_top.rec_tvalid, tb_dsc_top.rec_tready));
  endtask

  // EXPECTED LISTS
  // A list built for frame f: every record carries f and no REPEAT, MISS or
  // EMPTY
  function automatic void expect_built(string what, tb_list_t list, bit [31:0] frame);
    int stray;
    stray = stray_record(list, frame);
    if (stray >= 0)
      tb_dsc_top.tb_fail($sformatf("%s: the test expected the built list of frame %0d, record %0d is %s",
                                   what, frame, stray, record_text(list.records[stray])));
    else if (list.records.size() == 0)
      tb_dsc_top.tb_fail($sformatf("%s: no record", what));
  endfunction

  // The missed list of frame f: the pinned and quiet records of `source`
  // with FRAME f and REPEAT and MISS, or the empty record with EMPTY and
  // MISS if it has none
  function automatic void expect_repeat(string what, tb_list_t list, tb_list_t source,
                                        bit [31:0] frame);
    tb_record_t want[$];
    tb_record_t record;
    foreach (source.records[r])
      if (rec_flags(source.records[r])[FLAG_PINNED] || rec_flags(source.records[r])[FLAG_QUIET]) begin
        record = source.records[r];
        record[127:96] = frame;
        record[56+FLAG_REPEAT] = 1'b1;
        record[56+FLAG_MISS] = 1'b1;
        want.push_back(record);
      end
    if (want.size() == 0) begin
      record = empty_record(frame);
      record[56+FLAG_MISS] = 1'b1;
      want.push_back(record);
    end
    if (list.records.size() != want.size()) begin
      tb_dsc_top.tb_fail($sformatf("%s: %0d records, the test expected a repeat of %0d for frame %0d (%s)",
                                   what, list.records.size(), want.size(), frame,
                                   list_summary(list)));
      return;
    end
    foreach (want[r])
      if (list.records[r] != want[r]) begin
        tb_dsc_top.tb_fail($sformatf("%s: record %0d is %s, the test expected %s", what, r,
                                     record_text(list.records[r]), record_text(want[r])));
        return;
      end
  endfunction

  function automatic void expect_empty(string what, tb_list_t list, bit [31:0] frame);
    if (list.records.size() != 1 || list.records[0] != empty_record(frame))
      tb_dsc_top.tb_fail($sformatf("%s: the test expected the empty record of frame %0d, seen %s",
                                   what, frame, list_summary(list)));
  endfunction

  // Words of entry 0 in every list sent, against its GRANTED statistics word
  task automatic check_granted();
    longint words, granted;
    words = tb_dsc_top.sent.granted_words(0);
    tb_dsc_top.read_granted(0, granted);
    if (granted != words)
      tb_dsc_top.tb_fail($sformatf("entry 0: GRANTED %0d words, its records in the lists sent hold %0d",
                                   granted, words));
  endtask

  function automatic bit is_resync(bit [31:0] numbers[$], int k, bit [31:0] held_frame);
    return numbers[k] != ((k == 0) ? held_frame : numbers[k-1]) + 32'd1;
  endfunction

  initial if (tb_dsc_top.selected("held_strobes")) begin
    int base, trailing, traffic_reports;
    bit traffic, last_resync;
    bit [31:0] frame, last_held, misses_before, resyncs_before, resyncs;
    bit [31:0] numbers[$];
    tb_list_t held_list, next_list, last_list;

    // Variant 0: four normal strobes over the held list; 1: eight; 2: three
    // and a resync back to the held list's frame; 3: five; 4: five with
    // reports during the hold; 5: four with reports during the hold; 6: one,
    // a resync ten frames on and two more, with reports during the hold
    traffic = tb_dsc_top.variant inside {4, 5, 6};
    entries = tb_dsc_top.FH_ALLOCS;
    traffic_reports = (entries < 4) ? 6 : 2 * entries;
    watching = 1;
    tb_dsc_top.bring_up_held(entries, traffic);

    // Reports go into the held frame and the frames before it only, so
    // without traffic the builds started during the hold schedule no bytes
    tb_dsc_top.next_frame();
    frame = tb_dsc_top.current_frame + tb_dsc_top.LOOKAHEAD + 2;
    while (frame_diff(frame - 1, tb_dsc_top.current_frame) > 0) begin
      reports_up_to(frame, 2 * entries);
      tb_dsc_top.next_frame();
    end
    tb_dsc_top.settle();
    tb_dsc_top.read_counter(CNT_DEADLINE_MISS, misses_before);
    tb_dsc_top.read_counter(CNT_RESYNC, resyncs_before);

    case (tb_dsc_top.variant)
      1: for (int k = 1; k <= 8; k++) numbers.push_back(frame + 32'(k));
      2: numbers = '{frame + 1, frame + 2, frame + 3, frame};
      3, 4: for (int k = 1; k <= 5; k++) numbers.push_back(frame + 32'(k));
      6: numbers = '{frame + 1, frame + 10, frame + 11, frame + 12};
      default: for (int k = 1; k <= 4; k++) numbers.push_back(frame + 32'(k));
    endcase
    resyncs = 0;
    trailing = 0;
    foreach (numbers[k]) begin
      if (is_resync(numbers, k, frame)) begin
        resyncs++;
        trailing = 0;
      end else begin
        trailing++;
      end
    end
    last_resync = is_resync(numbers, numbers.size() - 1, frame);

    // The framer takes no beat of the list of `frame`
    base = tb_dsc_top.sent.lists.size();
    tb_dsc_top.hold_next_list();
    foreach (numbers[k]) begin
      held_strobe(numbers[k], k == 0);
      if (traffic) tb_dsc_top.hold_traffic(traffic_reports, entries);
    end
    last_held = tb_dsc_top.current_frame;

    // Every build after the held strobes has ended before the framer takes
    // the list
    tb_dsc_top.wait_held_builds();
    if (tb_dsc_top.sent.lists.size() != base)
      tb_dsc_top.tb_fail($sformatf("%0d lists moved while the framer held TREADY low",
                                   tb_dsc_top.sent.lists.size() - base));
    tb_dsc_top.framer.ready_mode = READY_RANDOM;

    tb_dsc_top.next_frame();
    for (int n = 0; n < 2; n++) begin
      tb_dsc_top.random_reports(2 * entries);
      tb_dsc_top.next_frame();
    end
    // The outcomes of the lists around the hold come within two strobes
    if (traffic) repeat (3) tb_dsc_top.next_frame();
    tb_dsc_top.settle();

    // WHAT EACH STROBE GOT
    // The held list is finished. Each held strobe but the last was passed
    // before its list began and got none. A build that started while the
    // held list streamed and another ended build waited had no buffer, so
    // the builds after the held strobe, or after a resync among the held
    // strobes, alternate between kept and discarded.
    if (tb_dsc_top.sent.lists.size() < base + 3) begin
      tb_dsc_top.tb_fail($sformatf("%0d lists after the held strobes, the test expected at least 3",
                                   tb_dsc_top.sent.lists.size() - base));
    end else begin
      held_list = tb_dsc_top.sent.lists[base];
      next_list = tb_dsc_top.sent.lists[base+1];
      last_list = tb_dsc_top.sent.lists[base+2];
      expect_built($sformatf("held list of frame %0d", frame), held_list, frame);
      if (last_resync) begin
        expect_empty($sformatf("list after the hold, resync to %0d", last_held), next_list,
                     last_held);
        expect_built($sformatf("list of strobe %0d", last_held + 1), last_list, last_held + 1);
      end else if (trailing % 2 == 0) begin
        expect_repeat($sformatf("list of strobe %0d", last_held), next_list, held_list, last_held);
        expect_built($sformatf("list of strobe %0d", last_held + 1), last_list, last_held + 1);
      end else begin
        expect_built($sformatf("list of strobe %0d", last_held), next_list, last_held);
        expect_repeat($sformatf("list of strobe %0d", last_held + 1), last_list, next_list,
                      last_held + 1);
      end
      foreach (tb_dsc_top.sent.lists[l])
        if (l >= base && tb_dsc_top.sent.lists[l].port != 1'b0)
          tb_dsc_top.tb_fail($sformatf("list %0d after the hold on port %0d", l - base,
                                       tb_dsc_top.sent.lists[l].port));
    end

    // Every strobe passed before its list began counts one miss, and so does
    // the strobe whose build was discarded for want of a buffer
    tb_dsc_top.expect_counter(CNT_DEADLINE_MISS, misses_before + 32'(numbers.size()) -
                              32'(last_resync));
    tb_dsc_top.expect_counter(CNT_RESYNC, resyncs_before + resyncs);
    tb_dsc_top.expect_counter(CNT_STROBE_EARLY, 32'd0);
    check_granted();
    if (traffic) tb_dsc_top.print_ledger_totals(entries);
    $display("held list of frame %0d: %0d records, %0d strobes over it, %0d lists checked after it",
             frame, held_list.records.size(), numbers.size(), tb_dsc_top.sent.lists.size() - base);
    tb_dsc_top.finish_test();
  end

endmodule
