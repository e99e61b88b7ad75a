module test_best_effort_fill;

  import dsc_tb_pkg::*;

  initial if (tb_dsc_top.selected("best_effort_fill")) begin
    int entries, first_best_effort, count;
    entries = (tb_dsc_top.FH_ALLOCS < 4) ? tb_dsc_top.FH_ALLOCS : 4;
    first_best_effort = tb_dsc_top.FH_ALLOCS;
    count = 24;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, 4, $urandom());
    tb_dsc_top.cfg.poll_interval = 16'd3;
    tb_dsc_top.cfg.poll_words = 16'd12;
    tb_dsc_top.random_quiet_windows();
    tb_dsc_top.write_config(1);

    // Best-effort entries in four classes, with assured words, weights and maxima
    for (int a = first_best_effort; a < first_best_effort + count; a++) begin
      tb_dsc_top.write_alloc(a, 14'(3000 + a), 8'(a % tb_dsc_top.ONUS), 2'(a % 4), 2'(a % 3), 1,
                             16'($urandom_range(40)), 16'($urandom_range(4000, 200)),
                             8'($urandom_range(16, 1)));
      tb_dsc_top.receiver.onus.arrive_best_effort(a, $urandom_range(20000));
    end
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    tb_dsc_top.receiver.status_percent = 60;

    for (int n = 0; n < 24; n++) begin
      tb_dsc_top.next_frame();
      tb_dsc_top.random_reports(2 * entries);
      for (int a = first_best_effort; a < first_best_effort + count; a++)
        if ($urandom_range(3) == 0) tb_dsc_top.receiver.onus.arrive_best_effort(a, $urandom_range(3000));
      // Status for a frame already built, for an entry without a grant yet
      if (n == 2)
        for (int a = first_best_effort; a < first_best_effort + count; a += 3)
          tb_dsc_top.receiver.send_status_report(16'(a << 7), tb_dsc_top.current_frame,
                                                 24'(tb_dsc_top.receiver.onus.backlog[a]));
      // Unknown and stale status reports
      if (n == 10) begin
        tb_dsc_top.receiver.send_status_report(16'(0), tb_dsc_top.current_frame, 24'd100);
        tb_dsc_top.receiver.send_status_report(16'((first_best_effort + count) << 7),
                                               tb_dsc_top.current_frame, 24'd100);
        tb_dsc_top.receiver.send_status_report(16'(first_best_effort << 7),
                                               tb_dsc_top.current_frame + 5, 24'd100);
        tb_dsc_top.receiver.send_status_report(16'(first_best_effort << 7),
                                               tb_dsc_top.current_frame - 20, 24'd100);
      end
    end
    tb_dsc_top.finish_test();
  end

endmodule
