module test_commit_at_build_start;

  import dsc_tb_pkg::*;

  localparam int DENSE_END = 24;         // every setup cycle up to here, after the strobe
  localparam int COARSE_STEP = 12;       // then every twelfth
  localparam int MAX_OFFSET = 400;
  localparam int AFTER_RUN = 2;          // sure refusals in a row that end the sweep

  int before_count;
  int open_count;
  int open_accepted;
  int after_count;
  int last_open_accepted;
  int late_accepted;                     // FORCE for n + 1 accepted after strobe n
  bit [31:0] port_frames[$];             // the port each of these frames' lists must go to
  bit        port_expected[$];

  // Fixed words and phase of entry 0 change with every commit, so the pinned
  // record of the first frame built with the new copy shows the switch frame
  function automatic void next_change(int step);
    int overhead;
    overhead = profile_overhead(tb_dsc_top.cfg, tb_dsc_top.cfg.fh_profile[0]);
    tb_dsc_top.cfg.fh_fixed[0] = 16'(40 + 8 * (step % 7));
    tb_dsc_top.cfg.fh_phase[0] = 16'(overhead + 2 + 16 * (step % 5));
  endfunction

  // An advance report far out of the window. Its acceptance shows that the
  // advance hold after the strobe has ended, so the build has started.
  task automatic probe_report();
    tb_dsc_top.du.send_report(tb_dsc_top.cfg.fh_onu[0], tb_dsc_top.cfg.fh_alloc_id[0],
                              tb_dsc_top.cfg.timing.a0 + 64'h4000_0000_0000_0000, 16'd64);
  endtask

  task automatic wait_build_started();
    longint give_up;
    give_up = tb_dsc_top.now() + HOLD_BOUND + tb_dsc_top.COPY_BOUND;
    while (!tb_dsc_top.scoreboard.adv_released && tb_dsc_top.now() < give_up)
      @(posedge tb_dsc_top.clk);
    if (!tb_dsc_top.scoreboard.adv_released)
      tb_dsc_top.tb_fail($sformatf("the advance hold after strobe %0d did not end within %0d cycles",
                                   tb_dsc_top.current_frame, HOLD_BOUND + tb_dsc_top.COPY_BOUND));
    tb_dsc_top.wait_reports_sent();
  endtask

  // The next strobe at the least spacing, 160 cycles from now at the
  // earliest, with one APB write set up `offset` cycles after it and the
  // probe report sent after it
  task automatic write_across_strobe(int offset, bit [15:0] addr, bit [31:0] data,
                                     output longint strobe_at, output longint setup_at,
                                     output bit err, output int waits);
    bit [31:0] unused;
    int spacing;
    spacing = int'(tb_dsc_top.now() - tb_dsc_top.last_strobe_cycle) + 160;
    if (spacing < MIN_STROBE_SPACING) spacing = MIN_STROBE_SPACING;
    strobe_at = tb_dsc_top.last_strobe_cycle + spacing;
    setup_at = strobe_at + offset;

    fork
      tb_dsc_top.strobe_frame(tb_dsc_top.current_frame + 1, 16'hFFFF, spacing);
      begin
        while (tb_dsc_top.now() < setup_at) @(negedge tb_dsc_top.clk);
        tb_dsc_top.apb.access(1, addr, data, 4'hF, unused, err, 1);
        waits = int'(tb_dsc_top.apb.last_wait_states);
      end
      begin
        while (tb_dsc_top.now() <= strobe_at) @(negedge tb_dsc_top.clk);
        probe_report();
      end
    join
    if (tb_dsc_top.last_strobe_cycle != strobe_at)
      tb_dsc_top.tb_fail($sformatf("strobe %0d came in cycle %0d, planned for %0d",
                                   tb_dsc_top.current_frame, tb_dsc_top.last_strobe_cycle,
                                   strobe_at));
  endtask

  // COMMIT of C = n + 2 set up `offset` cycles after strobe n + 1, which
  // starts the build of n + 2. Before that build C is after the latest
  // started build (n + 1) and is switched in at n + 2; after it the PASSED
  // check refuses it.
  task automatic commit_across_strobe(int step, int offset, output bit sure_after);
    bit [31:0] first, status;
    longint strobe_at, setup_at, done_at;
    int waits;
    bit err, accepted, sure_before;

    next_change(step);
    tb_dsc_top.write_config();
    first = tb_dsc_top.current_frame + 2;
    write_across_strobe(offset, REG_COMMIT, first, strobe_at, setup_at, err, waits);
    if (err)
      tb_dsc_top.tb_fail($sformatf("COMMIT for frame %0d got PSLVERR with no commit pending",
                                   first));

    wait_build_started();
    tb_dsc_top.apb_free_cycle = tb_dsc_top.now();
    tb_dsc_top.read(REG_COMMIT_STATUS, status);
    accepted = !status[COMMIT_REFUSED];

    // Which side of the build start the specification puts the access on
    done_at = setup_at + 1 + waits;
    sure_before = setup_at <= strobe_at && done_at >= strobe_at + 2;
    sure_after = setup_at > strobe_at && tb_dsc_top.scoreboard.adv_release_cycle >= 0 &&
        tb_dsc_top.scoreboard.adv_release_cycle <= setup_at;
    if (sure_before) begin
      before_count++;
      if (!accepted)
        tb_dsc_top.tb_fail($sformatf("offset %0d: COMMIT in its wait states at the build start refused (status 0x%08h)",
                                     offset, status));
    end else if (sure_after) begin
      after_count++;
      if (accepted || !status[COMMIT_REASON_PASSED])
        tb_dsc_top.tb_fail($sformatf("offset %0d: COMMIT set up after the build start, status 0x%08h, the test expected PASSED",
                                     offset, status));
    end else if (done_at > strobe_at) begin
      open_count++;
      if (accepted) begin
        open_accepted++;
        last_open_accepted = offset;
      end
    end
    $display("offset %0d: set up in cycle %0d, done in %0d after %0d wait states, strobe in %0d, advance hold ended in %0d: %s",
             offset, setup_at, done_at, waits, strobe_at, tb_dsc_top.scoreboard.adv_release_cycle,
             accepted ? "accepted" : "refused");

    // The testbench's own copy of the active configuration
    if (accepted) begin
      tb_dsc_top.built_config = tb_dsc_top.cfg;
      tb_dsc_top.built_config_valid = 1;
    end
    tb_dsc_top.wait_cycles(2);
    tb_dsc_top.random_reports(2, 400);
  endtask

  // FORCE for S = n + 1 set up `offset` cycles after strobe n, which starts
  // the build of n + 1. Before that build S is after the latest started
  // build (n) and the build of n + 1 switches; after it the late check
  // refuses the command.
  task automatic force_across_strobe(int offset, output bit sure_after);
    bit [31:0] first, status, refused_before, refused_after;
    longint strobe_at, setup_at;
    int waits;
    bit err, accepted, sure_before, from_port, to_port;

    tb_dsc_top.read_protect_status(status);
    from_port = status[PROTECT_ACTIVE_PORT];
    to_port = !from_port;
    first = tb_dsc_top.current_frame + 2;
    tb_dsc_top.write_checked(REG_FORCE_FRAME, first, 0);
    tb_dsc_top.read_counter(CNT_COMMIT_REFUSED, refused_before);
    write_across_strobe(offset, REG_FORCE, {31'd0, to_port}, strobe_at, setup_at, err, waits);
    if (err) tb_dsc_top.tb_fail("a FORCE write got PSLVERR");

    wait_build_started();
    tb_dsc_top.apb_free_cycle = tb_dsc_top.now();
    tb_dsc_top.read_protect_status(status);
    tb_dsc_top.read_counter(CNT_COMMIT_REFUSED, refused_after);
    accepted = !status[PROTECT_FORCE_REFUSED];

    // A write set up by the strobe cycle is in progress when the build can
    // first start, so the build waits for it
    sure_before = setup_at <= strobe_at;
    sure_after = setup_at > strobe_at && tb_dsc_top.scoreboard.adv_release_cycle >= 0 &&
        tb_dsc_top.scoreboard.adv_release_cycle <= setup_at;
    if (sure_before) begin
      before_count++;
      if (!accepted)
        tb_dsc_top.tb_fail($sformatf("offset %0d: FORCE for frame %0d set up by strobe %0d refused (PROTECT_STATUS 0x%08h)",
                                     offset, first, tb_dsc_top.current_frame, status));
    end else if (sure_after) begin
      after_count++;
      if (accepted)
        tb_dsc_top.tb_fail($sformatf("offset %0d: FORCE for frame %0d set up after the build of %0d started, accepted (PROTECT_STATUS 0x%08h)",
                                     offset, first, first, status));
    end else begin
      open_count++;
      if (accepted) begin
        open_accepted++;
        last_open_accepted = offset;
      end
    end
    if (accepted && setup_at > strobe_at) late_accepted++;

    // An accepted command is taken by the build of S at once
    if (accepted && (status[PROTECT_ACTIVE_PORT] != to_port || status[PROTECT_FORCE_PENDING]))
      tb_dsc_top.tb_fail($sformatf("offset %0d: FORCE for frame %0d accepted, but PROTECT_STATUS 0x%08h after the build of %0d started",
                                   offset, first, status, first));
    if (!accepted && status[PROTECT_ACTIVE_PORT] != from_port)
      tb_dsc_top.tb_fail($sformatf("offset %0d: FORCE refused, but the active port changed (PROTECT_STATUS 0x%08h)",
                                   offset, status));
    if (refused_after - refused_before != 32'(!accepted))
      tb_dsc_top.tb_fail($sformatf("offset %0d: COMMIT_REFUSED went from %0d to %0d with the command %s",
                                   offset, refused_before, refused_after,
                                   accepted ? "accepted" : "refused"));
    if (accepted) tb_dsc_top.check_protect(to_port, CAUSE_FORCED, first);
    port_frames.push_back(first);
    port_expected.push_back(accepted ? to_port : from_port);
    $display("offset %0d: FORCE to port %0d for frame %0d set up in cycle %0d, strobe %0d in %0d, advance hold ended in %0d: %s",
             offset, to_port, first, setup_at, tb_dsc_top.current_frame, strobe_at,
             tb_dsc_top.scoreboard.adv_release_cycle, accepted ? "accepted" : "refused");
    tb_dsc_top.wait_cycles(2);
    tb_dsc_top.random_reports(2, 400);
  endtask

  task automatic force_sweep();
    int offset, after_run;
    bit sure_after, port;
    before_count = 0;
    open_count = 0;
    open_accepted = 0;
    after_count = 0;
    late_accepted = 0;
    last_open_accepted = -MAX_OFFSET;
    after_run = 0;
    offset = -3;
    while (offset <= MAX_OFFSET && after_run < AFTER_RUN) begin
      force_across_strobe(offset, sure_after);
      after_run = sure_after ? after_run + 1 : 0;
      offset += (offset < DENSE_END || offset <= last_open_accepted + 4) ? 1 : COARSE_STEP;
    end
    while (tb_dsc_top.scoreboard.expected.size() != 0) @(posedge tb_dsc_top.clk);
    tb_dsc_top.build_end_bound = tb_dsc_top.last_strobe_cycle + HOLD_BOUND + BUILD_BOUND;
    tb_dsc_top.run_frames(2, 2, 400);
    foreach (port_frames[k])
      if (!tb_dsc_top.sent_port(port_frames[k], port))
        tb_dsc_top.tb_fail($sformatf("no list seen for frame %0d", port_frames[k]));
      else if (port != port_expected[k])
        tb_dsc_top.tb_fail($sformatf("the list of frame %0d went to port %0d, the test expected %0d",
                                     port_frames[k], port, port_expected[k]));
    $display("FORCE for the frame of the next build: %0d set up by the strobe, %0d open (%0d accepted, the last at offset %0d), %0d after the advance hold had ended; %0d accepted although written after strobe n for n + 1",
             before_count, open_count, open_accepted, last_open_accepted, after_count,
             late_accepted);
    if (before_count == 0) tb_dsc_top.tb_fail("no FORCE write was set up by the strobe");
    if (after_run < AFTER_RUN)
      tb_dsc_top.tb_fail($sformatf("the advance hold had not ended before a setup %0d cycles after the strobe",
                                   MAX_OFFSET));
  endtask

  initial if (tb_dsc_top.selected("commit_at_build_start")) begin
    int wait_states, offset, step, after_run;
    bit sure_after, err;
    bit [31:0] status;
    tb_dsc_top.framer.ready_percent = 100;
    tb_dsc_top.du.stream.gap_percent = 0;
    tb_dsc_top.post_strobe_guard = 0;
    tb_dsc_top.strobe_beside_access = 1;
    tb_dsc_top.deadline_mode = 1;
    tb_dsc_top.fixed_deadline = 16'hFFFF;
    tb_dsc_top.reset_dut();
    tb_dsc_top.bring_up(1, 1, $urandom());
    for (int i = 0; i < tb_dsc_top.FH_ALLOCS; i++) tb_dsc_top.cfg.fh_fixed[i] = 16'd32;
    if (tb_dsc_top.variant == 1)
      for (int o = 0; o < tb_dsc_top.ONUS; o++)
        tb_dsc_top.set_onu_ports(o, 1, 1, -1, int'(tb_dsc_top.cfg.onu_eqd[o]));
    tb_dsc_top.write_config();
    tb_dsc_top.commit(tb_dsc_top.current_frame + 1);
    tb_dsc_top.run_frames(3, 2, 400);
    if (tb_dsc_top.variant == 1) begin
      force_sweep();
    end else begin
      // Wait states of a COMMIT write, away from any strobe
      next_change(0);
      tb_dsc_top.write_config();
      tb_dsc_top.apb.write(REG_COMMIT, tb_dsc_top.current_frame + 2, err);
      wait_states = int'(tb_dsc_top.apb.last_wait_states);
      tb_dsc_top.read(REG_COMMIT_STATUS, status);
      if (err || status[COMMIT_REFUSED])
        tb_dsc_top.tb_fail($sformatf("COMMIT away from the strobes: PSLVERR %b, status 0x%08h", err,
                                     status));
      tb_dsc_top.built_config = tb_dsc_top.cfg;
      tb_dsc_top.run_frames(1, 2, 400);
      $display("a COMMIT write away from the strobes takes %0d wait states", wait_states);
      if (wait_states == 0)
        tb_dsc_top.tb_fail("a COMMIT write with no wait state cannot be in its wait states at a build start");

      // Sweep the setup cycle from a completion just before the strobe on,
      // every cycle while the block may still take the access before the
      // build, then coarsely until it surely comes after the build start
      before_count = 0;
      open_count = 0;
      open_accepted = 0;
      after_count = 0;
      last_open_accepted = -MAX_OFFSET;
      after_run = 0;
      step = 1;
      offset = -(wait_states + 3);
      while (offset <= MAX_OFFSET && after_run < AFTER_RUN) begin
        commit_across_strobe(step, offset, sure_after);
        after_run = sure_after ? after_run + 1 : 0;
        step++;
        offset += (offset < DENSE_END || offset <= last_open_accepted + 4) ? 1 : COARSE_STEP;
      end
      // Every list of the sweep but the last has been sent, so every build
      // before the latest strobe has ended. The testbench's own bound, which
      // adds a whole build per strobe, is taken back to the specification's
      // bound of the one build still open.
      while (tb_dsc_top.scoreboard.expected.size() != 0) @(posedge tb_dsc_top.clk);
      tb_dsc_top.build_end_bound = tb_dsc_top.last_strobe_cycle + HOLD_BOUND + BUILD_BOUND;
      tb_dsc_top.run_frames(2, 2, 400);

      $display("commits across the build start: %0d in their wait states at it, %0d open (%0d taken before the build, the last at offset %0d), %0d after the advance hold had ended",
               before_count, open_count, open_accepted, last_open_accepted, after_count);
      if (before_count == 0)
        tb_dsc_top.tb_fail("no COMMIT was in its wait states at a build start");
      if (after_run < AFTER_RUN)
        tb_dsc_top.tb_fail($sformatf("the advance hold had not ended before a setup %0d cycles after the strobe",
                                     MAX_OFFSET));
    end
    tb_dsc_top.finish_test();
  end

endmodule
