module test_entry_reassign;

  import dsc_tb_pkg::*;

  typedef struct {
    int        entry;
    bit [31:0] frame;
    int        bytes;
    bit [31:0] sent_in;  // current frame when sent
  } sent_report_t;

  sent_report_t sent[$];

  // Reports at words no later than the entry's last slot, so nothing goes to
  // the carry, for frames current + low to current + LOOKAHEAD + 1
  task automatic slot_reports(int entry, int count, int low = 2);
    tb_config_t c;
    int last_start;
    sent_report_t report;
    c = tb_dsc_top.active_config();
    if (low > tb_dsc_top.LOOKAHEAD + 1) return;
    last_start = int'(c.fh_phase[entry]) + (int'(c.fh_splits[entry]) - 1) * int'(c.fh_spacing[entry]);
    repeat (count) begin
      report.entry = entry;
      report.frame = tb_dsc_top.current_frame + $urandom_range(tb_dsc_top.LOOKAHEAD + 1, low);
      report.bytes = $urandom_range(600, 1);
      report.sent_in = tb_dsc_top.current_frame;
      tb_dsc_top.report_at(entry, report.frame, $urandom_range(last_start), report.bytes);
      sent.push_back(report);
    end
  endtask

  task automatic next_frame_with_reports(int entries, int skip_entry, bit [31:0] skip_until);
    tb_dsc_top.wait_reports_sent();
    tb_dsc_top.next_frame();
    for (int i = 0; i < entries; i++) begin
      int low;
      low = 2;
      if (i == skip_entry) low = frame_diff(skip_until, tb_dsc_top.current_frame) + 1;
      slot_reports(i, 3, low < 2 ? 2 : low);
    end
  endtask

  // Reports of `entry` for frames from `first` on, sent before the switch in
  // frame `first`, which the generation check must flush
  function automatic void flushed_by_switch(int entry, bit [31:0] first, output int reports,
                                            output longint bytes);
    reports = 0;
    bytes = 0;
    foreach (sent[r])
      if (sent[r].entry == entry && frame_diff(sent[r].frame, first) >= 0 &&
          frame_diff(first, sent[r].sent_in) >= 2) begin
        reports++;
        bytes += sent[r].bytes;
      end
  endfunction

  task automatic expect_no_pinned(int entry, bit [31:0] first, bit [31:0] last, string why);
    tb_record_t records[$];
    for (bit [31:0] frame = first; frame_diff(last, frame) >= 0; frame++) begin
      if (!tb_dsc_top.sent_records(frame, records)) begin
        tb_dsc_top.tb_fail($sformatf("no list seen for frame %0d", frame));
        continue;
      end
      foreach (records[r])
        if (rec_flags(records[r])[FLAG_PINNED] && rec_entry(records[r]) == entry)
          tb_dsc_top.tb_fail($sformatf("%s: %s", why, record_text(records[r])));
    end
  endtask

  task automatic expect_flushed(int entry, longint bytes);
    bit [31:0] value;
    tb_dsc_top.read(TABLE_LEDGER + 16'(16 * entry + 8), value);
    if (value != 32'(bytes))
      tb_dsc_top.tb_fail($sformatf("entry %0d: FLUSHED %0d, the test expected %0d", entry, value,
                                   bytes));
  endtask

  initial if (tb_dsc_top.selected("entry_reassign")) begin
    int entries, other, onu_a, onu_b, flushed_reports, unknown, inactive, reports;
    bit [13:0] alloc_a, alloc_b;
    bit [31:0] switch_a, switch_b, frame;
    longint flushed_a, flushed_other;
    entries = (tb_dsc_top.FH_ALLOCS < 4) ? tb_dsc_top.FH_ALLOCS : 4;
    other = (entries > 1) ? 1 : 0;
    onu_a = 5;
    onu_b = (tb_dsc_top.ONUS > 9) ? 9 : tb_dsc_top.ONUS - 1;
    flushed_reports = 0;
    unknown = 0;
    inactive = 0;
    tb_dsc_top.ledger_checks = 1;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, 4, $urandom());
    alloc_a = tb_dsc_top.cfg.fh_alloc_id[0];
    alloc_b = alloc_a + 14'd500;
    tb_dsc_top.cfg.fh_onu[0] = 8'(onu_a);
    tb_dsc_top.write_config(1);
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    for (int n = 0; n < tb_dsc_top.LOOKAHEAD + 2; n++) next_frame_with_reports(entries, -1, 0);

    // ENTRY 0 FROM A ON ONU 5 TO B ON ONU 9
    // The banks of the next LOOKAHEAD frames hold reports for A when the
    // switch comes, and both ONUs stay active.
    switch_a = tb_dsc_top.current_frame + 2;
    tb_dsc_top.cfg.fh_alloc_id[0] = alloc_b;
    tb_dsc_top.cfg.fh_onu[0] = 8'(onu_b);
    tb_dsc_top.write_config();
    tb_dsc_top.commit(switch_a);
    slot_reports(0, 2 * tb_dsc_top.LOOKAHEAD);
    next_frame_with_reports(entries, 0, switch_a + tb_dsc_top.LOOKAHEAD);
    tb_dsc_top.settle();
    void'(tb_dsc_top.receiver.onus.forget(0, switch_a));

    // A is no longer in the table
    tb_dsc_top.du.send_report(8'(onu_a), alloc_a, 64'd0, 16'd100);
    unknown++;

    for (int n = 0; n < tb_dsc_top.LOOKAHEAD + 1; n++)
      next_frame_with_reports(entries, 0, switch_a + tb_dsc_top.LOOKAHEAD);
    tb_dsc_top.settle();
    flushed_by_switch(0, switch_a, reports, flushed_a);
    flushed_reports += reports;
    expect_no_pinned(0, switch_a, switch_a + tb_dsc_top.LOOKAHEAD - 1,
                     "entry 0 granted from reports made for its old Alloc-ID");
    tb_dsc_top.expect_counter(CNT_FLUSHED_REPORTS, 32'(flushed_reports));
    tb_dsc_top.expect_counter(CNT_ADV_UNKNOWN, 32'(unknown));
    if (flushed_reports == 0) tb_dsc_top.tb_fail("no report of A was stored past the switch");

    // ONU OF ANOTHER ENTRY OFF AT FRAME C AND BACK AT C + 2
    frame = tb_dsc_top.current_frame;
    switch_b = frame + 2;
    tb_dsc_top.cfg.onu_active[tb_dsc_top.cfg.fh_onu[other]] = 0;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(switch_b);
    slot_reports(other, 2 * tb_dsc_top.LOOKAHEAD);
    next_frame_with_reports(entries, other, switch_b + tb_dsc_top.LOOKAHEAD + 1);
    tb_dsc_top.settle();
    void'(tb_dsc_top.receiver.onus.forget(other, switch_b));
    tb_dsc_top.du.send_report(tb_dsc_top.cfg.fh_onu[other], tb_dsc_top.cfg.fh_alloc_id[other],
                              64'd0, 16'd100);
    inactive++;
    tb_dsc_top.cfg.onu_active[tb_dsc_top.cfg.fh_onu[other]] = 1;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(switch_b + 2);
    for (int n = 0; n < tb_dsc_top.LOOKAHEAD + 2; n++)
      next_frame_with_reports(entries, other, switch_b + tb_dsc_top.LOOKAHEAD + 1);
    tb_dsc_top.settle();
    flushed_by_switch(other, switch_b, reports, flushed_other);
    flushed_reports += reports;
    expect_no_pinned(other, switch_b, switch_b + tb_dsc_top.LOOKAHEAD,
                     "granted from reports made before the deactivation");
    tb_dsc_top.expect_counter(CNT_FLUSHED_REPORTS, 32'(flushed_reports));
    tb_dsc_top.expect_counter(CNT_ADV_ONU_INACTIVE, 32'(inactive));

    // Every outcome in, then the accounts
    for (int n = 0; n < tb_dsc_top.OUTCOME_FRAMES + 2; n++) next_frame_with_reports(entries, -1, 0);
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 4, 0);
    tb_dsc_top.settle();
    tb_dsc_top.check_ledger();
    if (other == 0) expect_flushed(0, flushed_a + flushed_other);
    else begin
      expect_flushed(0, flushed_a);
      expect_flushed(other, flushed_other);
    end
    tb_dsc_top.finish_test();
  end

endmodule
