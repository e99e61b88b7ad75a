module test_record_deadline;

  import dsc_tb_pkg::*;

  initial if (tb_dsc_top.selected("record_deadline")) begin
    int entries, splits, fl, width, records, full_lists;
    longint worst;
    entries = tb_dsc_top.FH_ALLOCS;
    splits = tb_dsc_top.MAX_SPLITS;
    tb_dsc_top.framer.ready_mode = dsc_tb_pkg::READY_ALTERNATE;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();

    // Every slot of every entry gets a grant of fixed words, without overlap
    tb_dsc_top.default_config(entries, splits, $urandom());
    fl = int'(tb_dsc_top.cfg.timing.fl);
    width = (fl / splits) / entries;
    for (int i = 0; i < entries; i++) begin
      tb_dsc_top.cfg.fh_profile[i] = 2'd0;
      tb_dsc_top.cfg.fh_phase[i] = 16'(profile_overhead(tb_dsc_top.cfg, 0) + i * width);
      tb_dsc_top.cfg.fh_fixed[i] = 16'(width - profile_overhead(tb_dsc_top.cfg, 0) - 2);
    end
    tb_dsc_top.write_config(1);
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;

    worst = 0;
    full_lists = 0;
    records = entries * splits;
    tb_dsc_top.run_frames(2, 0);
    for (int n = 0; n < 6; n++) begin
      tb_dsc_top.next_frame();
      tb_dsc_top.settle();
      if (tb_dsc_top.scoreboard.list_latency_records == records) begin
        full_lists++;
        if (tb_dsc_top.scoreboard.list_latency_last > worst)
          worst = tb_dsc_top.scoreboard.list_latency_last;
      end
    end
    $display("record deadline (make %s): full pinned frames of %0d records left within %0d cycles of the strobe with the output ready half the time; target 1,024 records within %0d cycles",
             tb_dsc_top.make_target("record_deadline"), records, worst, RECORD_DEADLINE_TARGET);
    if (full_lists == 0) tb_dsc_top.tb_fail("no full pinned frame was sent");
    if (worst > RECORD_DEADLINE_TARGET)
      tb_dsc_top.tb_fail($sformatf("a list took %0d cycles, more than %0d", worst,
                                   RECORD_DEADLINE_TARGET));
    tb_dsc_top.finish_test();
  end

endmodule
