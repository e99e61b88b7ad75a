module test_wavelength_efficiency;

  import dsc_tb_pkg::*;

  initial if (tb_dsc_top.selected("wavelength_efficiency")) begin
    int entries, splits, fl, worst_wavelength, capped;
    longint granted[4], offered[4], granted_frame, offered_frame;
    real efficiency, worst, worst_frame;
    bit [31:0] caps_before, caps_after;
    entries = tb_dsc_top.FH_ALLOCS;
    splits = (tb_dsc_top.MAX_SPLITS < 8) ? tb_dsc_top.MAX_SPLITS : 8;
    tb_dsc_top.framer.ready_percent = 70;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, splits, $urandom());
    tb_dsc_top.spread_onus(0);
    fl = int'(tb_dsc_top.cfg.timing.fl);

    // Every other Alloc-ID backlogged, on the wavelength of its ONU. Variant 1
    // gives them no assured words, so that each takes one list item a frame.
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.ALLOCS; a++) begin
      tb_dsc_top.write_alloc(a, 14'(3000 + a), 8'(a % tb_dsc_top.ONUS), 2'(a % 4), 2'd0, 1,
                             (tb_dsc_top.variant == 1) ? 16'd0 : 16'd8, 16'd2000,
                             8'($urandom_range(8, 1)));
      tb_dsc_top.receiver.onus.arrive_best_effort(a, 1000000);
    end
    tb_dsc_top.commit_at_start();
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    tb_dsc_top.receiver.status_percent = 100;
    tb_dsc_top.run_frames(2, 2 * entries, 600);
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.ALLOCS; a++)
      tb_dsc_top.receiver.send_status_report(16'(a << 7), tb_dsc_top.current_frame,
                                             24'(tb_dsc_top.receiver.onus.backlog[a]));
    tb_dsc_top.run_frames(4, 2 * entries, 600);

    // Granted words against the words outside burst overhead and quiet
    // windows, over all wavelengths in each frame, and on each wavelength
    worst = 100.0;
    worst_frame = 100.0;
    worst_wavelength = 0;
    tb_dsc_top.read_counter(CNT_RECORD_CAP, caps_before);
    for (int n = 0; n < 6; n++) begin
      tb_record_t records[$];
      tb_dsc_top.next_frame();
      tb_dsc_top.random_reports(2 * entries, 600);
      tb_dsc_top.settle();
      void'(tb_dsc_top.sent_records(tb_dsc_top.current_frame, records));
      for (int w = 0; w < 4; w++) begin
        granted[w] = 0;
        offered[w] = fl;
      end
      foreach (records[r]) begin
        bit [7:0] flags;
        int w;
        flags = rec_flags(records[r]);
        w = rec_wavelength(records[r]);
        if (flags[FLAG_QUIET]) offered[w] -= rec_size(records[r]);
        else begin
          granted[w] += rec_size(records[r]);
          if (flags[FLAG_FIRST])
            offered[w] -= profile_overhead(tb_dsc_top.cfg, rec_profile(records[r]));
        end
      end
      granted_frame = 0;
      offered_frame = 0;
      for (int w = 0; w < tb_dsc_top.WAVELENGTHS; w++) begin
        efficiency = 100.0 * real'(granted[w]) / real'(offered[w]);
        granted_frame += granted[w];
        offered_frame += offered[w];
        if (efficiency < worst) begin
          worst = efficiency;
          worst_wavelength = w;
        end
      end
      efficiency = 100.0 * real'(granted_frame) / real'(offered_frame);
      if (efficiency < worst_frame) worst_frame = efficiency;
    end
    tb_dsc_top.read_counter(CNT_RECORD_CAP, caps_after);
    capped = int'(caps_after - caps_before);
    $display("upstream efficiency over %0d wavelengths (make %s): %0.2f%% of the words outside burst overhead and quiet windows granted in the worst of 6 frames; %0.2f%% on the worst wavelength of a frame (%0d); %0d frames at MAX_RECORDS; target 97%%",
             tb_dsc_top.WAVELENGTHS,
             tb_dsc_top.make_target((tb_dsc_top.variant == 1) ?
                                    "wavelength_efficiency_unassured" : "wavelength_efficiency"),
             worst_frame,
             worst, worst_wavelength, capped);
    if (worst_frame < 97.0) tb_dsc_top.tb_fail("upstream efficiency target missed");
    tb_dsc_top.finish_test();
  end

endmodule
