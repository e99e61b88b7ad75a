module test_ledger_regrant;

  import dsc_tb_pkg::*;

  // A pinned record sent for frame f, if any
  function automatic bit pick_pinned(bit [31:0] frame, output tb_record_t found);
    tb_record_t records[$];
    void'(tb_dsc_top.sent_records(frame, records));
    foreach (records[r])
      if (rec_flags(records[r])[FLAG_PINNED] && !rec_flags(records[r])[FLAG_REPEAT]) begin
        found = records[r];
        return 1;
      end
    return 0;
  endfunction

  initial if (tb_dsc_top.selected("ledger_regrant")) begin
    int entries, duplicates, stale, unknown;
    tb_record_t record;
    entries = (tb_dsc_top.FH_ALLOCS < 8) ? tb_dsc_top.FH_ALLOCS : 8;
    duplicates = 0;
    stale = 0;
    unknown = 0;
    tb_dsc_top.ledger_checks = 1;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, 4, $urandom());
    for (int i = 0; i < entries; i++) tb_dsc_top.cfg.fh_regrant[i] = 24'(500 + 300 * i);
    tb_dsc_top.write_config(1);
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;

    // Missing bursts leave bytes for the regrant; conservation holds after
    // every frame
    tb_dsc_top.receiver.onus.dropout_percent = 15;
    for (int n = 0; n < tb_dsc_top.LOOKAHEAD + 8; n++) begin
      tb_dsc_top.run_frames(1, 4 * entries, 800);
      tb_dsc_top.settle();
      tb_dsc_top.check_ledger();
    end

    // Duplicate, stale and unknown outcomes
    if (pick_pinned(tb_dsc_top.current_frame - 2, record)) begin
      tb_dsc_top.receiver.send_outcome(rec_tag(record), rec_frame(record), 1, rec_size(record), 0);
      duplicates++;
      tb_dsc_top.receiver.send_outcome(rec_tag(record) | 16'h007F, rec_frame(record), 1, 16'd1,
                                       16'd0);
      unknown++;
    end
    if (pick_pinned(tb_dsc_top.current_frame - tb_dsc_top.OUTCOME_FRAMES - 3, record)) begin
      tb_dsc_top.receiver.send_outcome(rec_tag(record), rec_frame(record), 1, rec_size(record), 0);
      stale++;
    end
    tb_dsc_top.receiver.send_outcome(16'h0000, tb_dsc_top.current_frame + 5, 1, 16'd1, 16'd0);
    unknown++;

    // One frame without outcomes times out
    tb_dsc_top.next_frame();
    tb_dsc_top.receiver.send_outcomes = 0;
    tb_dsc_top.random_reports(4 * entries, 800);
    tb_dsc_top.next_frame();
    tb_dsc_top.receiver.send_outcomes = 1;
    tb_dsc_top.run_frames(tb_dsc_top.OUTCOME_FRAMES + 4, 4 * entries, 800);
    tb_dsc_top.receiver.onus.dropout_percent = 0;
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 6, 0);
    tb_dsc_top.settle();
    tb_dsc_top.check_ledger();
    tb_dsc_top.expect_counter(CNT_OUT_DUPLICATE, 32'(duplicates));
    tb_dsc_top.expect_counter(CNT_OUT_UNKNOWN, 32'(unknown));
    tb_dsc_top.finish_test();
  end

endmodule
