module test_fronthaul_path;

  import dsc_tb_pkg::*;

  initial if (tb_dsc_top.selected("fronthaul_path")) begin
    int entries;
    entries = (tb_dsc_top.variant == 1) ? 1 : tb_dsc_top.FH_ALLOCS;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.du.stream.gap_percent = 20;
    tb_dsc_top.reset_dut();

    // Frame numbers wrap during the run
    tb_dsc_top.bring_up(entries, tb_dsc_top.MAX_SPLITS, 32'hFFFF_FFFA);
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 10, 3 * entries + 2);
    tb_dsc_top.finish_test();
  end

endmodule
