module test_worst_case_build;

  import dsc_tb_pkg::*;

  localparam int STEP = 20;   // words between the slots of neighbouring entries
  localparam int FIXED = 40;  // fixed words of every slot, more than STEP

  // A full bank of every entry but 0. Their items are cut to STEP - OH words
  // whatever their demand, and entry 0, which is never cut, keeps its fixed
  // size and so stays clear of the next slot's staircase.
  function automatic void bank_entries(output int bank[$]);
    bank.delete();
    for (int r = 0; r < tb_dsc_top.REPORT_DEPTH; r++)
      bank.push_back(1 + r % (tb_dsc_top.FH_ALLOCS - 1));
  endfunction

  initial if (tb_dsc_top.selected("worst_case_build")) begin
    int entries, splits, overhead;
    int bank[$];
    entries = tb_dsc_top.FH_ALLOCS;
    splits = tb_dsc_top.MAX_SPLITS;
    tb_dsc_top.framer.ready_mode = dsc_tb_pkg::READY_ALTERNATE;

    // Deadline 0 puts every strobe after the bound by which its build has
    // ended. A later deadline lets a strobe come sooner, and its list would
    // then wait for the build, which the record deadline does not measure.
    tb_dsc_top.deadline_mode = 1;
    tb_dsc_top.fixed_deadline = 16'd0;
    tb_dsc_top.receiver.status_percent = 100;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();

    // Pinned items in a staircase
    // Entry i starts STEP words after entry i + 1 in every slot and has FIXED
    // words, so each item overlaps the next one, which has the lower index and
    // cuts it to STEP - OH words. Every one of the 512 items collides.
    tb_dsc_top.default_config(entries, splits, $urandom());
    overhead = profile_overhead(tb_dsc_top.cfg, 0);
    for (int i = 0; i < entries; i++) begin
      tb_dsc_top.cfg.fh_onu[i] = 8'(i);
      tb_dsc_top.cfg.fh_profile[i] = 2'd0;
      tb_dsc_top.cfg.fh_phase[i] = 16'(overhead + 2 + (entries - 1 - i) * STEP);
      tb_dsc_top.cfg.fh_fixed[i] = 16'(FIXED);
    end
    tb_dsc_top.write_config(1);

    // Best-effort entries in small grants fill the gaps past MAX_RECORDS
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.ALLOCS; a++) begin
      tb_dsc_top.write_alloc(a, 14'(3000 + a), 8'(a % tb_dsc_top.ONUS), 2'(a % 4), 2'd2, 1,
                             16'd4, 16'd12, 8'($urandom_range(8, 1)));
      tb_dsc_top.receiver.onus.arrive_best_effort(a, 1000000);
    end
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    bank_entries(bank);
    tb_dsc_top.measure_worst_case_build(bank, "", "", "worst_case_build");
    tb_dsc_top.finish_test();
  end

endmodule
