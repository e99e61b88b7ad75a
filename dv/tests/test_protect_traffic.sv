module test_protect_traffic;

  import dsc_tb_pkg::*;

  localparam int BEST_EFFORT = 16;
  localparam int HOLD_OFF = 2;
  localparam int REGRANT_BOUND = 4000;
  localparam int MEASURED_FRAMES = 6;

  // P1 case: ONU 0 behind entry 0, whose last slot ends just before FL
  localparam int P1_EQD0 = 1000;
  localparam int P1_EQD1 = 5000;
  localparam int P1_FIXED = 40;
  localparam int P1_TAIL = 10;  // words from the end of the last slot to FL

  int splits;
  int entries;
  int first_reported;       // entries below it send no reports
  bit [31:0] measure_from;  // first frame whose data is measured
  bit [31:0] measure_until;  // and the first one after
  string test_name;          // the test's name in its make target

  // RECORD HELPERS
  function automatic bit is_grant(tb_record_t record);
    return !rec_flags(record)[FLAG_QUIET] && !rec_flags(record)[FLAG_EMPTY];
  endfunction

  function automatic int span_start(tb_record_t record);
    if (!rec_flags(record)[FLAG_FIRST]) return int'(rec_start(record));
    return int'(rec_start(record)) - profile_overhead(tb_dsc_top.cfg, rec_profile(record));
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

  // First word, overhead included, of the ONU's first grant in a frame, -1
  // without one
  function automatic int first_span(bit [31:0] frame, int onu);
    tb_record_t records[$];
    int first;
    first = -1;
    void'(tb_dsc_top.sent_records(frame, records));
    foreach (records[r])
      if (is_grant(records[r]) && rec_onu(records[r]) == onu &&
          (first < 0 || span_start(records[r]) < first))
        first = span_start(records[r]);
    return first;
  endfunction

  // TRAFFIC
  // Every entry announces four bursts for the frame one lookahead ahead.
  // Only data of frames in [measure_from, measure_until) counts for the wait.
  task automatic traffic_frame();
    bit [31:0] target;
    bit timely;
    tb_dsc_top.next_frame();
    target = tb_dsc_top.current_frame + tb_dsc_top.LOOKAHEAD + 1;
    timely = frame_diff(target, measure_from) >= 0 && frame_diff(target, measure_until) < 0;
    for (int i = first_reported; i < entries; i++)
      repeat (4)
        tb_dsc_top.report_at(i, target, $urandom_range(tb_dsc_top.cfg.timing.fl - 1),
                             $urandom_range(100, 1), timely);
  endtask

  task automatic best_effort_backlog();
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.FH_ALLOCS + BEST_EFFORT; a++) begin
      tb_dsc_top.write_alloc(a, 14'(3000 + a), 8'(a % tb_dsc_top.ONUS), 2'(a % 4), 2'(a % 3), 1,
                             16'(20), 16'(2000), 8'(a % 8 + 1));
      tb_dsc_top.receiver.onus.arrive_best_effort(a, 1000000);
    end
  endtask

  task automatic status_of_backlog();
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.FH_ALLOCS + BEST_EFFORT; a++)
      tb_dsc_top.receiver.send_status_report(16'(a << 7), tb_dsc_top.current_frame,
                                             24'(tb_dsc_top.receiver.onus.backlog[a]));
  endtask

  // Every ONU ranged on both ports, port 1 with delays of its own, which
  // with no_rise are never above those of port 0
  task automatic bring_up_both_ports(bit no_rise = 0);
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, splits, $urandom());
    tb_dsc_top.range_both_ports(0, 5000);
    if (no_rise)
      for (int o = 0; o < tb_dsc_top.ONUS; o++)
        if (tb_dsc_top.cfg.onu_eqd1[o] > tb_dsc_top.cfg.onu_eqd[o])
          tb_dsc_top.cfg.onu_eqd1[o] = 16'($urandom_range(tb_dsc_top.cfg.onu_eqd[o]));
    for (int i = 0; i < entries; i++) begin
      tb_dsc_top.cfg.fh_regrant[i] = 24'(REGRANT_BOUND);
      tb_dsc_top.receiver.onus.wait_limit[i] = int'(tb_dsc_top.cfg.fh_spacing[i]) +
          profile_overhead(tb_dsc_top.cfg, tb_dsc_top.cfg.fh_profile[i]);
    end
    tb_dsc_top.receiver.onus.wait_frame_length = int'(tb_dsc_top.cfg.timing.fl);
    tb_dsc_top.write_config(1);
    best_effort_backlog();
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
  endtask

  // Wait for the data of the measured frames, with the ONUs' queues empty at
  // the end, and print the figure
  task automatic wait_result(string what);
    real share;
    longint bytes, late;
    share = tb_dsc_top.wait_share(bytes, late);
    $display("fronthaul wait after the %s switch (make %s): %0d of %0d bytes (%0.3f%%) of frames %0d to %0d granted within one spacing plus one burst overhead of their arrival, %0d bytes late; target 99.9%%",
             what, tb_dsc_top.make_target(test_name),
             bytes - late, bytes, share, measure_from, measure_until - 1, late);
    // The measured frames start at S + LOOKAHEAD
    tb_dsc_top.print_frame_misses(measure_from, measure_until,
                                  measure_from - tb_dsc_top.LOOKAHEAD);
    if (bytes == 0 || share < 99.9) tb_dsc_top.tb_fail("fronthaul wait target missed after the switch");
  endtask

  // Runs frames with no reports until every byte has been granted, sent and
  // its outcome taken, then checks the ONUs' queues and the ledger
  task automatic drain();
    repeat (tb_dsc_top.LOOKAHEAD + 5) tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    tb_dsc_top.expect_queues_empty(entries);
    tb_dsc_top.check_ledger();
  endtask

  function automatic void expect_ports(bit [31:0] first, bit [31:0] last, bit port);
    bit seen;
    for (bit [31:0] f = first; frame_diff(last, f) >= 0; f++)
      if (!tb_dsc_top.sent_port(f, seen))
        tb_dsc_top.tb_fail($sformatf("no list seen for frame %0d", f));
      else if (seen != port)
        tb_dsc_top.tb_fail($sformatf("list of frame %0d sent to port %0d, the test expected %0d",
                                     f, seen, port));
  endfunction

  // AUTOMATIC SWITCH FROM A FIBER CUT
  // Port 0's fiber is cut in frame c. Strobes c + 1 to c + 1 + HOLD_OFF sample
  // the fault, so the count reaches HOLD_OFF + 1 at strobe c + 1 + HOLD_OFF,
  // which decides, and the switch is at S = c + 2 + HOLD_OFF.
  task automatic automatic_switch();
    bit [31:0] cut_frame, switch_frame, decided;
    longint first_new;
    tb_dsc_top.set_auto_switch(1, HOLD_OFF);
    repeat (2) traffic_frame();
    status_of_backlog();
    repeat (tb_dsc_top.LOOKAHEAD - 1) traffic_frame();

    cut_frame = tb_dsc_top.current_frame;
    switch_frame = cut_frame + HOLD_OFF + 2;
    decided = switch_frame - 1;
    measure_from = switch_frame + tb_dsc_top.LOOKAHEAD;
    measure_until = measure_from + MEASURED_FRAMES;
    tb_dsc_top.cut_fiber(0);
    while (frame_diff(tb_dsc_top.current_frame, switch_frame) < 0) traffic_frame();
    tb_dsc_top.check_protect(1, CAUSE_AUTOMATIC, switch_frame);
    traffic_frame();
    expect_ports(cut_frame + 1, switch_frame - 1, 0);
    first_new = tb_dsc_top.first_list_on(1, cut_frame, tb_dsc_top.current_frame);
    $display("automatic switch (make %s): fault in frame %0d, decided at strobe %0d, first list on port 1 for strobe %0d: %0d frame after the decision, %0d after the fault; expected S = %0d",
             tb_dsc_top.make_target("protect_traffic_automatic"), cut_frame, decided, first_new,
             first_new - longint'(decided), first_new - longint'(cut_frame), switch_frame);
    if (first_new != longint'(switch_frame))
      tb_dsc_top.tb_fail($sformatf("first list on port 1 for frame %0d, the test expected %0d",
                                   first_new, switch_frame));

    // Port 0 recovers and the block stays on port 1
    tb_dsc_top.receiver.onus.measure_wait = 1;
    repeat (2) traffic_frame();
    tb_dsc_top.restore_fiber(0);
    while (frame_diff(tb_dsc_top.current_frame + tb_dsc_top.LOOKAHEAD + 1, measure_until) < 0)
      traffic_frame();
    drain();
    expect_ports(switch_frame, tb_dsc_top.current_frame - 1, 1);
    tb_dsc_top.check_protect(1, CAUSE_AUTOMATIC, switch_frame);
    wait_result("automatic");
  endtask

  // FORCED SWITCH, THEN BOTH CAUSES AT ONE BUILD
  // A command written in frame n for S = n + 2. Later port 1's fiber is cut
  // with the automatic rule on, and a command back to port 0 names the frame
  // at which the automatic rule switches, so that build takes both.
  task automatic forced_switch();
    bit [31:0] written_in, switch_frame, cut_frame, both_frame;
    longint first_new;
    repeat (2) traffic_frame();
    status_of_backlog();
    repeat (tb_dsc_top.LOOKAHEAD - 1) traffic_frame();

    written_in = tb_dsc_top.current_frame;
    switch_frame = written_in + 2;
    measure_from = switch_frame + tb_dsc_top.LOOKAHEAD;
    measure_until = measure_from + MEASURED_FRAMES;
    tb_dsc_top.force_switch(1, switch_frame);
    while (frame_diff(tb_dsc_top.current_frame, switch_frame) < 0) traffic_frame();
    tb_dsc_top.check_protect(1, CAUSE_FORCED, switch_frame);
    traffic_frame();
    first_new = tb_dsc_top.first_list_on(1, written_in, tb_dsc_top.current_frame);
    $display("forced switch (make %s): command written in frame %0d for S = %0d, first list on port 1 for strobe %0d: %0d frames after the command",
             tb_dsc_top.make_target(test_name), written_in, switch_frame,
             first_new, first_new - longint'(written_in));
    if (first_new != longint'(switch_frame))
      tb_dsc_top.tb_fail($sformatf("first list on port 1 for frame %0d, the test expected %0d",
                                   first_new, switch_frame));
    tb_dsc_top.receiver.onus.measure_wait = 1;
    while (frame_diff(tb_dsc_top.current_frame + tb_dsc_top.LOOKAHEAD + 1, measure_until) < 0)
      traffic_frame();
    repeat (tb_dsc_top.LOOKAHEAD + 2) tb_dsc_top.next_frame();
    expect_ports(switch_frame, tb_dsc_top.current_frame - 1, 1);

    // Both causes at one build start
    tb_dsc_top.set_auto_switch(1, HOLD_OFF);
    cut_frame = tb_dsc_top.current_frame;
    both_frame = cut_frame + HOLD_OFF + 2;
    tb_dsc_top.cut_fiber(1);
    tb_dsc_top.force_switch(0, both_frame);
    while (frame_diff(tb_dsc_top.current_frame, both_frame) < 0) traffic_frame();
    tb_dsc_top.check_protect(0, CAUSE_BOTH, both_frame);
    traffic_frame();
    expect_ports(both_frame, tb_dsc_top.current_frame - 1, 0);
    $display("automatic and forced switch at one build (make %s): fault in frame %0d, command for S = %0d, LAST_CAUSE %0d",
             tb_dsc_top.make_target(test_name), cut_frame, both_frame, CAUSE_BOTH);
    tb_dsc_top.restore_fiber(1);
    drain();
    wait_result("forced");
  endtask

  // P1: FORCED SWITCH TO LARGER DELAYS
  // ONU 0 has EQD0 1,000 and EQD1 5,000, and entry 0, which gets no reports,
  // a last slot of fixed words whose burst ends P1_TAIL words before FL in
  // every frame, or later with a fill fragment of ONU 0 behind it. Its delay rises by 4,000 at S, so
  // frame S blacks it out up to B = 4,000 - (FL - END(S - 1)). Entry 0's
  // first slot, when the build has two, lies in the blackout.
  task automatic larger_delays();
    int fl, overhead, end_before, expected_blackout, first_after, rise;
    bit [31:0] written_in, switch_frame, drops_before, drops_after;
    fl = int'(tb_dsc_top.cfg.timing.fl);
    overhead = profile_overhead(tb_dsc_top.cfg, tb_dsc_top.cfg.fh_profile[0]);
    tb_dsc_top.cfg.fh_fixed[0] = 16'(P1_FIXED);
    if (tb_dsc_top.MAX_SPLITS > 1) begin
      tb_dsc_top.cfg.fh_splits[0] = 5'd2;
      tb_dsc_top.cfg.fh_phase[0] = 16'(overhead + 2000);
      tb_dsc_top.cfg.fh_spacing[0] = 16'(fl - P1_TAIL - P1_FIXED - overhead - 2000);
    end else begin
      tb_dsc_top.cfg.fh_splits[0] = 5'd1;
      tb_dsc_top.cfg.fh_phase[0] = 16'(fl - P1_TAIL - P1_FIXED);
    end
    tb_dsc_top.set_onu_ports(0, 1, 1, P1_EQD0, P1_EQD1);
    tb_dsc_top.write_config();
    tb_dsc_top.commit(tb_dsc_top.current_frame + 3);
    repeat (2) traffic_frame();
    status_of_backlog();
    repeat (tb_dsc_top.LOOKAHEAD) traffic_frame();

    written_in = tb_dsc_top.current_frame;
    switch_frame = written_in + 2;
    tb_dsc_top.read_counter(CNT_BLACKOUT_DROP, drops_before);
    tb_dsc_top.force_switch(1, switch_frame);
    while (frame_diff(tb_dsc_top.current_frame, switch_frame) < 0) traffic_frame();
    tb_dsc_top.check_protect(1, CAUSE_FORCED, switch_frame);
    repeat (2) traffic_frame();
    tb_dsc_top.settle();
    tb_dsc_top.read_counter(CNT_BLACKOUT_DROP, drops_after);

    // The test's own blackout arithmetic on the lists sent
    end_before = last_end(switch_frame - 1, 0);
    rise = P1_EQD1 - P1_EQD0;
    expected_blackout = rise - (fl - end_before);
    if (expected_blackout < 0) expected_blackout = 0;
    first_after = first_span(switch_frame, 0);
    $display("switch to larger delays (make %s): ONU 0 ends frame %0d at word %0d of %0d on port 0 with EQD0 %0d, EQD1 %0d from frame %0d, blackout to word %0d, first burst of frame %0d from word %0d, %0d blackout drops",
             tb_dsc_top.make_target("protect_larger_delays"), switch_frame - 1, end_before, fl,
             P1_EQD0, P1_EQD1, switch_frame, expected_blackout, switch_frame, first_after,
             drops_after - drops_before);
    if (end_before < fl - P1_TAIL)
      tb_dsc_top.tb_fail($sformatf("ONU 0 ends frame %0d at word %0d, the test expected %0d or later",
                                   switch_frame - 1, end_before, fl - P1_TAIL));
    if (first_after >= 0 && first_after < expected_blackout)
      tb_dsc_top.tb_fail($sformatf("ONU 0 sends in frame %0d from word %0d, inside its blackout to word %0d",
                                   switch_frame, first_after, expected_blackout));
    // At the ONU: the first burst of S leaves after the last one of S - 1 ends
    if (first_after >= 0 && longint'(fl) + first_after - P1_EQD1 < end_before - P1_EQD0)
      tb_dsc_top.tb_fail($sformatf("ONU 0 leaves for frame %0d %0d words before its burst of frame %0d ends",
                                   switch_frame, (end_before - P1_EQD0) -
                                   (fl + first_after - P1_EQD1), switch_frame - 1));
    if (tb_dsc_top.MAX_SPLITS > 1 && drops_after == drops_before)
      tb_dsc_top.tb_fail("entry 0's first slot, inside the blackout, was not counted in BLACKOUT_DROP");
    if (tb_dsc_top.MAX_SPLITS > 1 && first_after != fl - P1_TAIL - P1_FIXED - overhead)
      tb_dsc_top.tb_fail($sformatf("ONU 0's first burst of frame %0d spans from word %0d, the test expected only its last slot, from %0d",
                                   switch_frame, first_after, fl - P1_TAIL - P1_FIXED - overhead));
    traffic_frame();
  endtask

  initial if (tb_dsc_top.selected("protect_traffic")) begin
    splits = (tb_dsc_top.MAX_SPLITS < 8) ? tb_dsc_top.MAX_SPLITS : 8;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.du.stream.gap_percent = 10;
    tb_dsc_top.receiver.stream.gap_percent = 10;
    // Strobes come a fixed deadline ahead of the build bound, so each frame
    // takes about a third of the cycles of a deadline of 0
    tb_dsc_top.deadline_mode = 1;
    tb_dsc_top.fixed_deadline = 16'd12000;
    measure_from = '1;
    measure_until = '1;
    first_reported = 0;
    case (tb_dsc_top.variant)
      0: begin
        test_name = "protect_traffic_automatic";
        entries = tb_dsc_top.FH_ALLOCS;
        bring_up_both_ports();
        automatic_switch();
      end
      1: begin
        test_name = "protect_traffic_forced";
        entries = tb_dsc_top.FH_ALLOCS;
        bring_up_both_ports();
        forced_switch();
      end
      3: begin
        test_name = "protect_traffic_no_rise";
        entries = tb_dsc_top.FH_ALLOCS;
        bring_up_both_ports(1);
        forced_switch();
      end
      default: begin
        entries = (tb_dsc_top.FH_ALLOCS < 4) ? tb_dsc_top.FH_ALLOCS : 4;
        first_reported = 1;
        bring_up_both_ports();
        larger_delays();
      end
    endcase
    tb_dsc_top.finish_test();
  end

endmodule
