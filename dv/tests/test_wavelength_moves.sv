module test_wavelength_moves;

  import dsc_tb_pkg::*;

  initial if (tb_dsc_top.selected("wavelength_moves")) begin
    int entries, onu, wavelength;
    bit [31:0] load[4];
    entries = tb_dsc_top.FH_ALLOCS;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, 4, $urandom());
    tb_dsc_top.spread_onus();
    tb_dsc_top.write_config(1);
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.FH_ALLOCS + 4 * tb_dsc_top.ONUS; a++) begin
      tb_dsc_top.write_alloc(a, 14'(3000 + a), 8'(a % tb_dsc_top.ONUS), 2'(a % 4), 2'(a % 3), 1,
                             16'd16, 16'd800, 8'($urandom_range(8, 1)));
      tb_dsc_top.receiver.onus.arrive_best_effort(a, 100000);
    end
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    tb_dsc_top.receiver.status_percent = 100;
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 2, 2 * entries);

    // Moves with tuning times, one of them back again in the next frame
    for (int round = 0; round < 4; round++) begin
      tb_dsc_top.random_moves(4, int'(tb_dsc_top.cfg.timing.fl) / 2);
      if (round == 2) begin
        onu = tb_dsc_top.cfg.fh_onu[0];
        wavelength = (tb_dsc_top.wavelength_of(onu) + 1) % tb_dsc_top.WAVELENGTHS;
        tb_dsc_top.set_onu_wavelength(onu, wavelength, int'(tb_dsc_top.cfg.timing.fl) / 3);
      end
      tb_dsc_top.write_config();
      tb_dsc_top.commit(tb_dsc_top.current_frame + 2);
      tb_dsc_top.run_frames(2, 2 * entries);
      if (round == 2) begin
        tb_dsc_top.set_onu_wavelength(onu, (wavelength + 1) % tb_dsc_top.WAVELENGTHS);
        tb_dsc_top.write_config();
        tb_dsc_top.commit(tb_dsc_top.current_frame + 2);
        tb_dsc_top.run_frames(2, 2 * entries);
      end
    end
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 1, 2 * entries);

    // Load report of the last build, checked against the model on every read
    for (int w = 0; w < tb_dsc_top.WAVELENGTHS; w++) begin
      tb_dsc_top.read_load_report(w, load, w == 0);
      $display("load report of wavelength %0d: pinned %0d, best effort %0d, idle %0d, unserved %0d",
               w, load[LOAD_PINNED], load[LOAD_BEST_EFFORT], load[LOAD_IDLE],
               load[LOAD_UNSERVED]);
    end
    $display("blackout drops expected: %0d, moves seen by the scoreboard: %0d",
             tb_dsc_top.expected_blackout_drops(), tb_dsc_top.scoreboard.moves_seen);
    if (tb_dsc_top.scoreboard.moves_seen == 0) tb_dsc_top.tb_fail("no ONU moved");
    tb_dsc_top.finish_test();
  end

endmodule
