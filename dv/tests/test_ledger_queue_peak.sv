module test_ledger_queue_peak;

  import dsc_tb_pkg::*;

  localparam int FIXED = 8;  // fixed words of every slot, so every slot has a record

  // Occupancy of the ledger's event queue, head included, read here for the
  // printout only
  bit watching = 0;
  int peak = 0;
  int peak_frame_cycle = 0;

  always @(posedge tb_dsc_top.clk) begin
    int held;
    if (watching) begin
      held = int'(tb_dsc_top.dut.u_ledger.u_intake.u_queue.count_reg) +
          int'(tb_dsc_top.dut.u_ledger.u_intake.u_queue.head_valid_reg);
      if (held > peak) begin
        peak = held;
        peak_frame_cycle = int'(tb_dsc_top.now() - tb_dsc_top.last_strobe_cycle);
      end
    end
  end

  initial if (tb_dsc_top.selected("ledger_queue_peak")) begin
    int entries, splits, lists, full_lists;
    entries = tb_dsc_top.FH_ALLOCS;
    splits = tb_dsc_top.MAX_SPLITS;
    tb_dsc_top.ledger_checks = 1;
    tb_dsc_top.framer.ready_percent = 100;
    tb_dsc_top.deadline_mode = 1;
    tb_dsc_top.fixed_deadline = 16'd0;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();

    // Every slot of every entry is granted, so each list holds one pinned
    // record per entry and slot, and the first record of each entry opens
    // its exposure for the frame.
    tb_dsc_top.default_config(entries, splits, $urandom());
    for (int i = 0; i < entries; i++) tb_dsc_top.cfg.fh_fixed[i] = 16'(FIXED);
    tb_dsc_top.write_config(1);
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    watching = 1;

    full_lists = 0;
    lists = 8;
    for (int n = 0; n < lists; n++) begin
      tb_record_t records[$];
      int pinned;
      tb_dsc_top.next_frame();
      tb_dsc_top.settle();
      void'(tb_dsc_top.sent_records(tb_dsc_top.current_frame, records));
      pinned = 0;
      foreach (records[r]) if (rec_flags(records[r])[FLAG_PINNED]) pinned++;
      if (pinned == entries * splits) full_lists++;
    end
    watching = 0;

    $display("ledger queue peak (make test-ledger_queue_peak): %0d lists of %0d pinned records with the framer always ready, peak occupancy %0d of %0d (queue and head), %0d cycles after its strobe",
             full_lists, entries * splits, peak, tb_dsc_top.dut.u_ledger.QUEUE_DEPTH + 1,
             peak_frame_cycle);
    if (full_lists == 0)
      tb_dsc_top.tb_fail($sformatf("no list held %0d pinned records", entries * splits));
    tb_dsc_top.finish_test();
  end

endmodule
