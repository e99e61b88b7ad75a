module test_resync_commit;

  import dsc_tb_pkg::*;

  bit [15:0] epoch;

  task automatic read_commit_status(output bit [31:0] status);
    tb_dsc_top.read(REG_COMMIT_STATUS, status);
  endtask

  // A pending commit refuses shadow writes and a second commit
  task automatic expect_pending();
    bit [31:0] status;
    read_commit_status(status);
    if (!status[COMMIT_PENDING]) tb_dsc_top.tb_fail("the commit is not pending");
    tb_dsc_top.write_checked(REG_WAIT_BIN, 32'(tb_dsc_top.written.wait_bin) + 1, 1);
    tb_dsc_top.write_checked(REG_COMMIT, tb_dsc_top.current_frame + 100, 1);
  endtask

  // Switched: EPOCH moved on by one and shadow writes are taken again
  task automatic expect_switched();
    bit [31:0] status;
    read_commit_status(status);
    if (status[COMMIT_PENDING]) tb_dsc_top.tb_fail("the commit is still pending");
    if (status[31:16] != epoch + 16'd1)
      tb_dsc_top.tb_fail($sformatf("EPOCH %0d after the switch, the test expected %0d",
                                   status[31:16], epoch + 16'd1));
    epoch = status[31:16];
    tb_dsc_top.write_checked(REG_WAIT_BIN, 32'(tb_dsc_top.written.wait_bin), 0);
  endtask

  // Entry 0 has fixed words, so every one of its slots is sent in frame f,
  // on the slot words of the configuration `c`
  task automatic expect_layout(bit [31:0] frame, tb_config_t c, string which);
    tb_record_t record;
    for (int j = 0; j < int'(c.fh_splits[0]); j++) begin
      if (!tb_dsc_top.find_pinned(frame, 0, j, record))
        tb_dsc_top.tb_fail($sformatf("frame %0d: no record for slot %0d of the %s layout", frame,
                                     j, which));
      else if (int'(rec_start(record)) != int'(c.fh_phase[0]) + j * int'(c.fh_spacing[0]))
        tb_dsc_top.tb_fail($sformatf("frame %0d: slot %0d not on the %s layout: %s", frame, j,
                                     which, record_text(record)));
    end
    if (tb_dsc_top.find_pinned(frame, 0, int'(c.fh_splits[0]), record))
      tb_dsc_top.tb_fail($sformatf("frame %0d: slot past the %s layout: %s", frame, which,
                                   record_text(record)));
  endtask

  task automatic change_layout(int entries, int splits);
    tb_dsc_top.change_spacing(entries, splits);
    tb_dsc_top.cfg.fh_fixed[0] = 16'($urandom_range(12, 2));
    tb_dsc_top.cfg.wait_bin = 16'($urandom_range(512, 64));
    tb_dsc_top.write_config();
  endtask

  initial if (tb_dsc_top.selected("resync_commit")) begin
    int entries, resyncs;
    bit [31:0] start, first, status;
    tb_config_t old_layout, new_layout;
    entries = (tb_dsc_top.FH_ALLOCS < 4) ? tb_dsc_top.FH_ALLOCS : 4;
    resyncs = 0;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.reset_dut();

    // Frame numbers run up to the wrap
    start = 32'hFFFF_FFFF - 32'(tb_dsc_top.LOOKAHEAD + 2) - 32'd3;
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, 4, start);
    tb_dsc_top.cfg.fh_fixed[0] = 16'd4;
    tb_dsc_top.write_config(1);
    tb_dsc_top.commit(start);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = start - 1;
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 2, 3 * entries);
    tb_dsc_top.settle();
    read_commit_status(status);
    epoch = status[31:16];

    // FORWARD PAST C, ACROSS THE WRAP
    // C is two frames ahead and the resync lands four past it, on the far
    // side of frame 0; the build after the resync switches.
    first = tb_dsc_top.current_frame + 2;
    change_layout(entries, 2);
    new_layout = tb_dsc_top.cfg;
    tb_dsc_top.commit(first);
    expect_pending();
    tb_dsc_top.random_reports(3 * entries);
    tb_dsc_top.wait_reports_sent();
    tb_dsc_top.strobe_frame(first + 4);
    resyncs++;
    tb_dsc_top.settle();
    expect_switched();
    tb_dsc_top.random_reports(3 * entries);
    tb_dsc_top.run_frames(3, 3 * entries);
    tb_dsc_top.settle();
    expect_layout(first + 5, new_layout, "new");
    expect_layout(first + 6, new_layout, "new");

    // A commit right after the switch is taken and switches on time
    first = tb_dsc_top.current_frame + 3;
    change_layout(entries, 3);
    old_layout = new_layout;
    new_layout = tb_dsc_top.cfg;
    tb_dsc_top.commit(first);
    tb_dsc_top.run_frames(1, 3 * entries);
    tb_dsc_top.settle();
    expect_pending();
    tb_dsc_top.run_frames(1, 3 * entries);
    tb_dsc_top.settle();
    expect_switched();
    tb_dsc_top.run_frames(2, 3 * entries);
    tb_dsc_top.settle();
    expect_layout(first - 1, old_layout, "old");
    expect_layout(first, new_layout, "new");

    // BACK BEFORE C
    // The builds after the resync come to C again and switch there.
    first = tb_dsc_top.current_frame + 3;
    old_layout = new_layout;
    change_layout(entries, 4);
    new_layout = tb_dsc_top.cfg;
    tb_dsc_top.commit(first);
    tb_dsc_top.strobe_frame(first - 6);
    resyncs++;
    tb_dsc_top.random_reports(3 * entries);
    tb_dsc_top.settle();
    expect_pending();
    while (frame_diff(first - 2, tb_dsc_top.current_frame) > 0) begin
      tb_dsc_top.run_frames(1, 3 * entries);
      tb_dsc_top.settle();
      expect_pending();
    end
    tb_dsc_top.run_frames(1, 3 * entries);
    tb_dsc_top.settle();
    expect_switched();
    tb_dsc_top.run_frames(2, 3 * entries);
    tb_dsc_top.settle();
    expect_layout(first - 1, old_layout, "old");
    expect_layout(first, new_layout, "new");

    // ONTO C ITSELF
    first = tb_dsc_top.current_frame + 3;
    old_layout = new_layout;
    change_layout(entries, 2);
    new_layout = tb_dsc_top.cfg;
    tb_dsc_top.commit(first);
    tb_dsc_top.strobe_frame(first);
    resyncs++;
    tb_dsc_top.settle();
    expect_switched();
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 2, 3 * entries);
    tb_dsc_top.settle();
    expect_layout(first + 1, new_layout, "new");

    tb_dsc_top.expect_counter(CNT_RESYNC, 32'(resyncs));
    tb_dsc_top.expect_counter(CNT_COMMIT_REFUSED, 32'd0);
    tb_dsc_top.finish_test();
  end

endmodule
