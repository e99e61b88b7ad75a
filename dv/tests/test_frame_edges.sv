module test_frame_edges;

  import dsc_tb_pkg::*;

  initial if (tb_dsc_top.selected("frame_edges")) begin
    int fl, overhead, tail;
    bit [31:0] frame;
    tb_dsc_top.framer.ready_percent = 60;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(1, 1, $urandom());
    fl = int'(tb_dsc_top.cfg.timing.fl);
    overhead = profile_overhead(tb_dsc_top.cfg, tb_dsc_top.cfg.fh_profile[0]);
    tail = 120;

    // The only slot sits near the frame end, so its grant is capped at FL
    tb_dsc_top.cfg.fh_phase[0] = 16'(fl - tail);
    tb_dsc_top.cfg.fh_spacing[0] = 16'(tail);
    tb_dsc_top.write_config(1);
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;

    // A phase below the burst overhead is refused
    tb_dsc_top.run_frames(2, 0);
    tb_dsc_top.cfg.fh_phase[0] = 16'(overhead - 1);
    tb_dsc_top.write_config();
    tb_dsc_top.commit(tb_dsc_top.current_frame + 3, 1);

    // Demand well above the cap, for the frame before the phase moves to the
    // frame start
    frame = tb_dsc_top.current_frame + 3;
    for (int r = 0; r < 4; r++) tb_dsc_top.report_at(0, frame, fl - tail - 500 + r, 1500);
    tb_dsc_top.cfg.fh_phase[0] = 16'(overhead);
    tb_dsc_top.cfg.fh_spacing[0] = 16'(fl - overhead);
    tb_dsc_top.write_config();
    tb_dsc_top.commit(frame + 1);
    tb_dsc_top.run_frames(3, 0);
    begin
      tb_record_t capped;
      tb_dsc_top.settle();
      if (!tb_dsc_top.find_pinned(frame, 0, 0, capped))
        tb_dsc_top.tb_fail($sformatf("no grant in frame %0d", frame));
      else if (rec_start(capped) + rec_size(capped) != fl)
        tb_dsc_top.tb_fail($sformatf("the last slot's grant is not capped at FL: %s",
                                     record_text(capped)));
    end

    // A quiet window to the frame end, then the first grant at word 0
    tb_dsc_top.cfg.quiet_enable[0] = 1;
    tb_dsc_top.cfg.quiet_start[0] = 16'(fl - 300);
    tb_dsc_top.cfg.quiet_length[0] = 16'd300;
    tb_dsc_top.cfg.quiet_alloc_id[0] = 14'd77;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(tb_dsc_top.current_frame + 2);
    frame = tb_dsc_top.current_frame + 3;
    tb_dsc_top.report_at(0, frame, 0, 2000);
    tb_dsc_top.report_at(0, frame + 1, fl - 10, 4000);
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 4, 1);

    // The slot near the end once more, with the quiet window cutting it
    tb_dsc_top.cfg.fh_phase[0] = 16'(fl - 400);
    tb_dsc_top.cfg.fh_spacing[0] = 16'(400);
    tb_dsc_top.write_config();
    tb_dsc_top.commit(tb_dsc_top.current_frame + 2);
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 4, 2);
    tb_dsc_top.finish_test();
  end

endmodule
