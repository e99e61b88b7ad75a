module test_outcome_drops;

  import dsc_tb_pkg::*;

  // Entry 0 has fixed words, so every built frame holds its slot 0
  function automatic tb_record_t slot_zero(bit [31:0] frame);
    tb_record_t record;
    if (!tb_dsc_top.find_pinned(frame, 0, 0, record))
      tb_dsc_top.tb_fail($sformatf("frame %0d has no grant of entry 0 slot 0", frame));
    return record;
  endfunction

  // Fronthaul entries with a pinned record in frame f
  function automatic int entries_in(bit [31:0] frame);
    tb_record_t records[$];
    bit seen[int];
    void'(tb_dsc_top.sent_records(frame, records));
    foreach (records[r])
      if (rec_flags(records[r])[FLAG_PINNED] && !rec_flags(records[r])[FLAG_REPEAT])
        seen[rec_entry(records[r])] = 1;
    return seen.num();
  endfunction

  task automatic wait_outcomes_sent();
    while (!tb_dsc_top.receiver.stream.idle()) @(posedge tb_dsc_top.clk);
  endtask

  // MIXED DROPS
  task automatic mixed_drops();
    int entries, duplicates, stale, unknown, timeouts;
    bit [31:0] frame;
    tb_record_t record;
    entries = (tb_dsc_top.FH_ALLOCS < 4) ? tb_dsc_top.FH_ALLOCS : 4;
    duplicates = 0;
    stale = 0;
    unknown = 0;
    timeouts = 0;
    tb_dsc_top.ledger_checks = 1;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, 4, $urandom());
    tb_dsc_top.cfg.fh_fixed[0] = 16'd8;
    tb_dsc_top.cfg.fh_regrant[0] = 24'd64;
    tb_dsc_top.write_config(1);
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    tb_dsc_top.run_frames(tb_dsc_top.OUTCOME_FRAMES + 4, 2 * entries, 800);
    tb_dsc_top.settle();

    // Outcomes of frame n - 2 are in, and frame n - OUTCOME_FRAMES - 1 has
    // timed out of the ledger
    frame = tb_dsc_top.current_frame;
    record = slot_zero(frame - 2);
    tb_dsc_top.receiver.send_outcome(rec_tag(record), rec_frame(record), 1, rec_size(record), 0);
    duplicates++;
    record = slot_zero(frame - tb_dsc_top.OUTCOME_FRAMES - 1);
    tb_dsc_top.receiver.send_outcome(rec_tag(record), rec_frame(record), 1, rec_size(record), 0);
    stale++;
    record = slot_zero(frame - 1);
    tb_dsc_top.receiver.send_outcome({rec_tag(record)[15:7], 7'd127}, rec_frame(record), 0,
                                     rec_size(record), 0);
    unknown++;
    tb_dsc_top.receiver.send_outcome(rec_tag(record), frame + 5, 1, rec_size(record), 0);
    unknown++;
    wait_outcomes_sent();

    // One list without outcomes closes by the timeout
    tb_dsc_top.receiver.send_outcomes = 0;
    tb_dsc_top.next_frame();
    tb_dsc_top.random_reports(2 * entries, 800);
    tb_dsc_top.settle();
    tb_dsc_top.receiver.send_outcomes = 1;
    timeouts = entries_in(tb_dsc_top.current_frame);
    tb_dsc_top.run_frames(tb_dsc_top.OUTCOME_FRAMES + 3, 2 * entries, 800);
    tb_dsc_top.settle();

    // Missing bursts put entry 0's bytes in the backlog, far above its bound
    tb_dsc_top.receiver.onus.dropout_percent = 100;
    for (int n = 0; n < 3; n++) begin
      tb_dsc_top.next_frame();
      tb_dsc_top.report_at(0, tb_dsc_top.current_frame + 3, 0, 400);
      tb_dsc_top.random_reports(2 * entries, 800);
    end
    tb_dsc_top.run_frames(3, 2 * entries, 800);
    tb_dsc_top.receiver.onus.dropout_percent = 0;
    tb_dsc_top.run_frames(tb_dsc_top.OUTCOME_FRAMES + 3, 2 * entries, 800);
    tb_dsc_top.settle();

    tb_dsc_top.expect_counter(CNT_OUT_DUPLICATE, 32'(duplicates));
    tb_dsc_top.expect_counter(CNT_OUT_STALE, 32'(stale));
    tb_dsc_top.expect_counter(CNT_OUT_UNKNOWN, 32'(unknown));
    tb_dsc_top.expect_counter(CNT_OUT_TIMEOUT, 32'(timeouts));
    tb_dsc_top.check_ledger();
  endtask

  // TIMEOUT, THEN A RESYNC BACK
  // Entry 0 is the only entry and has fixed words, so it has one grant in
  // every frame. Frame f carries the bytes of one report and its outcomes are
  // withheld, so strobe f + OUTCOME_FRAMES + 1 closes it by the timeout and
  // flushes them. An outcome of f is then stale at that strobe and at the
  // next, and unknown after a resync back to f - 1, where n - f is negative.
  task automatic timeout_then_resync();
    localparam int BYTES = 400;
    bit [31:0] frame;
    tb_record_t record;
    tb_dsc_top.ledger_checks = 1;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(1, 4, $urandom());
    tb_dsc_top.cfg.fh_fixed[0] = 16'd8;
    tb_dsc_top.write_config(1);
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    tb_dsc_top.run_frames(2, 0);
    tb_dsc_top.settle();

    // Frame f sent with its outcomes withheld
    frame = tb_dsc_top.current_frame + 2;
    tb_dsc_top.report_at(0, frame, 0, BYTES);
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    tb_dsc_top.receiver.send_outcomes = 0;
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    tb_dsc_top.receiver.send_outcomes = 1;
    record = slot_zero(frame);
    tb_dsc_top.expect_ledger(0, 0, 0, BYTES, "with f exposed", BYTES);

    // Open for OUTCOME_FRAMES strobes, closed at the next
    tb_dsc_top.run_frames(tb_dsc_top.OUTCOME_FRAMES, 0);
    tb_dsc_top.settle();
    tb_dsc_top.expect_counter(CNT_OUT_TIMEOUT, 32'd0);
    tb_dsc_top.expect_ledger(0, 0, 0, BYTES, "before the timeout", BYTES);
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    tb_dsc_top.expect_counter(CNT_OUT_TIMEOUT, 32'd1);
    tb_dsc_top.expect_ledger(0, 0, BYTES, 0, "after the timeout", BYTES);

    // Stale at the closing strobe and at a normal one after it
    tb_dsc_top.receiver.send_outcome(rec_tag(record), frame, 1, rec_size(record), rec_size(record));
    wait_outcomes_sent();
    tb_dsc_top.settle();
    tb_dsc_top.expect_counter(CNT_OUT_STALE, 32'd1);
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    tb_dsc_top.receiver.send_outcome(rec_tag(record), frame, 1, rec_size(record), rec_size(record));
    wait_outcomes_sent();
    tb_dsc_top.settle();
    tb_dsc_top.expect_counter(CNT_OUT_STALE, 32'd2);

    // Unknown after the resync back, twice, and never a duplicate
    tb_dsc_top.strobe_frame(frame - 1);
    tb_dsc_top.settle();
    repeat (2)
      tb_dsc_top.receiver.send_outcome(rec_tag(record), frame, 1, rec_size(record),
                                       rec_size(record));
    wait_outcomes_sent();
    tb_dsc_top.settle();
    tb_dsc_top.expect_counter(CNT_RESYNC, 32'd1);
    tb_dsc_top.expect_counter(CNT_OUT_TIMEOUT, 32'd1);
    tb_dsc_top.expect_counter(CNT_OUT_STALE, 32'd2);
    tb_dsc_top.expect_counter(CNT_OUT_UNKNOWN, 32'd2);
    tb_dsc_top.expect_counter(CNT_OUT_DUPLICATE, 32'd0);
    tb_dsc_top.expect_ledger(0, 0, BYTES, 0, "after the resync", BYTES);
  endtask

  initial if (tb_dsc_top.selected("outcome_drops")) begin
    case (tb_dsc_top.variant)
      1: timeout_then_resync();
      default: mixed_drops();
    endcase
    tb_dsc_top.finish_test();
  end

endmodule
