module test_counter_reads_in_flight;

  import dsc_tb_pkg::*;

  localparam int BEST_EFFORT = 4;       // best-effort entries in use
  localparam int UNKNOWN_ENTRY = 100;   // a disabled Alloc-ID table entry

  int first_entry;
  bit [15:0] watched[$];
  bit [15:0] hot[$];          // read alone while a burst updates them
  bit stop_reading;
  bit reading;
  int unsigned reads;

  function automatic bit [15:0] tag_of(int index);
    return 16'(index << 7);
  endfunction

  function automatic void watch_counters();
    watched.delete();
    for (int k = 0; k < COUNTERS; k++) watched.push_back(REG_COUNTER_BASE + 16'(4 * k));
    for (int b = 0; b < 16; b++) watched.push_back(TABLE_HISTOGRAM + 16'(4 * b));
    for (int i = 0; i < tb_dsc_top.FH_ALLOCS; i++)
      for (int w = 0; w < 3; w++) watched.push_back(TABLE_LEDGER + 16'(16 * i + 4 * w));
    for (int a = 0; a < first_entry + BEST_EFFORT; a++)
      for (int k = 0; k < 3; k++) watched.push_back(TABLE_STATISTICS + 16'(32 * a + 8 * k));
  endfunction

  // Back-to-back reads of every watched word, each statistics low word
  // followed by its latched high word. The reads are started on a falling
  // edge past the testbench's APB hold, so that they also meet strobes,
  // build starts and the messages that follow them.
  task automatic read_word(bit [15:0] addr);
    bit [31:0] value;
    bit err;
    @(negedge tb_dsc_top.clk);
    tb_dsc_top.apb.access(0, addr, 32'h0, 4'h0, value, err, 1);
    reads++;
  endtask

  task automatic reader();
    bit [15:0] words[$];
    reading = 1;
    while (!stop_reading) begin
      words = (hot.size() != 0) ? hot : watched;
      foreach (words[k]) begin
        if (stop_reading) break;
        read_word(words[k]);
        if (words[k] >= TABLE_STATISTICS) read_word(words[k] + 16'd4);
      end
    end
    reading = 0;
  endtask

  // Back-to-back messages on both streams, queued at the strobe so that
  // they leave when the holds end: advance reports for an unknown Alloc-ID
  // and far out of the window, outcomes of one best-effort entry, and status
  // reports and outcomes for a disabled entry. The counters they update are
  // read alone until both streams are idle.
  task automatic burst(int messages);
    int entry;
    entry = first_entry + $urandom_range(BEST_EFFORT - 1);
    hot.delete();
    hot.push_back(REG_COUNTER_BASE + 16'(4 * CNT_ADV_UNKNOWN));
    hot.push_back(REG_COUNTER_BASE + 16'(4 * CNT_ADV_OUT_OF_WINDOW));
    hot.push_back(REG_COUNTER_BASE + 16'(4 * CNT_STS_UNKNOWN));
    hot.push_back(REG_COUNTER_BASE + 16'(4 * CNT_OUT_UNKNOWN));
    hot.push_back(TABLE_STATISTICS + 16'(32 * entry + 8));
    hot.push_back(TABLE_STATISTICS + 16'(32 * entry + 16));
    hot.push_back(TABLE_LEDGER);
    repeat (messages) begin
      int granted;
      if ($urandom_range(1))
        tb_dsc_top.du.send_report(tb_dsc_top.cfg.fh_onu[0], 14'd9999, tb_dsc_top.cfg.timing.a0,
                                  16'd8);
      else
        tb_dsc_top.du.send_report(tb_dsc_top.cfg.fh_onu[0], tb_dsc_top.cfg.fh_alloc_id[0],
                                  tb_dsc_top.cfg.timing.a0 + 64'h4000_0000_0000_0000, 16'd64);
      granted = $urandom_range(2000, 1);
      case ($urandom_range(3))
        0: tb_dsc_top.receiver.send_status_report(tag_of(UNKNOWN_ENTRY), tb_dsc_top.current_frame,
                                                  24'd100);
        1: tb_dsc_top.receiver.send_outcome(tag_of(UNKNOWN_ENTRY), tb_dsc_top.current_frame, 1,
                                            16'd10, 16'd5);
        default: tb_dsc_top.receiver.send_outcome(tag_of(entry), tb_dsc_top.current_frame, 1,
                                                  16'(granted), 16'($urandom_range(granted)));
      endcase
    end
    tb_dsc_top.random_reports(8, 600);
    while (!tb_dsc_top.du.idle() || !tb_dsc_top.receiver.stream.idle()) @(posedge tb_dsc_top.clk);
    hot.delete();
  endtask

  initial if (tb_dsc_top.selected("counter_reads_in_flight")) begin
    int frames;
    bit [31:0] value;
    frames = tb_dsc_top.frame_count(12);
    first_entry = tb_dsc_top.FH_ALLOCS;
    tb_dsc_top.ledger_checks = 1;
    tb_dsc_top.framer.ready_percent = 60;
    tb_dsc_top.receiver.status_percent = 100;
    tb_dsc_top.strobe_beside_access = 1;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(tb_dsc_top.FH_ALLOCS, 1, $urandom());
    tb_dsc_top.write_config(1);
    for (int e = 0; e < BEST_EFFORT; e++) begin
      tb_dsc_top.write_alloc(first_entry + e, 14'(3000 + e), 8'(e % tb_dsc_top.ONUS), 2'(e % 4),
                             2'd1, 1, 16'd20, 16'd400, 8'(e + 1));
      tb_dsc_top.receiver.onus.arrive_best_effort(first_entry + e, 100000);
    end
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    tb_dsc_top.run_frames(2, 4, 600);

    // Reads under traffic, checked against bounds
    watch_counters();
    tb_dsc_top.scoreboard.loose_addresses = watched;
    tb_dsc_top.scoreboard.loose_counter_reads = 1;
    stop_reading = 0;
    reads = 0;
    fork
      reader();
    join_none
    repeat (frames) begin
      tb_dsc_top.next_frame();
      for (int e = 0; e < BEST_EFFORT; e++)
        if ($urandom_range(1))
          tb_dsc_top.receiver.send_status_report(tag_of(first_entry + e), tb_dsc_top.current_frame,
                                                 24'($urandom_range(4000)));
      burst(64);
    end
    stop_reading = 1;
    while (reading || tb_dsc_top.apb.busy) @(posedge tb_dsc_top.clk);
    $display("counter reads under traffic: %0d, %0d checked against bounds, %0d met an update of their counter, %0d below the model's count at their end",
             reads, tb_dsc_top.scoreboard.loose_reads, tb_dsc_top.scoreboard.loose_reads_moving,
             tb_dsc_top.scoreboard.loose_reads_below);
    if (tb_dsc_top.scoreboard.loose_reads_moving < 32)
      tb_dsc_top.tb_fail($sformatf("only %0d counter reads met an update of their counter",
                                   tb_dsc_top.scoreboard.loose_reads_moving));

    // Exact values once quiet
    tb_dsc_top.settle();
    tb_dsc_top.scoreboard.loose_counter_reads = 0;
    foreach (watched[k]) begin
      tb_dsc_top.read(watched[k], value);
      if (watched[k] >= TABLE_STATISTICS) tb_dsc_top.read(watched[k] + 16'd4, value);
    end
    tb_dsc_top.finish_test();
  end

endmodule
