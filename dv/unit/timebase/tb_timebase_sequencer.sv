module tb_timebase_sequencer;

  parameter int ONUS = 128;
  parameter int LOOKAHEAD = 8;

  `include "timebase_env.svh"

  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int SETTLE = 4;
  localparam int ENGINE_MIN = 60;  // exact time takes at least this long after a build start
  localparam int ENGINE_MAX = 400;  // and at most this long, TOD of the frame before included
  localparam int REQUEST_PATIENCE = 400;

  int errors = 0;

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG_CYCLES);
  end

  // SEQUENCING MODEL
  // Sampled at each edge, so every value below is that of the cycle just
  // ended. The model predicts the registered outputs of the next cycle.
  bit                     m_running = 0;
  bit                     m_disabling = 0;
  bit                     m_flush_sent = 0;
  bit                     m_prev_enable = 0;
  longint unsigned        m_last_accept = 0;
  longint unsigned        m_disable_cycle = 0;
  logic            [31:0] m_current = 0;
  bit                     m_await = 0;  // accepted strobe with no build requested since
  bit                     m_candidate = 0;  // request made after the latest strobe
  bit                     m_fresh = 0;  // the latest build started from such a request
  bit                     m_fresh_done = 0;
  longint unsigned        m_fresh_start = 0;
  longint unsigned        m_fresh_end = 0;
  longint unsigned        m_adv_release = 0;
  bit                     m_busy = 0;
  longint unsigned        m_build_start = 0;
  logic            [15:0] m_cycles_max = 0;
  int                     m_ready_cycles = 0;

  // Previous cycle's outputs
  bit                     p_adv_hold = 0;
  bit                     p_sts_hold = 0;
  bit                     p_request = 0;
  logic            [31:0] p_switch_frame = 0;
  bit                     p_grant = 0;
  bit                     p_disable_begin = 0;
  bit                     p_build_done = 0;
  bit                     p_inputs_quiet = 0;
  bit                     p_moves_applied = 0;

  // Expected in this cycle
  bit                     e_event = 0;
  logic            [ 1:0] e_kind = 0;
  logic            [31:0] e_frame = 0;
  logic            [15:0] e_deadline = 0;
  bit                     e_early = 0;
  bit                     e_resync = 0;

  // Counts
  int                     accepted = 0;
  int                     early = 0;
  int                     resyncs = 0;
  int                     builds = 0;
  int                     stale_builds = 0;
  int                     walks = 0;
  int                     stop_builds = 0;  // builds started after a stop in their switch
  int                     hold_max = 0;
  int                     moves_held = 0;  // cycles a build waited only for owed byte moves

  always @(posedge clk) begin
    if (!rst_n) begin
      m_running = 0;
      m_disabling = 0;
      m_flush_sent = 0;
      m_await = 0;
      m_candidate = 0;
      m_fresh = 0;
      m_fresh_done = 0;
      m_busy = 0;
      m_cycles_max = 0;
      m_ready_cycles = 0;
      m_last_accept = 0;
      p_adv_hold = 0;
      p_sts_hold = 0;
      p_request = 0;
      p_grant = 0;
      p_disable_begin = 0;
      p_build_done = 0;
      e_event = 0;
      e_early = 0;
      e_resync = 0;
    end else begin
      automatic bit accept = 0;
      automatic bit is_early = 0;
      automatic bit disable_begin = 0;
      automatic logic [1:0] kind = KIND_START;

      // Announcements expected for this cycle
      if (strobe_event !== e_event)
        fail($sformatf("strobe_event %b, expected %b", strobe_event, e_event));
      if (e_event && (strobe_kind !== e_kind || strobe_frame !== e_frame ||
                      current_frame !== e_frame || strobe_deadline !== e_deadline))
        fail($sformatf(
             "strobe kind %0d frame %h deadline %0d, expected %0d %h %0d",
             strobe_kind,
             strobe_frame,
             strobe_deadline,
             e_kind,
             e_frame,
             e_deadline
             ));
      if (event_timebase[EVENT_STROBE_EARLY] !== e_early) fail("STROBE_EARLY event mismatch");
      if (event_timebase[EVENT_RESYNC] !== e_resync) fail("RESYNC event mismatch");
      if ((event_timebase & ~((23'd1 << EVENT_STROBE_EARLY) | (23'd1 << EVENT_RESYNC) |
                              (23'd1 << EVENT_TOD_ALARM))) != 0)
        fail("event outside the time base's own");
      if (running !== m_running) fail($sformatf("running %b, expected %b", running, m_running));

      // Build end and cycle counts
      if (m_busy && !build_start && !build_busy && !p_build_done) fail("build_busy fell early");
      if (p_build_done && m_busy) begin
        automatic logic [15:0] length = 16'(cycle - 1 - m_build_start);
        if (build_busy) fail("build_busy high after build_done");
        if (build_cycles_last !== length)
          fail($sformatf("build cycles %0d, expected %0d", build_cycles_last, length));
        if (length > m_cycles_max) m_cycles_max = length;
        if (build_cycles_max !== m_cycles_max)
          fail($sformatf("most build cycles %0d, expected %0d", build_cycles_max, m_cycles_max));
        m_busy = 0;
        if (m_fresh) begin
          m_fresh_done = 1;
          m_fresh_end  = cycle;
        end
      end

      // Holds
      if (!m_running && (adv_hold || sts_hold)) fail("hold while not running");
      if (p_disable_begin && m_running && (!adv_hold || !sts_hold))
        fail("inputs not held during the disable walk");
      if (adv_hold && !sts_hold) fail("status released before advance");
      if (e_event && (!adv_hold || !sts_hold)) fail("holds not raised after the strobe");
      if (m_disabling && (!adv_hold || !sts_hold)) fail("holds not raised during the walk");
      if (m_running && !m_disabling && p_adv_hold && !adv_hold) begin
        if (!m_fresh) fail("advance hold released without a build started after the strobe");
        else if (cycle - m_fresh_start < ENGINE_MIN)
          fail($sformatf(
               "advance hold released %0d cycles after the build start", cycle - m_fresh_start));
        m_adv_release = cycle;
        if (int'(cycle - m_last_accept) > hold_max) hold_max = int'(cycle - m_last_accept);
      end
      if (m_running && !m_disabling && p_sts_hold && !sts_hold && !m_fresh_done)
        fail("status hold released before the build ended");
      if (m_running && !p_adv_hold && adv_hold && !e_event && !p_disable_begin && !m_disabling)
        fail("advance hold raised without a strobe");
      if (m_fresh && adv_hold && !m_disabling && cycle - m_fresh_start > ENGINE_MAX)
        fail("advance hold not released after the build started");
      if (m_fresh && m_fresh_done && !adv_hold && sts_hold && !m_disabling &&
          cycle - m_fresh_end > 3 && cycle - m_adv_release > 3)
        fail("status hold not released after the build ended");

      // Switch handshake and build start
      if (switch_request && !p_request) begin
        if (!m_await) fail("switch request without a strobe since the last one");
        if (m_disabling) fail("switch request during the disable walk");
        if (m_busy) fail("switch request while a build runs");
        if (switch_frame !== m_current + 1)
          fail($sformatf("switch frame %h, expected %h", switch_frame, m_current + 1));
        if (cycle - m_last_accept < SETTLE + 1) fail("switch request before the store settled");
        if (!p_inputs_quiet) fail("switch request without store_ready and ingest_drained");
        if (!p_moves_applied)
          fail("switch request while the emitter or the ledger still owed byte moves");
        m_await = 0;
        m_candidate = 1;
      end
      if (p_request && !p_grant && (!switch_request || switch_frame !== p_switch_frame))
        fail("switch request dropped or changed before the grant");
      if (build_start) begin
        builds++;
        if (!(p_request && p_grant)) fail("build start without a grant");
        if (build_frame !== p_switch_frame) fail("build frame is not the switch frame");
        if (!build_busy) fail("build_busy low at the build start");
        if (m_flush_sent) fail("build started after the flush request");
        if (m_disabling) stop_builds++;
        m_busy = 1;
        m_build_start = cycle;
        m_fresh = m_candidate;
        m_fresh_done = 0;
        m_fresh_start = cycle;
        if (!m_candidate && !m_disabling) stale_builds++;
      end else if (p_request && p_grant) begin
        fail("grant without a build start");
      end
      if (p_request && p_grant && switch_request) fail("switch request held after the grant");

      // Liveness of the build request
      if (m_await && !m_disabling && !m_busy && !switch_request && store_ready && ingest_drained &&
          ctrl_enable && cycle - m_last_accept > SETTLE + 1) begin
        if (ledger_settled && reports_idle) m_ready_cycles++;
        else moves_held++;
      end else begin
        m_ready_cycles = 0;
      end
      if (m_ready_cycles > REQUEST_PATIENCE) fail("no build requested while everything was ready");

      // Disable walk
      if (flush_request) begin
        if (!m_disabling) fail("flush request outside the disable walk");
        if (!p_inputs_quiet) fail("flush request without store_ready and ingest_drained");
        if (cycle - m_disable_cycle < SETTLE + 1) fail("flush request before the ingest settled");
        if (m_flush_sent) fail("second flush request");
        if (m_busy) fail("flush request while a build runs");
        if (p_request) fail("flush request while a switch was requested");
        m_flush_sent = 1;
      end

      // Inputs of the cycle that ended
      p_disable_begin = 0;
      if (m_running && !m_disabling && !ctrl_enable) begin
        disable_begin = 1;
      end
      if (frame_start && init_done && ctrl_enable) begin
        if (!m_running) begin
          accept = 1;
          kind   = KIND_START;
        end else if (!m_disabling) begin
          if (cycle - m_last_accept >= SPACING) begin
            accept = 1;
            kind   = (frame_number == m_current + 1) ? KIND_NORMAL : KIND_RESYNC;
          end else begin
            is_early = 1;
          end
        end
      end
      e_event  = accept;
      e_kind   = kind;
      e_early  = is_early;
      e_resync = accept && kind == KIND_RESYNC;
      if (accept) begin
        accepted++;
        if (kind == KIND_RESYNC) resyncs++;
        e_frame = frame_number;
        e_deadline = record_deadline;
        m_current = frame_number;
        m_last_accept = cycle;
        m_running = 1;
        m_await = 1;
        m_candidate = 0;
        m_fresh = 0;
        m_fresh_done = 0;
      end
      if (is_early) early++;
      if (disable_begin) begin
        m_disabling = 1;
        m_await = 0;
        m_candidate = 0;
        m_fresh = 0;
        m_fresh_done = 0;
        p_disable_begin = 1;
        m_disable_cycle = cycle;
      end
      if (m_disabling && m_flush_sent && flush_done) begin
        m_running = 0;
        m_disabling = 0;
        m_flush_sent = 0;
        walks++;
      end

      p_adv_hold = adv_hold;
      p_sts_hold = sts_hold;
      p_request = switch_request;
      p_switch_frame = switch_frame;
      p_grant = switch_grant;
      p_build_done = build_done;
      p_inputs_quiet = store_ready && ingest_drained;
      p_moves_applied = ledger_settled && reports_idle;
    end
  end

  // FRAMER
  logic [31:0] next_number = 0;
  longint unsigned last_pulse = 0;

  task automatic strobe_after(input int gap, input logic [31:0] number);
    while (cycle < last_pulse + longint'(gap)) @(posedge clk);
    last_pulse = cycle;
    pulse_strobe(number, 16'($urandom), {$urandom, $urandom});
    next_number = number + 1;
  endtask

  task automatic normal_strobes(input int count, input int gap_min, input int gap_max);
    for (int i = 0; i < count; i++) strobe_after($urandom_range(gap_min, gap_max), next_number);
  endtask

  // SCENARIOS
  initial begin
    config_t c;
    c = random_config(1);
    fixed_delays(c);
    set_config_now(c);
    cfg_tod_threshold <= 32'd1000;
    emitter_owed_max = 8;
    ledger_owed_max = 24;
    list_end_rate = 2;

    // A strobe in the first cycle after reset, before and after ENABLE, and
    // before the initialization walk ends
    init_done   <= 1'b1;
    ctrl_enable <= 1'b0;
    apply_reset(3);
    pulse_strobe(32'd10, 16'd5, 64'd0);
    wait_cycles(20);
    if (running) fail("strobe accepted without ENABLE");
    init_done   <= 1'b0;
    ctrl_enable <= 1'b1;
    wait_cycles(5);
    pulse_strobe(32'd11, 16'd5, 64'd0);
    wait_cycles(20);
    if (running) fail("strobe accepted before the initialization walk ended");
    init_done   <= 1'b1;
    ctrl_enable <= 1'b1;
    apply_reset(3);
    last_pulse = cycle;
    pulse_strobe(32'd20, 16'd5, 64'd0);
    next_number = 21;

    // Normal strobes
    normal_strobes(6, SPACING, SPACING + 300);

    // Early strobes
    strobe_after(1, next_number);
    strobe_after(100, next_number);
    strobe_after(SPACING - 102, next_number);
    strobe_after(1, next_number);
    strobe_after(SPACING - 1, next_number);
    normal_strobes(2, SPACING, SPACING + 10);

    // Resync: skip, repeat, backwards, far jump
    strobe_after(SPACING, next_number + 3);
    strobe_after(SPACING, next_number - 1);
    strobe_after(SPACING, next_number - 1);
    strobe_after(SPACING, next_number - 7);
    strobe_after(SPACING, $urandom);
    normal_strobes(2, SPACING, SPACING + 50);

    // A discard at a resync, and one at a build end, that the emitter holds
    // and the ledger applies long after the store and the ingest are ready:
    // the build waits for both
    begin
      automatic int held_before = moves_held;
      owed_chance = 8;
      emitter_owed_max = 150;
      ledger_owed_max = 200;
      strobe_after(SPACING, next_number + 10);
      normal_strobes(2, SPACING, SPACING + 50);
      if (moves_held - held_before < 100) fail("no build waited for owed byte moves");
      owed_chance = 4;
      emitter_owed_max = 8;
      ledger_owed_max = 24;
    end

    // Overrunning builds, with skipped builds and a resync among them
    build_length_min = 2500;
    build_length_max = 7000;
    normal_strobes(8, SPACING, SPACING + 200);
    strobe_after(SPACING, next_number + 5);
    normal_strobes(6, SPACING, SPACING + 200);
    build_length_min = 200;
    build_length_max = 600;
    normal_strobes(2, SPACING + 8000, SPACING + 8000);

    // Slow switch, store and ingest: strobes land during the switch request
    grant_delay_min = 300;
    grant_delay_max = 2000;
    store_delay_max = 500;
    drain_extra_max = 500;
    normal_strobes(10, SPACING, SPACING + 400);
    grant_delay_min = 1;
    grant_delay_max = 10;
    store_delay_max = 30;
    drain_extra_max = 30;
    normal_strobes(2, SPACING + 3000, SPACING + 3000);

    // Disable during a build, then strobes during the walk and while idle
    build_length_min = 1500;
    build_length_max = 1500;
    strobe_after(SPACING, next_number);
    wait_cycles(300);
    ctrl_enable <= 1'b0;
    strobe_after(50, next_number);
    strobe_after(SPACING, next_number);
    wait_cycles(2000);
    if (running || adv_hold || sts_hold) fail("still running after the disable walk");
    strobe_after(10, next_number);
    wait_cycles(20);
    if (running) fail("strobe accepted while disabled");

    // Enable again: the first strobe is a start strobe at once
    ctrl_enable <= 1'b1;
    build_length_min = 200;
    build_length_max = 600;
    strobe_after(5, next_number + 100);
    normal_strobes(2, SPACING, SPACING + 100);

    // Disable during a long switch request
    grant_delay_min = 600;
    grant_delay_max = 600;
    strobe_after(SPACING, next_number);
    wait_cycles(100);
    ctrl_enable <= 1'b0;
    wait_cycles(1500);

    // Disable in each cycle of a switch request, up to the build start. Every
    // build starts at its grant and ends, and the walk follows it.
    grant_delay_min  = 6;
    grant_delay_max  = 6;
    build_length_min = 300;
    build_length_max = 300;
    for (int offset = 0;; offset++) begin
      automatic bit in_switch;
      automatic int builds_before = builds;
      automatic int stops_before = stop_builds;
      automatic int walks_before = walks;
      automatic longint unsigned stop_cycle;

      @(negedge clk);
      while (running) @(negedge clk);
      ctrl_enable <= 1'b1;
      strobe_after(5, next_number + 50);
      @(negedge clk);
      while (!switch_request) @(negedge clk);
      repeat (offset) @(negedge clk);
      in_switch   = switch_request;
      ctrl_enable = 1'b0;
      stop_cycle  = cycle;

      while (running && cycle - stop_cycle < 2000) @(negedge clk);
      if (running)
        fail($sformatf("walk not ended after a stop %0d cycles into the switch", offset));
      if (builds != builds_before + 1)
        fail($sformatf(
             "%0d builds after a stop %0d cycles into the switch, expected 1",
             builds - builds_before,
             offset
             ));
      if (in_switch && stop_builds != stops_before + 1)
        fail($sformatf("stop %0d cycles into the switch left no build", offset));
      if (walks != walks_before + 1) fail("disable walk not counted");
      if (!in_switch) break;
    end
    grant_delay_min  = 1;
    grant_delay_max  = 10;
    build_length_min = 200;
    build_length_max = 600;

    // Disable after the hold ended, enable again during the walk
    ctrl_enable <= 1'b1;
    strobe_after(SPACING, next_number);
    normal_strobes(1, SPACING, SPACING);
    wait_cycles(1500);
    flush_delay_max = 200;
    ctrl_enable <= 1'b0;
    @(posedge clk);
    ctrl_enable <= 1'b1;
    strobe_after(20, next_number);
    wait_cycles(400);
    strobe_after(5, next_number);
    normal_strobes(2, SPACING, SPACING + 100);

    // Disable in the cycle of a strobe
    ctrl_enable <= 1'b0;
    strobe_after(SPACING, next_number);
    wait_cycles(500);
    ctrl_enable <= 1'b1;
    flush_delay_max = 20;

    // Reset in the middle of a build, a strobe in the first cycle after it
    strobe_after(10, next_number);
    strobe_after(SPACING, next_number);
    wait_cycles(150);
    apply_reset(2);
    last_pulse = cycle;
    pulse_strobe(next_number + 9, 16'd3, 64'd0);
    next_number = next_number + 10;

    // Random mix
    for (int i = 0; i < 40; i++) begin
      automatic int choice = $urandom_range(0, 19);
      build_length_min = $urandom_range(50, 1500);
      build_length_max = build_length_min + $urandom_range(0, 6000);
      grant_delay_max  = $urandom_range(1, 800);
      store_delay_max  = $urandom_range(0, 300);
      drain_extra_max  = $urandom_range(0, 300);
      emitter_owed_max = $urandom_range(0, 40);
      ledger_owed_max  = $urandom_range(1, 120);
      case (choice)
        0: strobe_after($urandom_range(1, SPACING - 1), next_number);
        1: strobe_after(SPACING, $urandom);
        2: strobe_after(SPACING, next_number - 1);
        3: begin
          ctrl_enable <= 1'b0;
          wait_cycles($urandom_range(1, 3000));
          ctrl_enable <= 1'b1;
          strobe_after($urandom_range(1, 100), next_number);
        end
        default: strobe_after($urandom_range(SPACING, SPACING + 3000), next_number);
      endcase
    end
    build_length_min = 200;
    build_length_max = 600;
    grant_delay_max  = 10;
    normal_strobes(2, SPACING + 8000, SPACING + 8000);
    wait_cycles(3000);
    if (adv_hold || sts_hold) fail("holds still up at the end");

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display(
        "strobes accepted %0d (resync %0d), early %0d, builds %0d (%0d started before a newer strobe), disable walks %0d",
        accepted, resyncs, early, builds, stale_builds, walks);
    $display("builds started after a stop in their switch: %0d", stop_builds);
    $display("longest advance hold: %0d cycles", hold_max);
    $display("cycles a build waited only for owed byte moves: %0d", moves_held);
    $display("TEST PASSED");
    $finish;
  end

endmodule
