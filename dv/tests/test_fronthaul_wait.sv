module test_fronthaul_wait;

  import dsc_tb_pkg::*;

  initial if (tb_dsc_top.selected("fronthaul_wait")) begin
    int splits, frames;
    frames = tb_dsc_top.frame_count(30);
    splits = (tb_dsc_top.MAX_SPLITS < 8) ? tb_dsc_top.MAX_SPLITS : 8;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.du.stream.gap_percent = 10;
    tb_dsc_top.reset_dut();
    tb_dsc_top.bring_up(tb_dsc_top.FH_ALLOCS, splits, $urandom());

    // Reports are small enough for the slots of one entry to stay clear of
    // the next entry's
    tb_dsc_top.measure_fronthaul_wait(tb_dsc_top.FH_ALLOCS, frames, "", "fronthaul_wait");
    tb_dsc_top.finish_test();
  end

endmodule
