module test_ledger_slot_credit;

  import dsc_tb_pkg::*;

  // Waits for the list of the latest strobe
  task automatic wait_list();
    while (tb_dsc_top.scoreboard.list_end_cycles.size() < tb_dsc_top.lists_before_last_strobe + 1)
      @(posedge tb_dsc_top.clk);
  endtask

  // Outcomes for every pinned record of frame f: received and fully used,
  // except a missing slot and a given use of slot 0
  task automatic answer(bit [31:0] frame, int missing_slot = -1, int slot0_used = -1);
    tb_record_t records[$];
    void'(tb_dsc_top.sent_records(frame, records));
    foreach (records[r]) begin
      int used;
      if (!rec_flags(records[r])[FLAG_PINNED]) continue;
      used = int'(rec_size(records[r]));
      if (rec_slot(records[r]) == 0 && slot0_used >= 0) used = slot0_used;
      if (rec_slot(records[r]) == missing_slot)
        tb_dsc_top.receiver.send_outcome(rec_tag(records[r]), frame, 0, rec_size(records[r]), 0);
      else
        tb_dsc_top.receiver.send_outcome(rec_tag(records[r]), frame, 1, rec_size(records[r]),
                                         16'(used));
    end
  endtask

  // The outcomes of the last frame are accepted before the next strobe, so
  // the build after that strobe takes their regrant.
  task automatic frame_answered(int missing_slot = -1, int slot0_used = -1);
    while (!tb_dsc_top.receiver.idle()) @(posedge tb_dsc_top.clk);
    tb_dsc_top.next_frame();
    wait_list();
    answer(tb_dsc_top.current_frame, missing_slot, slot0_used);
  endtask

  task automatic expect_size(bit [31:0] frame, int slot, int words);
    tb_record_t record;
    if (!tb_dsc_top.find_pinned(frame, 0, slot, record)) begin
      if (words != 0)
        tb_dsc_top.tb_fail($sformatf("frame %0d: no record for slot %0d, the test expected %0d words",
                                     frame, slot, words));
    end else if (int'(rec_size(record)) != words) begin
      tb_dsc_top.tb_fail($sformatf("frame %0d slot %0d: %0d words, the test expected %0d: %s", frame,
                                   slot, rec_size(record), words, record_text(record)));
    end
  endtask

  // One report of `bytes` for each slot of entry 0 in frame f, just before
  // the slot's start word
  task automatic report_each_slot(bit [31:0] frame, int bytes);
    tb_config_t c;
    c = tb_dsc_top.active_config();
    for (int j = 0; j < int'(c.fh_splits[0]); j++)
      tb_dsc_top.report_at(0, frame, int'(c.fh_phase[0]) + j * int'(c.fh_spacing[0]) - 6, bytes);
  endtask

  task automatic expect_ledger(longint reported, longint delivered);
    bit [31:0] value;
    tb_dsc_top.read(TABLE_LEDGER, value);
    if (value != 32'(reported))
      tb_dsc_top.tb_fail($sformatf("REPORTED %0d, the test expected %0d", value, reported));
    tb_dsc_top.read(TABLE_LEDGER + 4, value);
    if (value != 32'(delivered))
      tb_dsc_top.tb_fail($sformatf("DELIVERED %0d, the test expected %0d", value, delivered));
    tb_dsc_top.read(TABLE_LEDGER + 8, value);
    if (value != 0) tb_dsc_top.tb_fail($sformatf("FLUSHED %0d, the test expected 0", value));
  endtask

  initial if (tb_dsc_top.selected("ledger_slot_credit")) begin
    int missing;
    bit [31:0] target;
    tb_dsc_top.ledger_checks = 1;
    tb_dsc_top.receiver.send_outcomes = 0;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();

    // TWO SLOTS, 400 BYTES AND 100 FIXED WORDS EACH
    // Slot 0 comes back with all its 200 words used and slot 1 is missing.
    // Slot 0 carried 400 bytes, so the 800 bytes its words could hold must not
    // cover slot 1, whose 400 bytes are regranted.
    tb_dsc_top.default_config(1, 2, $urandom());
    tb_dsc_top.cfg.fh_fixed[0] = 16'd100;
    tb_dsc_top.cfg.fh_regrant[0] = 24'd100000;
    tb_dsc_top.write_config(1);
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    repeat (tb_dsc_top.LOOKAHEAD + 2) frame_answered();

    target = tb_dsc_top.current_frame + 2;
    report_each_slot(target, 400);
    frame_answered();
    frame_answered(1, 200);
    expect_size(target, 0, 200);
    expect_size(target, 1, 200);
    frame_answered();
    expect_size(target + 1, 0, 100);
    frame_answered();
    expect_size(target + 2, 0, 200);
    expect_size(target + 2, 1, 100);
    repeat (tb_dsc_top.OUTCOME_FRAMES + 2) frame_answered();
    tb_dsc_top.settle();
    expect_ledger(800, 800);

    // SIXTEEN SLOTS OF 401 BYTES, ONE MISSING
    // Each slot takes 101 words and each outcome credits its 401 bytes, not
    // the 404 its words could hold, so the missing slot's 401 bytes come back
    // whole (101 words, not 89).
    if (tb_dsc_top.MAX_SPLITS >= 16) begin
      tb_dsc_top.change_spacing(1, 16);
      tb_dsc_top.cfg.fh_fixed[0] = 16'd0;
      tb_dsc_top.write_config();
      tb_dsc_top.commit(tb_dsc_top.current_frame + 2);
      repeat (2) frame_answered();
      target = tb_dsc_top.current_frame + 2;
      report_each_slot(target, 401);
      missing = $urandom_range(15);
      frame_answered();
      frame_answered(missing);
      for (int j = 0; j < 16; j++) expect_size(target, j, 101);
      frame_answered();
      expect_size(target + 1, 0, 0);
      frame_answered();
      expect_size(target + 2, 0, 101);
      for (int j = 1; j < 16; j++) expect_size(target + 2, j, 0);
      repeat (tb_dsc_top.OUTCOME_FRAMES + 2) frame_answered();
      tb_dsc_top.settle();
      expect_ledger(800 + 16 * 401, 800 + 16 * 401);
    end

    tb_dsc_top.check_ledger();
    tb_dsc_top.expect_counter(CNT_OUT_TIMEOUT, 32'd0);
    tb_dsc_top.finish_test();
  end

endmodule
