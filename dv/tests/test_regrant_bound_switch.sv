module test_regrant_bound_switch;

  import dsc_tb_pkg::*;

  int entries;
  int checked;

  // With no report and no carry left, slot 0 of each entry carries the
  // regrant alone, min(BACKLOG, REGRANT_BOUND) bytes, and the backlog stays
  // far above every bound. A bound of 0 leaves the slot without words, so
  // it sends no record.
  task automatic check_slot_zero(bit [31:0] frame, tb_config_t c);
    for (int i = 0; i < entries; i++) begin
      tb_record_t record;
      int expected;
      expected = (int'(c.fh_regrant[i]) + 3) / 4;
      if (!tb_dsc_top.find_pinned(frame, i, 0, record)) begin
        if (expected != 0)
          tb_dsc_top.tb_fail($sformatf("frame %0d: no slot 0 record of entry %0d, expected %0d words",
                                       frame, i, expected));
      end else if (int'(rec_size(record)) != expected) begin
        tb_dsc_top.tb_fail($sformatf(
                           "frame %0d: slot 0 of entry %0d has %0d words, the bound %0d gives %0d",
                           frame, i, rec_size(record), c.fh_regrant[i], expected));
      end
      checked++;
    end
  endtask

  // A new bound for every entry from frame C, C - 1 keeping the old one
  task automatic switch_bound(int distance, int low, int high);
    tb_config_t previous;
    bit [31:0] first;
    previous = tb_dsc_top.cfg;
    first = tb_dsc_top.current_frame + distance;
    for (int i = 0; i < entries; i++)
      tb_dsc_top.cfg.fh_regrant[i] = 24'((high == 0) ? 0 : $urandom_range(high, low));
    tb_dsc_top.write_config();
    tb_dsc_top.commit(first);
    while (frame_diff(tb_dsc_top.current_frame, first + 1) < 0) tb_dsc_top.next_frame();
    check_slot_zero(first - 1, previous);
    check_slot_zero(first, tb_dsc_top.cfg);
  endtask

  initial if (tb_dsc_top.selected("regrant_bound_switch")) begin
    entries = (tb_dsc_top.FH_ALLOCS < 8) ? tb_dsc_top.FH_ALLOCS : 8;
    checked = 0;
    tb_dsc_top.ledger_checks = 1;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, 4, $urandom());
    for (int i = 0; i < entries; i++) tb_dsc_top.cfg.fh_regrant[i] = 24'(202 + 40 * i);
    tb_dsc_top.write_config(1);
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;

    // Every burst goes missing, so every reported byte returns to the
    // backlog and cycles through the regrant from then on
    tb_dsc_top.receiver.onus.dropout_percent = 100;
    tb_dsc_top.run_frames(4, 12 * entries, 1500);
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 4, 0);

    // Raised, lowered, cut to 0 and restored, at the nearest and farthest
    // commit frames
    switch_bound(2, 1500, 2500);
    switch_bound(tb_dsc_top.LOOKAHEAD, 4, 100);
    switch_bound(2, 0, 0);
    switch_bound(3, 1, 3);
    switch_bound(2, 3000, 4000);

    tb_dsc_top.receiver.onus.dropout_percent = 0;
    tb_dsc_top.settle();
    tb_dsc_top.check_ledger(0);
    $display("regrant bound switches: %0d slot 0 records checked", checked);
    tb_dsc_top.finish_test();
  end

endmodule
