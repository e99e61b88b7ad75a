module test_deadline_miss;

  import dsc_tb_pkg::*;

  int misses;

  // A full bank for frame f, drained at no more than one report per cycle
  task automatic fill_bank(bit [31:0] frame, int entries);
    for (int r = 0; r < tb_dsc_top.REPORT_DEPTH; r++)
      tb_dsc_top.report_at(r % entries, frame, $urandom_range(tb_dsc_top.cfg.timing.fl - 1),
                           $urandom_range(64, 1), 0);
  endtask

  // Strobe n comes on time and starts the build of n + 1 with a full bank.
  // Strobe n + 1 follows after MIN_STROBE_SPACING with deadline 0. The
  // specification's lower bound of that build stays below the spacing, so
  // the block decides; the case needs the miss.
  task automatic forced_miss(int entries);
    bit missed;
    tb_dsc_top.next_frame();
    tb_dsc_top.open_strobe(missed);
    if (missed) misses++;
    else tb_dsc_top.tb_fail("the build of a full bank ended within MIN_STROBE_SPACING, so the miss this case needs did not happen");
    tb_dsc_top.random_reports(2 * entries);
    tb_dsc_top.run_frames(3, 2 * entries);
  endtask

  // A MISS DECIDED AFTER THE NEXT COMMIT
  // Every best-effort Alloc-ID is backlogged, so every build outlasts
  // MIN_STROBE_SPACING. The framer holds list n - 1 at its first beat, strobe
  // n comes MIN_STROBE_SPACING later with deadline 0 while the build of n
  // still runs, and the build of n + 1 switches in a commit for n + 1 before
  // the framer takes list n - 1. Strobe n's list is chosen at that list's end,
  // under the new EPOCH, so it must be the empty record with MISS and not a
  // repeat of list n - 1.
  task automatic miss_after_commit();
    bit [31:0] n, status, misses_before, build_cycles;
    int epoch, first_list;
    longint give_up;
    tb_record_t records[$], missed_empty;
    bit port;

    tb_dsc_top.ledger_checks = 1;
    tb_dsc_top.deadline_mode = 1;
    tb_dsc_top.fixed_deadline = 16'd0;
    tb_dsc_top.framer.ready_percent = 100;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(tb_dsc_top.FH_ALLOCS, tb_dsc_top.MAX_SPLITS, $urandom());
    for (int i = 0; i < tb_dsc_top.FH_ALLOCS; i++) tb_dsc_top.cfg.fh_fixed[i] = 16'd4;
    tb_dsc_top.write_config(1);
    tb_dsc_top.backlog_best_effort();
    tb_dsc_top.start_from(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.write(REG_TOD_THRESHOLD, 32'hFFFF_FFFF);
    tb_dsc_top.run_frames(2, 0);
    tb_dsc_top.backlog_status();
    tb_dsc_top.run_frames(2, 0);
    tb_dsc_top.settle();
    tb_dsc_top.read(REG_BUILD_CYCLES, build_cycles);
    $display("builds take %0d cycles", build_cycles[15:0]);
    if (int'(build_cycles[15:0]) <= MIN_STROBE_SPACING)
      tb_dsc_top.tb_fail($sformatf("a build of %0d cycles ends before a strobe MIN_STROBE_SPACING later, so the case cannot happen",
                                   build_cycles[15:0]));

    // Commit for n + 1, pending while strobes n - 1 and n come
    n = tb_dsc_top.current_frame + 2;
    tb_dsc_top.read(REG_COMMIT_STATUS, status);
    epoch = int'(status[31:16]);
    tb_dsc_top.cfg.fh_fixed[0] = 16'd12;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(n + 1);
    tb_dsc_top.read_counter(CNT_DEADLINE_MISS, misses_before);

    tb_dsc_top.hold_framer();
    first_list = tb_dsc_top.scoreboard.list_end_cycles.size();
    tb_dsc_top.hold_next_list();
    if (tb_dsc_top.rec_tdata[63:32] != n - 1)
      tb_dsc_top.tb_fail($sformatf("the held list is of frame %0d, the test expected %0d",
                                   tb_dsc_top.rec_tdata[63:32], n - 1));
    tb_dsc_top.strobe_while_held(n, 0, MIN_STROBE_SPACING, 1);
    while (tb_dsc_top.scoreboard.strobes_seen != tb_dsc_top.framer.strobes)
      @(posedge tb_dsc_top.clk);

    // The advance hold after strobe n ends once the build of n + 1 has
    // started with its commit switch
    give_up = tb_dsc_top.now() + HOLD_BOUND + tb_dsc_top.COPY_BOUND + 2 * BUILD_BOUND;
    while (!tb_dsc_top.scoreboard.adv_released && tb_dsc_top.now() < give_up)
      @(posedge tb_dsc_top.clk);
    if (!tb_dsc_top.scoreboard.adv_released)
      tb_dsc_top.tb_fail($sformatf("the advance hold after strobe %0d did not end", n));
    $display("strobe %0d in cycle %0d, advance hold after it ended in cycle %0d, list %0d held",
             n, tb_dsc_top.last_strobe_cycle, tb_dsc_top.scoreboard.adv_release_cycle, n - 1);
    tb_dsc_top.wait_cycles(64);
    if (tb_dsc_top.scoreboard.list_end_cycles.size() != first_list)
      tb_dsc_top.tb_fail("the held list ended before the release");
    tb_dsc_top.release_framer();

    tb_dsc_top.next_frame();
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    void'(tb_dsc_top.sent_records(n, records));
    void'(tb_dsc_top.sent_port(n, port));
    $display("strobe %0d got %0d records on port %0d, the first %s", n, records.size(), port,
             (records.size() != 0) ? record_text(records[0]) : "none");
    missed_empty = empty_record(n);
    missed_empty[56+FLAG_MISS] = 1'b1;
    if (records.size() != 1 || records[0] != missed_empty)
      tb_dsc_top.tb_fail($sformatf("strobe %0d: the test expected the empty record with MISS, the copy being of the EPOCH before the commit",
                                   n));
    tb_dsc_top.expect_counter(CNT_DEADLINE_MISS, misses_before + 1);
    tb_dsc_top.read(REG_COMMIT_STATUS, status);
    if (int'(status[31:16]) != epoch + 1 || status[COMMIT_PENDING])
      tb_dsc_top.tb_fail($sformatf("COMMIT_STATUS 0x%08h, the test expected EPOCH %0d and nothing pending",
                                   status, epoch + 1));
    tb_dsc_top.finish_test();
  endtask

  initial if (tb_dsc_top.selected("deadline_miss")) begin
    int entries, last_onu;
    bit [31:0] frame;
    if (tb_dsc_top.variant == 1) begin
      miss_after_commit();
    end else begin
      tb_dsc_top.deadline_mode = 1;
      tb_dsc_top.fixed_deadline = 16'd0;
      entries = tb_dsc_top.FH_ALLOCS;
      misses = 0;
      tb_dsc_top.framer.ready_percent = 50;
      tb_dsc_top.reset_dut();
      tb_dsc_top.bring_up(entries, tb_dsc_top.MAX_SPLITS, $urandom());
      for (int i = 0; i < entries; i++) tb_dsc_top.cfg.fh_fixed[i] = 16'd4;
      tb_dsc_top.write_config();
      tb_dsc_top.commit(tb_dsc_top.current_frame + 2);
      tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 2, 2 * entries);

      // Miss with the schedule of the same configuration: the pinned records
      // are repeated
      frame = tb_dsc_top.current_frame;
      fill_bank(frame + 2, entries);
      tb_dsc_top.wait_reports_sent();
      forced_miss(entries);

      // Miss right after a commit that deactivates an ONU and changes a profile:
      // the saved schedule belongs to the old configuration
      frame = tb_dsc_top.current_frame;
      last_onu = tb_dsc_top.cfg.fh_onu[entries-1];
      tb_dsc_top.cfg.onu_active[last_onu] = 0;
      tb_dsc_top.cfg.guard[0] = tb_dsc_top.cfg.guard[0] + 8'd1;
      tb_dsc_top.write_config();
      // Every Alloc-ID table entry is rewritten, so the switch copies them all
      for (int a = 0; a < tb_dsc_top.ALLOCS; a++)
        tb_dsc_top.write_alloc(a, 14'(2000 + a), 8'(a % tb_dsc_top.ONUS), 2'(a % 4), 2'd0, 0, 16'd0,
                               16'd0, 8'd1);
      tb_dsc_top.commit(frame + 2);
      fill_bank(frame + 2, entries);
      tb_dsc_top.wait_reports_sent();
      forced_miss(entries);

      // And with the ONU back
      tb_dsc_top.cfg.onu_active[last_onu] = 1;
      tb_dsc_top.write_config();
      tb_dsc_top.commit(tb_dsc_top.current_frame + 2);
      tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 2, 2 * entries);

      tb_dsc_top.settle();
      tb_dsc_top.expect_counter(CNT_DEADLINE_MISS, 32'(misses));
      tb_dsc_top.finish_test();
    end
  end

endmodule
