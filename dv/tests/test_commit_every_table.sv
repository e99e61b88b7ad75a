module test_commit_every_table;

  import dsc_tb_pkg::*;

  localparam int BEST_EFFORT = 40;   // best-effort entries, from FH_ALLOCS on

  int entries;

  // Best-effort entries with random class, limits and ONU, some disabled
  task automatic write_best_effort(bit first_time);
    for (int e = 0; e < BEST_EFFORT; e++) begin
      int index;
      index = tb_dsc_top.FH_ALLOCS + e;
      tb_dsc_top.write_alloc(index, 14'(3000 + e + ($urandom_range(1) ? 0 : 500)),
                             8'($urandom_range(tb_dsc_top.ONUS - 1)), 2'($urandom_range(3)),
                             2'($urandom_range(3)), first_time || $urandom_range(5) != 0,
                             16'($urandom_range(24)), 16'($urandom_range(600, 24)),
                             8'($urandom_range(16, 1)));
      if (first_time) tb_dsc_top.receiver.onus.arrive_best_effort(index, 1000000);
    end
  endtask

  // A new value in every table and register that is shadowed, for frame C
  task automatic change_every_table(bit [31:0] first);
    int fl;

    // Ratio anchored at the old start of C, then a new frame length
    tb_dsc_top.random_ratio(first);
    fl = $urandom_range(38880, 30000);
    tb_dsc_top.cfg.timing.fl = 16'(fl);

    // Scalars and burst profiles
    tb_dsc_top.cfg.min_grant = 16'($urandom_range(16, 4));
    tb_dsc_top.cfg.poll_words = 16'($urandom_range(32, 8));
    tb_dsc_top.cfg.poll_interval = 16'($urandom_range(4));
    tb_dsc_top.cfg.wait_bin = 16'($urandom_range(1024, 64));
    for (int p = 0; p < 4; p++) begin
      tb_dsc_top.cfg.guard[p] = 8'($urandom_range(16, 1));
      tb_dsc_top.cfg.preamble[p] = 8'($urandom_range(20, 1));
      tb_dsc_top.cfg.delimiter[p] = 8'($urandom_range(4, 1));
    end

    // Fronthaul layout, fixed words and regrant bounds
    tb_dsc_top.random_layout(entries, 0);
    for (int i = 0; i < entries; i++) tb_dsc_top.cfg.fh_regrant[i] = 24'($urandom_range(3000));

    // ONU delays within the new frame, one best-effort ONU switched on or off
    for (int o = 0; o < tb_dsc_top.ONUS; o++)
      if (int'(tb_dsc_top.cfg.onu_eqd[o]) > fl || $urandom_range(3) == 0)
        tb_dsc_top.cfg.onu_eqd[o] = 16'($urandom_range(fl < 5000 ? fl : 5000));
    begin
      int onu;
      onu = $urandom_range(tb_dsc_top.ONUS - 1, entries < tb_dsc_top.ONUS ? entries : 1);
      tb_dsc_top.cfg.onu_active[onu] = !tb_dsc_top.cfg.onu_active[onu];
    end

    // Quiet windows that end inside the new frame
    tb_dsc_top.random_quiet_windows();
    for (int q = 0; q < 4; q++)
      if (int'(tb_dsc_top.cfg.quiet_start[q]) + int'(tb_dsc_top.cfg.quiet_length[q]) > fl)
        tb_dsc_top.cfg.quiet_enable[q] = 0;

    // Tuning words, and moves where there is more than one wavelength
    for (int k = 0; k < 4; k++)
      tb_dsc_top.set_tune_words($urandom_range(tb_dsc_top.ONUS - 1), $urandom_range(200));
    tb_dsc_top.random_moves(2, fl / 2);

    write_best_effort(0);
    tb_dsc_top.write_config();
    tb_dsc_top.commit(first);
  endtask

  task automatic traffic_frames(int frames);
    repeat (frames) begin
      tb_dsc_top.next_frame();
      tb_dsc_top.random_reports(4 * entries + 2, 1200);
    end
  endtask

  initial if (tb_dsc_top.selected("commit_every_table")) begin
    int commits;
    entries = tb_dsc_top.FH_ALLOCS;
    commits = 0;
    tb_dsc_top.ledger_checks = 1;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.du.stream.gap_percent = 10;
    tb_dsc_top.receiver.stream.gap_percent = 10;
    tb_dsc_top.receiver.onus.dropout_percent = 10;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, tb_dsc_top.MAX_SPLITS, $urandom());
    tb_dsc_top.random_layout(entries, 0);
    for (int i = 0; i < entries; i++) tb_dsc_top.cfg.fh_regrant[i] = 24'($urandom_range(3000, 200));
    tb_dsc_top.random_quiet_windows();
    tb_dsc_top.spread_onus(0);
    write_best_effort(1);
    tb_dsc_top.commit_at_start();
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    tb_dsc_top.run_frames(2, 0);
    for (int e = 0; e < BEST_EFFORT; e++)
      tb_dsc_top.receiver.send_status_report(16'((tb_dsc_top.FH_ALLOCS + e) << 7),
                                             tb_dsc_top.current_frame, 24'(2000 + 50 * e));

    // Every bank of the window holds reports before each switch
    traffic_frames(tb_dsc_top.LOOKAHEAD + 2);
    if (tb_dsc_top.variant == 0) begin

      // Switch at the far end of the window, at its near end and between
      change_every_table(tb_dsc_top.current_frame + tb_dsc_top.LOOKAHEAD);
      traffic_frames(tb_dsc_top.LOOKAHEAD + 1);
      change_every_table(tb_dsc_top.current_frame + 2);
      traffic_frames(3);
      change_every_table(tb_dsc_top.current_frame + 2 + $urandom_range(tb_dsc_top.LOOKAHEAD - 2));
      traffic_frames(tb_dsc_top.LOOKAHEAD + 1);
      commits = 3;
    end else begin

      // A commit for the earliest frame the PASSED check allows, so that
      // every build from here on switches in a new configuration
      for (int n = 0; n < 12; n++) begin
        traffic_frames(1);
        change_every_table(tb_dsc_top.current_frame + 2);
        commits++;
      end
      traffic_frames(2);
    end

    // Every reported byte granted before the final ledger check
    tb_dsc_top.receiver.onus.dropout_percent = 0;
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 4, 0);
    $display("commits of every table in flight: %0d", commits);
    tb_dsc_top.finish_test();
  end

endmodule
