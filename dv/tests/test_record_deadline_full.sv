module test_record_deadline_full;

  import dsc_tb_pkg::*;

  initial if (tb_dsc_top.selected("record_deadline_full")) begin
    int entries, splits, fl, width;
    entries = tb_dsc_top.FH_ALLOCS;
    splits = tb_dsc_top.MAX_SPLITS;
    tb_dsc_top.framer.ready_mode = dsc_tb_pkg::READY_ALTERNATE;
    tb_dsc_top.receiver.status_percent = 100;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();

    // A pinned grant of fixed words in every slot, with a gap after each
    // that the best-effort entries fill. The DBA lists each of them once, so
    // their grants of 16 to 47 words, which do not tile a gap, reach
    // MAX_RECORDS only as the gap ends break them into fragments.
    tb_dsc_top.default_config(entries, splits, $urandom());
    fl = int'(tb_dsc_top.cfg.timing.fl);
    width = (fl / splits) / entries;
    for (int i = 0; i < entries; i++) begin
      tb_dsc_top.cfg.fh_profile[i] = 2'd0;
      tb_dsc_top.cfg.fh_phase[i] = 16'(profile_overhead(tb_dsc_top.cfg, 0) + i * width);
      tb_dsc_top.cfg.fh_fixed[i] = 16'(width / 4);
    end
    tb_dsc_top.write_config(1);
    tb_dsc_top.backlog_best_effort();
    tb_dsc_top.start_from(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.measure_record_deadline("", "record_deadline_full", 1);
    tb_dsc_top.finish_test();
  end

endmodule
