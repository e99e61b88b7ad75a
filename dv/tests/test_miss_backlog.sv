module test_miss_backlog;

  import dsc_tb_pkg::*;

  int entries;

  // Reports of entries 1 and up; entry 0 is left to the test
  task automatic other_reports(int count, int k_low = 2, int k_high = -1);
    if (k_high < 0) k_high = tb_dsc_top.LOOKAHEAD + 1;
    repeat (count)
      tb_dsc_top.report_at($urandom_range(entries - 1, 1),
                           tb_dsc_top.current_frame + $urandom_range(k_high, k_low),
                           $urandom_range(tb_dsc_top.cfg.timing.fl - 1), $urandom_range(200, 1));
  endtask

  task automatic frames(int count);
    repeat (count) begin
      tb_dsc_top.wait_reports_sent();
      tb_dsc_top.next_frame();
      other_reports(entries, 2, 2);
      other_reports(2 * entries);
    end
  endtask

  // A few small reports of entry 0 for frame f, before its last slot;
  // returns their bytes
  task automatic entry0_reports(bit [31:0] frame, output longint bytes);
    tb_config_t c;
    int last_start;
    c = tb_dsc_top.active_config();
    last_start = int'(c.fh_phase[0]) + (int'(c.fh_splits[0]) - 1) * int'(c.fh_spacing[0]);
    bytes = 0;
    repeat (6) begin
      int size;
      size = $urandom_range(60, 20);
      tb_dsc_top.report_at(0, frame, $urandom_range(last_start), size);
      bytes += size;
    end
  endtask

  // The rest of the bank of frame f from the other entries
  task automatic fill_bank(bit [31:0] frame);
    for (int r = 0; r < tb_dsc_top.REPORT_DEPTH; r++)
      tb_dsc_top.report_at($urandom_range(entries - 1, 1), frame,
                           $urandom_range(tb_dsc_top.cfg.timing.fl - 1), $urandom_range(64, 1), 0);
  endtask

  // Entry 0 has no record in frame f but the regrant of `bytes` in slot 0
  task automatic expect_regrant(bit [31:0] frame, longint bytes);
    tb_record_t records[$];
    int words;
    words = 0;
    void'(tb_dsc_top.sent_records(frame, records));
    foreach (records[r])
      if (rec_flags(records[r])[FLAG_PINNED] && rec_entry(records[r]) == 0) begin
        if (rec_slot(records[r]) != 0)
          tb_dsc_top.tb_fail($sformatf("frame %0d: entry 0 granted past slot 0: %s", frame,
                                       record_text(records[r])));
        words += int'(rec_size(records[r]));
      end
    if (longint'(words) != (bytes + 3) / 4)
      tb_dsc_top.tb_fail($sformatf("frame %0d: entry 0 granted %0d words, the test expected %0d for the %0d bytes of the discarded build",
                                   frame, words, (bytes + 3) / 4, bytes));
  endtask

  // A full bank of other entries and a few reports of entry 0 in frame n + 2,
  // strobe n + 1 on time and strobe n + 2 at the shortest spacing. Entry 0
  // has no tag in the list that replaces the build of n + 2, so its bytes are
  // regranted in n + 3.
  task automatic miss_case(string name, bit commit_first);
    bit [31:0] frame;
    longint bytes;
    bit missed;
    frame = tb_dsc_top.current_frame;
    if (commit_first) begin
      tb_dsc_top.cfg.wait_bin = tb_dsc_top.cfg.wait_bin + 16'd1;
      tb_dsc_top.write_config();
      tb_dsc_top.commit(frame + 2);
    end
    entry0_reports(frame + 2, bytes);
    fill_bank(frame + 2);
    tb_dsc_top.wait_reports_sent();
    tb_dsc_top.next_frame();
    other_reports(entries, 3, 3);
    tb_dsc_top.wait_reports_sent();
    tb_dsc_top.open_strobe(missed);
    if (!missed) begin
      tb_dsc_top.tb_fail($sformatf("%s: the build of a full bank ended within MIN_STROBE_SPACING, so the miss this case needs did not happen",
                                   name));
      frames(2);
      return;
    end
    frames(1);
    tb_dsc_top.settle();
    expect_regrant(frame + 3, bytes);
    frames(tb_dsc_top.OUTCOME_FRAMES + 2);
    tb_dsc_top.settle();
  endtask

  initial if (tb_dsc_top.selected("miss_backlog")) begin
    bit [31:0] value;
    entries = tb_dsc_top.FH_ALLOCS;
    tb_dsc_top.ledger_checks = 1;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, tb_dsc_top.MAX_SPLITS, $urandom());
    tb_dsc_top.cfg.fh_regrant[0] = 24'd100000;
    tb_dsc_top.write_config(1);
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    frames(tb_dsc_top.LOOKAHEAD + 2);

    // Repeat of the last pinned schedule, which has no tag of entry 0
    miss_case("repeat without a tag", 0);

    // Empty record, because a commit switched at the missed build
    miss_case("empty record after a commit", 1);

    // Nothing of entry 0 was flushed, and no exposure timed out
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 4, 0);
    tb_dsc_top.settle();
    // The full banks dropped reports that the ONU models still count
    tb_dsc_top.check_ledger(0);
    tb_dsc_top.read(TABLE_LEDGER + 8, value);
    if (value != 0) tb_dsc_top.tb_fail($sformatf("entry 0: FLUSHED %0d, the test expected 0", value));
    tb_dsc_top.expect_counter(CNT_OUT_TIMEOUT, 32'd0);
    tb_dsc_top.expect_counter(CNT_DEADLINE_MISS, 32'(tb_dsc_top.scoreboard.open_misses));
    tb_dsc_top.finish_test();
  end

endmodule
