module test_commit_in_flight;

  import dsc_tb_pkg::*;

  // A commit of ratio, slot spacing and equalization delays for frame C,
  // written while every frame of the window holds reports
  task automatic commit_changes(int entries, int splits, bit [31:0] first);
    bit [23:0] num, den;
    den = 24'($urandom_range(400, 250));
    num = 24'($urandom_range(90, 60));
    tb_dsc_top.change_ratio(num, den, first);
    tb_dsc_top.change_spacing(entries, splits);
    for (int o = 0; o < tb_dsc_top.ONUS; o++)
      if ($urandom_range(1)) tb_dsc_top.cfg.onu_eqd[o] = 16'($urandom_range(5000));
    tb_dsc_top.write_config();
    tb_dsc_top.commit(first);
  endtask

  initial if (tb_dsc_top.selected("commit_in_flight")) begin
    int entries;
    entries = tb_dsc_top.FH_ALLOCS;
    tb_dsc_top.framer.ready_percent = 40;
    tb_dsc_top.du.stream.gap_percent = 10;
    tb_dsc_top.reset_dut();
    tb_dsc_top.bring_up(entries, 4, $urandom());

    // Fill the whole window
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 2, 6 * entries);

    // Switch at the far end of the window, then at its near end
    commit_changes(entries, 8, tb_dsc_top.current_frame + tb_dsc_top.LOOKAHEAD);
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 1, 6 * entries);
    commit_changes(entries, 2, tb_dsc_top.current_frame + 2);
    tb_dsc_top.run_frames(3, 6 * entries);
    commit_changes(entries, 16, tb_dsc_top.current_frame + 3);
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 3, 6 * entries);
    tb_dsc_top.finish_test();
  end

endmodule
