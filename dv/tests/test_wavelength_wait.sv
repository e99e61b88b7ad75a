module test_wavelength_wait;

  import dsc_tb_pkg::*;

  initial if (tb_dsc_top.selected("wavelength_wait")) begin
    int splits, frames;
    frames = tb_dsc_top.frame_count(30);
    splits = (tb_dsc_top.MAX_SPLITS < 8) ? tb_dsc_top.MAX_SPLITS : 8;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.du.stream.gap_percent = 10;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();

    // Entries of neighbouring ONUs on different wavelengths, ONU 0 off
    // wavelength 0, no ONU moving
    tb_dsc_top.default_config(tb_dsc_top.FH_ALLOCS, splits, $urandom());
    tb_dsc_top.spread_onus(1);
    tb_dsc_top.commit_at_start();
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    tb_dsc_top.measure_fronthaul_wait(tb_dsc_top.FH_ALLOCS, frames,
                                      $sformatf(" over %0d wavelengths", tb_dsc_top.WAVELENGTHS),
                                      "wavelength_wait");
    tb_dsc_top.finish_test();
  end

endmodule
