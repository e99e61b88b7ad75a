module test_protect_wait_load;

  import dsc_tb_pkg::*;

  localparam int HOLD_OFF = 2;
  localparam int BURSTS = 3;          // reports per entry and frame
  localparam int TAIL_WORDS = 2000;   // data arrives in the last words of its frame
  localparam int EQD0_MAX = 999;
  localparam int EQD1_MAX = 5000;     // default build
  localparam int RISE_MIN = 2000;     // small builds, EQD1 - EQD0
  localparam int RISE_MAX = 3000;
  localparam int PHASE_SLACK = 20;    // small builds, PHASE above OH

  int entries;
  int bytes_low;
  int bytes_high;
  bit [31:0] switch_frame;
  bit [31:0] measure_from;   // first frame whose data is measured
  bit [31:0] measure_until;  // and the first one after
  string test_name;

  // TRAFFIC
  // After strobe n every entry announces its bursts for frame n + LOOKAHEAD.
  // The reports are out before the next strobe, so none of them is late.
  task automatic traffic_frame();
    bit [31:0] target;
    bit timely;
    int fl;
    tb_dsc_top.next_frame();
    fl = int'(tb_dsc_top.cfg.timing.fl);
    target = tb_dsc_top.current_frame + tb_dsc_top.LOOKAHEAD;
    timely = frame_diff(target, measure_from) >= 0 && frame_diff(target, measure_until) < 0;
    for (int i = 0; i < entries; i++)
      repeat (BURSTS)
        tb_dsc_top.report_at(i, target, fl - 1 - $urandom_range(TAIL_WORDS - 1),
                             $urandom_range(bytes_high, bytes_low), timely);
    tb_dsc_top.wait_reports_sent();
  endtask

  // BRING-UP
  // Small builds: one slot just past the overhead, every delay rising by 2,000
  // to 3,000 words at the switch. Default build: eight slots per entry and
  // EQD1 drawn up to 5,000 words, so some delays fall. Variant 2 keeps every
  // EQD1 at EQD0.
  task automatic bring_up();
    int splits, overhead;
    splits = (tb_dsc_top.MAX_SPLITS < 8) ? tb_dsc_top.MAX_SPLITS : 8;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, splits, $urandom());
    tb_dsc_top.cfg.timing.num = 24'd81;
    tb_dsc_top.cfg.timing.den = 24'd32;
    for (int o = 0; o < tb_dsc_top.ONUS; o++) begin
      int eqd0;
      eqd0 = $urandom_range(EQD0_MAX);
      tb_dsc_top.set_onu_ports(o, 1, 1, eqd0,
                               (tb_dsc_top.variant == 2) ? eqd0 :
                               (splits == 1) ? eqd0 + $urandom_range(RISE_MAX, RISE_MIN) :
                                               $urandom_range(EQD1_MAX));
    end
    for (int i = 0; i < entries; i++) begin
      overhead = profile_overhead(tb_dsc_top.cfg, tb_dsc_top.cfg.fh_profile[i]);
      if (splits == 1) tb_dsc_top.cfg.fh_phase[i] = 16'(overhead + $urandom_range(PHASE_SLACK));
      tb_dsc_top.cfg.fh_regrant[i] = 24'hFFFFFF;
      tb_dsc_top.receiver.onus.wait_limit[i] = int'(tb_dsc_top.cfg.fh_spacing[i]) + overhead;
    end
    tb_dsc_top.receiver.onus.wait_frame_length = int'(tb_dsc_top.cfg.timing.fl);
    tb_dsc_top.receiver.onus.measure_wait = 1;
    tb_dsc_top.write_config(1);
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
  endtask

  // SWITCHES
  // Every predicted frame holds reports when the switch is set up.
  task automatic forced_switch();
    repeat (tb_dsc_top.LOOKAHEAD + 2) traffic_frame();
    switch_frame = tb_dsc_top.current_frame + 2;
    set_window();
    tb_dsc_top.force_switch(1, switch_frame);
    while (frame_diff(tb_dsc_top.current_frame, switch_frame) < 0) traffic_frame();
    tb_dsc_top.check_protect(1, CAUSE_FORCED, switch_frame);
  endtask

  // A cut in frame c is sampled at strobes c + 1 to c + 1 + HOLD_OFF, so
  // the block switches at S = c + HOLD_OFF + 2.
  task automatic automatic_switch();
    tb_dsc_top.set_auto_switch(1, HOLD_OFF);
    repeat (tb_dsc_top.LOOKAHEAD + 2) traffic_frame();
    switch_frame = tb_dsc_top.current_frame + HOLD_OFF + 2;
    set_window();
    tb_dsc_top.cut_fiber(0);
    while (frame_diff(tb_dsc_top.current_frame, switch_frame) < 0) traffic_frame();
    tb_dsc_top.check_protect(1, CAUSE_AUTOMATIC, switch_frame);
    repeat (2) traffic_frame();
    tb_dsc_top.restore_fiber(0);
  endtask

  function automatic void set_window();
    int frames;
    frames = tb_dsc_top.frame_count((tb_dsc_top.MAX_SPLITS == 1) ? 31 : 10);
    measure_from = switch_frame + tb_dsc_top.LOOKAHEAD;
    measure_until = measure_from + frames;
  endfunction

  // DRAIN AND CHECKS
  // Regrants catch up with the displaced bytes after the last reports, so
  // frames run until every queue is empty and the last outcomes are in.
  task automatic drain();
    int extra;
    bit [31:0] late_reports;
    repeat (tb_dsc_top.LOOKAHEAD + 2) tb_dsc_top.next_frame();
    extra = 0;
    while (queued_bytes() != 0 && extra < 20) begin
      tb_dsc_top.next_frame();
      extra++;
    end
    repeat (3) tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    tb_dsc_top.expect_queues_empty(entries);
    tb_dsc_top.check_ledger();
    tb_dsc_top.read_counter(CNT_ADV_LATE, late_reports);
    if (late_reports != 0)
      tb_dsc_top.tb_fail($sformatf("%0d advance reports counted late, the test sends none",
                                   late_reports));
    for (bit [31:0] f = switch_frame; frame_diff(tb_dsc_top.current_frame, f) >= 0; f++) begin
      bit port;
      if (!tb_dsc_top.sent_port(f, port))
        tb_dsc_top.tb_fail($sformatf("no list seen for frame %0d", f));
      else if (!port)
        tb_dsc_top.tb_fail($sformatf("list of frame %0d sent to port 0 after the switch", f));
    end
  endtask

  function automatic longint queued_bytes();
    longint total;
    total = 0;
    for (int i = 0; i < entries; i++) total += tb_dsc_top.receiver.onus.queued(i);
    return total;
  endfunction

  function automatic void wait_result(string what);
    real share;
    longint bytes, late;
    share = tb_dsc_top.wait_share(bytes, late);
    $display("fronthaul wait from S + %0d after the %s (make %s): %0d of %0d bytes (%0.3f%%) of frames %0d to %0d granted within one spacing plus one burst overhead of their arrival, %0d bytes late; S = %0d; target 99.9%%",
             tb_dsc_top.LOOKAHEAD, what, tb_dsc_top.make_target(test_name), bytes - late, bytes,
             share, measure_from, measure_until - 1, late, switch_frame);
    tb_dsc_top.print_frame_misses(measure_from, measure_until, switch_frame);
    if (bytes == 0 || share < 99.9)
      tb_dsc_top.tb_fail("fronthaul wait target missed after the switch");
  endfunction

  initial if (tb_dsc_top.selected("protect_wait_load")) begin
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.du.stream.gap_percent = 10;
    tb_dsc_top.receiver.stream.gap_percent = 10;
    // Outcomes one or two strobes after their list, as the real receivers
    // report a frame's bursts after it ends
    tb_dsc_top.receiver.outcome_delay_max = 2;
    tb_dsc_top.deadline_mode = 1;
    tb_dsc_top.fixed_deadline = 16'd12000;
    measure_from = '1;
    measure_until = '1;
    entries = tb_dsc_top.FH_ALLOCS;
    // Three bursts of an entry of the default build fit its 151-word stretch
    // of the spacing with the largest overhead, so that no pinned grant
    // collides unless a switch displaces data.
    if (tb_dsc_top.MAX_SPLITS == 1) begin
      bytes_low = 4000;
      bytes_high = 20000;
    end else begin
      bytes_low = 40;
      bytes_high = 160;
    end
    bring_up();
    case (tb_dsc_top.variant)
      1: begin
        test_name = "protect_wait_load_automatic";
        automatic_switch();
      end
      2: begin
        test_name = "protect_wait_load_no_rise";
        forced_switch();
      end
      default: begin
        test_name = "protect_wait_load";
        forced_switch();
      end
    endcase
    while (frame_diff(tb_dsc_top.current_frame + tb_dsc_top.LOOKAHEAD, measure_until) < 0)
      traffic_frame();
    drain();
    wait_result((tb_dsc_top.variant == 1) ? "automatic switch to larger delays" :
                (tb_dsc_top.variant == 2) ? "forced switch with no delay rising" :
                                            "forced switch to larger delays");
    tb_dsc_top.finish_test();
  end

endmodule
