module test_worst_case_build;

  import dsc_tb_pkg::*;

  localparam int STEP = 20;   // words between the two slots of a pair
  localparam int FIXED = 40;  // fixed words of every slot, more than STEP

  // A full bank of the odd entries. Their items are cut to STEP - OH words
  // whatever their demand, and the even entries, which are never cut, keep
  // their fixed size and so stay clear of the next pair.
  function automatic void bank_entries(output int bank[$]);
    bank.delete();
    for (int r = 0; r < tb_dsc_top.REPORT_DEPTH; r++)
      bank.push_back(1 + 2 * (r % (tb_dsc_top.FH_ALLOCS / 2)));
  endfunction

  initial if (tb_dsc_top.selected("worst_case_build")) begin
    int entries, splits, overhead, pairs, pair_step;
    int bank[$];
    entries = tb_dsc_top.FH_ALLOCS;
    splits = tb_dsc_top.MAX_SPLITS;
    pairs = entries / 2;
    tb_dsc_top.framer.ready_mode = dsc_tb_pkg::READY_ALTERNATE;

    // Deadline 0 puts every strobe after the bound by which its build has
    // ended. A later deadline lets a strobe come sooner, and its list would
    // then wait for the build, which the record deadline does not measure.
    tb_dsc_top.deadline_mode = 1;
    tb_dsc_top.fixed_deadline = 16'd0;
    tb_dsc_top.receiver.status_percent = 100;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();

    // Colliding pairs of pinned items
    // In every slot entry 2k starts STEP words after entry 2k + 1 and has
    // FIXED words, so it cuts entry 2k + 1 to STEP - OH words and both
    // collide. The pairs are spread evenly over the spacing and leave 256
    // short gaps. The DBA lists each of the 480 best-effort entries once, too
    // few for the 512 fill records below MAX_RECORDS, so the list reaches the
    // cap only through grants that the gap ends break into fragments.
    tb_dsc_top.default_config(entries, splits, $urandom());
    overhead = profile_overhead(tb_dsc_top.cfg, 0);
    pair_step = int'(tb_dsc_top.cfg.fh_spacing[0]) / pairs;
    for (int i = 0; i < entries; i++) begin
      tb_dsc_top.cfg.fh_onu[i] = 8'(i);
      tb_dsc_top.cfg.fh_profile[i] = 2'd0;
      tb_dsc_top.cfg.fh_phase[i] = 16'(overhead + 2 + (i / 2) * pair_step +
                                       (i % 2 == 0 ? STEP : 0));
      tb_dsc_top.cfg.fh_fixed[i] = 16'(FIXED);
    end
    tb_dsc_top.write_config(1);

    // Best-effort grants of 16 to 47 words, which take nearly every word of
    // the gaps and whose sizes do not tile a gap, so that most gap ends break
    // a grant
    tb_dsc_top.backlog_best_effort();
    tb_dsc_top.start_from(tb_dsc_top.cfg.timing.f0);
    bank_entries(bank);
    tb_dsc_top.measure_worst_case_build(bank, "", "", "worst_case_build");
    tb_dsc_top.finish_test();
  end

endmodule
