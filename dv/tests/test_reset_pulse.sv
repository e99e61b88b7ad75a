module test_reset_pulse;

  import dsc_tb_pkg::*;

  // A reset of a single cycle at the given point, then the block is brought
  // up again and runs
  task automatic pulse_and_run(int entries);
    tb_dsc_top.reset_dut(1);
    tb_dsc_top.bring_up(entries, 4, $urandom());
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 2, 3 * entries);
  endtask

  initial if (tb_dsc_top.selected("reset_pulse")) begin
    int entries;
    entries = (tb_dsc_top.FH_ALLOCS < 4) ? tb_dsc_top.FH_ALLOCS : 4;
    tb_dsc_top.framer.ready_percent = 50;

    // Right after the initialization walk
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    pulse_and_run(entries);

    // Between frames, with the block running
    tb_dsc_top.settle();
    pulse_and_run(entries);

    // In the middle of a list and of the reports
    tb_dsc_top.next_frame();
    tb_dsc_top.random_reports(3 * entries);
    while (!tb_dsc_top.rec_tvalid) @(posedge tb_dsc_top.clk);
    pulse_and_run(entries);

    tb_dsc_top.finish_test();
  end

endmodule
