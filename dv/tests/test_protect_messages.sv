module test_protect_messages;

  import dsc_tb_pkg::*;


  int entries;
  int splits;
  int fl;
  int followed = -1;  // the entry whose reports the case sends itself

  // HELPERS
  function automatic bit is_grant(tb_record_t record);
    return !rec_flags(record)[FLAG_QUIET] && !rec_flags(record)[FLAG_EMPTY];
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

  // Words of the fill records of one Alloc-ID table entry in a frame
  function automatic int fill_words(bit [31:0] frame, int entry);
    tb_record_t records[$];
    int words;
    words = 0;
    void'(tb_dsc_top.sent_records(frame, records));
    foreach (records[r])
      if (is_grant(records[r]) && !rec_flags(records[r])[FLAG_PINNED] &&
          rec_entry(records[r]) == entry)
        words += int'(rec_size(records[r]));
    return words;
  endfunction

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

  task automatic read_counters(input int k[$], output bit [31:0] values[$]);
    bit [31:0] value;
    values.delete();
    foreach (k[n]) begin
      tb_dsc_top.read_counter(k[n], value);
      values.push_back(value);
    end
  endtask

  // Light traffic of every entry but the followed one
  task automatic step(int frames = 1);
    tb_dsc_top.traffic_frames(frames, 4, entries, fl, followed);
  endtask

  task automatic step_to(bit [31:0] frame);
    tb_dsc_top.traffic_to_frame(frame, 4, entries, fl, followed);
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

  // SET-UP
  // Every ONU ranged on both ports with the same delay on each
  task automatic set_up(int entry_count, int split_count);
    entries = (entry_count < tb_dsc_top.FH_ALLOCS) ? entry_count : tb_dsc_top.FH_ALLOCS;
    splits = (split_count < tb_dsc_top.MAX_SPLITS) ? split_count : tb_dsc_top.MAX_SPLITS;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, splits, $urandom());
    fl = int'(tb_dsc_top.cfg.timing.fl);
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
  // ONU 0 is ranged on port 1 only. Its reports are dropped while port 0 is
  // active, and those that arrive after the build of S has started, before
  // strobe S, are converted with EQD1. One of them lands past a slot at
  // EQD1 that EQD0 would have put in the frame before.
  task automatic new_port_reports();
    bit [31:0] frame, target, inactive, late;
    int word, bytes, fixed, dropped;
    int expect_slot;
    bit [31:0] expect_frame;
    tb_record_t found;
    set_up(8, 4);
    followed = 0;
    fixed = 8;
    tb_dsc_top.cfg.fh_fixed[0] = 16'(fixed);
    tb_dsc_top.cfg.fh_profile[0] = 2'd0;
    tb_dsc_top.cfg.fh_phase[0] = (splits > 1) ? 16'd1000 : 16'd20000;
    tb_dsc_top.cfg.fh_spacing[0] = (splits > 1) ? 16'd12500 : 16'd0;
    tb_dsc_top.set_onu_ports(0, 0, 1, 0, 2500);
    start();
    tb_dsc_top.read_counter(CNT_ADV_ONU_INACTIVE, inactive);
    tb_dsc_top.read_counter(CNT_ADV_LATE, late);

    frame = tb_dsc_top.current_frame + 3;
    tb_dsc_top.force_switch(1, frame);
    dropped = 0;
    repeat (4) begin
      unserved_report(0);
      dropped++;
    end
    step();
    repeat (3) begin
      unserved_report(0);
      dropped++;
    end
    tb_dsc_top.wait_reports_sent();
    step();
    tb_dsc_top.settle();
    tb_dsc_top.check_protect(1, CAUSE_FORCED, frame);

    // Strobe S - 1 is the latest and the build of S has started
    tb_dsc_top.report_at(0, frame, $urandom_range(fl - 1), 200, 0);
    tb_dsc_top.report_at(0, frame + 1, int'(tb_dsc_top.cfg.fh_phase[0]) - 10, 120);
    target = frame + 2;
    word = int'(tb_dsc_top.cfg.fh_phase[0]) + 100;
    bytes = 333;
    tb_dsc_top.report_at(0, target, word, bytes);
    if (splits > 1) begin
      expect_frame = target;
      expect_slot = 1;
    end else begin
      expect_frame = target + 1;
      expect_slot = 0;
    end
    tb_dsc_top.wait_reports_sent();
    step_to(target + tb_dsc_top.LOOKAHEAD + 2);
    tb_dsc_top.settle();

    expect_counter_step(CNT_ADV_ONU_INACTIVE, inactive, dropped, "reports before the switch");
    expect_counter_step(CNT_ADV_LATE, late, 1, "late report after the switch");
    for (bit [31:0] f = frame - 3; f != frame; f++) begin
      expect_port(f, 0);
      if (grants_of(f, 0) != 0) tb_dsc_top.tb_fail($sformatf("ONU 0 granted in frame %0d on port 0", f));
    end
    for (bit [31:0] f = frame; f != tb_dsc_top.current_frame + 1; f++) begin
      expect_port(f, 1);
      if (grants_of(f, 0) == 0) tb_dsc_top.tb_fail($sformatf("ONU 0 has no grant in frame %0d on port 1", f));
    end
    if (!tb_dsc_top.find_pinned(expect_frame, 0, expect_slot, found) ||
        int'(rec_size(found)) != (bytes + 3) / 4 + fixed)
      tb_dsc_top.tb_fail($sformatf("the %0d bytes reported at word %0d of frame %0d are not alone in slot %0d of frame %0d",
                                   bytes, word, target, expect_slot, expect_frame));
    if (splits > 1 && tb_dsc_top.find_pinned(target, 0, 0, found) && int'(rec_size(found)) != fixed)
      tb_dsc_top.tb_fail($sformatf("slot 0 of frame %0d holds %0d words", target, rec_size(found)));
    if (tb_dsc_top.receiver.onus.queued(0) != 0)
      tb_dsc_top.tb_fail($sformatf("entry 0 still holds %0d bytes", tb_dsc_top.receiver.onus.queued(0)));
    tb_dsc_top.check_ledger();
    $display("reports for the new port: %0d dropped before the switch at frame %0d, the report at word %0d of frame %0d granted in slot %0d of frame %0d with EQD1",
             dropped, frame, word, target, expect_slot, expect_frame);
  endtask

  // Status reports and outcomes naming the wrong port for each frame whose
  // port is kept, the oldest included, beside ones that are stale, malformed
  // or right
  task automatic wrong_port();
    bit [31:0] frame, newest, irq;
    bit [31:0] counted[$];
    bit [63:0] beats[$];
    bit lasts[$];
    int counters[$];
    int entry, wrong, stale;
    bit [15:0] tag;
    tb_record_t records[$];
    tb_record_t pinned[3];
    bit [31:0] pinned_frame[3];
    set_up(8, 4);
    for (int i = 0; i < entries; i++) tb_dsc_top.cfg.fh_fixed[i] = 16'd8;
    tb_dsc_top.receiver.status_percent = 0;
    entry = tb_dsc_top.FH_ALLOCS;
    tb_dsc_top.write_alloc(entry, 14'd3000, 8'(3 % tb_dsc_top.ONUS), 2'd0, 2'd2, 1, 16'd0,
                           16'd2000, 8'd1);
    start();

    frame = tb_dsc_top.current_frame + 3;
    tb_dsc_top.force_switch(1, frame);
    step_to(frame + 2);
    tb_dsc_top.settle();
    newest = tb_dsc_top.current_frame;

    // A pinned record of the frames S + 1, S - 1 and S - 2
    pinned_frame[0] = frame + 1;
    pinned_frame[1] = frame - 1;
    pinned_frame[2] = frame - 2;
    foreach (pinned_frame[p]) begin
      bit have;
      have = 0;
      void'(tb_dsc_top.sent_records(pinned_frame[p], records));
      foreach (records[r])
        if (!have && rec_flags(records[r])[FLAG_PINNED]) begin
          pinned[p] = records[r];
          have = 1;
        end
      if (!have) tb_dsc_top.tb_fail($sformatf("no pinned record in frame %0d", pinned_frame[p]));
    end

    counters = '{CNT_STS_WRONG_PORT, CNT_STS_STALE, CNT_STS_MALFORMED, CNT_STS_UNKNOWN,
                 CNT_OUT_DUPLICATE, CNT_OUT_UNKNOWN, CNT_OUT_STALE};
    read_counters(counters, counted);
    tb_dsc_top.write(REG_IRQ_STATUS, 32'h1 << IRQ_STS_DROP);

    // Right port first: occupancy 300 from frame S - 1, the oldest frame the
    // DBA accepts. Every later report would replace it if it got through.
    tag = 16'(entry << 7);
    tb_dsc_top.receiver.send_status_report(tag, frame - 1, 24'd300, 0);
    wrong = 0;
    stale = 0;
    tb_dsc_top.receiver.send_status_report(tag, frame - 2, 24'd701, 1);
    wrong++;
    tb_dsc_top.receiver.send_status_report(tag, frame - 1, 24'd702, 1);
    wrong++;
    tb_dsc_top.receiver.send_status_report(tag, newest, 24'd703, 0);
    wrong++;
    tb_dsc_top.receiver.send_status_report(tag, frame - 2, 24'd704, 0);
    stale++;
    tb_dsc_top.receiver.send_status_report(tag, frame - 3, 24'd705, 1);
    stale++;
    beats = '{message_header(TYPE_STATUS, tag, frame - 1, 1) | (64'h1 << 49), 64'd706};
    lasts = '{0, 1};
    tb_dsc_top.receiver.send_beats(beats, lasts);
    foreach (pinned[p]) begin
      tb_dsc_top.receiver.send_outcome(rec_tag(pinned[p]), pinned_frame[p], 0, rec_size(pinned[p]),
                                       16'd0, (p == 0) ? 1'b0 : 1'b1);
      wrong++;
    end
    tb_dsc_top.quiet_inputs();

    expect_counter_step(CNT_STS_WRONG_PORT, counted[0], wrong, "wrong-port messages");
    expect_counter_step(CNT_STS_STALE, counted[1], stale, "stale status reports");
    expect_counter_step(CNT_STS_MALFORMED, counted[2], 1, "malformed report naming the wrong port");
    expect_counter_step(CNT_STS_UNKNOWN, counted[3], 0, "status reports");
    tb_dsc_top.read(REG_IRQ_STATUS, irq);
    if (!irq[IRQ_STS_DROP] || !irq[IRQ_SWITCH])
      tb_dsc_top.tb_fail($sformatf("IRQ_STATUS 0x%08h after wrong-port drops and a switch", irq));

    // The outcomes of the receivers come too, and none may meet a
    // wrong-port copy in the ledger
    step(3);
    tb_dsc_top.settle();
    expect_counter_step(CNT_OUT_DUPLICATE, counted[4], 0, "outcomes after wrong-port copies");
    expect_counter_step(CNT_OUT_UNKNOWN, counted[5], 0, "outcomes after wrong-port copies");
    expect_counter_step(CNT_OUT_STALE, counted[6], 0, "outcomes after wrong-port copies");
    expect_counter_step(CNT_STS_WRONG_PORT, counted[0], wrong, "wrong-port messages");
    if (fill_words(newest + 2, entry) != 300 || fill_words(newest + 3, entry) != 0)
      tb_dsc_top.tb_fail($sformatf("entry %0d got %0d and %0d fill words in frames %0d and %0d, the test expected 300 and 0",
                                   entry, fill_words(newest + 2, entry),
                                   fill_words(newest + 3, entry), newest + 2, newest + 3));
    tb_dsc_top.check_ledger();
    $display("wrong port: after strobe %0d with the switch at frame %0d, %0d wrong-port messages dropped (frames %0d to %0d), %0d stale, one malformed, the right report of frame %0d granted 300 words",
             newest, frame, wrong, frame - 2, newest, stale, frame - 1);
  endtask

  // Outcomes waiting in the receivers for a frame are held until
  // `strobes` strobes after it; returns how many were held
  function automatic int hold_outcomes(bit [31:0] frame, int strobes);
    int held;
    held = 0;
    foreach (tb_dsc_top.receiver.channels[c])
      for (int m = 0; m < tb_dsc_top.receiver.channels[c].waiting.size(); m++)
        if (tb_dsc_top.receiver.channels[c].waiting[m].beats[0][31:0] == frame) begin
          tb_dsc_top.receiver.channels[c].waiting[m].strobes_left = strobes;
          held++;
        end
    return held;
  endfunction

  // A switch to port 1 at S and back to port 0 at S + 2. The receivers send
  // outcomes one to three strobes late, so both ports' outcomes mix, and the
  // outcomes of S - 1 (port 0) and S + 1 (port 1) come OUTCOME_FRAMES
  // strobes late, when the other port is active.
  task automatic switch_back();
    bit [31:0] frame, back, counted[$];
    int counters[$];
    int held[2];
    set_up(8, 4);
    for (int i = 0; i < entries; i++) tb_dsc_top.cfg.fh_fixed[i] = 16'd8;
    tb_dsc_top.ledger_checks = 1;
    tb_dsc_top.receiver.outcome_delay_max = 3;
    start();
    counters = '{CNT_STS_WRONG_PORT, CNT_OUT_TIMEOUT, CNT_OUT_STALE, CNT_OUT_UNKNOWN,
                 CNT_OUT_DUPLICATE};
    read_counters(counters, counted);

    frame = tb_dsc_top.current_frame + 3;
    back = frame + 2;
    tb_dsc_top.force_switch(1, frame);
    step_to(frame - 1);
    tb_dsc_top.settle();
    held[0] = hold_outcomes(frame - 1, tb_dsc_top.OUTCOME_FRAMES);
    tb_dsc_top.force_switch(0, back);
    step_to(frame + 1);
    tb_dsc_top.settle();
    held[1] = hold_outcomes(frame + 1, tb_dsc_top.OUTCOME_FRAMES);
    if (held[0] == 0 || held[1] == 0)
      tb_dsc_top.tb_fail($sformatf("no outcome of frame %0d or %0d to hold", frame - 1, frame + 1));
    step_to(frame + 1 + tb_dsc_top.OUTCOME_FRAMES + 2);
    tb_dsc_top.settle();

    tb_dsc_top.check_protect(0, CAUSE_FORCED, back);
    tb_dsc_top.expect_counter(CNT_SWITCH, 32'd2);
    expect_port(frame - 1, 0);
    expect_port(frame, 1);
    expect_port(frame + 1, 1);
    expect_port(back, 0);
    expect_counter_step(CNT_STS_WRONG_PORT, counted[0], 0, "outcomes of both ports");
    expect_counter_step(CNT_OUT_TIMEOUT, counted[1], 0, "outcomes of both ports");
    expect_counter_step(CNT_OUT_STALE, counted[2], 0, "outcomes of both ports");
    expect_counter_step(CNT_OUT_UNKNOWN, counted[3], 0, "outcomes of both ports");
    expect_counter_step(CNT_OUT_DUPLICATE, counted[4], 0, "outcomes of both ports");
    tb_dsc_top.check_ledger();
    $display("switch back: port 1 at frame %0d, port 0 at frame %0d; %0d outcomes of frame %0d (port 0) and %0d of frame %0d (port 1) held %0d strobes, none dropped",
             frame, back, held[0], frame - 1, held[1], frame + 1, tb_dsc_top.OUTCOME_FRAMES);
  endtask

  initial if (tb_dsc_top.selected("protect_messages")) begin
    case (tb_dsc_top.variant)
      0: new_port_reports();
      1: wrong_port();
      default: switch_back();
    endcase
    step(2);
    tb_dsc_top.finish_test();
  end

endmodule
