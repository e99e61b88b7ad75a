module test_tod_carry;

  import dsc_tb_pkg::*;

  localparam int BOUNDARY_REPORTS = 5;   // radio slot boundaries each side of the crossing
  localparam int THRESHOLD = 20000;      // TOD_THRESHOLD, words

  time_cfg_t timing;
  bit [63:0] crossing_tick;
  bit        boundary_sent[2*BOUNDARY_REPORTS+1][3];

  // TOD for the strobe of frame n. Most strobes put it a few ticks either
  // side of the multiple of 2**32 nearest the frame's start, so that its low
  // half and the start's low half lie on different sides of a carry. Others
  // keep it near the start itself, or far enough to saturate the offset.
  function automatic bit [63:0] tod_for(bit [31:0] frame, int choice);
    bit [63:0] rint, nearest;
    bit [23:0] rrem;
    frame_start_time(timing, frame, rint, rrem);
    nearest = (rint + 64'h8000_0000) & ~64'hFFFF_FFFF;
    if (choice % 7 == 6) return rint + ((choice % 2 == 0) ? 64'h4000_0000_0000_0000 :
                                                            -64'h4000_0000_0000_0000);
    if (choice % 3 == 2) return rint + 64'($urandom_range(8)) - 64'd4;
    return nearest + 64'($urandom_range(6)) - 64'd3;
  endfunction

  // TOD_OFFSET from the specification's arithmetic, saturated to 32 bits
  function automatic int expected_offset(bit [31:0] frame, bit [63:0] tod);
    bit [63:0] rint;
    bit [23:0] rrem;
    logic signed [127:0] x, words;
    frame_start_time(timing, frame, rint, rrem);
    x = 128'($signed(tod - rint)) * 128'(timing.num) - 128'(rrem);
    words = ceil_div_wide(x, 128'(timing.den));
    if (words > 128'sd2147483647) return 32'sh7FFF_FFFF;
    if (words < -128'sd2147483648) return 32'sh8000_0000;
    return int'(words);
  endfunction

  // Reports at the radio slot boundaries around the crossing tick, and one
  // tick either side of each, sent once their frame is in the window
  task automatic boundary_reports();
    bit [63:0] first_boundary;
    int eqd;
    eqd = int'(tb_dsc_top.cfg.onu_eqd[tb_dsc_top.cfg.fh_onu[0]]);
    first_boundary = (crossing_tick - timing.a0) / 64'(timing.den);
    for (int b = 0; b < 2 * BOUNDARY_REPORTS + 1; b++)
      for (int side = 0; side < 3; side++) begin
        bit [63:0] arrival;
        longint k;
        int word;
        if (boundary_sent[b][side]) continue;
        arrival = timing.a0 + (first_boundary + 64'(b) - 64'(BOUNDARY_REPORTS)) * 64'(timing.den)
            + 64'($signed(side - 1));
        if (!convert_arrival(timing, tb_dsc_top.current_frame, arrival, eqd, k, word)) continue;
        if (k < 2 || k > tb_dsc_top.LOOKAHEAD + 1) continue;
        tb_dsc_top.du.send_report(tb_dsc_top.cfg.fh_onu[0], tb_dsc_top.cfg.fh_alloc_id[0], arrival,
                                  16'(20 + 10 * side));
        tb_dsc_top.receiver.onus.add_chunk(0, tb_dsc_top.current_frame + 32'(k), word,
                                           20 + 10 * side, 0);
        boundary_sent[b][side] = 1;
      end
  endtask

  initial if (tb_dsc_top.selected("tod_carry")) begin
    bit [31:0] first, crossing_frame, value;
    bit [63:0] rint;
    bit [23:0] rrem;
    int frames, entries, alarms;
    entries = tb_dsc_top.FH_ALLOCS;
    frames = 2 * tb_dsc_top.LOOKAHEAD + 10;
    foreach (boundary_sent[b, side]) boundary_sent[b][side] = 0;
    tb_dsc_top.framer.ready_percent = 60;
    tb_dsc_top.du.stream.gap_percent = 10;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    first = $urandom();
    crossing_frame = first + 32'(tb_dsc_top.LOOKAHEAD + 5);
    tb_dsc_top.default_config(entries, tb_dsc_top.MAX_SPLITS, first);

    // Variant 0 crosses a multiple of 2**32 at 81 words per 320 ticks.
    // Variant 1 wraps the whole 64 bits at a ratio near the widest, with the
    // frame count since the anchor passing 2**16 at the same frame.
    if (tb_dsc_top.variant == 1) begin
      tb_dsc_top.cfg.timing.num = 24'($urandom_range(2000000, 1000000));
      tb_dsc_top.cfg.timing.den = 24'($urandom_range(16000000, 2 * int'(tb_dsc_top.cfg.timing.num)));
      tb_dsc_top.cfg.timing.f0 = crossing_frame - 32'd65536;
      crossing_tick = 64'd0;
    end else begin
      crossing_tick = {32'($urandom_range(32'h7FFF_FFFF, 1)), 32'h0};
    end

    // Anchor placed so that the crossing frame starts just before the tick
    tb_dsc_top.cfg.timing.a0 = 64'd0;
    frame_start_time(tb_dsc_top.cfg.timing, crossing_frame, rint, rrem);
    tb_dsc_top.cfg.timing.a0 = crossing_tick - rint - 64'($urandom_range(2000, 100));
    timing = tb_dsc_top.cfg.timing;
    tb_dsc_top.write_config(1);
    tb_dsc_top.write(REG_TOD_THRESHOLD, 32'(THRESHOLD));
    tb_dsc_top.commit(first);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = first - 1;
    tb_dsc_top.tod_manual = 1;

    // Every strobe's TOD_OFFSET and alarm against the testbench's own
    // arithmetic, through the crossing and for the window after it
    alarms = 0;
    for (int n = 0; n < frames + tb_dsc_top.LOOKAHEAD + 2; n++) begin
      bit [63:0] tod;
      int expected;
      tod = tod_for(tb_dsc_top.current_frame + 1, n);
      tb_dsc_top.tod_source.set(tod);
      tb_dsc_top.next_frame();
      if (n < frames) begin
        tb_dsc_top.random_reports(3 * entries, 800);
        boundary_reports();
      end
      expected = expected_offset(tb_dsc_top.current_frame, tod);
      if (expected > THRESHOLD || expected < -THRESHOLD) alarms++;
      tb_dsc_top.read(REG_TOD_OFFSET, value);
      if ($signed(value) != expected)
        tb_dsc_top.tb_fail($sformatf("frame %0d: TOD_OFFSET %0d for TOD 0x%016h, expected %0d",
                                     tb_dsc_top.current_frame, $signed(value), tod, expected));
      if (n % 4 == 0) tb_dsc_top.read(REG_IRQ_STATUS, value);
    end
    foreach (boundary_sent[b, side])
      if (!boundary_sent[b][side] && timing.den < 64'd100000)
        tb_dsc_top.tb_fail($sformatf("boundary report %0d, side %0d never fell in the window", b,
                                     side));
    tb_dsc_top.expect_counter(CNT_TOD_ALARM, 32'(alarms));
    tb_dsc_top.finish_test();
  end

endmodule
