// Directed and random test of dsc_regs_protect against a model of the switch rules.
module tb_dsc_regs_protect;

  // 0: apply_switch only at a build that switches, 1: at every build's switch edge
  parameter int APPLY_ALWAYS = 0;
  parameter int RANDOM_STEPS = 6000;

  localparam int CYCLE_LIMIT = 2_000_000;
  localparam int COUNT_FULL = 511;

  // Strobe n samples the input of SYNC_DEPTH (3) cycles before its
  // frame_start. The time base raises strobe_event one cycle after
  // frame_start and the synchronizer delays the input by two, so the sample
  // is the fault_sync level two cycles before strobe_event.
  localparam int SAMPLE_AGE = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT PORTS
  logic        running = 1'b0;
  logic        strobe_event = 1'b0;
  logic [ 1:0] fault_sync = 2'b00;
  logic        auto_enable = 1'b0;
  logic [ 7:0] hold_off = 8'd0;
  logic        force_write = 1'b0;
  logic        force_port = 1'b0;
  logic [31:0] force_frame = '0;
  logic        build_seen = 1'b0;
  logic [31:0] latest_build_frame = '0;
  logic        build_request = 1'b0;
  logic [31:0] current_frame = '0;
  logic        decide = 1'b0;
  logic [31:0] decide_frame = '0;
  logic        switch_port;
  logic        apply_switch = 1'b0;
  logic        active_port;
  logic        build_port;
  logic        force_refused;
  logic        switch_event;
  logic        force_pending;
  logic        force_pending_port;
  logic        force_refused_status;
  logic [ 1:0] last_cause;
  logic [31:0] switch_frame;
  logic [ 1:0] fault_level;

  dsc_regs_protect dut (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .strobe_event(strobe_event),
      .fault_sync(fault_sync),
      .auto_enable(auto_enable),
      .hold_off(hold_off),
      .force_write(force_write),
      .force_port(force_port),
      .force_frame(force_frame),
      .build_seen(build_seen),
      .latest_build_frame(latest_build_frame),
      .build_request(build_request),
      .current_frame(current_frame),
      .decide(decide),
      .decide_frame(decide_frame),
      .switch_port(switch_port),
      .apply_switch(apply_switch),
      .active_port(active_port),
      .build_port(build_port),
      .force_refused(force_refused),
      .switch_event(switch_event),
      .force_pending(force_pending),
      .force_pending_port(force_pending_port),
      .force_refused_status(force_refused_status),
      .last_cause(last_cause),
      .switch_frame(switch_frame),
      .fault_level(fault_level)
  );

  // REFERENCE MODEL
  // Written from the rules of protection switching: per-port counts of
  // consecutive faulted strobes, one automatic request per strobe that the
  // next build takes, forced commands with the late check of a commit, and
  // one switch per build to the port that is not active. A build of the
  // current frame, whose strobe came while it was requested, takes neither
  // request. The active port is the port of the latest build started
  // (started_port), which the configuration follows at the build's switch
  // edge (active).
  int unsigned        count                                                            [2];
  bit                 auto_request;
  bit                 pending;
  bit                 pending_port;
  logic        [31:0] pending_frame;
  bit                 refused_status;
  bit                 active;
  bit                 started_port;
  bit          [ 1:0] cause;
  logic        [31:0] last_switch_frame;
  bit                 decided;  // the latest build asked for a switch, not yet applied
  bit          [ 1:0] decided_cause;
  logic        [31:0] decided_frame;
  bit                 refused_pulse;
  bit                 switch_pulse;
  bit                 check_switch_port;
  logic        [31:0] model_current_frame;
  bit                 model_strobe_seen;
  logic        [ 1:0] fault_history                                                    [$];

  int                 errors = 0;
  int                 switches = 0;
  int                 refusals = 0;
  int                 accepted = 0;
  int                 strobes = 0;
  int                 strobes_with_decide = 0;
  int                 strobes_in_switch = 0;
  int                 late_decides = 0;
  int                 stops_in_switch = 0;
  int                 causes                                                           [4];

  task automatic fail(string text);
    errors++;
    $error("%0t: %s", $time, text);
  endtask

  // a >= b and a > b on wrapping frame numbers
  function automatic bit frame_at_or_after(logic [31:0] a, logic [31:0] b);
    logic [31:0] difference = a - b;
    return difference < 32'h8000_0000;
  endfunction

  function automatic bit frame_after(logic [31:0] a, logic [31:0] b);
    return frame_at_or_after(a, b) && a != b;
  endfunction

  task automatic model_reset();
    count = '{0, 0};
    auto_request = 1'b0;
    pending = 1'b0;
    pending_port = 1'b0;
    pending_frame = '0;
    refused_status = 1'b0;
    active = 1'b0;
    started_port = 1'b0;
    cause = 2'd0;
    last_switch_frame = '0;
    decided = 1'b0;
    decided_cause = 2'd0;
    decided_frame = '0;
    refused_pulse = 1'b0;
    switch_pulse = 1'b0;
    check_switch_port = 1'b0;
    model_current_frame = '0;
    model_strobe_seen = 1'b0;
  endtask

  // One clock edge with the inputs the DUT samples at it
  task automatic model_edge();
    logic [1:0] sample;
    bit due;
    bit forced;
    bit late;
    bit own_strobe;
    bit auto_taken;

    refused_pulse = 1'b0;
    switch_pulse = 1'b0;
    check_switch_port = 1'b0;

    // Build start: the port decision
    if (decide) begin
      own_strobe = model_strobe_seen && decide_frame == model_current_frame;
      if (own_strobe) late_decides++;
      due = !own_strobe && pending && frame_at_or_after(decide_frame, pending_frame);
      forced = due && pending_port != started_port;
      auto_taken = !own_strobe && auto_request;
      decided = forced || auto_taken;
      if (decided) started_port = !started_port;
      decided_cause = {forced, auto_taken};
      decided_frame = decide_frame;
      if (due) pending = 1'b0;
      if (auto_taken) auto_request = 1'b0;
      check_switch_port = 1'b1;
    end else if (apply_switch) begin
      if (decided) begin
        active = !active;
        cause = decided_cause;
        last_switch_frame = decided_frame;
        switch_pulse = 1'b1;
        switches++;
        causes[decided_cause]++;
      end
      decided = 1'b0;
    end

    // Strobe: counts and the automatic request
    sample = (fault_history.size() >= SAMPLE_AGE) ?
        fault_history[fault_history.size()-SAMPLE_AGE] : 2'b00;
    if (strobe_event) begin
      strobes++;
      if (decide) strobes_with_decide++;
      else if (decided) strobes_in_switch++;
      for (int p = 0; p < 2; p++) begin
        if (!sample[p]) count[p] = 0;
        else if (count[p] < COUNT_FULL) count[p]++;
      end
      auto_request = auto_enable && count[started_port] >= hold_off + 1 && !sample[!started_port];
      model_current_frame = current_frame;
      model_strobe_seen = 1'b1;
    end else if (!running) begin
      count = '{0, 0};
      auto_request = 1'b0;
    end

    // FORCE write
    if (force_write) begin
      late = running && build_seen && !frame_after(force_frame, latest_build_frame);
      if (late) begin
        refused_status = 1'b1;
        refused_pulse  = 1'b1;
        refusals++;
      end else begin
        pending = 1'b1;
        pending_port = force_port;
        pending_frame = force_frame;
        refused_status = 1'b0;
        accepted++;
      end
    end

    fault_history.push_back(fault_sync);
    if (fault_history.size() > 8) void'(fault_history.pop_front());
  endtask

  // CHECKER
  // Outputs are compared before each edge with the model's state after the
  // edge before, then the model takes the edge.
  bit model_live = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      fault_history.delete();
      model_live <= 1'b1;
    end else if (model_live) begin
      if (active_port !== active)
        fail($sformatf("active_port %b, expected %b", active_port, active));
      if (build_port !== started_port)
        fail($sformatf("build_port %b, expected %b", build_port, started_port));
      if (force_pending !== pending)
        fail($sformatf("force_pending %b, expected %b", force_pending, pending));
      if (pending && force_pending_port !== pending_port)
        fail($sformatf("force_pending_port %b, expected %b", force_pending_port, pending_port));
      if (force_refused_status !== refused_status)
        fail($sformatf("force_refused_status %b, expected %b", force_refused_status, refused_status
             ));
      if (last_cause !== cause) fail($sformatf("last_cause %0d, expected %0d", last_cause, cause));
      if (switch_frame !== last_switch_frame)
        fail($sformatf("switch_frame %0d, expected %0d", switch_frame, last_switch_frame));
      if (force_refused !== refused_pulse)
        fail($sformatf("force_refused %b, expected %b", force_refused, refused_pulse));
      if (switch_event !== switch_pulse)
        fail($sformatf("switch_event %b, expected %b", switch_event, switch_pulse));
      if (check_switch_port && switch_port !== decided)
        fail($sformatf("switch_port %b after decide, expected %b", switch_port, decided));
      if (fault_level !== fault_sync) fail("fault_level differs from fault_sync");

      // The counts are not visible at the ports, so they are read inside.
      if (dut.fault_count_reg[8:0] !== count[0] || dut.fault_count_reg[17:9] !== count[1])
        fail($sformatf(
             "fault counts %0d %0d, expected %0d %0d",
             dut.fault_count_reg[8:0],
             dut.fault_count_reg[17:9],
             count[0],
             count[1]
             ));

      model_edge();
    end
  end

  // DRIVERS
  // Inputs change at the falling edge. A build is the register unit's
  // sequence: decide with the build's frame, then apply_switch some cycles
  // later at the switch edge, after which the build counts for the late check.
  // As from the time base, the current frame moves with strobe_event, and a
  // request holds its frame from its first cycle, in which that frame is
  // never current, and falls before the next request.
  logic [31:0] next_frame = 32'd100;

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // A strobe of the frame before the next build by default
  task automatic strobe(int gap = 4, logic [31:0] frame = next_frame - 1);
    strobe_event  = 1'b1;
    current_frame = frame;
    @(negedge clk);
    strobe_event = 1'b0;
    idle(gap);
  endtask

  task automatic build(logic [31:0] frame, int apply_delay = 2);
    build_request = 1'b1;
    decide = 1'b1;
    decide_frame = frame;
    @(negedge clk);
    build_request = 1'b0;
    decide = 1'b0;
    decide_frame = {$urandom};
    idle(apply_delay - 1);
    apply_switch = APPLY_ALWAYS ? 1'b1 : switch_port;
    @(negedge clk);
    apply_switch = 1'b0;
    build_seen = 1'b1;
    latest_build_frame = frame;
    next_frame = frame + 1;
    idle(1);
  endtask

  // A strobe of frame n and the build of n + 1 that follows it
  task automatic frame_step();
    strobe($urandom_range(2, 6));
    build(next_frame, $urandom_range(1, 6));
  endtask

  task automatic command(bit port, logic [31:0] frame);
    force_write = 1'b1;
    force_port  = port;
    force_frame = frame;
    @(negedge clk);
    force_write = 1'b0;
    force_port  = 1'($urandom);
    idle(1);
  endtask

  task automatic stop_block(int cycles);
    running = 1'b0;
    build_seen = 1'b0;
    idle(cycles);
    running = 1'b1;
  endtask

  // Fault levels settle well before the next strobe samples them
  task automatic set_faults(logic [1:0] levels);
    fault_sync = levels;
    idle(SAMPLE_AGE + 1);
  endtask

  task automatic restart();
    @(negedge clk);
    rst_n = 1'b0;
    running = 1'b0;
    strobe_event = 1'b0;
    fault_sync = 2'b00;
    auto_enable = 1'b0;
    hold_off = 8'd0;
    force_write = 1'b0;
    build_seen = 1'b0;
    latest_build_frame = '0;
    build_request = 1'b0;
    current_frame = '0;
    decide = 1'b0;
    apply_switch = 1'b0;
    idle(2);
    rst_n = 1'b1;
    running = 1'b1;
    next_frame = 32'd100;
    idle(2);
  endtask

  task automatic expect_port(bit port, string where);
    if (active_port !== port)
      fail($sformatf("%s: active port %b, expected %b", where, active_port, port));
  endtask

  // DIRECTED CASES
  // Each states its expected outcome by hand as well as through the model.
  task automatic hold_off_case(int hold);
    restart();
    auto_enable = 1'b1;
    hold_off = 8'(hold);
    set_faults(2'b01);
    for (int k = 1; k <= hold + 1; k++) begin
      frame_step();
      expect_port(k == hold + 1, $sformatf("hold-off %0d after %0d faulted strobes", hold, k));
    end
    if (last_cause !== 2'd1) fail("automatic switch without cause 1");
    if (switch_frame !== next_frame - 1) fail("switch frame is not the switching build's");
  endtask

  task automatic short_fault_case();
    restart();
    auto_enable = 1'b1;
    hold_off = 8'd3;
    set_faults(2'b01);
    repeat (3) frame_step();
    set_faults(2'b00);
    repeat (3) frame_step();
    expect_port(0, "fault shorter than the hold-off");
    set_faults(2'b01);
    repeat (3) frame_step();
    expect_port(0, "count restarted after the fault cleared");
    frame_step();
    expect_port(1, "fourth consecutive faulted strobe");
  endtask

  task automatic both_faulted_case();
    restart();
    auto_enable = 1'b1;
    set_faults(2'b11);
    repeat (5) frame_step();
    expect_port(0, "both ports faulted");
    set_faults(2'b01);
    frame_step();
    expect_port(1, "standby fault cleared");
    set_faults(2'b11);
    repeat (5) frame_step();
    expect_port(1, "both faulted again");
  endtask

  task automatic disabled_case();
    restart();
    hold_off = 8'd2;
    set_faults(2'b01);
    repeat (6) frame_step();
    expect_port(0, "automatic switching disabled");
    if (dut.fault_count_reg[8:0] !== 9'd6) fail("counts not kept while disabled");
    auto_enable = 1'b1;
    expect_port(0, "enable takes effect at the next strobe");
    frame_step();
    expect_port(1, "enabled with the count already past the hold-off");
  endtask

  task automatic recovery_case();
    restart();
    auto_enable = 1'b1;
    hold_off = 8'd1;
    set_faults(2'b01);
    repeat (2) frame_step();
    expect_port(1, "port 0 failed");
    set_faults(2'b00);
    repeat (4) frame_step();
    expect_port(1, "a recovered port does not bring the block back");
    set_faults(2'b10);
    frame_step();
    expect_port(1, "one faulted strobe of the new port");
    frame_step();
    expect_port(0, "fault of the new active port");
  endtask

  task automatic forced_case();
    restart();
    build(32'd10);
    command(1'b1, 32'd12);
    if (!force_pending || force_pending_port !== 1'b1 || force_refused_status)
      fail("accepted command not pending");
    build(32'd11);
    expect_port(0, "build before S");
    build(32'd12);
    expect_port(1, "build of S");
    if (last_cause !== 2'd2 || switch_frame !== 32'd12 || force_pending)
      fail("forced switch status");

    // Late: S equal to and before the latest build, with a command pending
    command(1'b0, 32'd20);
    command(1'b1, 32'd12);
    if (!force_refused_status || !force_pending || force_pending_port !== 1'b0)
      fail("late command changed the pending one");
    command(1'b1, 32'd5);
    if (!force_refused_status) fail("command far in the past accepted");
    command(1'b0, 32'd13);
    if (force_refused_status || !force_pending) fail("command for the next frame refused");

    // Replaced by a second command, which names the active port
    command(1'b0, 32'd30);
    command(1'b1, 32'd15);
    build(32'd13);
    build(32'd14);
    build(32'd15);
    expect_port(1, "replacing command names the active port");
    if (force_pending) fail("command naming the active port still pending at S");
    if (last_cause !== 2'd2 || switch_frame !== 32'd12) fail("status changed with no switch");
  endtask

  task automatic active_port_named_case();
    restart();
    auto_enable = 1'b1;
    command(1'b0, 32'd100);
    set_faults(2'b01);
    frame_step();
    expect_port(1, "automatic switch with a command for the active port");
    if (last_cause !== 2'd1) fail($sformatf("cause %0d, expected 1 (automatic)", last_cause));
    if (force_pending) fail("command not taken at its frame");

    // Both at once
    set_faults(2'b00);
    frame_step();
    command(1'b0, next_frame);
    set_faults(2'b10);
    frame_step();
    expect_port(0, "forced and automatic at one build");
    if (last_cause !== 2'd3) fail($sformatf("cause %0d, expected 3 (both)", last_cause));
  endtask

  task automatic stop_case();
    restart();
    auto_enable = 1'b1;
    command(1'b1, 32'd150);
    set_faults(2'b01);
    strobe();
    stop_block(5);
    if (!force_pending) fail("command lost at a stop");
    if (dut.fault_count_reg !== '0) fail("counts kept across a stop");
    set_faults(2'b00);
    build(32'd120);
    expect_port(0, "automatic request cleared by the stop");

    // Builds before S, then a resync past S
    build(32'd121);
    build(32'd149);
    expect_port(0, "build before S");
    build(32'd170);
    expect_port(1, "first build at or after S, after a resync");
    if (switch_frame !== 32'd170) fail("switch frame of the resync build");

    // A command written while stopped is never late
    stop_block(3);
    command(1'b0, 32'd1);
    if (force_refused_status || !force_pending) fail("command refused while stopped");
    build(32'd2);
    expect_port(0, "command written while stopped");
  endtask

  task automatic wrap_case();
    restart();
    build(32'hFFFF_FFFE);
    command(1'b1, 32'h0000_0002);
    if (force_refused_status) fail("S after the wrap refused");
    build(32'hFFFF_FFFF);
    build(32'h0000_0000);
    expect_port(0, "build before S across the wrap");
    build(32'h0000_0002);
    expect_port(1, "S across the wrap");
    command(1'b0, 32'h8000_0002);
    if (!force_refused_status) fail("S half the frame space back accepted");
  endtask

  task automatic saturation_case();
    restart();
    set_faults(2'b10);
    repeat (COUNT_FULL + 5) strobe(1);
    if (dut.fault_count_reg[17:9] !== 9'd511) fail("count not saturated at 511");
    auto_enable = 1'b1;
    hold_off = 8'd255;
    set_faults(2'b01);
    repeat (255) strobe(1);
    build(next_frame);
    expect_port(0, "255 faulted strobes with a hold-off of 255");
    strobe(1);
    build(next_frame);
    expect_port(1, "256 faulted strobes with a hold-off of 255");
  endtask

  // A build requested before the strobe of its own frame and started after it
  // takes neither request, and the next build switches.
  task automatic own_strobe_case();
    for (int forced = 0; forced < 2; forced++) begin
      for (int gap = 0; gap < 3; gap++) begin
        restart();
        build(32'd10);
        if (forced) begin
          command(1'b1, 32'd11);
        end else begin
          auto_enable = 1'b1;
          set_faults(2'b01);
        end
        build_request = 1'b1;
        decide_frame  = 32'd11;
        idle(1);
        strobe(gap, 32'd11);
        decide = 1'b1;
        @(negedge clk);
        build_request = 1'b0;
        decide = 1'b0;
        idle(2);
        apply_switch = APPLY_ALWAYS ? 1'b1 : switch_port;
        @(negedge clk);
        apply_switch = 1'b0;
        build_seen = 1'b1;
        latest_build_frame = 32'd11;
        next_frame = 32'd12;
        idle(1);
        expect_port(0, $sformatf("build after its own strobe, %0d cycles after it", gap));
        if (forced && !force_pending) fail("forced command taken by a build after its strobe");
        build(32'd12);
        expect_port(1, "build after the one that started after its strobe");
        if (last_cause !== (forced ? 2'd2 : 2'd1) || switch_frame !== 32'd12)
          fail($sformatf(
               "cause %0d at frame %0d after a build past its strobe", last_cause, switch_frame));
        auto_enable = 1'b0;
        set_faults(2'b00);
      end
    end
  endtask

  // A stop between a build's decision and its switch edge, in every cycle
  // between them. The started build keeps its switch, which then moves the
  // active port at apply_switch.
  task automatic stop_in_switch_case();
    for (int stop_at = 0; stop_at < 4; stop_at++) begin
      bit old_port;
      restart();
      build(32'd10);
      old_port = active_port;
      command(!old_port, 32'd11);
      decide = 1'b1;
      decide_frame = 32'd11;
      @(negedge clk);
      decide = 1'b0;
      idle(stop_at);
      running = 1'b0;
      build_seen = 1'b0;
      idle(4 - stop_at);
      if (build_port !== !old_port) fail($sformatf("stop %0d cycles after a decide undid it", stop_at));
      apply_switch = APPLY_ALWAYS ? 1'b1 : switch_port;
      @(negedge clk);
      apply_switch = 1'b0;
      expect_port(!old_port, $sformatf("switch edge with a stop %0d cycles after its decide", stop_at));
      idle(2);
      running = 1'b1;
      idle(2);
    end
  endtask

  // RANDOM SEQUENCES
  // Every input moves at random, with requests, decide, apply and strobes in
  // any order that the register unit and the time base can give. Some strobes
  // carry the frame of the open request.
  task automatic random_case();
    bit request_open = 1'b0;
    bit build_open = 1'b0;
    int decide_in = 0;
    int apply_in = 0;
    logic [31:0] build_frame;
    restart();
    for (int step = 0; step < RANDOM_STEPS; step++) begin
      strobe_event = ($urandom_range(0, 5) == 0);
      if (strobe_event) begin
        if (request_open && $urandom_range(0, 1)) current_frame = build_frame;
        else if ($urandom_range(0, 9) == 0) current_frame = {$urandom};
        else current_frame = next_frame - 1;
      end
      force_write = ($urandom_range(0, 19) == 0);
      force_port  = 1'($urandom);
      case ($urandom_range(
          0, 3
      ))
        0: force_frame = latest_build_frame + 32'($urandom_range(0, 3)) - 32'd1;
        1: force_frame = next_frame + 32'($urandom_range(0, 6));
        2: force_frame = {$urandom};
        default: ;
      endcase
      if ($urandom_range(0, 29) == 0) fault_sync = 2'($urandom);
      if ($urandom_range(0, 99) == 0) auto_enable = ~auto_enable;
      if ($urandom_range(0, 99) == 0) hold_off = 8'($urandom_range(0, 4));
      // A stop may also fall between a decide and its apply_switch
      if ($urandom_range(0, 299) == 0) begin
        if (running && build_open) stops_in_switch++;
        running = ~running;
        if (!running) build_seen = 1'b0;
      end
      decide = 1'b0;
      apply_switch = 1'b0;
      if (build_open) begin
        apply_in--;
        if (apply_in == 0) begin
          apply_switch = APPLY_ALWAYS ? 1'b1 : switch_port;
          build_open   = 1'b0;
        end
      end else if (!request_open && running && $urandom_range(0, 3) == 0) begin
        case ($urandom_range(
            0, 9
        ))
          0: build_frame = next_frame + 32'($urandom_range(2, 40));
          1: build_frame = next_frame - 32'($urandom_range(1, 40));
          default: build_frame = next_frame;
        endcase
        while (build_frame == current_frame || build_frame == model_current_frame) build_frame++;
        build_request = 1'b1;
        decide_frame = build_frame;
        request_open = 1'b1;
        decide_in = $urandom_range(0, 3);
      end
      if (request_open && !build_open) begin
        if (decide_in > 0) begin
          decide_in--;
        end else if (!force_write) begin
          decide = 1'b1;
          request_open = 1'b0;
          build_open = 1'b1;
          apply_in = $urandom_range(1, 6);
        end
      end
      @(negedge clk);
      if (apply_switch) begin
        build_seen = running;
        latest_build_frame = build_frame;
        next_frame = build_frame + 1;
      end
      if (!request_open) begin
        build_request = 1'b0;
        decide_frame  = {$urandom};
      end
    end
    strobe_event = 1'b0;
    force_write = 1'b0;
    build_request = 1'b0;
    decide = 1'b0;
    apply_switch = 1'b0;
    running = 1'b1;
    idle(4);
  endtask

  // WATCHDOG
  int cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // TEST SEQUENCE
  initial begin
    hold_off_case(0);
    hold_off_case(1);
    hold_off_case(3);
    short_fault_case();
    both_faulted_case();
    disabled_case();
    recovery_case();
    forced_case();
    active_port_named_case();
    stop_case();
    wrap_case();
    saturation_case();
    stop_in_switch_case();
    own_strobe_case();
    for (int round = 0; round < 4; round++) random_case();

    $display("strobes %0d, switches %0d (automatic %0d, forced %0d, both %0d)", strobes, switches,
             causes[1], causes[2], causes[3]);
    $display("commands accepted %0d, refused %0d", accepted, refusals);
    $display("strobes with a decide %0d, between a switching decide and its apply %0d",
             strobes_with_decide, strobes_in_switch);
    $display("stops between a decide and its apply %0d", stops_in_switch);
    $display("builds started after the strobe of their frame %0d", late_decides);
    if (causes[1] == 0 || causes[2] == 0 || causes[3] == 0 || refusals == 0 ||
        strobes_with_decide == 0 || strobes_in_switch == 0 || late_decides == 0)
      fail("a kind of switch, a refusal or a strobe case never happened");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
