module test_statistics_back_to_back;

  import dsc_tb_pkg::*;

  localparam int BEST_EFFORT = 6;           // best-effort entries in use
  localparam int CARRY_OUTCOMES = 65540;    // 65,535 words each, past 2**32

  int first_entry;

  function automatic bit [15:0] tag_of(int index);
    return 16'(index << 7);
  endfunction

  // Outcome of a best-effort grant, which the ledger does not match
  task automatic outcome(int index, int granted, int used);
    tb_dsc_top.receiver.send_outcome(tag_of(index), tb_dsc_top.current_frame, 1,
                                     16'(granted), 16'(used));
  endtask

  task automatic status(int index, int occupancy);
    tb_dsc_top.receiver.send_status_report(tag_of(index), tb_dsc_top.current_frame,
                                           24'(occupancy));
  endtask

  // Every word of the three counters, low word first and high word first.
  // The scoreboard compares each read with the model.
  task automatic read_statistics(int index);
    bit [31:0] value;
    bit [15:0] base;
    base = TABLE_STATISTICS + 16'(32 * index);
    for (int k = 0; k < 3; k++) begin
      tb_dsc_top.read(base + 16'(8 * k), value);
      tb_dsc_top.read(base + 16'(8 * k + 4), value);
    end
    for (int k = 0; k < 3; k++) begin
      tb_dsc_top.read(base + 16'(8 * k + 4), value);
      tb_dsc_top.read(base + 16'(8 * k), value);
    end
  endtask

  task automatic read_all_statistics();
    tb_dsc_top.settle();
    for (int e = 0; e < BEST_EFFORT; e++) read_statistics(first_entry + e);
    read_statistics(tb_dsc_top.ALLOCS - 1);
    for (int i = 0; i < tb_dsc_top.FH_ALLOCS; i++) read_statistics(i);
  endtask

  // Messages on a few entries at distances of one, two and three in the
  // stream, with status reports between the outcomes of one entry
  task automatic burst_of_updates();
    int a, b, c, last;
    a = first_entry;
    b = first_entry + 1;
    c = first_entry + 2;
    last = tb_dsc_top.ALLOCS - 1;
    repeat (8) outcome(a, $urandom_range(400, 1), $urandom_range(1));
    repeat (6) begin
      int granted;
      granted = $urandom_range(65535, 1);
      outcome(a, granted, $urandom_range(granted));
      outcome(b, granted, 0);
    end
    repeat (6) begin
      outcome(a, 65535, 65535);
      outcome(b, 100, 99);
      outcome(c, 65535, 1);
    end
    repeat (4) begin
      outcome(last, 65535, $urandom_range(65535));
      status(last, $urandom_range(5000));
      outcome(last, 1, 1);
    end
    repeat (5) status(a, $urandom_range(20000));
    status(b, 3000);
    status(c, 0);
    status(c, 4000);
  endtask

  // The outcome of a pinned record of frame f sent `copies` times in a row.
  // The first one the block takes is matched, the rest are duplicates. USED
  // is 0 so that no copy credits bytes that the ONU did not send.
  task automatic repeated_outcome(bit [31:0] frame, int copies);
    tb_record_t records[$];
    void'(tb_dsc_top.sent_records(frame, records));
    foreach (records[r])
      if (rec_flags(records[r])[FLAG_PINNED] && !rec_flags(records[r])[FLAG_REPEAT]) begin
        repeat (copies)
          tb_dsc_top.receiver.send_outcome(rec_tag(records[r]), frame, 1, rec_size(records[r]),
                                           16'd0);
        return;
      end
  endtask

  initial if (tb_dsc_top.selected("statistics_back_to_back")) begin
    int entries;
    entries = tb_dsc_top.FH_ALLOCS;
    first_entry = tb_dsc_top.FH_ALLOCS;
    tb_dsc_top.ledger_checks = 1;
    tb_dsc_top.framer.ready_percent = 60;
    tb_dsc_top.receiver.status_percent = 100;
    tb_dsc_top.receiver.stream.gap_percent = 0;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, 4, $urandom());
    tb_dsc_top.write_config(1);
    for (int e = 0; e < BEST_EFFORT; e++) begin
      tb_dsc_top.write_alloc(first_entry + e, 14'(3000 + e), 8'(e % tb_dsc_top.ONUS), 2'(e % 4),
                             2'd1, 1, 16'd20, 16'd400, 8'(e + 1));
      tb_dsc_top.receiver.onus.arrive_best_effort(first_entry + e, 100000);
    end
    tb_dsc_top.write_alloc(tb_dsc_top.ALLOCS - 1, 14'(16383), 8'(tb_dsc_top.ONUS - 1), 2'd3, 2'd0,
                           1, 16'd8, 16'd100, 8'd4);
    tb_dsc_top.receiver.onus.arrive_best_effort(tb_dsc_top.ALLOCS - 1, 100000);
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;

    // Grants, outcomes and status of the testbench's own ONUs
    tb_dsc_top.run_frames(2, 2 * entries, 600);
    for (int e = 0; e < BEST_EFFORT; e++) status(first_entry + e, 2000);
    tb_dsc_top.run_frames(4, 2 * entries, 600);

    // Back-to-back updates, a new burst in every frame
    for (int n = 0; n < 8; n++) begin
      tb_dsc_top.next_frame();
      tb_dsc_top.random_reports(2 * entries, 600);
      burst_of_updates();
      repeated_outcome(tb_dsc_top.current_frame - 1, 3);
    end
    read_all_statistics();

    // USED of one entry and UNUSED of the next past 2**32, in a run of
    // outcomes at distances one and two with no strobe between them
    tb_dsc_top.quiet_inputs();
    for (int k = 0; k < CARRY_OUTCOMES; k++) begin
      outcome(first_entry, 65535, 65535);
      outcome(first_entry + 1, 65535, 0);
      if (k % 7 == 0) outcome(first_entry, 65535, 65535);
    end
    tb_dsc_top.quiet_inputs();
    read_all_statistics();
    for (int k = 1; k < 3; k++) begin
      bit [31:0] high;
      tb_dsc_top.read(TABLE_STATISTICS + 16'(32 * (first_entry + k - 1) + 8 * k + 4), high);
      if (high == 0)
        tb_dsc_top.tb_fail($sformatf("%s of entry %0d did not carry past 2**32",
                                     (k == 1) ? "USED" : "UNUSED", first_entry + k - 1));
    end

    // Updates on the high side of the carry
    for (int n = 0; n < 3; n++) begin
      tb_dsc_top.next_frame();
      tb_dsc_top.random_reports(2 * entries, 600);
      burst_of_updates();
    end
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 3, 0);
    read_all_statistics();
    tb_dsc_top.finish_test();
  end

endmodule
