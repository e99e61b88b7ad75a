module test_protect_commit;

  import dsc_tb_pkg::*;

  localparam int FIXED = 40;

  int entries;
  int splits;
  int fl;
  int followed = -1;  // the entry whose reports the case sends itself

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

  function automatic int grants_of(bit [31:0] frame, int onu);
    tb_record_t records[$];
    int count;
    count = 0;
    if (!tb_dsc_top.sent_records(frame, records))
      tb_dsc_top.tb_fail($sformatf("no list seen for frame %0d", frame));
    foreach (records[r]) if (is_grant(records[r]) && rec_onu(records[r]) == onu) count++;
    return count;
  endfunction

  // Every grant of the ONU in the frame lies on the wavelength and at or
  // after the blackout end
  task automatic check_blackout(bit [31:0] frame, int onu, int wavelength, int blackout_end);
    tb_record_t records[$];
    void'(tb_dsc_top.sent_records(frame, records));
    foreach (records[r]) begin
      if (!is_grant(records[r]) || rec_onu(records[r]) != onu) continue;
      if (rec_wavelength(records[r]) != wavelength)
        tb_dsc_top.tb_fail($sformatf("frame %0d: ONU %0d granted on wavelength %0d, the test expected %0d: %s",
                                     frame, onu, rec_wavelength(records[r]), wavelength,
                                     record_text(records[r])));
      if (span_start(records[r]) < blackout_end)
        tb_dsc_top.tb_fail($sformatf("frame %0d: ONU %0d span at %0d inside its blackout to %0d: %s",
                                     frame, onu, span_start(records[r]), blackout_end,
                                     record_text(records[r])));
    end
  endtask

  // Pinned items of the ONU's entries whose overhead starts before the
  // blackout end; each has fixed words, so none is skipped for 0 words
  function automatic int blacked_out_items(int onu, int blackout_end);
    int items;
    items = 0;
    for (int i = 0; i < tb_dsc_top.FH_ALLOCS; i++) begin
      if (!tb_dsc_top.cfg.fh_enable[i] || tb_dsc_top.cfg.fh_onu[i] != onu) continue;
      for (int j = 0; j < int'(tb_dsc_top.cfg.fh_splits[i]); j++)
        if (int'(tb_dsc_top.cfg.fh_phase[i]) + j * int'(tb_dsc_top.cfg.fh_spacing[i]) -
            profile_overhead(tb_dsc_top.cfg, tb_dsc_top.cfg.fh_profile[i]) < blackout_end)
          items++;
    end
    return items;
  endfunction

  function automatic int blackout(int need, int distance);
    return (need > distance) ? need - distance : 0;
  endfunction

  // STATUS HELPERS
  task automatic read_epoch(output int epoch);
    bit [31:0] status;
    tb_dsc_top.read(REG_COMMIT_STATUS, status);
    epoch = int'(status[31:16]);
  endtask

  task automatic expect_commit_state(int pending, int epoch);
    bit [31:0] status;
    tb_dsc_top.read(REG_COMMIT_STATUS, status);
    if (status[COMMIT_PENDING] != pending[0] || int'(status[31:16]) != epoch)
      tb_dsc_top.tb_fail($sformatf("frame %0d: COMMIT_STATUS 0x%08h, the test expected PENDING %0d and EPOCH %0d",
                                   tb_dsc_top.current_frame, status, pending, epoch));
  endtask

  task automatic expect_force_pending(int pending);
    bit [31:0] status;
    tb_dsc_top.read_protect_status(status);
    if (status[PROTECT_FORCE_PENDING] != pending[0])
      tb_dsc_top.tb_fail($sformatf("frame %0d: PROTECT_STATUS 0x%08h, FORCE_PENDING expected %0d",
                                   tb_dsc_top.current_frame, status, pending));
  endtask

  task automatic expect_port(bit [31:0] frame, int port);
    bit seen;
    if (!tb_dsc_top.sent_port(frame, seen))
      tb_dsc_top.tb_fail($sformatf("no list seen for frame %0d", frame));
    else if (seen != port[0])
      tb_dsc_top.tb_fail($sformatf("the list of frame %0d went to port %0d, the test expected %0d",
                                   frame, seen, port));
  endtask

  task automatic expect_counter_step(int k, bit [31:0] start_value, int step_size, string what);
    bit [31:0] after;
    tb_dsc_top.read_counter(k, after);
    if (after - start_value != 32'(step_size))
      tb_dsc_top.tb_fail($sformatf("%s: %s went from %0d to %0d, the test expected %0d more",
                                   what, counter_name(k), start_value, after, step_size));
  endtask

  // TRAFFIC
  // Reports of every entry but the followed one
  task automatic traffic(int count);
    tb_dsc_top.entry_traffic(count, entries, fl, followed);
  endtask

  task automatic step(int frames = 1);
    tb_dsc_top.traffic_frames(frames, 4, entries, fl, followed);
  endtask

  task automatic step_to(bit [31:0] frame);
    tb_dsc_top.traffic_to_frame(frame, 4, entries, fl, followed);
  endtask

  // SET-UP
  // Every ONU ranged on both ports with the same delay on each, entry i on
  // ONU i with FIXED words in every slot
  task automatic set_up(int entry_count, int split_count);
    entries = (entry_count < tb_dsc_top.FH_ALLOCS) ? entry_count : tb_dsc_top.FH_ALLOCS;
    splits = (split_count < tb_dsc_top.MAX_SPLITS) ? split_count : tb_dsc_top.MAX_SPLITS;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, splits, $urandom());
    fl = int'(tb_dsc_top.cfg.timing.fl);
    for (int i = 0; i < entries; i++) tb_dsc_top.cfg.fh_fixed[i] = 16'(FIXED);
    for (int o = 0; o < tb_dsc_top.ONUS; o++)
      tb_dsc_top.set_onu_ports(o, 1, 1, -1, int'(tb_dsc_top.cfg.onu_eqd[o]));
  endtask

  task automatic start();
    tb_dsc_top.write_config(1);
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    step(tb_dsc_top.LOOKAHEAD + 2);
  endtask

  // CASES
  // A forced switch at S with a commit pending for S + 2. Both switch
  // registers are written while the commit is pending, and the commit, then
  // a later one, leave the block on port 1.
  task automatic commit_after_switch();
    bit [31:0] frame, control;
    int epoch;
    set_up(8, 4);
    start();
    read_epoch(epoch);
    frame = tb_dsc_top.current_frame + 3;
    tb_dsc_top.force_switch(1, frame);
    tb_dsc_top.cfg.guard[1] = tb_dsc_top.cfg.guard[1] + 8'd1;
    tb_dsc_top.cfg.onu_eqd1[entries-1] = tb_dsc_top.cfg.onu_eqd1[entries-1] + 16'd200;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(frame + 2);
    expect_commit_state(1, epoch);

    // A shadow write is refused while the commit is pending, the switch
    // registers are not
    tb_dsc_top.read(TABLE_ONU, control);
    tb_dsc_top.write_checked(TABLE_ONU, control, 1);
    tb_dsc_top.write_checked(REG_PROTECT_CTRL, 32'h0000_0500, 0);
    tb_dsc_top.write_checked(REG_FORCE_FRAME, frame, 0);
    tb_dsc_top.write_checked(REG_FORCE, 32'h1, 0);
    expect_force_pending(1);

    step_to(frame - 1);
    tb_dsc_top.settle();
    tb_dsc_top.check_protect(1, CAUSE_FORCED, frame);
    expect_commit_state(1, epoch + 1);
    step_to(frame + 1);
    tb_dsc_top.settle();
    tb_dsc_top.check_protect(1, CAUSE_FORCED, frame);
    expect_commit_state(0, epoch + 2);

    tb_dsc_top.cfg.onu_eqd[0] = tb_dsc_top.cfg.onu_eqd[0] + 16'd100;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(tb_dsc_top.current_frame + 2);
    step(3);
    tb_dsc_top.settle();
    tb_dsc_top.check_protect(1, CAUSE_FORCED, frame);
    expect_commit_state(0, epoch + 3);
    tb_dsc_top.expect_counter(CNT_SWITCH, 32'd1);
    expect_port(frame - 1, 0);
    for (bit [31:0] f = frame; f != tb_dsc_top.current_frame + 1; f++) expect_port(f, 1);
    $display("commit after a switch: switch at frame %0d, commits at frames %0d and %0d, lists to port 1 up to frame %0d, EPOCH %0d to %0d",
             frame, frame + 2, tb_dsc_top.current_frame - 1, tb_dsc_top.current_frame, epoch,
             epoch + 3);
  endtask

  // A command and a commit for the same frame, both pending across a resync
  // that skips the frame, take effect at the build after the resync with one
  // EPOCH step. Then both pending across a resync to an earlier number, which
  // leaves them pending until the frame comes.
  task automatic resync_pending();
    bit [31:0] frame, resync_frame, resyncs;
    tb_record_t records[$];
    int epoch;
    set_up(8, 4);
    start();
    read_epoch(epoch);
    frame = tb_dsc_top.current_frame + 4;
    tb_dsc_top.cfg.onu_eqd[1] = tb_dsc_top.cfg.onu_eqd[1] + 16'd50;
    tb_dsc_top.cfg.onu_eqd1[1] = tb_dsc_top.cfg.onu_eqd1[1] + 16'd70;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(frame);
    tb_dsc_top.force_switch(1, frame);
    step(2);
    tb_dsc_top.settle();
    tb_dsc_top.check_protect(0);
    expect_force_pending(1);
    expect_commit_state(1, epoch);

    tb_dsc_top.read_counter(CNT_RESYNC, resyncs);
    resync_frame = frame + 3;
    tb_dsc_top.strobe_frame(resync_frame);
    traffic(4);
    tb_dsc_top.settle();
    tb_dsc_top.check_protect(1, CAUSE_FORCED, resync_frame + 1);
    expect_force_pending(0);
    expect_commit_state(0, epoch + 1);
    expect_counter_step(CNT_RESYNC, resyncs, 1, "resync past the switch frame");
    void'(tb_dsc_top.sent_records(resync_frame, records));
    if (records.size() != 1 || !rec_flags(records[0])[FLAG_EMPTY])
      tb_dsc_top.tb_fail($sformatf("the resync to frame %0d did not send the empty record alone",
                                   resync_frame));
    expect_port(resync_frame, 0);
    step();
    tb_dsc_top.settle();
    expect_port(resync_frame + 1, 1);
    $display("resync past frame %0d to %0d: the build of frame %0d switched the port and the commit, EPOCH %0d to %0d",
             frame, resync_frame, resync_frame + 1, epoch, epoch + 1);

    // Back in time
    epoch = epoch + 1;
    frame = tb_dsc_top.current_frame + 4;
    tb_dsc_top.cfg.onu_eqd1[2] = tb_dsc_top.cfg.onu_eqd1[2] + 16'd30;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(frame);
    tb_dsc_top.force_switch(0, frame);
    step();
    resync_frame = frame - 8;
    tb_dsc_top.strobe_frame(resync_frame);
    traffic(4);
    tb_dsc_top.settle();
    tb_dsc_top.check_protect(1, CAUSE_FORCED);
    expect_force_pending(1);
    expect_commit_state(1, epoch);
    expect_port(resync_frame, 1);
    step_to(frame - 1);
    tb_dsc_top.settle();
    tb_dsc_top.check_protect(0, CAUSE_FORCED, frame);
    expect_force_pending(0);
    expect_commit_state(0, epoch + 1);
    step();
    tb_dsc_top.settle();
    expect_port(frame - 1, 1);
    expect_port(frame, 0);
    tb_dsc_top.expect_counter(CNT_SWITCH, 32'd2);
    $display("resync back to frame %0d: the command and the commit stayed pending until frame %0d",
             resync_frame, frame);
  endtask

  // A forced switch at S in the frame of a commit that lengthens FL, moves
  // ONU 1, deactivates ONU 2 and, through the switch, raises the delay of ONU
  // 0 from 1,000 to 5,000 words after a last burst of S - 1 at FL.
  task automatic switch_with_commit();
    bit [31:0] frame, drops;
    int epoch, new_fl, distance[2], blackout_end[2], need[2], items;
    tb_record_t records[$];
    set_up(8, 4);
    tb_dsc_top.cfg.fh_phase[0] = 16'd1000;
    tb_dsc_top.cfg.fh_spacing[0] = 16'd12500;
    tb_dsc_top.cfg.fh_profile[0] = 2'd0;
    tb_dsc_top.set_onu_ports(0, 1, 1, 1000, 5000);
    tb_dsc_top.set_onu_ports(1, 1, 1, 800, 1500);
    start();

    frame = tb_dsc_top.current_frame + 3;
    fill_to_frame_end(frame - 1);
    read_epoch(epoch);
    new_fl = fl + 1120;
    tb_dsc_top.change_ratio(tb_dsc_top.cfg.timing.num, tb_dsc_top.cfg.timing.den, frame);
    tb_dsc_top.cfg.timing.fl = 16'(new_fl);
    tb_dsc_top.set_onu_wavelength(1, 1 % tb_dsc_top.WAVELENGTHS, 20000);
    tb_dsc_top.cfg.onu_active[2] = 0;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(frame);
    tb_dsc_top.force_switch(1, frame);

    step_to(frame - 2);
    tb_dsc_top.settle();
    tb_dsc_top.read_counter(CNT_BLACKOUT_DROP, drops);
    step();
    tb_dsc_top.settle();
    tb_dsc_top.check_protect(1, CAUSE_FORCED, frame);
    expect_commit_state(0, epoch + 1);

    // Needs and blackout ends from the list of S - 1, at the old FL
    need[0] = 5000 - 1000;
    need[1] = 20000 + 1500 - 800;
    items = 0;
    for (int o = 0; o < 2; o++) begin
      distance[o] = fl - last_end(frame - 1, o);
      blackout_end[o] = blackout(need[o], distance[o]);
      items += blacked_out_items(o, blackout_end[o]);
    end
    if (distance[0] != 0)
      tb_dsc_top.tb_fail($sformatf("the last burst of ONU 0 in frame %0d ends %0d words before FL",
                                   frame - 1, distance[0]));
    expect_counter_step(CNT_BLACKOUT_DROP, drops, items, "build of the switch frame");

    step();
    tb_dsc_top.settle();
    expect_port(frame - 1, 0);
    expect_port(frame, 1);
    check_blackout(frame, 0, 0, blackout_end[0]);
    check_blackout(frame, 1, 1 % tb_dsc_top.WAVELENGTHS, blackout_end[1]);
    if (grants_of(frame, 2) != 0) tb_dsc_top.tb_fail($sformatf("ONU 2 granted in frame %0d", frame));
    if (grants_of(frame, 0) == 0 || grants_of(frame, 1) == 0)
      tb_dsc_top.tb_fail($sformatf("ONU 0 or 1 has no grant in frame %0d", frame));
    void'(tb_dsc_top.sent_records(frame, records));
    $display("switch with a commit at frame %0d: FL %0d to %0d, blackout of ONU 0 (delay 1,000 to 5,000, D %0d) to word %0d, of moving ONU 1 (D %0d) to word %0d, %0d pinned items dropped, %0d records",
             frame, fl, new_fl, distance[0], blackout_end[0], distance[1], blackout_end[1], items,
             records.size());
    fl = new_fl;
    step(2);
    tb_dsc_top.settle();
    if (grants_of(tb_dsc_top.current_frame, 2) != 0)
      tb_dsc_top.tb_fail($sformatf("ONU 2 granted in frame %0d", tb_dsc_top.current_frame));
  endtask

  // Reports that fill the last slot of entry 0 in frame f to the frame end
  task automatic fill_to_frame_end(bit [31:0] frame);
    int last, bytes;
    last = int'(tb_dsc_top.cfg.fh_phase[0]) + (splits - 1) * int'(tb_dsc_top.cfg.fh_spacing[0]);
    bytes = 4 * (fl - last - FIXED) + 400;
    while (bytes > 0) begin
      tb_dsc_top.report_at(0, frame, last - 10, (bytes > 60000) ? 60000 : bytes);
      bytes -= 60000;
    end
  endtask

  // ONU 0 is ranged on port 0 only. A switch to port 1 stops serving it:
  // its stored reports are flushed, new ones are dropped, and it gets no
  // grant until a commit ranges it on port 1.
  task automatic unranged_onu();
    bit [31:0] frame, commit_frame, flushed, inactive;
    int stored, dropped;
    set_up(8, 4);
    tb_dsc_top.set_onu_ports(0, 1, 0, -1, 0);
    followed = 0;
    start();

    frame = tb_dsc_top.current_frame + 3;
    tb_dsc_top.force_switch(1, frame);
    step();
    tb_dsc_top.settle();
    tb_dsc_top.read_counter(CNT_FLUSHED_REPORTS, flushed);
    tb_dsc_top.read_counter(CNT_ADV_ONU_INACTIVE, inactive);

    // Frame S - 2 is current and S - 1 building: reports for S to S + L - 1
    stored = 0;
    for (int k = 2; k <= tb_dsc_top.LOOKAHEAD + 1; k++)
      repeat (3) begin
        tb_dsc_top.report_at(0, tb_dsc_top.current_frame + k, $urandom_range(fl - 1),
                             $urandom_range(300, 1));
        stored++;
      end
    tb_dsc_top.wait_reports_sent();

    step();
    tb_dsc_top.settle();
    tb_dsc_top.check_protect(1, CAUSE_FORCED, frame);
    void'(tb_dsc_top.receiver.onus.forget(0, frame));
    dropped = 0;
    repeat (5) begin
      unserved_report(0);
      dropped++;
    end
    tb_dsc_top.wait_reports_sent();
    step_to(frame + tb_dsc_top.LOOKAHEAD);
    tb_dsc_top.settle();
    expect_counter_step(CNT_FLUSHED_REPORTS, flushed, stored, "reports of an ONU not served on the new port");
    expect_counter_step(CNT_ADV_ONU_INACTIVE, inactive, dropped, "reports while not served");
    for (bit [31:0] f = frame; f != tb_dsc_top.current_frame + 1; f++) begin
      expect_port(f, 1);
      if (grants_of(f, 0) != 0) tb_dsc_top.tb_fail($sformatf("ONU 0 granted in frame %0d on port 1", f));
    end

    commit_frame = tb_dsc_top.current_frame + 2;
    tb_dsc_top.set_onu_ports(0, 1, 1, -1, 2000);
    tb_dsc_top.write_config();
    tb_dsc_top.commit(commit_frame);
    step(2);
    for (int k = 2; k <= tb_dsc_top.LOOKAHEAD + 1; k++)
      tb_dsc_top.report_at(0, tb_dsc_top.current_frame + k, $urandom_range(fl - 1),
                           $urandom_range(300, 1));
    step(tb_dsc_top.LOOKAHEAD + 3);
    tb_dsc_top.settle();
    if (grants_of(commit_frame, 0) == 0)
      tb_dsc_top.tb_fail($sformatf("ONU 0 has no grant in frame %0d, where it is ranged on port 1",
                                   commit_frame));
    if (tb_dsc_top.receiver.onus.queued(0) != 0)
      tb_dsc_top.tb_fail($sformatf("entry 0 still holds %0d bytes", tb_dsc_top.receiver.onus.queued(0)));
    tb_dsc_top.check_ledger();
    $display("ONU not ranged on the new port: switch at frame %0d, %0d stored reports flushed, %0d reports dropped as inactive, served again from frame %0d",
             frame, stored, dropped, commit_frame);
  endtask

  // A report of the entry's ONU that the block drops before converting it,
  // so the ONU model does not count it
  task automatic unserved_report(int entry);
    bit [63:0] arrival;
    tb_config_t c;
    c = tb_dsc_top.active_config();
    void'(arrival_for(c.timing, tb_dsc_top.current_frame + 3, $urandom_range(fl - 1), 0, 0.5,
                      arrival));
    tb_dsc_top.du.send_report(c.fh_onu[entry], c.fh_alloc_id[entry], arrival, 16'd100);
  endtask

  // The tuning check with a large delay on a port where the ONU is not
  // ranged, on either side of the check
  task automatic tuning_unranged();
    int wavelength;
    set_up(8, 4);
    if (splits == 1) begin
      tb_dsc_top.cfg.fh_phase[0] = 16'd20000;
      tb_dsc_top.cfg.fh_spacing[0] = 16'd0;
    end else begin
      tb_dsc_top.cfg.fh_phase[0] = 16'd1000;
      tb_dsc_top.cfg.fh_spacing[0] = 16'd12500;
    end
    tb_dsc_top.cfg.fh_profile[0] = 2'd0;
    start();
    wavelength = 0;

    // Ranged on port 0 at 1,000 words, unranged port 1 at 30,000
    tb_dsc_top.set_onu_ports(0, 1, 0, 1000, 30000);
    commit_and_wait(0, -1);
    wavelength = 1;
    tb_dsc_top.set_onu_wavelength(0, wavelength, 20000);
    commit_and_wait(20000, wavelength);

    // Ranged on both: the rise to port 1's delay counts and the move is refused
    tb_dsc_top.set_onu_ports(0, 1, 1, 1000, 30000);
    tb_dsc_top.set_onu_wavelength(0, 0, 20000);
    tb_dsc_top.write_config();
    tb_dsc_top.commit(tb_dsc_top.current_frame + 2, 1);
    expect_reason(COMMIT_REASON_TUNING);
    tb_dsc_top.set_onu_ports(0, 1, 0, 1000, 30000);
    wavelength = 0;
    commit_and_wait(20000, wavelength);

    // The active delay on the ranged port is 30,000 and port 1's 100 is
    // unranged: the smallest active delay is 30,000
    tb_dsc_top.set_onu_ports(0, 1, 0, 30000, 100);
    commit_and_wait(0, -1);
    wavelength = 1;
    tb_dsc_top.set_onu_wavelength(0, wavelength, 9000);
    commit_and_wait(9000, wavelength);

    // The same on port 1, with port 0 unranged at 30,000
    tb_dsc_top.set_onu_ports(0, 1, 1, 30000, 1000);
    tb_dsc_top.write_config();
    tb_dsc_top.commit(tb_dsc_top.current_frame + 2);
    tb_dsc_top.force_switch(1, tb_dsc_top.current_frame + 2);
    step(4);
    tb_dsc_top.settle();
    tb_dsc_top.check_protect(1, CAUSE_FORCED);
    tb_dsc_top.set_onu_ports(0, 0, 1, 30000, 1000);
    commit_and_wait(0, -1);
    wavelength = 0;
    tb_dsc_top.set_onu_wavelength(0, wavelength, 20000);
    commit_and_wait(20000, wavelength);
  endtask

  task automatic expect_reason(int reason_bit);
    bit [31:0] status;
    tb_dsc_top.read(REG_COMMIT_STATUS, status);
    if (!status[reason_bit])
      tb_dsc_top.tb_fail($sformatf("refused commit without reason bit %0d: status 0x%08h",
                                   reason_bit, status));
  endtask

  // Commits cfg for frame C = current + 2, which must be accepted, and checks
  // the blackout of ONU 0 that a move with `need` words gives at C.
  // `wavelength` is the ONU's wavelength from C, -1 for a commit that moves
  // nothing; the test then only waits three frames.
  task automatic commit_and_wait(int need, int wavelength);
    bit [31:0] frame, drops;
    int distance, blackout_end, items;
    frame = tb_dsc_top.current_frame + 2;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(frame);
    if (wavelength < 0) begin
      step(3);
      return;
    end
    tb_dsc_top.settle();
    tb_dsc_top.read_counter(CNT_BLACKOUT_DROP, drops);
    step();
    tb_dsc_top.settle();
    distance = fl - last_end(frame - 1, 0);
    blackout_end = blackout(need, distance);
    items = blacked_out_items(0, blackout_end);
    expect_counter_step(CNT_BLACKOUT_DROP, drops, items, "move of ONU 0");
    step();
    tb_dsc_top.settle();
    check_blackout(frame, 0, wavelength % tb_dsc_top.WAVELENGTHS, blackout_end);
    $display("tuning check: move of ONU 0 at frame %0d with need %0d accepted, D %0d, blackout to word %0d, %0d items dropped",
             frame, need, distance, blackout_end, items);
    step();
  endtask

  initial if (tb_dsc_top.selected("protect_commit")) begin
    case (tb_dsc_top.variant)
      0: commit_after_switch();
      1: resync_pending();
      2: switch_with_commit();
      3: unranged_onu();
      default: tuning_unranged();
    endcase
    step(2);
    tb_dsc_top.finish_test();
  end

endmodule
