module tb_timebase_convert;

  parameter int ONUS = 128;
  parameter int LOOKAHEAD = 8;

  `include "timebase_env.svh"

  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;

  // SCOREBOARD
  typedef struct {
    bit              check;
    logic [1:0]      klass;
    logic [31:0]     frame;
    logic [15:0]     word;
    logic [31:0]     meta;
    longint unsigned sent;
  } expect_t;

  expect_t expected[$];
  int errors = 0;
  int checked = 0;
  int class_count[3] = '{0, 0, 0};
  int latency = -1;
  int hold_min = 1 << 30;
  int hold_max = 0;
  int tod_checks = 0;
  int alarm_count = 0;
  logic [31:0] meta_counter = 0;

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  always @(posedge clk) begin
    if (rst_n && conv_out_valid) begin
      if (expected.size() == 0) begin
        fail("conversion result with nothing expected");
      end else begin
        automatic expect_t e = expected.pop_front();
        automatic int this_latency = int'(cycle - e.sent) - 1;
        if (latency < 0) latency = this_latency;
        if (this_latency != latency)
          fail($sformatf("latency %0d, earlier %0d", this_latency, latency));
        if (conv_out_meta !== e.meta)
          fail($sformatf("meta %h, expected %h", conv_out_meta, e.meta));
        if (e.check) begin
          checked++;
          class_count[e.klass]++;
          if (conv_out_class !== e.klass)
            fail($sformatf("meta %h class %0d, expected %0d", e.meta, conv_out_class, e.klass));
          else if (e.klass != REF_OUT_OF_WINDOW &&
                   (conv_out_frame !== e.frame || conv_out_word !== e.word))
            fail($sformatf(
                 "meta %h frame %h word %0d, expected frame %h word %0d",
                 e.meta,
                 conv_out_frame,
                 conv_out_word,
                 e.frame,
                 e.word
                 ));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && event_timebase[EVENT_TOD_ALARM]) alarm_count++;
    if (rst_n && event_timebase[EVENT_STROBE_EARLY]) fail("early strobe event");
  end

  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG_CYCLES);
  end

  // MODEL CONTEXT
  // Set when the advance hold ends: the latest strobe's frame with the
  // configuration in force after the switch.
  logic [31:0] model_frame;
  logic [63:0] model_rint;
  logic [23:0] model_rrem;
  config_t model_cfg;
  longint unsigned last_strobe = 0;
  bit strobed = 0;

  task automatic send(input logic [63:0] arrival, input logic [7:0] onu, input bit check);
    expect_t e;
    meta_counter++;
    e.check = check;
    e.meta  = meta_counter;
    e.sent  = cycle;
    ref_convert(arrival, model_rint, model_rrem, model_frame, model_cfg.fl, model_cfg.num,
                model_cfg.den, model_cfg.eqd[onu], LOOKAHEAD, e.klass, e.frame, e.word);
    expected.push_back(e);
    push_report(arrival, onu, meta_counter);
  endtask

  // Same as send, with the expected frame and word given by the caller
  task automatic send_known(input logic [63:0] arrival, input logic [7:0] onu,
                            input logic [1:0] klass, input logic [31:0] frame,
                            input logic [15:0] word);
    expect_t e;
    logic [1:0] model_class;
    logic [31:0] model_frame_out;
    logic [15:0] model_word;
    ref_convert(arrival, model_rint, model_rrem, model_frame, model_cfg.fl, model_cfg.num,
                model_cfg.den, model_cfg.eqd[onu], LOOKAHEAD, model_class, model_frame_out,
                model_word);
    if (model_class != klass || (klass == REF_IN_WINDOW &&
                                 (model_frame_out != frame || model_word != word)))
      fail($sformatf(
           "reference disagrees with the slot formula: %0d %h %0d vs %0d %h %0d",
           model_class,
           model_frame_out,
           model_word,
           klass,
           frame,
           word
           ));
    meta_counter++;
    e.check = 1;
    e.klass = klass;
    e.frame = frame;
    e.word  = word;
    e.meta  = meta_counter;
    e.sent  = cycle;
    expected.push_back(e);
    push_report(arrival, onu, meta_counter);
  endtask

  task automatic drain();
    int guard = 0;
    while (expected.size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 200) begin
        fail("conversions did not come out");
        expected.delete();
      end
    end
  endtask

  // One accepted strobe and the end of its advance hold
  task automatic start_frame(input logic [31:0] number, input logic [63:0] time_of_day,
                             input logic [31:0] threshold);
    longint unsigned strobe_cycle;
    logic [31:0] tod_expected;
    int alarms_before;
    int hold;
    while (strobed && cycle - last_strobe < SPACING + 2) @(posedge clk);
    cfg_tod_threshold <= threshold;
    strobe_cycle = cycle;
    pulse_strobe(number, 16'd100, time_of_day);
    last_strobe = strobe_cycle;
    strobed = 1;
    @(posedge clk);
    if (!strobe_event) fail("strobe not announced");
    if (current_frame !== number)
      fail($sformatf("current frame %h, expected %h", current_frame, number));
    if (!adv_hold || !sts_hold) fail("holds not raised after the strobe");
    while (adv_hold) begin
      @(posedge clk);
      if (cycle - strobe_cycle > 3000) begin
        fail($sformatf(
             "advance hold not released: await %0d fresh %0d time %0d build %0d busy %0d request %0d engine %0d",
             dut.u_sequencer.await_build_reg,
             dut.u_sequencer.run_fresh_reg,
             dut.u_sequencer.time_ok_reg,
             dut.u_sequencer.build_ok_reg,
             build_busy,
             switch_request,
             dut.u_frame.state_reg
             ));
        break;
      end
    end
    hold = int'(cycle - strobe_cycle) - 1;
    if (hold < hold_min) hold_min = hold;
    if (hold > hold_max) hold_max = hold;
    model_frame = number;
    model_cfg   = active_cfg;
    ref_frame_time(number, model_cfg.f0, model_cfg.fl, model_cfg.num, model_cfg.den, model_cfg.a0,
                   model_rint, model_rrem);
    tod_expected =
        ref_tod_offset(time_of_day, model_rint, model_rrem, model_cfg.num, model_cfg.den);
    alarms_before = alarm_count;
    fork
      begin
        int epoch = reset_epoch;
        wait_cycles(400);
        if (epoch == reset_epoch) begin
          tod_checks++;
          if (tod_offset !== tod_expected)
            fail($sformatf("TOD offset %h, expected %h", tod_offset, tod_expected));
          if ((alarm_count - alarms_before) != int'(ref_magnitude(tod_expected) > threshold))
            fail($sformatf(
                 "TOD alarms %0d for offset %h and threshold %h",
                 alarm_count - alarms_before,
                 tod_expected,
                 threshold
                 ));
        end
      end
    join_none
  endtask

  logic [63:0] model_rint_guess;

  // TOD near the frame start, far from it, or anywhere
  function automatic logic [63:0] pick_tod();
    case ($urandom_range(
        0, 4
    ))
      0: return model_rint_guess + 64'($signed($urandom_range(0, 2000)) - 1000);
      4: return model_rint_guess + 64'($signed($urandom_range(0, 2)) - 1);
      1: return model_rint_guess + {{32{1'b0}}, $urandom};
      2: return model_rint_guess - {{32{1'b0}}, $urandom};
      default: return {$urandom, $urandom};
    endcase
  endfunction

  function automatic logic [31:0] pick_threshold();
    case ($urandom_range(
        0, 2
    ))
      0: return $urandom_range(0, 5000);
      1: return 32'hFFFF_FFFF;
      default: return $urandom;
    endcase
  endfunction

  task automatic prepare_frame(input logic [31:0] number, input config_t c);
    logic [23:0] rrem;
    ref_frame_time(number, c.f0, c.fl, c.num, c.den, c.a0, model_rint_guess, rrem);
  endtask

  // REPORT PATTERNS
  function automatic logic [63:0] arrival_for_word(input wide_t v, input logic [7:0] onu,
                                                   input int jitter);
    wide_t w;
    logic [63:0] distance;
    w = v - ref_unsigned(model_cfg.eqd[onu]);
    distance = ref_distance_for_word(w, model_rrem, model_cfg.num, model_cfg.den);
    return model_rint + distance + 64'(jitter);
  endfunction

  task automatic send_window_edges();
    int edges[$];
    edges = {
      -LOOKAHEAD - 1,
      -LOOKAHEAD,
      -LOOKAHEAD + 1,
      0,
      1,
      2,
      3,
      LOOKAHEAD,
      LOOKAHEAD + 1,
      LOOKAHEAD + 2,
      LOOKAHEAD + 3
    };
    foreach (edges[e]) begin
      for (int place = 0; place < 4; place++) begin
        wide_t position;
        wide_t v;
        case (place)
          0: position = 0;
          1: position = 1;
          2: position = ref_unsigned(model_cfg.fl) - 1;
          default: position = ref_unsigned(model_cfg.fl) / 2;
        endcase
        v = wide_t'(edges[e]) * ref_unsigned(model_cfg.fl) + position;
        for (int onu = 0; onu < 3 && onu < ONUS; onu++) begin
          for (int jitter = -1; jitter <= 1; jitter++) begin
            send(arrival_for_word(v, 8'(onu), jitter), 8'(onu), 1);
          end
        end
      end
    end
  endtask

  task automatic send_distance_edges();
    logic [63:0] distances[$];
    distances = {
      -64'sd2147483649,
      -64'sd2147483648,
      -64'sd2147483647,
      -64'sd1,
      64'd0,
      64'd1,
      64'd2147483646,
      64'd2147483647,
      64'd2147483648,
      64'd4294967296,
      -64'sd4294967296,
      64'h7FFF_FFFF_FFFF_FFFF,
      64'h8000_0000_0000_0000,
      64'hFFFF_FFFF_8000_0000,
      64'h0000_0000_7FFF_FFFF
    };
    foreach (distances[i]) begin
      for (int onu = 0; onu < 3 && onu < ONUS; onu++) begin
        send(model_rint + distances[i], 8'(onu), 1);
      end
    end
  endtask

  task automatic send_random(input int count);
    for (int i = 0; i < count; i++) begin
      logic [ 7:0] onu = 8'($urandom_range(0, ONUS - 1));
      logic [63:0] arrival;
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2, 3, 4: begin
          wide_t span = ref_unsigned(model_cfg.fl) * (2 * LOOKAHEAD + 6);
          wide_t v = wide_t'($urandom_range(
              0, 32'(span[31:0])
          )) - ref_unsigned(
              model_cfg.fl
          ) * (LOOKAHEAD + 2);
          arrival = arrival_for_word(v, onu, $urandom_range(0, 6) - 3);
        end
        5, 6: arrival = model_rint + {{32{$urandom_range(0, 1) == 1}}, $urandom};
        7: arrival = model_rint + 64'($signed($urandom_range(0, 1 << 21)) - (1 << 20));
        8: arrival = {$urandom, $urandom};
        default:
        arrival = model_rint + ($urandom_range(0, 1) ? 64'h7FFF_FFF0 : 64'hFFFF_FFFF_8000_0000) +
            64'($urandom_range(0, 31));
      endcase
      // Mostly back to back, sometimes a gap
      if ($urandom_range(0, 15) == 0) @(posedge clk);
      send(arrival, onu, 1);
    end
  endtask

  // RADIO SLOT BOUNDARY AFTER ONE FULL PERIOD
  // With n = F0 + p - 3, slot FL (at A0 + FL * DEN) lands on word 0 of frame
  // F0 + p, which is n + 3, and its neighbours on the words around it.
  function automatic longint unsigned gcd(input longint unsigned a, input longint unsigned b);
    while (b != 0) begin
      longint unsigned t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  task automatic slot_boundary(input logic [15:0] fl, input logic [23:0] num,
                               input logic [23:0] den);
    config_t c;
    longint unsigned common;
    longint unsigned period;
    longint unsigned slot;
    logic [31:0] number;
    logic [63:0] period_rint;
    logic [23:0] period_rrem;
    c = random_config(0);
    c.fl = fl;
    c.num = num;
    c.den = den;
    fixed_delays(c);
    common = gcd(longint'(fl), longint'(num));
    period = longint'(num) / common;
    slot   = longint'(fl) / common;
    // Frames before the anchor start 2^32 frames later, so take a multiple
    // of short periods
    if (period < 3) begin
      period = period * 3;
      slot   = slot * 3;
    end
    number = c.f0 + 32'(period) - 32'd3;
    ref_frame_time(c.f0 + 32'(period), c.f0, fl, num, den, c.a0, period_rint, period_rrem);
    if (period_rrem != 0 || period_rint != c.a0 + 64'(slot) * 64'(den))
      fail("reference: frame start after one period is not on a radio slot");
    commit_config(c);
    prepare_frame(number, c);
    start_frame(number, pick_tod(), pick_threshold());
    for (longint k = longint'(slot) - 3; k <= longint'(slot) + 3; k++) begin
      wide_t total = wide_t'(k) * ref_unsigned(num);
      wide_t frame_offset = ref_floor_div(total, ref_unsigned(fl));
      wide_t word = total - frame_offset * ref_unsigned(fl);
      logic [31:0] target = c.f0 + frame_offset[31:0];
      logic [31:0] relative = target - number;
      logic [63:0] arrival = c.a0 + 64'(k) * 64'(den);
      if (relative >= 2 && relative <= LOOKAHEAD + 1)
        send_known(arrival, 8'd0, REF_IN_WINDOW, target, word[15:0]);
      else send(arrival, 8'd0, 1);
    end
    send_known(c.a0 + 64'(slot) * 64'(den), 8'd0, REF_IN_WINDOW, c.f0 + 32'(period), 16'd0);
    drain();
  endtask

  // TOD AT RINT
  // A sample taken at tick Rint lies Rrem / NUM ticks before the frame start,
  // so its offset must come out negative, or 0 when Rrem is below DEN.
  task automatic tod_before_start(input logic [15:0] fl, input logic [23:0] num,
                                  input logic [23:0] den, input logic [31:0] frames);
    config_t c;
    logic [31:0] number;
    logic [63:0] rint;
    logic [23:0] rrem;
    c = random_config(0);
    c.fl = fl;
    c.num = num;
    c.den = den;
    fixed_delays(c);
    number = c.f0 + frames;
    ref_frame_time(number, c.f0, fl, num, den, c.a0, rint, rrem);
    if (rrem == 0) fail("TOD case: Rrem is 0, the sample is not before the frame start");
    commit_config(c);
    prepare_frame(number, c);
    start_frame(number, rint, 32'hFFFF_FFFF);
    drain();
  endtask

  // SCENARIOS
  logic [31:0] frame_counter;

  initial begin
    config_t c;
    int reset_at;
    bit reset_done;

    // Strobe and report in the first cycle after reset
    reset_done = 0;
    init_done   <= 1'b1;
    ctrl_enable <= 1'b1;
    c = random_config(1);
    fixed_delays(c);
    set_config_now(c);
    apply_reset(5);
    frame_counter = $urandom;
    model_frame = 0;
    model_rint = 0;
    model_rrem = 0;
    model_cfg = c;
    last_strobe = cycle;
    fork
      pulse_strobe(frame_counter, 16'd10, 64'd0);
      send(64'd0, 8'd0, 0);
    join
    strobed = 1;
    @(posedge clk);
    if (!strobe_event || strobe_kind !== KIND_START)
      fail("start strobe in the first cycle after reset not accepted");
    drain();
    while (adv_hold) @(posedge clk);

    // Radio slot boundaries after one full period
    slot_boundary(16'd1000, 24'd7, 24'd11);
    slot_boundary(16'd38880, 24'd16777213, 24'd16777199);
    slot_boundary(16'd38880, 24'd81, 24'd128);
    slot_boundary(16'd65535, 24'd16777213, 24'd3);
    slot_boundary(16'd1, 24'd5, 24'd16777213);

    // TOD samples a fraction of a word and several words before the frame start
    tod_before_start(16'd1000, 24'd7, 24'd11, 32'd1);
    tod_before_start(16'd38880, 24'd16777213, 24'd3, 32'd1);
    tod_before_start(16'd2, 24'd16777213, 24'd81, 32'd70000);

    // Extreme ratios and frame lengths, with window and distance edges
    begin
      automatic
      logic [23:0]
      ratio_num[8] = '{24'd1, 24'hFFFFFF, 24'd1, 24'hFFFFFF, 24'hFFFFFF, 24'd1, 24'd3, 24'h800000};
      automatic
      logic [23:0]
      ratio_den[8] = '{
          24'd1,
          24'd1,
          24'hFFFFFF,
          24'hFFFFFF,
          24'hFFFFFE,
          24'd2,
          24'h800000,
          24'h7FFFFF
      };
      automatic logic [15:0] lengths[4] = '{16'd1, 16'd65535, 16'd38880, 16'd2};
      for (int r = 0; r < 8; r++) begin
        for (int l = 0; l < 4; l++) begin
          c = random_config(0);
          c.num = ratio_num[r];
          c.den = ratio_den[r];
          c.fl = lengths[l];
          for (int o = 0; o < ONUS; o++) c.eqd[o] = 16'($urandom_range(0, c.fl));
          fixed_delays(c);
          commit_config(c);
          frame_counter = frame_counter + 1;
          prepare_frame(frame_counter, c);
          start_frame(frame_counter, pick_tod(), pick_threshold());
          send_window_edges();
          send_distance_edges();
          drain();
        end
      end
    end

    // Random configurations and reports, a reset in the middle of one frame
    reset_at = $urandom_range(8, 16);
    for (int f = 0; f < 24; f++) begin
      if ($urandom_range(0, 1)) begin
        c = random_config($urandom);
        fixed_delays(c);
        commit_config(c);
      end else begin
        c = pending_valid ? pending_cfg : active_cfg;
      end
      case ($urandom_range(
          0, 5
      ))
        0: frame_counter = $urandom;
        1: frame_counter = frame_counter - 32'($urandom_range(0, 3));
        default: frame_counter = frame_counter + 1;
      endcase
      prepare_frame(frame_counter, c);
      // Half the frames have reports around the strobe, which still convert
      // with the frame before it
      if ($urandom_range(0, 1) && strobed) begin
        fork
          start_frame(frame_counter, pick_tod(), pick_threshold());
          begin
            while (cycle - last_strobe < SPACING) @(posedge clk);
            send_random(5);
          end
        join
      end else begin
        start_frame(frame_counter, pick_tod(), pick_threshold());
      end
      grant_delay_max = $urandom_range(1, 40);
      store_delay_max = $urandom_range(0, 30);
      drain_extra_max = $urandom_range(0, 20);
      if (f == reset_at) begin
        fork
          send_random(400);
          begin
            wait_cycles($urandom_range(50, 300));
            apply_reset($urandom_range(1, 4));
          end
        join_any
        disable fork;
        report_queue.delete();
        expected.delete();
        @(posedge clk);
        if (running || adv_hold || sts_hold || conv_out_valid) fail("state left over after reset");
        for (int i = 0; i < 40; i++) begin
          @(posedge clk);
          if (conv_out_valid) fail("conversion result after reset");
        end
        strobed = 0;
        c = random_config(2);
        fixed_delays(c);
        set_config_now(c);
        reset_done = 1;
      end else begin
        send_random($urandom_range(300, 1500));
      end
      drain();
    end

    wait_cycles(500);
    if (!reset_done) fail("reset scenario did not run");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("conversions checked: %0d (in window %0d, late %0d, out of window %0d)", checked,
             class_count[0], class_count[1], class_count[2]);
    $display("TOD checks: %0d, alarms: %0d", tod_checks, alarm_count);
    $display("conversion latency: %0d cycles", latency);
    $display("advance hold from the strobe: %0d to %0d cycles", hold_min, hold_max);
    $display("TEST PASSED");
    $finish;
  end

endmodule
