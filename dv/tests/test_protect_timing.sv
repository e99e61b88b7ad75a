module test_protect_timing;

  import dsc_tb_pkg::*;


  int entries;
  int splits;
  int fl;

  // HELPERS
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

  task automatic step(int frames = 1, int reports = 4);
    tb_dsc_top.traffic_frames(frames, reports, entries, fl);
  endtask

  task automatic step_to(bit [31:0] frame, int reports = 4);
    tb_dsc_top.traffic_to_frame(frame, reports, entries, fl);
  endtask

  // A full bank for frame f, drained at no more than one report per cycle
  task automatic fill_bank(bit [31:0] frame);
    for (int r = 0; r < tb_dsc_top.REPORT_DEPTH; r++)
      tb_dsc_top.report_at(r % entries, frame, $urandom_range(fl - 1), $urandom_range(64, 1), 0);
    tb_dsc_top.wait_reports_sent();
  endtask

  // Every Alloc-ID table entry rewritten, disabled, so that the commit
  // switch copies the whole table before the build goes on
  task automatic rewrite_alloc_table();
    for (int a = 0; a < tb_dsc_top.ALLOCS; a++)
      tb_dsc_top.write(TABLE_ALLOC + 16'(16 * a), {18'd0, 14'(2000 + a)});
  endtask

  // The first beat of the list of the latest strobe, in cycles from it
  task automatic first_beat_delay(bit [31:0] frame, output longint delay);
    longint strobe_cycle;
    strobe_cycle = tb_dsc_top.framer.last_strobe_cycle;
    while (tb_dsc_top.framer.list_open) @(posedge tb_dsc_top.clk);
    while (!(tb_dsc_top.rec_tvalid && tb_dsc_top.rec_tready)) @(posedge tb_dsc_top.clk);
    delay = tb_dsc_top.now() - strobe_cycle;
    if (tb_dsc_top.rec_tdata[63:32] != frame)
      tb_dsc_top.tb_fail($sformatf("the first list after strobe %0d is of frame %0d", frame,
                                   tb_dsc_top.rec_tdata[63:32]));
  endtask

  // SET-UP
  // Every ONU ranged on both ports with the same delay on each
  task automatic set_up(int entry_count, int split_count);
    entries = (entry_count < tb_dsc_top.FH_ALLOCS) ? entry_count : tb_dsc_top.FH_ALLOCS;
    splits = (split_count < tb_dsc_top.MAX_SPLITS) ? split_count : tb_dsc_top.MAX_SPLITS;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    configure();
  endtask

  task automatic configure();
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
  // A forced switch at S whose build, with a full bank, misses the deadline
  // of strobe S: the new port gets the empty record with MISS, and the
  // build's bytes go to the backlog and are regranted on the new port.
  task automatic miss_at_switch();
    bit [31:0] frame, misses, flushed;
    bit missed;
    tb_record_t records[$];
    set_up(tb_dsc_top.FH_ALLOCS, tb_dsc_top.MAX_SPLITS);
    tb_dsc_top.ledger_checks = 1;
    for (int i = 0; i < entries; i++) tb_dsc_top.cfg.fh_regrant[i] = 24'hFF_FFFF;
    start();

    // No earlier report reaches the bank of S, so it holds exactly
    // REPORT_DEPTH reports
    frame = tb_dsc_top.current_frame + tb_dsc_top.LOOKAHEAD + 2;
    tb_dsc_top.force_switch(1, frame);
    step_to(frame - 2, 0);
    fill_bank(frame);
    tb_dsc_top.settle();
    tb_dsc_top.read_counter(CNT_DEADLINE_MISS, misses);
    tb_dsc_top.next_frame();
    tb_dsc_top.open_strobe(missed);
    if (!missed)
      tb_dsc_top.tb_fail($sformatf("the build of frame %0d with a full bank ended within MIN_STROBE_SPACING, so the miss this case needs did not happen",
                                   frame));
    tb_dsc_top.settle();
    tb_dsc_top.check_protect(1, CAUSE_FORCED, frame);
    expect_counter_step(CNT_DEADLINE_MISS, misses, 1, "deadline of the switch frame");
    void'(tb_dsc_top.sent_records(frame, records));
    if (records.size() != 1 || rec_flags(records[0]) != 8'((1 << FLAG_EMPTY) | (1 << FLAG_MISS)))
      tb_dsc_top.tb_fail($sformatf("frame %0d: %0d records, the first %s; the test expected the empty record with MISS",
                                   frame, records.size(),
                                   (records.size() != 0) ? record_text(records[0]) : "none"));
    expect_port(frame - 1, 0);
    expect_port(frame, 1);

    step(tb_dsc_top.LOOKAHEAD + 4, 0);
    tb_dsc_top.settle();
    for (int i = 0; i < entries; i++) begin
      tb_dsc_top.read(TABLE_LEDGER + 16'(16 * i + 8), flushed);
      if (flushed != 0)
        tb_dsc_top.tb_fail($sformatf("entry %0d flushed %0d bytes, the discarded build's bytes must reach the backlog",
                                     i, flushed));
      if (tb_dsc_top.receiver.onus.queued(i) != 0)
        tb_dsc_top.tb_fail($sformatf("entry %0d still holds %0d bytes after the regrant", i,
                                     tb_dsc_top.receiver.onus.queued(i)));
    end
    tb_dsc_top.check_ledger();
    $display("miss at the switch frame %0d: the empty record with MISS went to port 1, every byte of the discarded build was regranted on port 1 and none flushed",
             frame);
  endtask

  // The build of S has a full bank and follows a copy of the whole Alloc-ID
  // table, and strobe S comes MIN_STROBE_SPACING after strobe S - 1 with the
  // longest deadline, so the build is still running at strobe S. With
  // `automatic` set, the automatic request is made at strobe S - 1 while
  // the build of S - 1 runs past it in the same way, and the build of S
  // starts only when that build ends.
  task automatic slow_build(bit automatic_switch);
    bit [31:0] frame, slow, misses;
    longint delay;
    set_up(tb_dsc_top.FH_ALLOCS, tb_dsc_top.MAX_SPLITS);
    tb_dsc_top.framer.ready_percent = 100;
    start();

    frame = tb_dsc_top.current_frame + tb_dsc_top.LOOKAHEAD + 3;
    slow = automatic_switch ? frame - 1 : frame;
    if (automatic_switch) tb_dsc_top.set_auto_switch(1, 1);
    else tb_dsc_top.force_switch(1, frame);
    rewrite_alloc_table();
    tb_dsc_top.commit(slow);
    step_to(slow - 2, 0);
    fill_bank(slow);
    if (automatic_switch) tb_dsc_top.set_fault(0, 1);
    tb_dsc_top.read_counter(CNT_DEADLINE_MISS, misses);
    tb_dsc_top.next_frame();
    tb_dsc_top.strobe_frame(slow, 16'hFFFF, MIN_STROBE_SPACING);
    first_beat_delay(slow, delay);
    if (delay <= FIRST_BEAT_BOUND)
      tb_dsc_top.tb_fail($sformatf("the list of frame %0d began %0d cycles after its strobe, so its build had ended and the case did not happen",
                                   slow, delay));
    if (automatic_switch) tb_dsc_top.set_fault(0, 0);
    tb_dsc_top.settle();
    tb_dsc_top.check_protect(1, automatic_switch ? CAUSE_AUTOMATIC : CAUSE_FORCED, frame);
    step(1, 0);
    tb_dsc_top.settle();
    expect_counter_step(CNT_DEADLINE_MISS, misses, 0, "slow build");
    expect_port(frame - 1, 0);
    expect_port(frame, 1);
    $display("slow build: the list of frame %0d began %0d cycles after its strobe, the %s switch took effect at frame %0d",
             slow, delay, automatic_switch ? "automatic" : "forced", frame);
  endtask

  // Reset while the block switches, with the APB read of PROTECT_STATUS in
  // the first cycle after the reset. Port 1's fault is held through the
  // reset and must show once the read completes.
  task automatic reset_with_access(int round);
    bit [31:0] status, value;
    bit [1:0] faults;
    bit err;
    tb_dsc_top.rst_n <= 1'b0;
    tb_dsc_top.wait_cycles($urandom_range(8, 1));
    faults = tb_dsc_top.fault_request;
    fork
      tb_dsc_top.reset_dut(0);
      begin
        @(negedge tb_dsc_top.clk);
        tb_dsc_top.fault_request = faults;
        tb_dsc_top.apb.access(0, REG_PROTECT_STATUS, 32'h0, 4'h0, status, err, 1);
      end
    join
    if (err || status != 32'(faults) << PROTECT_FAULT)
      tb_dsc_top.tb_fail($sformatf("round %0d: PROTECT_STATUS read in the first cycle after reset gave 0x%08h, error %b; the test expected 0x%08h",
                                   round, status, err, 32'(faults) << PROTECT_FAULT));
    tb_dsc_top.read_switch_frame(value);
    if (value != 0) tb_dsc_top.tb_fail($sformatf("SWITCH_FRAME 0x%08h after reset", value));
    tb_dsc_top.read(REG_PROTECT_CTRL, value);
    if (value != 0) tb_dsc_top.tb_fail($sformatf("PROTECT_CTRL 0x%08h after reset", value));
    tb_dsc_top.read(REG_FORCE_FRAME, value);
    if (value != 0) tb_dsc_top.tb_fail($sformatf("FORCE_FRAME 0x%08h after reset", value));
    tb_dsc_top.read(REG_FORCE, value);
    if (value != 0) tb_dsc_top.tb_fail($sformatf("FORCE 0x%08h after reset", value));
    tb_dsc_top.expect_counter(CNT_SWITCH, 32'd0);
  endtask

  // Three resets while a forced switch is under way: just after the strobe
  // that starts the build of S, while the list before S streams, and
  // anywhere up to the strobe of S
  task automatic reset_round(int round);
    bit [31:0] frame;
    set_up(8, 4);
    start();
    tb_dsc_top.set_fault(1, 1);
    frame = tb_dsc_top.current_frame + 2;
    tb_dsc_top.force_switch(1, frame);
    tb_dsc_top.next_frame();
    case (round)
      0: tb_dsc_top.wait_cycles($urandom_range(40, 1));
      1: begin
        while (!tb_dsc_top.rec_tvalid) @(posedge tb_dsc_top.clk);
        tb_dsc_top.wait_cycles($urandom_range(20));
      end
      default: tb_dsc_top.wait_cycles($urandom_range(3000, 200));
    endcase
    reset_with_access(round);
    tb_dsc_top.wait_init();
    tb_dsc_top.set_fault(1, 0);
  endtask

  // After a reset the fault counts start from zero: with port 0 faulted
  // throughout and HOLD_OFF 1, the first two accepted strobes make the
  // request and the block switches at the third frame.
  task automatic counts_after_reset();
    bit [31:0] first;
    tb_dsc_top.set_fault(0, 1);
    configure();
    tb_dsc_top.write_config(1);
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.set_auto_switch(1, 1);
    tb_dsc_top.enable();
    first = tb_dsc_top.cfg.timing.f0;
    tb_dsc_top.current_frame = first - 1;
    step(2);
    tb_dsc_top.settle();
    tb_dsc_top.check_protect(1, CAUSE_AUTOMATIC, first + 2);
    tb_dsc_top.set_fault(0, 0);
    step(2);
    tb_dsc_top.settle();
    expect_port(first + 1, 0);
    expect_port(first + 2, 1);
    $display("reset: after a reset with port 0 faulted throughout, the block switched at frame %0d, the third after the start strobe",
             first + 2);
  endtask

  task automatic reset_mid_switch();
    for (int round = 0; round < 3; round++) reset_round(round);
    tb_dsc_top.set_fault(0, 1);
    reset_with_access(3);
    tb_dsc_top.wait_init();
    counts_after_reset();
  endtask

  initial if (tb_dsc_top.selected("protect_timing")) begin
    case (tb_dsc_top.variant)
      0: miss_at_switch();
      1: slow_build(0);
      2: slow_build(1);
      default: reset_mid_switch();
    endcase
    step(2);
    tb_dsc_top.finish_test();
  end

endmodule
