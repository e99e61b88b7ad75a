module test_stop;

  import dsc_tb_pkg::*;

  localparam int LONG_BANK = 1000;       // reports in the bank of the build that the stop meets
  localparam int SWITCH_BANK = 400;      // in the bank of a build stopped in its commit switch
  localparam int LEDGER_BOUND = 256;
  localparam int SWITCH_FIRST = 48;      // first write of the commit switch sweep after the strobe
  localparam int EDGE_BEFORE = 3;        // setups swept before the fall of the first stop
  localparam int EDGE_AFTER = 2;         // and after it

  int entries;
  int splits;
  int best_effort;
  int switch_step;                       // cycles between the writes of the switch sweep

  function automatic int best_effort_bound();
    return tb_dsc_top.ALLOCS + 4;
  endfunction

  function automatic int flush_base();
    return 4 * tb_dsc_top.FH_ALLOCS + 48;
  endfunction

  function automatic int slots();
    return entries * splits;
  endfunction

  // FH entries with a small regrant bound, so that a backlog builds up, and
  // best-effort entries backlogged in four classes
  task automatic bring_up_traffic();
    tb_dsc_top.ledger_checks = 1;
    tb_dsc_top.deadline_mode = 1;
    tb_dsc_top.fixed_deadline = 16'hFFFF;
    tb_dsc_top.framer.ready_percent = 60;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, splits, $urandom());
    for (int i = 0; i < entries; i++) tb_dsc_top.cfg.fh_regrant[i] = 24'd300;
    tb_dsc_top.write_config(1);
    // No TOD alarm: the specification does not say whether a strobe whose
    // advance hold a stop cuts short still takes its TOD sample.
    tb_dsc_top.write(REG_TOD_THRESHOLD, 32'hFFFF_FFFF);
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.FH_ALLOCS + best_effort; a++) begin
      tb_dsc_top.write_alloc(a, 14'(3000 + a), 8'(a % tb_dsc_top.ONUS), 2'(a % 4), 2'(a % 3), 1,
                             16'd8, 16'd600, 8'(1 + a % 8));
      tb_dsc_top.receiver.onus.arrive_best_effort(a, 200000);
    end
    tb_dsc_top.start_from(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.receiver.onus.dropout_percent = 20;
    tb_dsc_top.receiver.status_percent = 60;
  endtask

  task automatic status_reports();
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.FH_ALLOCS + best_effort; a++)
      tb_dsc_top.receiver.send_status_report(16'(a << 7), tb_dsc_top.current_frame,
                                             24'(tb_dsc_top.receiver.onus.backlog[a]));
  endtask

  // Reports for the bank of frame f, spread over the entries in use
  task automatic fill_bank(input bit [31:0] frame, input int count);
    repeat (count)
      tb_dsc_top.report_at($urandom_range(entries - 1), frame,
                           $urandom_range(int'(tb_dsc_top.cfg.timing.fl) - 1),
                           $urandom_range(64, 1));
    tb_dsc_top.wait_reports_sent();
  endtask

  task automatic wait_cycle(input longint target);
    while (tb_dsc_top.scoreboard.cycle < target) @(posedge tb_dsc_top.clk);
  endtask

  // Every word of the entries in use, at or after the ledger's bound. The
  // scoreboard compares each with the model, in which nothing is held.
  task automatic check_flushed(input longint fall, input string when);
    bit [31:0] value;
    wait_cycle(fall + LEDGER_BOUND);
    tb_dsc_top.apb_unheld = 1;
    tb_dsc_top.check_ledger(0);
    for (int i = 0; i < entries; i++) begin
      tb_dsc_top.read(TABLE_LEDGER + 16'(16 * i + 12), value);
      if (value != 0)
        tb_dsc_top.tb_fail($sformatf("entry %0d %s: OUTSTANDING %0d bytes", i, when, value));
    end
    tb_dsc_top.apb_unheld = 0;
  endtask

  // Start strobe of `first` at the best-effort bound after the fall, or soon
  // if that has passed. The start strobe is never early, so it may come
  // within MIN_STROBE_SPACING of the last strobe accepted.
  task automatic restart_after(input longint fall, input bit [31:0] first);
    longint target;
    tb_dsc_top.restart(first);
    target = fall + best_effort_bound() + 1;
    if (target < tb_dsc_top.now() + 4) target = tb_dsc_top.now() + 4;
    tb_dsc_top.strobe_frame(first, -1, int'(target - tb_dsc_top.last_strobe_cycle));
  endtask

  // The next strobe at MIN_STROBE_SPACING, or soon if that has passed. The
  // builds around a stop hold few reports and end well within the spacing,
  // and the deadline of 0xFFFF lets the emitter wait for any that does not.
  task automatic next_frame_soon();
    longint spacing;
    spacing = tb_dsc_top.now() - tb_dsc_top.last_strobe_cycle + 64;
    if (spacing < MIN_STROBE_SPACING) spacing = MIN_STROBE_SPACING;
    tb_dsc_top.strobe_frame(tb_dsc_top.current_frame + 1, -1, int'(spacing));
  endtask

  function automatic longint later(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  // STOP IN MID-TRAFFIC
  // The list of n + 1 is held after a few records, the build of n + 2 runs
  // over a bank of LONG_BANK reports, and the other banks, carries,
  // exposures and the backlog hold bytes. The build has surely started once
  // the advance hold ends and has surely not ended while the status stream
  // stays held; with R + S at least LONG_BANK cycles it is also still running
  // by the specification's lower bound.
  task automatic stop_in_traffic();
    bit [31:0] frame, stopped_frame, value, build_cycles;
    bit [31:0] early_before, resync_before, idle_before, misses_before;
    longint write_cycle, last_high, first_low, build_end, bound, release_cycle;
    int lists_before, lists_after;

    bring_up_traffic();
    tb_dsc_top.run_frames(3, 3 * entries);
    status_reports();
    tb_dsc_top.run_frames(2, 3 * entries);

    frame = tb_dsc_top.current_frame;
    stopped_frame = frame + 2;
    fill_bank(stopped_frame, LONG_BANK);
    tb_dsc_top.random_reports(2 * entries);
    tb_dsc_top.wait_reports_sent();
    tb_dsc_top.read_counter(CNT_STROBE_EARLY, early_before);
    tb_dsc_top.read_counter(CNT_RESYNC, resync_before);
    tb_dsc_top.read_counter(CNT_IDLE_DROP, idle_before);
    tb_dsc_top.read_counter(CNT_DEADLINE_MISS, misses_before);

    // List of n + 1 begun and held after three records
    tb_dsc_top.hold_next_list();
    tb_dsc_top.framer.ready_beats = 6;
    tb_dsc_top.framer.ready_from = 0;
    tb_dsc_top.framer.ready_mode = READY_COUNT;
    while (tb_dsc_top.framer.ready_beats != 0) @(posedge tb_dsc_top.clk);
    tb_dsc_top.hold_framer();
    status_reports();

    while (!tb_dsc_top.scoreboard.adv_released &&
           tb_dsc_top.now() < tb_dsc_top.last_strobe_cycle + HOLD_BOUND)
      @(posedge tb_dsc_top.clk);
    release_cycle = tb_dsc_top.scoreboard.adv_release_cycle;
    if (!tb_dsc_top.scoreboard.adv_released)
      tb_dsc_top.tb_fail($sformatf("the advance hold after strobe %0d lasted past HOLD_BOUND",
                                   frame + 1));
    wait_cycle(release_cycle + 16);
    lists_before = tb_dsc_top.scoreboard.list_end_cycles.size();
    tb_dsc_top.stop(write_cycle);
    if (tb_dsc_top.scoreboard.latest_info.status_released)
      tb_dsc_top.tb_fail("the status hold had ended, so the build of the stopped frame was over");
    if (write_cycle >= tb_dsc_top.last_strobe_cycle + LONG_BANK + slots())
      $display("stop: the write came %0d cycles after the strobe, past the shortest build of %0d cycles",
               write_cycle - tb_dsc_top.last_strobe_cycle, LONG_BANK + slots());
    if (tb_dsc_top.rec_tvalid !== 1'b1)
      tb_dsc_top.tb_fail("no list was being sent at the stop");

    // A strobe in the stop walk, early by MIN_STROBE_SPACING
    fork
      if (write_cycle + 16 < tb_dsc_top.last_strobe_cycle + MIN_STROBE_SPACING)
        tb_dsc_top.framer.strobe(stopped_frame, 16'hFFFF);
      else
        tb_dsc_top.tb_fail("the write came too late for an early strobe");
      tb_dsc_top.wait_stopped(write_cycle, last_high, first_low);
    join
    $display("stop: the write came %0d cycles after strobe %0d and %0d after the advance hold; RUNNING fell in cycles %0d to %0d after it, %0d reports stored",
             write_cycle - tb_dsc_top.last_strobe_cycle, frame + 1, write_cycle - release_cycle,
             last_high + 2 - write_cycle, first_low + 1 - write_cycle,
             tb_dsc_top.scoreboard.model.stop_reports);
    if (tb_dsc_top.rec_tvalid !== 1'b1)
      tb_dsc_top.tb_fail("the held list ended before RUNNING fell");
    tb_dsc_top.release_framer();
    tb_dsc_top.framer.ready_percent = 40;

    // and one of the same number at the usual spacing, after the fall
    while (tb_dsc_top.now() < tb_dsc_top.last_strobe_cycle + MIN_STROBE_SPACING + 8)
      @(posedge tb_dsc_top.clk);
    tb_dsc_top.framer.strobe(stopped_frame, 16'hFFFF);

    // The build ran to its end, and its end follows the advance hold by its
    // own length. The fall follows the later of that and the write.
    tb_dsc_top.apb_unheld = 1;
    tb_dsc_top.read(REG_BUILD_CYCLES, build_cycles);
    tb_dsc_top.read_counter(CNT_FLUSHED_REPORTS, value);
    tb_dsc_top.apb_unheld = 0;
    if (int'(build_cycles[15:0]) < LONG_BANK + slots())
      tb_dsc_top.tb_fail($sformatf("BUILD_CYCLES %0d after the stop, below the %0d reports and %0d slots of the stopped build",
                                   build_cycles[15:0], LONG_BANK, slots()));
    build_end = release_cycle + longint'(build_cycles[15:0]);
    bound = later(write_cycle, build_end) + flush_base() +
        longint'(tb_dsc_top.scoreboard.model.stop_reports);
    $display("stop: the build ended by cycle %0d after the write, RUNNING bound %0d after it",
             build_end - write_cycle, bound - write_cycle);
    if (last_high >= bound)
      tb_dsc_top.tb_fail($sformatf("RUNNING read 1 %0d cycles after the write, past the bound of %0d",
                                   last_high + 1 - write_cycle, bound - write_cycle));

    // Entry 0 inside the ledger's bound, between its old and new bytes
    tb_dsc_top.apb_unheld = 1;
    repeat (2) begin
      tb_dsc_top.read(TABLE_LEDGER + 16'd8, value);
      tb_dsc_top.read(TABLE_LEDGER + 16'd12, value);
    end
    tb_dsc_top.apb_unheld = 0;
    check_flushed(first_low, "at the ledger's bound");
    tb_dsc_top.expect_counter(CNT_STROBE_EARLY, early_before);
    tb_dsc_top.expect_counter(CNT_RESYNC, resync_before);
    tb_dsc_top.expect_counter(CNT_DEADLINE_MISS, misses_before);
    tb_dsc_top.apb_unheld = 1;
    tb_dsc_top.read(REG_CURRENT_FRAME, value);
    tb_dsc_top.apb_unheld = 0;
    if (value != frame + 1)
      tb_dsc_top.tb_fail($sformatf("CURRENT_FRAME %0d after the ignored strobes, the test expected %0d",
                                   value, frame + 1));

    // Messages after the fall
    repeat (3) status_reports();
    repeat (4)
      tb_dsc_top.du.send_report(tb_dsc_top.cfg.fh_onu[0], tb_dsc_top.cfg.fh_alloc_id[0],
                                64'($urandom()), 16'd100);
    tb_dsc_top.wait_reports_sent();
    while (!tb_dsc_top.receiver.stream.idle()) @(posedge tb_dsc_top.clk);
    tb_dsc_top.read_counter(CNT_IDLE_DROP, value);
    if (value < idle_before + 4 + 3 * best_effort)
      tb_dsc_top.tb_fail($sformatf("IDLE_DROP %0d after the stop, from %0d with %0d messages sent",
                                   value, idle_before, 4 + 3 * best_effort));

    // The held list ends and no other list follows until the restart
    while (tb_dsc_top.rec_tvalid === 1'b1) @(posedge tb_dsc_top.clk);
    tb_dsc_top.wait_cycles(64);
    lists_after = tb_dsc_top.scoreboard.list_end_cycles.size();
    if (lists_after != lists_before + 1)
      tb_dsc_top.tb_fail($sformatf("%0d lists after the stop, the test expected only the held one",
                                   lists_after - lists_before));

    // Restart from clean state
    restart_after(first_low, frame + 10);
    tb_dsc_top.traffic_frames(2, 3 * entries, entries, int'(tb_dsc_top.cfg.timing.fl));
    status_reports();
    tb_dsc_top.run_frames(3, 3 * entries);
  endtask

  // STOP IN THE COMMIT SWITCH
  // A commit for n + 2 with every best-effort weight changed makes the build
  // of n + 2 copy the Alloc-ID table after strobe n + 1. COMMIT_DONE, the only
  // interrupt enabled, raises irq once the copy is done, and the advance hold
  // ends after that. Just before each write a forced command to the active
  // port for S = n + 2 is written. Its refusal by the PASSED rule shows that
  // the build of n + 2 had started, and a build start waits for a FORCE write,
  // so the stop meets a started build. The scoreboard takes the command after
  // the build start, so a block whose build starts later than the first
  // setup fails at the PROTECT_STATUS read. The sweep moves the write through
  // the copy and the rest of the hold until it lands after the hold. Every
  // point must show the stopped build run: its frame in LOAD_FRAME and its
  // load report.
  task automatic stop_in_switch();
    bit [31:0] frame, status, value, load_frame;
    bit [31:0] load[4];
    longint write_cycle, last_high, first_low, irq_cycle, strobe_cycle;
    int offset, copying, switched, points;
    bit after_hold;

    bring_up_traffic();
    tb_dsc_top.write(REG_IRQ_ENABLE, 32'h1 << IRQ_COMMIT_DONE);
    tb_dsc_top.run_frames(3, 2 * entries);

    switch_step = 41;
    void'($value$plusargs("step=%d", switch_step));
    offset = SWITCH_FIRST;
    copying = 0;
    switched = 0;
    points = 0;
    after_hold = 0;
    while (!after_hold) begin
      // Shadow writes, and a commit once the build of the current frame has
      // surely started, need not wait for the window after the strobe
      frame = tb_dsc_top.current_frame;
      while (!tb_dsc_top.scoreboard.adv_released) @(posedge tb_dsc_top.clk);
      tb_dsc_top.apb_unheld = 1;
      for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.ALLOCS; a++)
        tb_dsc_top.write(TABLE_ALLOC + 16'(16 * a + 8), 32'(1 + (a + points) % 8));
      tb_dsc_top.commit(frame + 2);
      tb_dsc_top.write(REG_IRQ_STATUS, 32'h1 << IRQ_COMMIT_DONE);
      tb_dsc_top.write(REG_FORCE_FRAME, frame + 2);
      tb_dsc_top.apb_unheld = 0;
      fill_bank(frame + 2, SWITCH_BANK);
      next_frame_soon();
      strobe_cycle = tb_dsc_top.last_strobe_cycle;
      irq_cycle = -1;
      fork
        while (irq_cycle < 0 && tb_dsc_top.now() < strobe_cycle + HOLD_BOUND) begin
          @(posedge tb_dsc_top.clk);
          if (tb_dsc_top.irq === 1'b1) irq_cycle = tb_dsc_top.scoreboard.cycle;
        end
      join_none
      wait_cycle(strobe_cycle + offset);
      tb_dsc_top.apb_unheld = 1;
      tb_dsc_top.write(REG_FORCE, 32'h0);
      tb_dsc_top.stop(write_cycle);
      tb_dsc_top.apb_unheld = 1;
      tb_dsc_top.read(REG_PROTECT_STATUS, status);
      tb_dsc_top.apb_unheld = 0;
      if (!status[PROTECT_FORCE_REFUSED])
        tb_dsc_top.tb_fail($sformatf("FORCE for %0d accepted %0d cycles after strobe %0d, so its build had not started",
                                     frame + 2, offset, frame + 1));
      after_hold = tb_dsc_top.scoreboard.adv_released &&
          tb_dsc_top.scoreboard.adv_release_cycle <= write_cycle;
      if (!after_hold && (irq_cycle < 0 || irq_cycle > write_cycle)) copying++;
      else if (!after_hold) switched++;
      points++;
      tb_dsc_top.wait_stopped(write_cycle, last_high, first_low);

      // The stopped build ran to its end, so its load report is latched
      tb_dsc_top.apb_unheld = 1;
      tb_dsc_top.read_load_frame(load_frame, 0);
      tb_dsc_top.read_load_report(0, load, 0);
      tb_dsc_top.read(REG_COMMIT_STATUS, value);
      tb_dsc_top.apb_unheld = 0;
      $display("switch sweep: write %0d cycles after strobe %0d, COMMIT_DONE at %0d, %s; RUNNING fell %0d to %0d cycles after the write; LOAD_FRAME %0d",
               write_cycle - strobe_cycle, frame + 1, irq_cycle - strobe_cycle,
               after_hold ? "after the advance hold" :
               (irq_cycle < 0 || irq_cycle > write_cycle) ? "in the Alloc-ID copy" :
               "after the copy, in the hold", last_high + 2 - write_cycle,
               first_low + 1 - write_cycle, load_frame);
      if (load_frame != frame + 2)
        tb_dsc_top.tb_fail($sformatf("LOAD_FRAME %0d after a stop in the switch of the build of %0d, which must run to its end",
                                     load_frame, frame + 2));
      check_flushed(first_low, "after a stop in the switch");
      restart_after(first_low, frame + 10);
      offset += switch_step;
    end
    $display("switch sweep: %0d stops, %0d in the Alloc-ID copy and %0d after it in the advance hold",
             points, copying, switched);
    if (copying == 0) tb_dsc_top.tb_fail("no stop fell inside the Alloc-ID copy");
  endtask

  // ACCESS IN THE FIRST CYCLE AFTER THE FALL
  // Stops with no build in progress and the same number of stored reports
  // take the same walk. The first stop finds the fall, and the later ones
  // place one STATUS read at each setup around it, each followed at once by
  // reads of FLUSHED_REPORTS and of entry 0's FLUSHED.
  task automatic stop_quiet(input int bank, output longint write_cycle);
    bit [31:0] frame;
    frame = tb_dsc_top.current_frame;
    fill_bank(frame + 3, bank);
    next_frame_soon();
    status_reports();
    while (!tb_dsc_top.scoreboard.latest_info.status_released) @(posedge tb_dsc_top.clk);
    while (!tb_dsc_top.receiver.stream.idle()) @(posedge tb_dsc_top.clk);
    tb_dsc_top.wait_cycles(16);
    tb_dsc_top.stop(write_cycle);
  endtask

  task automatic stop_edge();
    bit [31:0] status, value;
    longint write_cycle, last_high, first_low, setup, offset, edge_offset;
    int bank, highest_high, lowest_low;

    bank = 200;
    bring_up_traffic();
    tb_dsc_top.run_frames(3, 2 * entries);
    stop_quiet(bank, write_cycle);
    tb_dsc_top.wait_stopped(write_cycle, last_high, first_low);
    check_flushed(first_low, "after a stop in traffic");

    // From here on every stop holds exactly `bank` reports
    restart_after(first_low, tb_dsc_top.current_frame + 10);
    tb_dsc_top.run_frames(2, 0);
    stop_quiet(bank, write_cycle);
    tb_dsc_top.wait_stopped(write_cycle, last_high, first_low);
    edge_offset = first_low - write_cycle;
    check_flushed(first_low, "after the first quiet stop");
    $display("edge: RUNNING fell %0d to %0d cycles after the write, %0d reports stored",
             last_high + 2 - write_cycle, first_low + 1 - write_cycle,
             tb_dsc_top.scoreboard.model.stop_reports);

    highest_high = -1000;
    lowest_low = 1000000;
    for (offset = edge_offset - EDGE_BEFORE; offset <= edge_offset + EDGE_AFTER; offset++) begin
      restart_after(first_low, tb_dsc_top.current_frame + 10);
      stop_quiet(bank, write_cycle);
      wait_cycle(write_cycle + offset - 1);
      tb_dsc_top.apb_unheld = 1;
      tb_dsc_top.read(REG_STATUS, status);
      setup = tb_dsc_top.scoreboard.apb_setup_cycle;
      tb_dsc_top.read_counter(CNT_FLUSHED_REPORTS, value);
      tb_dsc_top.read(TABLE_LEDGER + 16'd8, value);
      tb_dsc_top.apb_unheld = 0;
      if (status[STATUS_RUNNING] && int'(setup - write_cycle) > highest_high)
        highest_high = int'(setup - write_cycle);
      if (!status[STATUS_RUNNING] && int'(setup - write_cycle) < lowest_low)
        lowest_low = int'(setup - write_cycle);
      tb_dsc_top.wait_stopped(write_cycle, last_high, first_low);
      check_flushed(first_low, "after a quiet stop");
    end
    $display("edge: STATUS set up %0d cycles after the write read RUNNING 1, %0d cycles after it read 0",
             highest_high, lowest_low);
    if (lowest_low != highest_high + 1)
      tb_dsc_top.tb_fail("no STATUS read fell in the first cycle after RUNNING fell");
    restart_after(first_low, tb_dsc_top.current_frame + 10);
    tb_dsc_top.run_frames(3, 2 * entries);
  endtask

  initial if (tb_dsc_top.selected("stop")) begin
    entries = (tb_dsc_top.FH_ALLOCS < 8) ? tb_dsc_top.FH_ALLOCS : 8;
    splits = (tb_dsc_top.MAX_SPLITS < 4) ? tb_dsc_top.MAX_SPLITS : 4;
    best_effort = 24;
    case (tb_dsc_top.variant)
      0: stop_in_traffic();
      1: stop_in_switch();
      default: stop_edge();
    endcase
    tb_dsc_top.finish_test();
  end

endmodule
