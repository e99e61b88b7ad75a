module test_protect_random;

  import dsc_tb_pkg::*;

  localparam int BEST_EFFORT = 32;

  int entries;
  int frames;
  int cuts;
  int fault_pulses;
  int commands;
  int late_commands;
  int commits;
  int moves;
  int resyncs;
  int fallbacks;
  int fallback_at;         // frame count of the fallback command, -1 when none is planned
  longint fallback_frame;  // S of a pending fallback command, -1 when none is pending
  int cut_until[2];    // frame count at which a cut fiber is restored, -1 while whole
  int pulse_until[2];  // and at which a fault pulse without a cut ends
  bit auto_on;

  // CONFIGURATION
  // Most ONUs are ranged on both ports, some on one only, with delays of
  // their own on each
  function automatic void random_ports(input int changes);
    int fl;
    fl = int'(tb_dsc_top.cfg.timing.fl);
    repeat (changes) begin
      int onu, kind;
      onu = $urandom_range(tb_dsc_top.ONUS - 1);
      kind = $urandom_range(7);
      tb_dsc_top.set_onu_ports(onu, kind != 6, kind != 7, $urandom_range(fl < 4000 ? fl : 4000),
                               $urandom_range(fl < 6000 ? fl : 6000));
    end
  endfunction

  function automatic void random_regrant_bounds();
    for (int i = 0; i < entries; i++) tb_dsc_top.cfg.fh_regrant[i] = 24'($urandom_range(3000));
  endfunction

  task automatic commit_in_flight(output bit [31:0] first);
    tb_config_t previous;
    tb_dsc_top.wait_reports_sent();
    first = tb_dsc_top.current_frame + $urandom_range(tb_dsc_top.LOOKAHEAD, 2);
    previous = tb_dsc_top.committed_config();
    case ($urandom_range(4))
      0: tb_dsc_top.random_ratio(first);
      1: begin
        tb_dsc_top.random_layout(entries, $urandom_range(3) == 0);
        random_regrant_bounds();
      end
      2: tb_dsc_top.random_delays(tb_dsc_top.ONUS / 4 + 1);
      3: random_ports(tb_dsc_top.ONUS / 4 + 1);
      default: begin
        tb_dsc_top.random_ratio(first);
        tb_dsc_top.random_layout(entries, 0);
        random_regrant_bounds();
        tb_dsc_top.random_delays(tb_dsc_top.ONUS / 4 + 1);
        random_ports(tb_dsc_top.ONUS / 8 + 1);
      end
    endcase
    if (tb_dsc_top.WAVELENGTHS > 1 && $urandom_range(1)) begin
      tb_dsc_top.random_moves($urandom_range(tb_dsc_top.ONUS / 8 + 1, 1));
      for (int o = 0; o < tb_dsc_top.ONUS; o++)
        if (tb_dsc_top.cfg.onu_wavelength[o] != previous.onu_wavelength[o]) moves++;
    end
    tb_dsc_top.write_config();
    tb_dsc_top.commit(first);
    commits++;
  endtask

  // FAULTS AND COMMANDS
  // One event at most per frame: a fiber cut, a fault pulse without a cut,
  // a forced command (now and then a late one), or a new automatic setting.
  task automatic protection_event(int n);
    int choice, port;
    choice = $urandom_range(99);
    port = $urandom_range(1);
    if (choice < 8 && cut_until[port] < 0 && pulse_until[port] < 0) begin
      tb_dsc_top.cut_fiber(port[0]);
      cut_until[port] = n + $urandom_range(16, 3);
      cuts++;
    end else if (choice < 14 && cut_until[port] < 0 && pulse_until[port] < 0) begin
      tb_dsc_top.set_fault(port[0], 1);
      pulse_until[port] = n + $urandom_range(5, 1);
      fault_pulses++;
    end else if (choice < 24) begin
      if ($urandom_range(9) == 0) begin
        tb_dsc_top.force_switch(port[0], tb_dsc_top.current_frame + $urandom_range(1), 1);
        late_commands++;
      end else begin
        tb_dsc_top.force_switch(port[0], tb_dsc_top.current_frame +
                                $urandom_range(tb_dsc_top.LOOKAHEAD + 1, 2));
        commands++;
      end
    end else if (choice < 28) begin
      auto_on = $urandom_range(3) != 0;
      tb_dsc_top.set_auto_switch(auto_on, $urandom_range(4));
    end
  endtask

  // FALLBACK SWITCH
  // A run with no switch by the middle of the event window forces one to the
  // standby port, in a frame drawn evenly from the rest of the window. Other
  // events wait until frame S has been strobed, so that no later command can
  // replace this one before a build takes it.
  task automatic fallback_or_event(int n, int first_event, int last_event);
    bit [31:0] first;
    if (fallback_frame >= 0) begin
      if (frame_diff(tb_dsc_top.current_frame, 32'(fallback_frame)) < 0) return;
      fallback_frame = -1;
    end
    if (n == (first_event + last_event) / 2 && tb_dsc_top.scoreboard.model.switches == 0)
      fallback_at = $urandom_range(last_event, n);
    if (n == fallback_at && tb_dsc_top.scoreboard.model.switches == 0) begin
      first = tb_dsc_top.current_frame + $urandom_range(tb_dsc_top.LOOKAHEAD + 1, 2);
      tb_dsc_top.force_switch(!tb_dsc_top.expected_active_port(), first);
      fallback_frame = longint'(first);
      fallbacks++;
      return;
    end
    protection_event(n);
  endtask

  task automatic end_faults(int n);
    for (int p = 0; p < 2; p++) begin
      if (cut_until[p] >= 0 && n >= cut_until[p]) begin
        tb_dsc_top.restore_fiber(p[0]);
        cut_until[p] = -1;
      end
      if (pulse_until[p] >= 0 && n >= pulse_until[p]) begin
        tb_dsc_top.set_fault(p[0], 0);
        pulse_until[p] = -1;
      end
    end
  endtask

  // Random reports, outcomes and status on both ports, with fiber cuts, fault
  // pulses, forced commands and automatic switching, and commits of ratio,
  // layout, delays, ranged bits and, with several wavelengths, moves in
  // flight. A strobe now and then skips a frame number.
  initial if (tb_dsc_top.selected("protect_random")) begin
    int next_commit;
    bit [31:0] switches;
    frames = tb_dsc_top.frame_count(60);
    entries = tb_dsc_top.FH_ALLOCS;
    cuts = 0;
    fault_pulses = 0;
    commands = 0;
    late_commands = 0;
    commits = 0;
    moves = 0;
    resyncs = 0;
    fallbacks = 0;
    fallback_at = -1;
    fallback_frame = -1;
    foreach (cut_until[p]) begin
      cut_until[p] = -1;
      pulse_until[p] = -1;
    end
    tb_dsc_top.ledger_checks = 1;
    tb_dsc_top.framer.ready_percent = 60;
    tb_dsc_top.du.stream.gap_percent = 30;
    tb_dsc_top.receiver.stream.gap_percent = 20;
    tb_dsc_top.receiver.outcome_delay_max = 3;
    tb_dsc_top.receiver.wrong_port_percent = 3;
    tb_dsc_top.receiver.onus.dropout_percent = 5;
    tb_dsc_top.onu_resync_frames = $urandom_range(3);
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, tb_dsc_top.MAX_SPLITS, $urandom());
    tb_dsc_top.random_layout(entries, 0);
    random_regrant_bounds();
    tb_dsc_top.range_both_ports(0, 6000);
    random_ports(tb_dsc_top.ONUS / 4 + 1);
    if (tb_dsc_top.WAVELENGTHS > 1) tb_dsc_top.spread_onus($urandom_range(tb_dsc_top.WAVELENGTHS - 1));
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.FH_ALLOCS + BEST_EFFORT; a++) begin
      tb_dsc_top.write_alloc(a, 14'(3000 + a), 8'($urandom_range(tb_dsc_top.ONUS - 1)),
                             2'($urandom_range(3)), 2'($urandom_range(3)), 1,
                             16'($urandom_range(40)), 16'($urandom_range(3000, 100)),
                             8'($urandom_range(8, 1)));
      tb_dsc_top.receiver.onus.arrive_best_effort(a, $urandom_range(200000));
    end
    tb_dsc_top.commit_at_start();
    auto_on = 1;
    tb_dsc_top.set_auto_switch(1, $urandom_range(3));
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;

    next_commit = $urandom_range(8, 3);
    for (int n = 0; n < frames; n++) begin
      if (n > 4 && $urandom_range(29) == 0) begin
        tb_dsc_top.strobe_frame(tb_dsc_top.current_frame + $urandom_range(3, 2));
        resyncs++;
      end else begin
        tb_dsc_top.next_frame();
      end
      tb_dsc_top.random_reports($urandom_range(3 * entries + 2), $urandom_range(1500, 1));
      if (n == 2)
        for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.FH_ALLOCS + BEST_EFFORT; a++)
          tb_dsc_top.receiver.send_status_report(16'(a << 7), tb_dsc_top.current_frame,
                                                 24'(tb_dsc_top.receiver.onus.backlog[a]),
                                                 tb_dsc_top.expected_active_port());
      if ($urandom_range(9) == 0) tb_dsc_top.framer.ready_percent = $urandom_range(100, 40);
      end_faults(n);
      if (n > 2 && n + 8 < frames) fallback_or_event(n, 3, frames - 9);
      // The next commit follows the switch of this one
      if (n == next_commit && n + tb_dsc_top.LOOKAHEAD + 2 < frames) begin
        bit [31:0] first;
        commit_in_flight(first);
        next_commit = n + frame_diff(first, tb_dsc_top.current_frame) + $urandom_range(6, 1);
      end
      if (n % 10 == 9) tb_dsc_top.check_protect();
    end

    // Both fibers whole and no fault at the end
    end_faults(frames + 100);
    repeat (tb_dsc_top.OUTCOME_FRAMES + 2) tb_dsc_top.next_frame();
    tb_dsc_top.read_counter(CNT_SWITCH, switches);
    tb_dsc_top.check_protect();
    $display("protection random run (make %s): %0d frames, %0d switches, %0d fiber cuts, %0d fault pulses, %0d forced commands and %0d late ones, %0d fallback commands, %0d commits in flight, %0d ONU moves, %0d skipped frame numbers",
             tb_dsc_top.make_target(frames > 500 ? "protect_random_long" : "protect_random"),
             frames, switches, cuts, fault_pulses, commands, late_commands, fallbacks, commits,
             moves, resyncs);
    if (switches == 0) tb_dsc_top.tb_fail("no switch happened");
    tb_dsc_top.finish_test();
  end

endmodule
