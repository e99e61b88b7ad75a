module test_late_report;

  import dsc_tb_pkg::*;

  initial if (tb_dsc_top.selected("late_report")) begin
    int entries, late, out_of_window;
    bit [31:0] frame;
    entries = (tb_dsc_top.FH_ALLOCS < 4) ? tb_dsc_top.FH_ALLOCS : 4;
    late = 0;
    out_of_window = 0;
    tb_dsc_top.reset_dut();
    tb_dsc_top.bring_up(entries, 4, $urandom());
    tb_dsc_top.run_frames(3, 2 * entries);

    // Reports for frames whose lists are out, being built, next in line and
    // just past either end of the window
    for (int n = 0; n < tb_dsc_top.LOOKAHEAD + 3; n++) begin
      tb_dsc_top.next_frame();
      frame = tb_dsc_top.current_frame;
      for (int entry = 0; entry < entries; entry++) begin
        for (int k = -tb_dsc_top.LOOKAHEAD - 1; k <= tb_dsc_top.LOOKAHEAD + 2; k++) begin
          if (k >= -tb_dsc_top.LOOKAHEAD && k <= 1) late++;
          if (k < -tb_dsc_top.LOOKAHEAD || k > tb_dsc_top.LOOKAHEAD + 1) out_of_window++;
          tb_dsc_top.report_at(entry, frame + k, $urandom_range(tb_dsc_top.cfg.timing.fl - 1),
                               $urandom_range(600, 1), k >= 2);
        end
      end
      tb_dsc_top.wait_reports_sent();
      if (tb_dsc_top.current_frame != frame) tb_dsc_top.tb_fail("reports slipped past a strobe");
    end
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 2, entries);
    tb_dsc_top.settle();
    tb_dsc_top.expect_counter(CNT_ADV_LATE, 32'(late));
    tb_dsc_top.expect_counter(CNT_ADV_OUT_OF_WINDOW, 32'(out_of_window));
    tb_dsc_top.finish_test();
  end

endmodule
