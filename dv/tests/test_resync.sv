module test_resync;

  import dsc_tb_pkg::*;

  initial if (tb_dsc_top.selected("resync")) begin
    int entries, resyncs;
    bit [31:0] frame;
    bit [31:0] status;
    entries = tb_dsc_top.FH_ALLOCS;
    resyncs = 0;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.reset_dut();
    tb_dsc_top.bring_up(entries, 4, $urandom());
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 2, 3 * entries);

    // Skip ahead within the window, then beyond it
    tb_dsc_top.strobe_frame(tb_dsc_top.current_frame + 3);
    resyncs++;
    tb_dsc_top.random_reports(3 * entries);
    tb_dsc_top.run_frames(2, 3 * entries);
    tb_dsc_top.strobe_frame(tb_dsc_top.current_frame + tb_dsc_top.LOOKAHEAD + 5);
    resyncs++;
    tb_dsc_top.random_reports(3 * entries);
    tb_dsc_top.run_frames(2, 3 * entries);

    // The same number twice, then an earlier number
    tb_dsc_top.strobe_frame(tb_dsc_top.current_frame);
    resyncs++;
    tb_dsc_top.random_reports(3 * entries);
    tb_dsc_top.run_frames(2, 3 * entries);
    tb_dsc_top.strobe_frame(tb_dsc_top.current_frame - 4);
    resyncs++;
    tb_dsc_top.random_reports(3 * entries);
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 2, 3 * entries);

    // A commit whose frame a resync skips switches at the first later build
    frame = tb_dsc_top.current_frame;
    tb_dsc_top.change_spacing(entries, 2);
    tb_dsc_top.write_config();
    tb_dsc_top.commit(frame + 3);
    tb_dsc_top.strobe_frame(frame + 6);
    resyncs++;
    tb_dsc_top.random_reports(3 * entries);
    tb_dsc_top.settle();
    tb_dsc_top.read(REG_COMMIT_STATUS, status);
    if (status[COMMIT_PENDING]) tb_dsc_top.tb_fail("the commit is still pending after the resync");
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 2, 3 * entries);

    tb_dsc_top.settle();
    tb_dsc_top.expect_counter(CNT_RESYNC, 32'(resyncs));
    tb_dsc_top.finish_test();
  end

endmodule
