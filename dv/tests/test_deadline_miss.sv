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

  initial if (tb_dsc_top.selected("deadline_miss")) begin
    int entries, last_onu;
    bit [31:0] frame;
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

endmodule
