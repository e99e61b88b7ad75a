module test_repeat_binding;

  import dsc_tb_pkg::*;

  localparam int LATE_MARGIN = 600;    // calibration strobe after the hold it waits for
  localparam int SEARCH_LOW = -400;    // boundary search, offsets from the calibrated hold end
  localparam int SEARCH_HIGH = 0;
  localparam bit [15:0] LONG_DEADLINE = 16'd20000;  // the build of n ends within it

  typedef struct {
    int     offset;
    bit     missed_before;  // strobe n - 1 missed
    bit     existed;        // the build of n was requested before strobe n
    bit     held;           // and the COMMIT held its start past the strobe
    bit     repeated;       // strobe n got the repeat with MISS
    longint hold_end;       // end of the advance hold after strobe n, from the strobe
    longint carry;          // entry 0's bytes carried from the build of n - 1
    bit     failed;
  } point_t;

  int     copy_bytes;       // entry 0's bytes in the list that the repeats copy
  int     commit_lead;      // COMMIT setup before strobe n
  longint build_offset;     // end of the hold after strobe n - 1, from strobe n - 2
  point_t points[$];

  // Switch points: ONU port_only[p] is ranged on port p alone and has no
  // fronthaul entry. Polls every other build give its Alloc-IDs a grant in
  // the first build on port p, and a build on the other port gives none.
  int     port_only[2];
  int     switch_points;
  int     switch_existed;
  int     switch_held;

  // REPORTS
  // `count` reports of entry 0 for frame f with `bytes` in all, at words
  // from `low` to `high`
  task automatic entry0_reports(bit [31:0] frame, longint bytes, int count, int low, int high);
    longint left;
    int size;
    left = bytes;
    for (int r = count; r > 0; r--) begin
      size = (r == 1) ? int'(left) : int'(left / r);
      tb_dsc_top.report_at(0, frame, $urandom_range(high, low), size);
      left -= size;
    end
  endtask

  // A full bank for frame f. Entry 0's reports before its slot 0 word are
  // granted in f, and those after its last slot go to the carry of the next
  // build. On the default build the other entries' reports fall anywhere in
  // the frame, over every slot.
  task automatic full_bank(bit [31:0] frame, longint carry);
    int phase, last_slot, own;
    phase = int'(tb_dsc_top.cfg.fh_phase[0]);
    last_slot = phase + (int'(tb_dsc_top.cfg.fh_splits[0]) - 1) * int'(tb_dsc_top.cfg.fh_spacing[0]);
    own = (tb_dsc_top.FH_ALLOCS == 1) ? tb_dsc_top.REPORT_DEPTH / 2 : 4;
    entry0_reports(frame, own + $urandom_range(copy_bytes / 2 - own), own, 0, phase);
    entry0_reports(frame, carry, own, last_slot + 1, int'(tb_dsc_top.cfg.timing.fl) - 1);
    for (int r = 2 * own; r < tb_dsc_top.REPORT_DEPTH; r++)
      tb_dsc_top.report_at($urandom_range(tb_dsc_top.FH_ALLOCS - 1, 1), frame,
                           $urandom_range(int'(tb_dsc_top.cfg.timing.fl) - 1),
                           $urandom_range(64, 1), 0);
  endtask

  // Words of entry 0's pinned records in the list sent for frame f
  function automatic int entry0_words(bit [31:0] frame);
    tb_record_t records[$];
    int words;
    words = 0;
    if (!tb_dsc_top.sent_records(frame, records))
      tb_dsc_top.tb_fail($sformatf("no list was seen for frame %0d", frame));
    foreach (records[r])
      if (rec_flags(records[r])[FLAG_PINNED] && rec_entry(records[r]) == 0)
        words += int'(rec_size(records[r]));
    return words;
  endfunction

  // Every grant of the list of frame f is for an ONU served on its port
  function automatic void check_served(bit [31:0] frame);
    tb_record_t records[$];
    bit port;
    if (!tb_dsc_top.sent_records(frame, records) || !tb_dsc_top.sent_port(frame, port)) begin
      tb_dsc_top.tb_fail($sformatf("no list was seen for frame %0d", frame));
      return;
    end
    foreach (records[r])
      if (!rec_flags(records[r])[FLAG_QUIET] && !rec_flags(records[r])[FLAG_EMPTY] &&
          !onu_served(tb_dsc_top.cfg, rec_onu(records[r]), port))
        tb_dsc_top.tb_fail($sformatf("frame %0d: a grant on port %0d for ONU %0d, which is not served there: %s",
                                     frame, port, rec_onu(records[r]), record_text(records[r])));
  endfunction

  // ONE POINT
  // Strobe n - 2 on time starts the long build of n - 1, strobe n - 1 comes
  // MIN_STROBE_SPACING later and misses, and strobe n comes `offset` cycles
  // after the calibrated end of the hold after strobe n - 1. A COMMIT write
  // for frame n + 2 is in its wait states at strobe n, so a build of n
  // requested in the cycles before the strobe starts only after it.
  // With `cause` the build of n switches the port: a forced command for n,
  // or an automatic request of strobe n - 1 with the active port faulted
  // from strobe n - 1 to just after strobe n. Strobe n then has `deadline`.
  // With `held` the strobe comes where the COMMIT holds a requested build
  // of n past it, and that build leaves the switch to the build of n + 1.
  task automatic binding_point(bit calibrate, int offset, int cause = 0,
                               bit [15:0] deadline = 0, bit held = 0);
    bit [31:0] n, unused, value[4];
    int unsigned errors_before;
    longint two_back, planned, setup, give_up, idle_by;
    int spacing, frames_after, expected_words;
    bit missed, err, from_port, to_port, port, switched_at_n;
    bit [31:0] status, switches_before, switches_after;
    tb_record_t records[$], empty;
    point_t point;

    n = tb_dsc_top.current_frame + 4;
    errors_before = tb_dsc_top.tb_errors + tb_dsc_top.scoreboard.errors;
    point.offset = offset;
    point.carry = (points.size() % 2 == 1) ?
        copy_bytes + 4 * $urandom_range(copy_bytes / 40 + 10, 10) :
        $urandom_range(copy_bytes - copy_bytes / 8, copy_bytes / 4);

    if (cause != 0) begin
      tb_dsc_top.read_protect_status(status);
      from_port = status[PROTECT_ACTIVE_PORT];
      to_port = !from_port;
      tb_dsc_top.read_counter(CNT_SWITCH, switches_before);
      if (cause == CAUSE_FORCED) tb_dsc_top.force_switch(to_port, n);
    end

    // Banks of n - 2 and n - 1, and none for n
    entry0_reports(n - 2, copy_bytes, 2, 0, int'(tb_dsc_top.cfg.fh_phase[0]));
    tb_dsc_top.wait_reports_sent();
    tb_dsc_top.next_frame();
    full_bank(n - 1, point.carry);
    tb_dsc_top.wait_reports_sent();
    tb_dsc_top.next_frame();
    two_back = tb_dsc_top.last_strobe_cycle;
    if (cause == CAUSE_AUTOMATIC) tb_dsc_top.set_fault(from_port, 1);

    tb_dsc_top.open_strobe(missed);
    point.missed_before = missed;
    while (tb_dsc_top.scoreboard.expected.size() != 0) @(posedge tb_dsc_top.clk);

    // The calibration point waits for the hold after strobe n - 1 to end
    if (calibrate) begin
      give_up = two_back + MIN_STROBE_SPACING + HOLD_BOUND + tb_dsc_top.COPY_BOUND + 2 * BUILD_BOUND;
      while (!tb_dsc_top.scoreboard.adv_released && tb_dsc_top.now() < give_up)
        @(posedge tb_dsc_top.clk);
      if (!tb_dsc_top.scoreboard.adv_released)
        tb_dsc_top.tb_fail($sformatf("the hold after strobe %0d did not end", n - 1));
      build_offset = tb_dsc_top.scoreboard.adv_release_cycle - two_back;
    end

    // Strobe n with the COMMIT write around it. The framer holds the list,
    // so the model hears of the strobe only once the ports have shown
    // whether the build of n had started.
    planned = two_back + build_offset + offset;
    if (calibrate) planned += LATE_MARGIN;
    spacing = int'(planned - tb_dsc_top.last_strobe_cycle);
    if (spacing < MIN_STROBE_SPACING) begin
      tb_dsc_top.tb_fail($sformatf("offset %0d puts strobe %0d %0d cycles after the one before",
                                   offset, n, spacing));
      spacing = MIN_STROBE_SPACING;
      planned = tb_dsc_top.last_strobe_cycle + spacing;
    end
    setup = planned - commit_lead;
    tb_dsc_top.framer.ready_mode = READY_STALL;
    fork
      tb_dsc_top.strobe_frame(n, deadline, spacing, 0, 1);
      begin
        while (tb_dsc_top.now() < setup) @(negedge tb_dsc_top.clk);
        tb_dsc_top.apb.access(1, REG_COMMIT, n + 2, 4'hF, unused, err, 1);
      end
    join
    if (tb_dsc_top.last_strobe_cycle != planned)
      tb_dsc_top.tb_fail($sformatf("strobe %0d came in cycle %0d, planned for %0d", n,
                                   tb_dsc_top.last_strobe_cycle, planned));
    if (err) tb_dsc_top.tb_fail($sformatf("COMMIT for frame %0d got PSLVERR", n + 2));

    // The hold after strobe n ends once the build of n + 1 has started. If
    // the build of n never started, the builder is idle once the build of
    // n - 1 has ended, which the calibration puts before two_back +
    // build_offset, and the hold then ends within HOLD_BOUND. A longer hold
    // had the whole build of n in it.
    give_up = planned + HOLD_BOUND + tb_dsc_top.COPY_BOUND + 2 * BUILD_BOUND;
    while (!tb_dsc_top.scoreboard.adv_released && tb_dsc_top.now() < give_up)
      @(posedge tb_dsc_top.clk);
    if (!tb_dsc_top.scoreboard.adv_released)
      tb_dsc_top.tb_fail($sformatf("the hold after strobe %0d did not end", n));
    point.hold_end = tb_dsc_top.scoreboard.adv_release_cycle - planned;
    idle_by = two_back + build_offset;
    if (idle_by < planned) idle_by = planned;
    point.existed = tb_dsc_top.scoreboard.adv_release_cycle > idle_by + HOLD_BOUND;
    point.held = point.existed && held;
    if (cause == CAUSE_AUTOMATIC) tb_dsc_top.set_fault(from_port, 0);

    // Without a build of n its carry goes to the build of n + 1. The repeat's
    // burst is then reported missing, so that the ONU keeps the carried data
    // for that build's grant.
    if (!point.existed) begin
      tb_dsc_top.scoreboard.model.build_never_started();
      if (deadline == 0) tb_dsc_top.receiver.onus.dropout_percent = 100;
    end
    tb_dsc_top.framer.ready_mode = READY_RANDOM;
    while (tb_dsc_top.scoreboard.undecided || tb_dsc_top.scoreboard.expected.size() != 0)
      @(posedge tb_dsc_top.clk);
    tb_dsc_top.receiver.onus.dropout_percent = 0;
    void'(tb_dsc_top.sent_records(n, records));
    point.repeated = records.size() != 0 && rec_flags(records[0])[FLAG_REPEAT] &&
        rec_flags(records[0])[FLAG_MISS];

    // The repeat's outcome is applied after the build of n + 2, so the bytes
    // over its cap are regranted in n + 3. Nothing else of entry 0 is granted
    // again, but a carry that no build of n took.
    // With a switch at n the build of n is sent (long deadline), or the miss
    // sends the empty record, whose end moves the carry to the backlog after
    // the build of n + 1 has started, so n + 2 regrants it. A build of n
    // held past its strobe keeps the old port, so its miss repeats as
    // without a switch.
    frames_after = (point.carry > copy_bytes || cause != 0) ? 4 : 2;
    repeat (frames_after) tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    for (bit [31:0] f = n + 1; f <= n + frames_after; f++) begin
      expected_words = 0;
      if (cause != 0 && point.existed && (!point.held || deadline != 0)) begin
        if (!point.held && deadline == 0 && f == n + 2)
          expected_words = int'((point.carry + 3) / 4);
      end else if (cause != 0 && !point.existed && deadline != 0) begin
        continue;
      end else begin
        if (!point.existed && f == n + 1) expected_words = int'((point.carry + 3) / 4);
        if (point.existed && point.carry > copy_bytes && f == n + 3)
          expected_words = int'((point.carry - copy_bytes + 3) / 4);
      end
      if (entry0_words(f) != expected_words)
        tb_dsc_top.tb_fail($sformatf("offset %0d: entry 0 has %0d pinned words in frame %0d, the test expected %0d (%0d bytes carried into %0d, cap %0d)",
                                     offset, entry0_words(f), f, expected_words, point.carry, n,
                                     copy_bytes));
    end

    // Every byte the ONU sent is delivered and nothing is left outstanding
    for (int k = 0; k < 4; k++) tb_dsc_top.read(TABLE_LEDGER + 16'(4 * k), value[k]);
    if (longint'(value[1]) != tb_dsc_top.receiver.onus.sent[0])
      tb_dsc_top.tb_fail($sformatf("offset %0d: entry 0 DELIVERED %0d, the ONU sent %0d bytes",
                                   offset, value[1], tb_dsc_top.receiver.onus.sent[0]));
    if (value[2] != 0)
      tb_dsc_top.tb_fail($sformatf("offset %0d: entry 0 FLUSHED %0d, the test expected 0", offset,
                                   value[2]));
    if (value[3] != 0)
      tb_dsc_top.tb_fail($sformatf("offset %0d: entry 0 OUTSTANDING %0d, the test expected 0",
                                   offset, value[3]));

    // The switch: at the build of n if it started before strobe n, else at
    // the build of n + 1, and once. Strobe n's list goes to the port of the
    // latest build started at the strobe.
    if (cause != 0) begin
      switched_at_n = point.existed && !point.held;
      switch_points++;
      if (switched_at_n) switch_existed++;
      if (point.held) switch_held++;
      tb_dsc_top.check_protect(to_port, cause, switched_at_n ? n : n + 1);
      tb_dsc_top.read_counter(CNT_SWITCH, switches_after);
      if (switches_after - switches_before != 1)
        tb_dsc_top.tb_fail($sformatf("offset %0d: %0d switches, the test expected one",
                                     offset, switches_after - switches_before));
      if (!tb_dsc_top.sent_port(n, port) || port != (switched_at_n ? to_port : from_port))
        tb_dsc_top.tb_fail($sformatf("offset %0d: the list of frame %0d went to port %0d, the test expected %0d",
                                     offset, n, port, switched_at_n ? to_port : from_port));
      if (!tb_dsc_top.sent_port(n + 1, port) || port != to_port)
        tb_dsc_top.tb_fail($sformatf("offset %0d: the list of frame %0d went to port %0d, the test expected %0d",
                                     offset, n + 1, port, to_port));
      empty = empty_record(n);
      empty[56+FLAG_MISS] = 1'b1;
      if (switched_at_n && deadline == 0 && (records.size() != 1 || records[0] != empty))
        tb_dsc_top.tb_fail($sformatf("offset %0d: strobe %0d missed after the switch, the test expected the empty record with MISS, seen %0d records, the first %s",
                                     offset, n, records.size(),
                                     (records.size() != 0) ? record_text(records[0]) : "none"));
      if (point.existed && deadline != 0 &&
          (records.size() == 0 || rec_flags(records[0])[FLAG_MISS]))
        tb_dsc_top.tb_fail($sformatf("offset %0d: strobe %0d did not get the list of its build",
                                     offset, n));
      if (point.held && deadline == 0 && !point.repeated)
        tb_dsc_top.tb_fail($sformatf("offset %0d: strobe %0d missed on the old port, the test expected the repeat with MISS",
                                     offset, n));
      for (bit [31:0] f = n - 1; f <= n + frames_after; f++) check_served(f);
    end

    $display("offset %0d: strobe %0d %0d cycles after strobe %0d (%s), build of %0d %s, list %s, hold after strobe %0d ended %0d cycles later, %0d bytes of entry 0 carried into %0d%s",
             offset, n, planned - two_back, n - 2, point.missed_before ? "missed" : "built", n,
             point.held ? "held past the strobe" :
                 point.existed ? "started before the strobe" : "never started",
             point.repeated ? "repeated" : "not repeated", n, point.hold_end, point.carry, n,
             (cause == 0) ? "" : $sformatf(", %s switch to port %0d, deadline %0d, list of %0d on port %0d",
                                           (cause == CAUSE_FORCED) ? "forced" : "automatic",
                                           to_port, deadline, n,
                                           tb_dsc_top.scoreboard.recent_port.exists(n) ?
                                           int'(tb_dsc_top.scoreboard.recent_port[n]) : -1));
    point.failed = tb_dsc_top.tb_errors + tb_dsc_top.scoreboard.errors != errors_before;
    if (!calibrate) points.push_back(point);

    // Bytes granted twice stay in the regrant, so the next point starts
    // from a new bring-up
    if (point.failed) begin
      $display("offset %0d failed, so the block is reset and brought up again", offset);
      bring_up(cause != 0);
    end
  endtask

  // BRING-UP
  // Entry 0 has no fixed words and an unlimited regrant, so its records
  // carry exactly its reported bytes. The other entries of the default
  // build keep four fixed words in every slot, so that each has its tags in
  // every list, and never regrant. Every best-effort Alloc-ID is
  // backlogged, which makes every build longer than MIN_STROBE_SPACING.
  task automatic bring_up(bit protect = 0);
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(tb_dsc_top.FH_ALLOCS, tb_dsc_top.MAX_SPLITS, $urandom());
    if (protect) begin
      for (int o = 0; o < tb_dsc_top.ONUS; o++)
        tb_dsc_top.set_onu_ports(o, 1, 1, -1, int'(tb_dsc_top.cfg.onu_eqd[o]));
      for (int p = 0; p < 2; p++) begin
        port_only[p] = (tb_dsc_top.FH_ALLOCS + 1 + p) % tb_dsc_top.ONUS;
        tb_dsc_top.set_onu_ports(port_only[p], p == 0, p == 1);
      end
      tb_dsc_top.cfg.poll_interval = 16'd1;
    end
    for (int i = 0; i < tb_dsc_top.FH_ALLOCS; i++) begin
      tb_dsc_top.cfg.fh_fixed[i] = (i == 0) ? 16'd0 : 16'd4;
      tb_dsc_top.cfg.fh_regrant[i] = (i == 0) ? 24'd100000 : 24'd0;
    end
    tb_dsc_top.write_config(1);
    tb_dsc_top.backlog_best_effort();
    tb_dsc_top.start_from(tb_dsc_top.cfg.timing.f0);

    // The model checks the time of day of a strobe whose hold the next
    // strobe overtook, and the block does not, so the largest threshold
    // keeps the alarm out of this test.
    tb_dsc_top.write(REG_TOD_THRESHOLD, 32'hFFFF_FFFF);
    if (protect) tb_dsc_top.set_auto_switch(1, 0);
    tb_dsc_top.run_frames(2, 0);
    tb_dsc_top.backlog_status();
    tb_dsc_top.run_frames(2, 0);
    tb_dsc_top.settle();
  endtask

  initial if (tb_dsc_top.selected("repeat_binding")) begin
    bit [31:0] build_cycles;
    int waits, step, low, high, middle, reached, near;
    string failed;
    bit err, protect;
    int causes[2];
    bit [15:0] deadlines[2];

    // On the default build entry 0's record stays clear of entry 1's slot
    copy_bytes = (tb_dsc_top.FH_ALLOCS == 1) ? 8000 : 200;
    tb_dsc_top.ledger_checks = 1;
    tb_dsc_top.deadline_mode = 1;
    tb_dsc_top.fixed_deadline = 16'd0;
    tb_dsc_top.framer.ready_percent = 100;
    tb_dsc_top.receiver.status_percent = 100;
    tb_dsc_top.receiver.outcome_delay_max = 1;
    tb_dsc_top.strobe_beside_access = 1;
    protect = tb_dsc_top.variant >= 2;
    switch_points = 0;
    switch_existed = 0;
    bring_up(protect);

    // Build length and COMMIT wait states, away from the strobes
    tb_dsc_top.read(REG_BUILD_CYCLES, build_cycles);
    tb_dsc_top.apb.write(REG_COMMIT, tb_dsc_top.current_frame + 2, err);
    waits = int'(tb_dsc_top.apb.last_wait_states);
    if (err || waits < 2)
      tb_dsc_top.tb_fail($sformatf("COMMIT away from the strobes: PSLVERR %b after %0d wait states",
                                   err, waits));
    commit_lead = waits - 1;
    tb_dsc_top.run_frames(3, 0);
    tb_dsc_top.settle();
    $display("builds take %0d cycles, a COMMIT write %0d wait states", build_cycles[15:0], waits);
    if (int'(build_cycles[15:0]) < 2 * HOLD_BOUND)
      tb_dsc_top.tb_fail($sformatf("a build of %0d cycles is too short to tell a build that ran from one that never started",
                                   build_cycles[15:0]));

    // Calibration, with strobe n well after the build of n started
    binding_point(1, 0);
    $display("the hold after strobe n - 1 ends %0d cycles after strobe n - 2", build_offset);

    // The boundary between a strobe before the build request and one after
    // it, then every second cycle from it across the COMMIT's wait states
    // (variant 1, every fourth)
    low = SEARCH_LOW;
    high = SEARCH_HIGH;
    binding_point(0, low);
    binding_point(0, high);
    if (points[0].existed || !points[1].existed)
      tb_dsc_top.tb_fail($sformatf("the build of n started with strobe n at offset %0d, or not at offset %0d",
                                   low, high));
    while (high - low > 1) begin
      middle = (low + high) / 2;
      binding_point(0, middle);
      if (points[$].existed) high = middle;
      else low = middle;
    end
    // With protection (variants 2 and 3) the sweep switches the port at the
    // build of n instead, forced and automatic, with strobe n missing or
    // getting the build's list. The strobe is placed four cycles past the
    // boundary, which moves by up to three cycles from point to point, so
    // that the COMMIT holds the build past the strobe, and eight past the
    // COMMIT's lead, where it does not.
    if (protect) begin
      causes = '{CAUSE_FORCED, CAUSE_AUTOMATIC};
      deadlines = '{16'd0, LONG_DEADLINE};
      switch_held = 0;
      foreach (causes[c])
        foreach (deadlines[d]) begin
          binding_point(0, high + 4, causes[c], deadlines[d], 1);
          binding_point(0, high + commit_lead + 8, causes[c], deadlines[d], 0);
        end
      $display("%0d switch points, the build of n started before strobe n at %0d of them and was held past it at %0d",
               switch_points, switch_existed, switch_held);
      if (switch_existed == 0)
        tb_dsc_top.tb_fail("no switching build of n started before its strobe, so the case this test needs did not happen");
      if (switch_held == 0)
        tb_dsc_top.tb_fail("no switching build of n was held past its strobe, so the case this test needs did not happen");
      tb_dsc_top.print_ledger_totals(tb_dsc_top.FH_ALLOCS);
      tb_dsc_top.finish_test();
    end
    step = (tb_dsc_top.variant == 1) ? 4 : 2;
    for (int offset = high + step; offset <= high + commit_lead + step; offset += step)
      binding_point(0, offset);

    reached = 0;
    near = 0;
    failed = "";
    foreach (points[p]) begin
      if (points[p].existed && points[p].repeated) begin
        reached++;
        if (points[p].offset <= high + commit_lead) near++;
      end
      if (points[p].failed) failed = {failed, $sformatf(" %0d", points[p].offset)};
    end
    $display("%0d points, %0d repeats of a build that existed at the strobe, %0d of them with the strobe at most %0d cycles after the earliest such point (%0d)",
             points.size(), reached, near, commit_lead, high);
    if (failed != "") $display("offsets of the failing points:%s", failed);
    if (near == 0)
      tb_dsc_top.tb_fail("no repeat took a build that started within the COMMIT's wait states before its strobe, so the case this test needs did not happen");
    tb_dsc_top.print_ledger_totals(tb_dsc_top.FH_ALLOCS);
    tb_dsc_top.finish_test();
  end

endmodule
