module test_upstream_efficiency;

  import dsc_tb_pkg::*;

  initial if (tb_dsc_top.selected("upstream_efficiency")) begin
    int entries, splits, fl;
    longint granted, offered;
    real efficiency, worst;
    int measured;
    entries = tb_dsc_top.FH_ALLOCS;
    splits = (tb_dsc_top.MAX_SPLITS < 8) ? tb_dsc_top.MAX_SPLITS : 8;
    // Variant 1 has the framer ready half the time, so that lists stream long
    // enough for builds to be discarded.
    tb_dsc_top.framer.ready_percent = (tb_dsc_top.variant == 1) ? 50 : 70;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, splits, $urandom());
    fl = int'(tb_dsc_top.cfg.timing.fl);
    tb_dsc_top.write_config(1);

    // Every other Alloc-ID backlogged
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.ALLOCS; a++) begin
      tb_dsc_top.write_alloc(a, 14'(3000 + a), 8'(a % tb_dsc_top.ONUS), 2'(a % 4), 2'd0, 1,
                             16'd8, 16'd2000, 8'($urandom_range(8, 1)));
      tb_dsc_top.receiver.onus.arrive_best_effort(a, 1000000);
    end
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    tb_dsc_top.receiver.status_percent = 100;
    tb_dsc_top.run_frames(2, 2 * entries, 600);
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.ALLOCS; a++)
      tb_dsc_top.receiver.send_status_report(16'(a << 7), tb_dsc_top.current_frame,
                                             24'(tb_dsc_top.receiver.onus.backlog[a]));
    tb_dsc_top.run_frames(4, 2 * entries, 600);

    // Granted words against the words outside burst overhead and quiet windows.
    // At half ready a frame may get a missed list or none, which the target
    // does not cover, so variant 1 measures the frames sent from their build.
    worst = 100.0;
    measured = 0;
    for (int n = 0; n < 6; n++) begin
      tb_record_t records[$];
      bit sent;
      tb_dsc_top.next_frame();
      tb_dsc_top.random_reports(2 * entries, 600);
      tb_dsc_top.settle();
      sent = tb_dsc_top.sent_records(tb_dsc_top.current_frame, records);
      if (tb_dsc_top.variant == 1 && (!sent || rec_flags(records[0])[FLAG_MISS])) continue;
      measured++;
      granted = 0;
      offered = fl;
      foreach (records[r]) begin
        bit [7:0] flags;
        flags = rec_flags(records[r]);
        if (flags[FLAG_QUIET]) offered -= rec_size(records[r]);
        else begin
          granted += rec_size(records[r]);
          if (flags[FLAG_FIRST]) offered -= profile_overhead(tb_dsc_top.cfg, rec_profile(records[r]));
        end
      end
      efficiency = 100.0 * real'(granted) / real'(offered);
      if (efficiency < worst) worst = efficiency;
    end
    $display("upstream efficiency (make %s%s): %0.2f%% of the words outside burst overhead and quiet windows granted in the worst of %0d frames; target 97%%",
             tb_dsc_top.make_target("upstream_efficiency"), (tb_dsc_top.variant == 1) ? "_half" : "",
             worst, measured);
    if (worst < 97.0) tb_dsc_top.tb_fail("upstream efficiency target missed");
    if (measured == 0) tb_dsc_top.tb_fail("no frame was sent from its build");
    tb_dsc_top.finish_test();
  end

endmodule
