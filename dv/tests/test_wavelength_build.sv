module test_wavelength_build;

  import dsc_tb_pkg::*;

  localparam int STEP = 20;   // words between the slots of neighbouring entries
  localparam int FIXED = 40;  // fixed words of every slot, more than STEP
  localparam int BLOCK = 8;   // entries per wavelength

  // A full bank of every entry but the first of each block, which is never
  // cut and keeps its fixed size
  function automatic void bank_entries(output int bank[$]);
    bank.delete();
    for (int r = 0; r < tb_dsc_top.REPORT_DEPTH; r++)
      if ((r % tb_dsc_top.FH_ALLOCS) % BLOCK != 0) bank.push_back(r % tb_dsc_top.FH_ALLOCS);
  endfunction

  initial if (tb_dsc_top.selected("wavelength_build")) begin
    int entries, splits, overhead;
    int bank[$];
    entries = tb_dsc_top.FH_ALLOCS;
    splits = tb_dsc_top.MAX_SPLITS;
    tb_dsc_top.framer.ready_mode = dsc_tb_pkg::READY_ALTERNATE;
    tb_dsc_top.deadline_mode = 1;
    tb_dsc_top.fixed_deadline = 16'd0;
    tb_dsc_top.receiver.status_percent = 100;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();

    // A staircase of pinned items on each wavelength
    // Eight entries per wavelength. Within a block entry i starts STEP words
    // after entry i + 1 and has FIXED words, so every item collides.
    tb_dsc_top.default_config(entries, splits, $urandom());
    overhead = profile_overhead(tb_dsc_top.cfg, 0);
    for (int i = 0; i < entries; i++) begin
      tb_dsc_top.cfg.fh_onu[i] = 8'(i);
      tb_dsc_top.cfg.fh_profile[i] = 2'd0;
      tb_dsc_top.cfg.fh_phase[i] = 16'(overhead + 2 + (BLOCK - 1 - i % BLOCK) * STEP);
      tb_dsc_top.cfg.fh_fixed[i] = 16'(FIXED);
      tb_dsc_top.set_onu_wavelength(i, (i / BLOCK) % tb_dsc_top.WAVELENGTHS);
    end
    for (int o = entries; o < tb_dsc_top.ONUS; o++)
      tb_dsc_top.set_onu_wavelength(o, o % tb_dsc_top.WAVELENGTHS);

    // Best-effort entries on every wavelength fill past MAX_RECORDS
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.ALLOCS; a++) begin
      tb_dsc_top.write_alloc(a, 14'(3000 + a), 8'(a % tb_dsc_top.ONUS), 2'(a % 4), 2'd2, 1,
                             16'd4, 16'd2000, 8'($urandom_range(8, 1)));
      tb_dsc_top.receiver.onus.arrive_best_effort(a, 1000000);
    end
    tb_dsc_top.commit_at_start();
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    bank_entries(bank);
    tb_dsc_top.measure_worst_case_build(bank,
                                        $sformatf(" over %0d wavelengths", tb_dsc_top.WAVELENGTHS),
                                        " on its wavelength", "wavelength_build");
    tb_dsc_top.finish_test();
  end

endmodule
