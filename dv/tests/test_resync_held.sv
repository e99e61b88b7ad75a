module test_resync_held;

  import dsc_tb_pkg::*;

  localparam bit [31:0] FIRST_FRAME = 100;
  localparam int BEST_EFFORT = 4;

  int entries;
  int first_best_effort;

  // LISTS SENT
  bit watching = 0;

  always @(posedge tb_dsc_top.clk) if (watching) tb_dsc_top.sent.sample();

  // SET-UP
  // Every fronthaul entry with two slots, 4 fixed words and a regrant bound
  // (2,000 bytes unless given), and BEST_EFFORT backlogged best-effort
  // entries after them, each with a status report. The deadline is 0 at
  // every strobe.
  task automatic set_up(input bit [31:0] first, input int regrant_bound = 2000);
    entries = tb_dsc_top.FH_ALLOCS;
    first_best_effort = tb_dsc_top.FH_ALLOCS;
    watching = 1;
    tb_dsc_top.reset_deadline_zero();
    tb_dsc_top.default_config(entries, 2, first);
    for (int i = 0; i < entries; i++) begin
      tb_dsc_top.cfg.fh_fixed[i] = 16'd4;
      tb_dsc_top.cfg.fh_regrant[i] = 24'(regrant_bound);
    end
    tb_dsc_top.write_config(1);
    for (int k = 0; k < BEST_EFFORT; k++) begin
      tb_dsc_top.write_alloc(first_best_effort + k, 14'(3000 + k), 8'(k % tb_dsc_top.ONUS),
                             2'(k % 4), 2'(k % 3), 1, 16'd16, 16'd400, 8'(1 + k));
      tb_dsc_top.receiver.onus.arrive_best_effort(first_best_effort + k, 20000);
    end
    tb_dsc_top.commit(first);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = first - 1;
  endtask

  task automatic best_effort_status();
    int index;
    for (int k = 0; k < BEST_EFFORT; k++) begin
      index = first_best_effort + k;
      tb_dsc_top.receiver.send_status_report(16'(index << 7), tb_dsc_top.current_frame + 1,
                                             24'(tb_dsc_top.receiver.onus.backlog[index]));
    end
  endtask

  task automatic best_effort_arrivals();
    for (int k = 0; k < BEST_EFFORT; k++)
      if ($urandom_range(2) == 0)
        tb_dsc_top.receiver.onus.arrive_best_effort(first_best_effort + k, $urandom_range(3000));
  endtask

  // Strobe over the held list, checked to find its beat still waiting
  task automatic held_strobe(input bit [31:0] number, input bit open_timing);
    tb_dsc_top.strobe_while_held(number, -1, -1, open_timing);
    if (tb_dsc_top.rec_tvalid !== 1'b1 || tb_dsc_top.rec_tready !== 1'b0)
      tb_dsc_top.tb_fail($sformatf("strobe %0d: the held list's beat is not waiting (TVALID %b TREADY %b)",
                                   number, tb_dsc_top.rec_tvalid, tb_dsc_top.rec_tready));
  endtask

  // EXPECTED LISTS
  function automatic bit pinned_of_entry_zero(input tb_record_t record);
    return rec_flags(record)[FLAG_PINNED] && rec_entry(record) == 0;
  endfunction

  function automatic void expect_built(int k, bit [31:0] frame);
    tb_list_t list;
    int stray;
    if (k >= tb_dsc_top.sent.lists.size()) begin
      tb_dsc_top.tb_fail($sformatf("no list %0d, the test expected the built list of frame %0d", k,
                                   frame));
      return;
    end
    list = tb_dsc_top.sent.lists[k];
    stray = stray_record(list, frame);
    if (list.records.size() == 0) tb_dsc_top.tb_fail($sformatf("list %0d has no record", k));
    else if (stray >= 0)
      tb_dsc_top.tb_fail($sformatf("list %0d: the test expected the built list of frame %0d, record %0d is %s",
                                   k, frame, stray, record_text(list.records[stray])));
  endfunction

  // STATISTICS
  // GRANTED of every Alloc-ID index against the sizes of its records in the
  // lists sent since reset, quiet windows and empty records aside. USED and
  // UNUSED are read too, and the scoreboard compares every word with the
  // model.
  task automatic check_statistics();
    longint granted;
    bit [31:0] low, high;
    bit [15:0] base;
    for (int a = 0; a < first_best_effort + BEST_EFFORT; a++) begin
      granted = tb_dsc_top.sent.granted_words(a);
      base = TABLE_STATISTICS + 16'(32 * a);
      tb_dsc_top.read(base, low);
      tb_dsc_top.read(base + 16'd4, high);
      if ({high, low} != 64'(granted))
        tb_dsc_top.tb_fail($sformatf("index %0d: GRANTED %0d words, its records in the lists sent hold %0d",
                                     a, {high, low}, granted));
      for (int k = 8; k < 24; k += 4) tb_dsc_top.read(base + 16'(k), low);
    end
  endtask

  function automatic void expect_ports();
    foreach (tb_dsc_top.sent.lists[l])
      if (tb_dsc_top.sent.lists[l].port != 1'b0)
        tb_dsc_top.tb_fail($sformatf("list %0d (%s) on port 1", l,
                                     list_summary(tb_dsc_top.sent.lists[l])));
  endfunction

  // STROBES OVER A HELD LIST, THEN A RESYNC BACK
  // Strobe 103's list is held from its first beat while the strobes
  // `numbers` come. All but the last are replaced before their lists begin,
  // and the last is a resync back to 104. Once the framer takes the lists
  // again, 103 ends, then the empty record of 104, and 105 to 107 follow with
  // the framer ready. Reports come before the hold and after every held
  // strobe but the last, so the builds started during the hold hold bytes.
  typedef bit [31:0] numbers_t[$];

  // With one fronthaul entry the reports of the dropped case are fixed, two
  // after each strobe from 100 to 107 but the resync, as {frame, word, bytes}
  bit fixed_reports = 0;
  int fixed_table[7][2][3] = '{
      '{'{103, 11633, 863}, '{103, 34157, 9}},
      '{'{104, 26550, 932}, '{104, 23852, 166}},
      '{'{105, 23758, 993}, '{105, 12268, 1048}},
      '{'{106, 36713, 52}, '{107, 36592, 467}},
      '{'{108, 29068, 50}, '{108, 19328, 997}},
      '{'{109, 18376, 17}, '{109, 384, 764}},
      '{'{110, 35755, 1093}, '{110, 33154, 885}}};
  int fixed_row = 0;

  task automatic reports_after_strobe(input bit held);
    if (!fixed_reports) begin
      if (held) tb_dsc_top.hold_traffic(2 * entries, entries);
      else tb_dsc_top.random_reports(2 * entries);
      return;
    end
    for (int k = 0; k < 2; k++)
      tb_dsc_top.report_at(0, fixed_table[fixed_row][k][0], fixed_table[fixed_row][k][1],
                           fixed_table[fixed_row][k][2]);
    fixed_row++;
  endtask

  // Entry 0 has one slot, at word 16 with 4 fixed words, so the build of Y
  // grants the carry of the bank of Y - 1 and the regrant. The build of 104
  // schedules the 872 bytes carried from 103 and is discarded at the resync,
  // where they wait for the empty record of 104. The build of 105 started
  // before the resync is discarded too, and its 1,098 bytes carried from 104
  // reach the backlog at once. So 105 grants the 2,041 bytes carried from its
  // own bank with a regrant of 1,098, 106 the regrant of 872 alone, and 107
  // the 52 bytes carried from 106.
  function automatic void expect_fixed_sizes(int base);
    int sizes[3] = '{789, 222, 17};
    for (int k = 0; k < 3; k++) begin
      int seen;
      seen = -1;
      if (base + 2 + k < tb_dsc_top.sent.lists.size())
        foreach (tb_dsc_top.sent.lists[base+2+k].records[r])
          if (pinned_of_entry_zero(tb_dsc_top.sent.lists[base+2+k].records[r]))
            seen = rec_size(tb_dsc_top.sent.lists[base+2+k].records[r]);
      if (seen != sizes[k])
        tb_dsc_top.tb_fail($sformatf("list of %0d: entry 0 has %0d words, the test expected %0d",
                                     FIRST_FRAME + 5 + k, seen, sizes[k]));
    end
  endfunction

  task automatic held_resync_back(input numbers_t numbers);
    bit [31:0] misses_before, resyncs_before;
    int base;
    set_up(FIRST_FRAME);

    tb_dsc_top.next_frame();
    best_effort_status();
    repeat (2) begin
      reports_after_strobe(0);
      tb_dsc_top.next_frame();
    end
    reports_after_strobe(0);
    tb_dsc_top.settle();
    tb_dsc_top.read_counter(CNT_DEADLINE_MISS, misses_before);
    tb_dsc_top.read_counter(CNT_RESYNC, resyncs_before);

    base = tb_dsc_top.sent.lists.size();
    tb_dsc_top.hold_next_list();
    if (tb_dsc_top.current_frame != FIRST_FRAME + 3)
      tb_dsc_top.tb_fail($sformatf("the held list is for strobe %0d", tb_dsc_top.current_frame));
    foreach (numbers[k]) begin
      held_strobe(numbers[k], k == 0);
      if (k < numbers.size() - 1) reports_after_strobe(1);
    end
    tb_dsc_top.wait_held_builds();
    if (tb_dsc_top.sent.lists.size() != base)
      tb_dsc_top.tb_fail($sformatf("%0d lists moved while the framer held TREADY low",
                                   tb_dsc_top.sent.lists.size() - base));
    tb_dsc_top.framer.ready_mode = READY_RANDOM;
    tb_dsc_top.framer.ready_percent = 100;

    for (int n = 0; n < 3; n++) begin
      tb_dsc_top.next_frame();
      reports_after_strobe(0);
      best_effort_arrivals();
    end
    tb_dsc_top.settle();

    if (tb_dsc_top.sent.lists.size() != base + 5)
      tb_dsc_top.tb_fail($sformatf("%0d lists from strobe %0d on, the test expected 5",
                                   tb_dsc_top.sent.lists.size() - base, FIRST_FRAME + 3));
    expect_built(base, FIRST_FRAME + 3);
    tb_dsc_top.expect_sent_empty(base + 1, FIRST_FRAME + 4);
    for (int k = 0; k < 3; k++) expect_built(base + 2 + k, FIRST_FRAME + 5 + k);
    expect_ports();
    if (fixed_reports) expect_fixed_sizes(base);

    // Every held strobe but the resync was passed before its list began
    tb_dsc_top.expect_counter(CNT_DEADLINE_MISS, misses_before + 32'(numbers.size() - 1));
    tb_dsc_top.expect_counter(CNT_RESYNC, resyncs_before + 32'd1);
    tb_dsc_top.expect_counter(CNT_STROBE_EARLY, 32'd0);
    tb_dsc_top.print_ledger_totals(entries);
    check_statistics();
    $display("lists from strobe %0d on:", FIRST_FRAME + 3);
    for (int k = base; k < tb_dsc_top.sent.lists.size(); k++)
      $display("  %s", list_summary(tb_dsc_top.sent.lists[k]));
  endtask

  // RANDOM HOLDS
  // The framer holds a list, from its first beat or part-way, while two to
  // five strobes come. Each of them is the next number, a resync back to a
  // number from three before the held one to the current one, or a resync
  // forward. The framer then takes the lists again once every build started
  // during the hold has surely ended. Between holds there are normal strobes
  // and plain resyncs under random backpressure.
  int unsigned resyncs;
  int unsigned held_resyncs_back;
  int unsigned forced_resyncs_back;
  int unsigned held_resyncs_forward;
  int unsigned holds;

  task automatic strobe_number(input bit [31:0] number, input bit held, input bit open_timing);
    string kind;
    kind = "";
    if (number != tb_dsc_top.current_frame + 1) begin
      kind = " (resync)";
      resyncs++;
    end
    if (held) kind = {kind, " over the held list"};
    $display("strobe %0d%s, %0d lists so far", number, kind, tb_dsc_top.sent.lists.size());
    if (held) begin
      tb_dsc_top.strobe_while_held(number, -1, -1, open_timing);
      tb_dsc_top.hold_traffic($urandom_range(2 * entries), entries);
    end else begin
      tb_dsc_top.strobe_frame(number);
      tb_dsc_top.random_reports($urandom_range(2 * entries));
    end
    best_effort_arrivals();
  endtask

  // Half the resyncs back go to a number strobed over the held list, which
  // may still be open as a strobe chosen for no list
  function automatic bit [31:0] resync_number(input bit [31:0] held_frame, input bit back);
    int span;
    if (!back) return tb_dsc_top.current_frame + 32'($urandom_range(tb_dsc_top.LOOKAHEAD + 4, 2));
    span = frame_diff(tb_dsc_top.current_frame, held_frame);
    if (span < 0) span = 0;
    if (span > 0 && $urandom_range(1)) return held_frame + 32'($urandom_range(span, 1));
    return tb_dsc_top.current_frame - 32'($urandom_range(span + 3));
  endfunction

  task automatic random_ready();
    tb_dsc_top.framer.ready_mode = READY_RANDOM;
    tb_dsc_top.framer.ready_percent = $urandom_range(100, 10);
  endtask

  // The strobe before the held one comes with no list owed, so that the
  // scoreboard knows the held list's strobe before its first record moves.
  // With back_due set, one held strobe at a random place is a resync back.
  task automatic hold_episode(input bit back_due);
    bit [31:0] held_frame, number;
    int strobes, choice, records, forced_back;
    tb_dsc_top.settle();
    strobe_number(tb_dsc_top.current_frame + 1, 0, 0);
    tb_dsc_top.settle();
    tb_dsc_top.hold_next_list();
    held_frame = tb_dsc_top.current_frame;
    records = 0;
    if ($urandom_range(1) && tb_dsc_top.scoreboard.expected.size() == 1 &&
        tb_dsc_top.scoreboard.expected[0].records.size() > 1) begin
      records = $urandom_range(tb_dsc_top.scoreboard.expected[0].records.size() - 1, 1);
      tb_dsc_top.framer.ready_from = 0;
      tb_dsc_top.framer.ready_beats = 2 * records;
      tb_dsc_top.framer.ready_mode = READY_COUNT;
      while (tb_dsc_top.framer.ready_beats != 0) @(posedge tb_dsc_top.clk);
      tb_dsc_top.framer.ready_mode = READY_STALL;
    end
    $display("list of %0d held after %0d records", held_frame, records);
    holds++;

    strobes = $urandom_range(5, 2);
    forced_back = back_due ? $urandom_range(strobes - 1) : -1;
    for (int k = 0; k < strobes; k++) begin
      if (k == forced_back) begin
        choice = 5;  // resync back
        forced_resyncs_back++;
      end else begin
        choice = $urandom_range(9);
      end
      if (choice < 5) begin
        number = tb_dsc_top.current_frame + 1;
      end else if (choice < 8) begin
        number = resync_number(held_frame, 1);
        held_resyncs_back++;
      end else begin
        number = resync_number(held_frame, 0);
        held_resyncs_forward++;
      end
      strobe_number(number, 1, k == 0);
    end

    tb_dsc_top.wait_held_builds();
    random_ready();
  endtask

  task automatic random_holds();
    int frames;
    bit [31:0] resyncs_before;
    frames = tb_dsc_top.frame_count(40);
    resyncs = 0;
    holds = 0;
    held_resyncs_back = 0;
    forced_resyncs_back = 0;
    held_resyncs_forward = 0;
    set_up($urandom());
    tb_dsc_top.du.stream.gap_percent = 20;
    tb_dsc_top.receiver.stream.gap_percent = 20;
    tb_dsc_top.next_frame();
    best_effort_status();
    tb_dsc_top.random_reports(2 * entries);
    tb_dsc_top.settle();
    tb_dsc_top.read_counter(CNT_RESYNC, resyncs_before);
    random_ready();

    // A run with no resync back over a held list by half its frames makes
    // one in its next hold, and runs on past its frames until it has.
    while (tb_dsc_top.frames_run < frames || held_resyncs_back == 0) begin
      case ($urandom_range(9))
        0, 1, 2, 3: begin
          strobe_number(tb_dsc_top.current_frame + 1, 0, 0);
          if ($urandom_range(3) == 0) random_ready();
        end
        4: strobe_number(resync_number(tb_dsc_top.current_frame, $urandom_range(1)), 0, 0);
        default: hold_episode(held_resyncs_back == 0 && tb_dsc_top.frames_run >= frames / 2);
      endcase
    end

    // Outcomes of the last lists
    random_ready();
    repeat (3) strobe_number(tb_dsc_top.current_frame + 1, 0, 0);
    tb_dsc_top.settle();

    tb_dsc_top.expect_counter(CNT_RESYNC, resyncs_before + 32'(resyncs));
    tb_dsc_top.print_ledger_totals(entries);
    check_statistics();
    expect_ports();
    $display("%0d holds with %0d resyncs back (%0d of them forced) and %0d forward among the held strobes, %0d resyncs in all, %0d lists",
             holds, held_resyncs_back, forced_resyncs_back, held_resyncs_forward, resyncs,
             tb_dsc_top.sent.lists.size());
    if (held_resyncs_back == 0) tb_dsc_top.tb_fail("no resync back over a held list");
  endtask

  // A RESYNC FAR BACK OVER A HELD LIST
  // Lists 91 to 101 are sent with their outcomes coming in. The list of 102
  // is held while a resync goes back to 96, six frames, more than
  // OUTCOME_FRAMES, and strobe 97 replaces it. Once the framer takes the
  // lists again and the inputs are quiet, strobes 98 to 100 follow.
  task automatic held_resync_far_back();
    int base;
    set_up(FIRST_FRAME - 10);
    tb_dsc_top.next_frame();
    best_effort_status();
    while (tb_dsc_top.current_frame != FIRST_FRAME + 1)
      strobe_number(tb_dsc_top.current_frame + 1, 0, 0);
    tb_dsc_top.settle();
    base = tb_dsc_top.sent.lists.size();
    tb_dsc_top.hold_next_list();
    strobe_number(FIRST_FRAME - 4, 1, 1);
    strobe_number(FIRST_FRAME - 3, 1, 0);
    tb_dsc_top.wait_held_builds();
    tb_dsc_top.framer.ready_mode = READY_RANDOM;
    tb_dsc_top.framer.ready_percent = 100;
    tb_dsc_top.settle();
    repeat (3) strobe_number(tb_dsc_top.current_frame + 1, 0, 0);
    tb_dsc_top.settle();

    if (tb_dsc_top.sent.lists.size() != base + 5)
      tb_dsc_top.tb_fail($sformatf("%0d lists from strobe %0d on, the test expected 5",
                                   tb_dsc_top.sent.lists.size() - base, FIRST_FRAME + 2));
    expect_built(base, FIRST_FRAME + 2);
    expect_ports();
    tb_dsc_top.expect_counter(CNT_RESYNC, 32'd1);
    tb_dsc_top.print_ledger_totals(entries);
    check_statistics();
    for (int k = base; k < tb_dsc_top.sent.lists.size(); k++)
      $display("  %s", list_summary(tb_dsc_top.sent.lists[k]));
  endtask

  // AN EXPOSURE SETTLED WHILE ITS LIST IS HELD
  // List L1 of 103 is sent and the outcomes of entry 0 are kept back, while
  // those of the other entries close their exposures of L1. Entry 0 has one
  // report of SETTLED_BYTES past its slots, for 104. A resync to 102 builds
  // 103 again, with the carry of the discarded build of 104, and the list L2
  // of that build is held once every record of entry 0 has moved, so L2
  // replaces the exposure of entry 0 for 103. The outcomes of L1 for entry
  // 0, each a missing burst, then meet L2's exposure, and every tag of entry
  // 0 is received while L2 is still being sent.
  //
  // With hold_after_first set, L2 is held after the first record of entry 0
  // instead. A tag of entry 0 whose record in L2 is still to come is not in
  // the exposure yet, so the outcome of L1 for it is OUT_UNKNOWN and the tag
  // stays outstanding once its record is sent.
  localparam int SETTLED_BYTES = 800;

  int held_list;
  int unsent_tags;  // tags of entry 0 in L2 after the hold
  bit [31:0] flushed_before, outstanding_before, timeouts_before;

  task automatic settle_in_held_list(input bit [31:0] frame, input int regrant_bound,
                                     input bit hold_after_first = 0);
    int first_list, records, expected_unknown;
    bit sent_tags[int];
    bit [31:0] unknown_before, unknown_after;
    tb_record_t record;
    set_up(FIRST_FRAME, regrant_bound);

    // L1, the outcomes of entry 0 kept back
    tb_dsc_top.next_frame();
    best_effort_status();
    tb_dsc_top.next_frame();
    tb_dsc_top.next_frame();
    tb_dsc_top.report_at(0, frame + 1, 20000, SETTLED_BYTES);
    tb_dsc_top.settle();
    tb_dsc_top.receiver.send_outcomes = 0;
    first_list = tb_dsc_top.sent.lists.size();
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    tb_dsc_top.receiver.send_outcomes = 1;
    expect_built(first_list, frame);
    if (first_list < tb_dsc_top.sent.lists.size())
      foreach (tb_dsc_top.sent.lists[first_list].records[r]) begin
        record = tb_dsc_top.sent.lists[first_list].records[r];
        if (rec_flags(record)[FLAG_PINNED] && rec_entry(record) != 0)
          tb_dsc_top.receiver.send_outcome(rec_tag(record), frame, 0, rec_size(record), 16'd0);
      end

    // L2 held after the last record of entry 0
    tb_dsc_top.strobe_frame(frame - 1);
    tb_dsc_top.settle();
    held_list = tb_dsc_top.sent.lists.size();
    tb_dsc_top.hold_next_list();
    records = 0;
    unsent_tags = 0;
    if (tb_dsc_top.scoreboard.expected.size() != 0)
      foreach (tb_dsc_top.scoreboard.expected[0].records[r]) begin
        record = tb_dsc_top.scoreboard.expected[0].records[r];
        if (!pinned_of_entry_zero(record)) continue;
        if (records == 0 || !hold_after_first) records = r + 1;
        else unsent_tags++;
      end
    if (records == 0) tb_dsc_top.tb_fail("the held list has no record of entry 0");
    tb_dsc_top.framer.ready_from = 0;
    tb_dsc_top.framer.ready_beats = 2 * records;
    tb_dsc_top.framer.ready_mode = READY_COUNT;
    while (tb_dsc_top.framer.ready_beats != 0) @(posedge tb_dsc_top.clk);
    tb_dsc_top.framer.ready_mode = READY_STALL;
    @(posedge tb_dsc_top.clk);
    if (tb_dsc_top.sent.current.records.size() != records)
      tb_dsc_top.tb_fail($sformatf("%0d records of the held list moved, the test expected %0d",
                                   tb_dsc_top.sent.current.records.size(), records));
    foreach (tb_dsc_top.sent.current.records[r]) begin
      record = tb_dsc_top.sent.current.records[r];
      if (!pinned_of_entry_zero(record)) continue;
      sent_tags[rec_slot(record)] = 1;
      if (rec_slot(record) == 0 && rec_size(record) <= tb_dsc_top.cfg.fh_fixed[0])
        tb_dsc_top.tb_fail($sformatf("entry 0 carries no bytes in the held list: %s",
                                     record_text(record)));
    end

    // Outcomes of L1 for entry 0
    tb_dsc_top.read_counter(CNT_OUT_UNKNOWN, unknown_before);
    expected_unknown = 0;
    if (first_list < tb_dsc_top.sent.lists.size())
      foreach (tb_dsc_top.sent.lists[first_list].records[r]) begin
        record = tb_dsc_top.sent.lists[first_list].records[r];
        if (!pinned_of_entry_zero(record)) continue;
        tb_dsc_top.receiver.send_outcome(rec_tag(record), frame, 0, rec_size(record), 16'd0);
        if (!sent_tags.exists(rec_slot(record))) expected_unknown++;
      end
    while (!tb_dsc_top.receiver.stream.idle()) @(posedge tb_dsc_top.clk);
    tb_dsc_top.wait_cycles(16);
    tb_dsc_top.read_counter(CNT_OUT_UNKNOWN, unknown_after);
    if (unknown_after != unknown_before + 32'(expected_unknown))
      tb_dsc_top.tb_fail($sformatf("OUT_UNKNOWN rose by %0d at the outcomes of L1 for entry 0, the test expected %0d",
                                   unknown_after - unknown_before, expected_unknown));
    tb_dsc_top.read(TABLE_LEDGER + 16'd8, flushed_before);
    tb_dsc_top.read(TABLE_LEDGER + 16'd12, outstanding_before);
    tb_dsc_top.read_counter(CNT_OUT_TIMEOUT, timeouts_before);
  endtask

  // FLUSHED and OUTSTANDING of entry 0 from before the held strobes to after
  // L2's end, and the rise of OUT_TIMEOUT, one per entry with records in L2
  // and a tag outstanding when it timed out. Entry 0 has a tag outstanding
  // only if L2 was held ahead of some of its records, and then the timeout
  // flushes its SETTLED_BYTES, since the outcomes of L1 credited nothing.
  task automatic expect_settled_at_list_end(input bit timed_out);
    bit [31:0] flushed_after, outstanding_after, timeouts_after;
    int expected_timeouts, moved;
    tb_record_t record;
    tb_dsc_top.read(TABLE_LEDGER + 16'd8, flushed_after);
    tb_dsc_top.read(TABLE_LEDGER + 16'd12, outstanding_after);
    tb_dsc_top.read_counter(CNT_OUT_TIMEOUT, timeouts_after);
    $display("entry 0 at the end of the held list: FLUSHED %0d -> %0d, OUTSTANDING %0d -> %0d",
             flushed_before, flushed_after, outstanding_before, outstanding_after);
    moved = (timed_out && unsent_tags != 0) ? SETTLED_BYTES : 0;
    if (flushed_after != flushed_before + 32'(moved) ||
        outstanding_after != outstanding_before - 32'(moved))
      tb_dsc_top.tb_fail($sformatf("the end of the held list flushed %0d bytes of entry 0 and took %0d from OUTSTANDING, the test expected %0d",
                                   flushed_after - flushed_before,
                                   outstanding_before - outstanding_after, moved));

    expected_timeouts = (moved != 0) ? 1 : 0;
    if (timed_out && held_list < tb_dsc_top.sent.lists.size())
      for (int i = 1; i < entries; i++)
        if (tb_dsc_top.sent.entry_record(held_list, i, record)) expected_timeouts++;
    if (timeouts_after != timeouts_before + 32'(expected_timeouts))
      tb_dsc_top.tb_fail($sformatf("OUT_TIMEOUT rose by %0d at the end of the held list, the test expected %0d",
                                   timeouts_after - timeouts_before, expected_timeouts));
  endtask

  // L2 released, then L2 and one more list sent
  task automatic release_held_list(bit [31:0] frame, string next_list);
    tb_dsc_top.framer.ready_mode = READY_RANDOM;
    tb_dsc_top.framer.ready_percent = 100;
    tb_dsc_top.quiet_inputs();
    if (tb_dsc_top.sent.lists.size() != held_list + 2)
      tb_dsc_top.tb_fail($sformatf("%0d lists after the release, the test expected L2 and %s",
                                   tb_dsc_top.sent.lists.size() - held_list, next_list));
    expect_built(held_list, frame);
  endtask

  // A resync to 108 over the held list closes frame 103 by the timeout at
  // L2's end, but entry 0 has no tag outstanding, so its remaining bytes move
  // to the backlog with no OUT_TIMEOUT. The regrant bound is 0, so no build
  // takes the bytes and no bank is flushed. With hold_after_first set, the
  // second tag of entry 0 is still outstanding at L2's end on the default
  // build, so the timeout flushes the bytes of entry 0 with OUT_TIMEOUT.
  task automatic held_exposure_settled(input bit hold_after_first = 0);
    bit [31:0] frame, timeout_frame;
    frame = FIRST_FRAME + 3;
    timeout_frame = frame + 32'(tb_dsc_top.OUTCOME_FRAMES + 1);
    settle_in_held_list(frame, 0, hold_after_first);
    if (hold_after_first && tb_dsc_top.MAX_SPLITS > 1 && unsent_tags == 0)
      tb_dsc_top.tb_fail("no record of entry 0 in the held list after the hold");

    // Timeout of 103 while L2 is held
    held_strobe(timeout_frame, 1);
    tb_dsc_top.wait_held_builds();

    release_held_list(frame, $sformatf("the empty record of %0d", timeout_frame));
    expect_entry_zero_words(held_list, frame,
                            (SETTLED_BYTES + 3) / 4 + tb_dsc_top.cfg.fh_fixed[0], "the carry in L2");
    tb_dsc_top.expect_sent_empty(held_list + 1, timeout_frame);
    expect_settled_at_list_end(1);

    repeat (3) tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    tb_dsc_top.print_ledger_totals(entries);
    check_statistics();
    expect_ports();
  endtask

  // Words of the first pinned record of entry 0 in list k, which must be
  // slot 0 of frame `frame`
  function automatic void expect_entry_zero_words(int k, bit [31:0] frame, int words, string why);
    tb_record_t record;
    if (!tb_dsc_top.expect_sent_record(k, frame, 0, record)) return;
    if (rec_slot(record) != 0 || rec_size(record) != words)
      tb_dsc_top.tb_fail($sformatf("list of %0d: entry 0 has %0d words in slot %0d, the test expected %0d in slot 0 (%s)",
                                   frame, rec_size(record), rec_slot(record), words, why));
  endfunction

  // SETTLED BYTES REGRANTED AFTER THE HELD LIST
  // The set-up above with a nonzero regrant bound. The strobes `numbers` come
  // over L2, and the builds they start run while L2 is held, so none of them
  // may regrant the settled bytes. Those reach the backlog at L2's end, and
  // the first build started after it regrants min(SETTLED_BYTES, bound), the
  // next one the rest within the bound. With a resync to 108 among the
  // strobes, 103 is also timed out at L2's end.
  task automatic held_exposure_regranted(input numbers_t numbers, input int regrant_bound);
    bit [31:0] frame, last;
    bit timed_out;
    int fixed, first_regrant, second_regrant, base;
    frame = FIRST_FRAME + 3;
    last = numbers[numbers.size()-1];
    timed_out = 0;
    foreach (numbers[k])
      if (frame_diff(numbers[k], frame) > tb_dsc_top.OUTCOME_FRAMES) timed_out = 1;
    settle_in_held_list(frame, regrant_bound);
    fixed = tb_dsc_top.cfg.fh_fixed[0];

    foreach (numbers[k]) held_strobe(numbers[k], k == 0);
    tb_dsc_top.wait_held_builds();

    release_held_list(frame, $sformatf("the list of %0d", last));
    expect_entry_zero_words(held_list, frame, (SETTLED_BYTES + 3) / 4 + fixed, "the carry in L2");
    if (timed_out) tb_dsc_top.expect_sent_empty(held_list + 1, last);
    expect_settled_at_list_end(timed_out);

    // Lists of the build started during L2 and of the two after it
    base = tb_dsc_top.sent.lists.size();
    repeat (4) tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    first_regrant = SETTLED_BYTES < regrant_bound ? SETTLED_BYTES : regrant_bound;
    second_regrant = SETTLED_BYTES - first_regrant;
    if (second_regrant > regrant_bound) second_regrant = regrant_bound;
    expect_entry_zero_words(base, last + 1, fixed, "built during the held list, no regrant");
    expect_entry_zero_words(base + 1, last + 2, (first_regrant + 3) / 4 + fixed,
                            $sformatf("regrant of %0d bytes", first_regrant));
    expect_entry_zero_words(base + 2, last + 3, (second_regrant + 3) / 4 + fixed,
                            $sformatf("regrant of %0d bytes", second_regrant));

    tb_dsc_top.print_ledger_totals(entries);
    check_statistics();
    expect_ports();
  endtask

  // SETTLED BYTES AT A LIST END AFTER THE BUILD START
  // L2 is taken up to its last beat, and strobe `number` comes over it. A
  // COMMIT for number + 1, set up WINDOW_COMMIT cycles after the strobe, is
  // refused with PASSED, which shows at the ports that the build of
  // number + 1 has started. L2's last beat then moves before the advance hold
  // after the strobe ends, so that build leaves the settled bytes alone and
  // the build after it regrants them in slot 0 of entry 0, within the bound
  // of 2,000.
  //
  // Strobe 104 finds the build of 104 ended and waiting for its list, so the
  // build of 105 has no buffer and strobe 105 misses. A resync to 108 times
  // 103 out at L2's end and discards the build of 104, so the build of 109
  // is sent with the fixed words of entry 0 alone.
  localparam int WINDOW_COMMIT = 30;

  task automatic settled_after_build_start(input bit [31:0] number);
    bit [31:0] frame, status, unused;
    longint strobe_at, commit_done, list_end, release_at;
    bit write_error, read_error, resync;
    tb_record_t record;
    frame = FIRST_FRAME + 3;
    resync = number != frame + 1;
    settle_in_held_list(frame, 2000);
    tb_dsc_top.take_all_but_last();
    held_strobe(number, 0);
    strobe_at = tb_dsc_top.last_strobe_cycle;

    // COMMIT and its status during the advance hold, past the APB guard
    while (tb_dsc_top.now() < strobe_at + WINDOW_COMMIT) @(negedge tb_dsc_top.clk);
    tb_dsc_top.apb.access(1, REG_COMMIT, number + 1, 4'hF, unused, write_error, 1);
    commit_done = tb_dsc_top.now();
    @(negedge tb_dsc_top.clk);
    tb_dsc_top.apb.access(0, REG_COMMIT_STATUS, 32'h0, 4'h0, status, read_error, 1);
    tb_dsc_top.release_framer();
    while (tb_dsc_top.sent.lists.size() <= held_list) @(posedge tb_dsc_top.clk);
    list_end = tb_dsc_top.scoreboard.list_end_cycles[tb_dsc_top.scoreboard.list_end_cycles.size()-1];
    release_at = tb_dsc_top.scoreboard.adv_release_cycle;
    $display("strobe %0d in cycle %0d, COMMIT for %0d done in %0d (status 0x%08h), held list ended in %0d, advance hold ended in %0d",
             number, strobe_at, number + 1, commit_done, status, list_end, release_at);
    if (write_error || read_error)
      tb_dsc_top.tb_fail($sformatf("PSLVERR on the COMMIT (%b) or its status read (%b)",
                                   write_error, read_error));
    if (!status[COMMIT_REFUSED] || !status[COMMIT_REASON_PASSED])
      tb_dsc_top.tb_fail($sformatf("the COMMIT for %0d was not refused with PASSED (status 0x%08h), so the build of %0d had not started by cycle %0d",
                                   number + 1, status, number + 1, commit_done));
    if (release_at >= 0 && release_at <= list_end)
      tb_dsc_top.tb_fail($sformatf("the advance hold ended in cycle %0d, before the held list's end in cycle %0d",
                                   release_at, list_end));
    expect_built(held_list, frame);
    if (resync) begin
      tb_dsc_top.quiet_inputs();
      expect_settled_at_list_end(1);
    end

    // Lists of the strobe, of the build started during L2 and of the two after
    repeat (3) tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    if (tb_dsc_top.sent.lists.size() != held_list + 5)
      tb_dsc_top.tb_fail($sformatf("%0d lists from L2 on, the test expected 5",
                                   tb_dsc_top.sent.lists.size() - held_list));
    if (resync) begin
      tb_dsc_top.expect_sent_empty(held_list + 1, number);
      expect_entry_zero_words(held_list + 2, number + 1, tb_dsc_top.cfg.fh_fixed[0],
                              "built during the held list, no regrant");
    end else begin
      expect_built(held_list + 1, number);
      if (held_list + 2 < tb_dsc_top.sent.lists.size()) begin
        record = tb_dsc_top.sent.lists[held_list+2].records[0];
        if (!rec_flags(record)[FLAG_MISS])
          tb_dsc_top.tb_fail($sformatf("the list of %0d is not a miss: %s", number + 1,
                                       tb_dsc_top.sent.list_text(held_list + 2)));
      end
    end
    expect_entry_zero_words(held_list + 3, number + 2,
                            (SETTLED_BYTES + 3) / 4 + tb_dsc_top.cfg.fh_fixed[0],
                            "regrant of the settled bytes");
    tb_dsc_top.print_ledger_totals(entries);
    check_statistics();
    expect_ports();
  endtask

  initial if (tb_dsc_top.selected("resync_held")) begin
    case (tb_dsc_top.variant)
      1: random_holds();
      2: begin
        fixed_reports = tb_dsc_top.FH_ALLOCS == 1;
        held_resync_back('{FIRST_FRAME + 4, FIRST_FRAME + 4});
      end
      3: held_resync_far_back();
      4: held_exposure_settled();
      5: held_exposure_regranted('{FIRST_FRAME + 4, FIRST_FRAME + 5}, 500);
      6: held_exposure_regranted('{FIRST_FRAME + 4 + 32'(tb_dsc_top.OUTCOME_FRAMES)}, 24'hFFFFFF);
      7: held_exposure_settled(1);
      8: settled_after_build_start(FIRST_FRAME + 4);
      9: settled_after_build_start(FIRST_FRAME + 4 + 32'(tb_dsc_top.OUTCOME_FRAMES));
      default: held_resync_back('{FIRST_FRAME + 4, FIRST_FRAME + 5, FIRST_FRAME + 4});
    endcase
    tb_dsc_top.finish_test();
  end

endmodule
