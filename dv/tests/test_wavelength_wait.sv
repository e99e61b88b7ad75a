module test_wavelength_wait;

  import dsc_tb_pkg::*;

  initial if (tb_dsc_top.selected("wavelength_wait")) begin
    int entries, splits, frames;
    real share;
    longint bytes, late;
    entries = tb_dsc_top.FH_ALLOCS;
    splits = (tb_dsc_top.MAX_SPLITS < 8) ? tb_dsc_top.MAX_SPLITS : 8;
    frames = 30;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.du.stream.gap_percent = 10;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();

    // Entries of neighbouring ONUs on different wavelengths, ONU 0 off
    // wavelength 0, no ONU moving
    tb_dsc_top.default_config(entries, splits, $urandom());
    tb_dsc_top.spread_onus(1);
    tb_dsc_top.commit_at_start();
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    for (int i = 0; i < entries; i++)
      tb_dsc_top.receiver.onus.wait_limit[i] = int'(tb_dsc_top.cfg.fh_spacing[i]) +
          profile_overhead(tb_dsc_top.cfg, tb_dsc_top.cfg.fh_profile[i]);
    tb_dsc_top.receiver.onus.wait_frame_length = int'(tb_dsc_top.cfg.timing.fl);
    tb_dsc_top.receiver.onus.measure_wait = 1;

    // Every report one lookahead ahead of its data
    tb_dsc_top.run_frames(2, 0);
    for (int n = 0; n < frames; n++) begin
      tb_dsc_top.next_frame();
      for (int i = 0; i < entries; i++)
        repeat (4)
          tb_dsc_top.report_at(i, tb_dsc_top.current_frame + tb_dsc_top.LOOKAHEAD + 1,
                               $urandom_range(tb_dsc_top.cfg.timing.fl - 1),
                               $urandom_range(100, 1));
    end
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 3, 0);
    tb_dsc_top.settle();

    bytes = tb_dsc_top.receiver.onus.wait_bytes;
    late = tb_dsc_top.receiver.onus.wait_late_bytes;
    share = (bytes == 0) ? 0.0 : 100.0 * real'(bytes - late) / real'(bytes);
    $display("fronthaul wait over %0d wavelengths (make %s): %0d of %0d bytes (%0.3f%%) granted within one spacing plus one burst overhead of their arrival, %0d bytes late; target 99.9%%",
             tb_dsc_top.WAVELENGTHS, tb_dsc_top.make_target("wavelength_wait"), bytes - late,
             bytes, share, late);
    for (int i = 0; i < entries; i++)
      if (tb_dsc_top.receiver.onus.queued(i) != 0)
        tb_dsc_top.tb_fail($sformatf("entry %0d still holds %0d bytes", i,
                                     tb_dsc_top.receiver.onus.queued(i)));
    if (bytes == 0 || share < 99.9) tb_dsc_top.tb_fail("fronthaul wait target missed");
    tb_dsc_top.finish_test();
  end

endmodule
