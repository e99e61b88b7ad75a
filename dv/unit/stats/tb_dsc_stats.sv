// Directed and random test of dsc_stats against counter models, with readout under load.
module tb_dsc_stats;

  parameter int ALLOCS = 512;
  parameter int WAVELENGTHS = 4;

  localparam int EVENT_COUNT = 26;
  localparam int HIST_BINS = 16;
  localparam int CYCLE_LIMIT = 2_000_000;
  localparam int READOUT_LIMIT = 64;
  localparam int INIT_LIMIT = 2048;
  localparam int F_QUIET = 3;
  localparam int F_EMPTY = 6;
  localparam longint WIDE_MASK = (64'd1 << 48) - 1;

  localparam int KIND_GRANTED = 0;
  localparam int KIND_USED = 1;
  localparam int KIND_UNUSED = 2;
  localparam int KIND_COUNTER = 3;
  localparam int KIND_HISTOGRAM = 4;
  localparam int KIND_ZERO = 5;
  localparam int KIND_FOREIGN = 6;
  localparam int KIND_LOAD = 7;
  localparam int LOAD_FRAME_INDEX = 4 * WAVELENGTHS;
  localparam int UNSERVED_DELAY = 4;

  localparam int LOAD_OFF = 0;
  localparam int LOAD_HALF = 1;
  localparam int LOAD_FULL = 2;
  localparam int LOAD_SOLID = 3;

  // DUT
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      ctrl_clear_counters = 1'b0;
  logic [   EVENT_COUNT-1:0] event_random = '0;
  logic [   EVENT_COUNT-1:0] event_direct = '0;
  wire  [   EVENT_COUNT-1:0] event_pulse = event_random | event_direct;
  logic                      sent_valid = 1'b0;
  logic [              15:0] sent_tag = '0;
  logic [              15:0] sent_words = '0;
  logic [               7:0] sent_flags = '0;
  logic                      outcome_valid = 1'b0;
  logic [               8:0] outcome_index = '0;
  logic [              15:0] outcome_granted = '0;
  logic [              15:0] outcome_used = '0;
  logic                      wait_valid = 1'b0;
  logic [               3:0] wait_bin = '0;
  logic [              15:0] wait_bytes = '0;
  logic                      build_done = 1'b0;
  logic [              31:0] build_frame = '0;
  logic [WAVELENGTHS*32-1:0] load_pinned = '0;
  logic [WAVELENGTHS*32-1:0] load_be = '0;
  logic [WAVELENGTHS*32-1:0] load_idle = '0;
  logic [WAVELENGTHS*32-1:0] load_unserved = '0;
  logic                      readout_request = 1'b0;
  logic [              15:0] readout_address = '0;
  wire                       init_done_stats;
  wire                       readout_ack;
  wire  [              31:0] readout_data;

  always #5 clk = ~clk;

  dsc_stats #(
      .ALLOCS(ALLOCS),
      .WAVELENGTHS(WAVELENGTHS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done_stats    (init_done_stats),
      .ctrl_clear_counters(ctrl_clear_counters),
      .event_pulse        (event_pulse),
      .sent_valid         (sent_valid),
      .sent_tag           (sent_tag),
      .sent_words         (sent_words),
      .sent_flags         (sent_flags),
      .outcome_valid      (outcome_valid),
      .outcome_index      (outcome_index),
      .outcome_granted    (outcome_granted),
      .outcome_used       (outcome_used),
      .wait_valid         (wait_valid),
      .wait_bin           (wait_bin),
      .wait_bytes         (wait_bytes),
      .build_done         ({WAVELENGTHS{build_done}}),
      .build_frame        (build_frame),
      .load_pinned        (load_pinned),
      .load_be            (load_be),
      .load_idle          (load_idle),
      .load_unserved      (load_unserved),
      .readout_request    (readout_request),
      .readout_address    (readout_address),
      .readout_ack        (readout_ack),
      .readout_data       (readout_data)
  );

  // MODEL
  int                               cycle = 0;
  int                               errors = 0;
  longint                           granted      [         ALLOCS];
  longint                           used         [         ALLOCS];
  longint                           unused       [         ALLOCS];
  int unsigned                      counters     [    EVENT_COUNT];
  int unsigned                      histogram    [      HIST_BINS];
  // words 0 to 3 of each wavelength, then LOAD_FRAME
  logic        [              31:0] load_model   [4*WAVELENGTHS+1];
  logic        [UNSERVED_DELAY-1:0] done_history;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void model_clear();
    foreach (granted[i]) begin
      granted[i] = 0;
      used[i] = 0;
      unused[i] = 0;
    end
    foreach (counters[i]) counters[i] = 0;
    foreach (histogram[i]) histogram[i] = 0;
    foreach (load_model[i]) load_model[i] = '0;
    done_history = '0;
  endfunction

  // The packer's sums are taken in the build_done cycle, the DBA's four cycles later
  function automatic void model_load();
    if (done_history[UNSERVED_DELAY-1]) begin
      for (int w = 0; w < WAVELENGTHS; w++) load_model[4*w+3] = load_unserved[32*w+:32];
    end
    if (build_done) begin
      for (int w = 0; w < WAVELENGTHS; w++) begin
        load_model[4*w]   = load_pinned[32*w+:32];
        load_model[4*w+1] = load_be[32*w+:32];
        load_model[4*w+2] = load_idle[32*w+:32];
      end
      load_model[LOAD_FRAME_INDEX] = build_frame;
    end
    done_history = {done_history[UNSERVED_DELAY-2:0], build_done};
  endfunction

  function automatic void model_update();
    model_load();
    if (sent_valid && !sent_flags[F_QUIET] && !sent_flags[F_EMPTY] && sent_tag[15:7] < ALLOCS) begin
      granted[sent_tag[15:7]] = (granted[sent_tag[15:7]] + sent_words) & WIDE_MASK;
    end
    if (outcome_valid && outcome_index < ALLOCS) begin
      used[outcome_index]   = (used[outcome_index] + outcome_used) & WIDE_MASK;
      unused[outcome_index] = (unused[outcome_index] + outcome_granted - outcome_used) & WIDE_MASK;
    end
    if (ctrl_clear_counters) begin
      foreach (counters[i]) counters[i] = 0;
      foreach (histogram[i]) histogram[i] = 0;
    end else begin
      foreach (counters[i]) begin
        if (event_pulse[i] && counters[i] != 32'hFFFF_FFFF) counters[i]++;
      end
      if (wait_valid) begin
        histogram[wait_bin] = (longint'(histogram[wait_bin]) + wait_bytes > 64'hFFFF_FFFF) ?
            32'hFFFF_FFFF : histogram[wait_bin] + wait_bytes;
      end
    end
  endfunction

  // READOUT TARGET
  int readout_kind;
  int readout_index;
  bit readout_high;

  function automatic void decode(logic [15:0] address);
    readout_high  = 1'b0;
    readout_index = 0;
    if (address[15:8] == 8'h01) begin
      readout_index = address[7:2];
      readout_kind  = readout_index < EVENT_COUNT ? KIND_COUNTER : KIND_ZERO;
    end else if (address[15:6] == 10'h038) begin
      readout_kind  = KIND_HISTOGRAM;
      readout_index = address[5:2];
    end else if (address[15:6] == 10'h048) begin
      readout_index = 4 * address[5:4] + address[3:2];
      readout_kind  = address[5:4] < WAVELENGTHS ? KIND_LOAD : KIND_ZERO;
    end else if (address[15:2] == 14'h0490) begin
      readout_index = LOAD_FRAME_INDEX;
      readout_kind  = KIND_LOAD;
    end else if (address[15:14] == 2'b10) begin
      readout_index = address[13:5];
      readout_high  = address[2];
      case (address[4:3])
        2'd0: readout_kind = KIND_GRANTED;
        2'd1: readout_kind = KIND_USED;
        2'd2: readout_kind = KIND_UNUSED;
        default: readout_kind = KIND_ZERO;
      endcase
      if (readout_index >= ALLOCS) readout_kind = KIND_ZERO;
    end else begin
      readout_kind = KIND_FOREIGN;
    end
  endfunction

  function automatic bit foreign(logic [15:0] address);
    return !(address[15:8] == 8'h01 || address[15:6] == 10'h038 || address[15:14] == 2'b10 ||
             address[15:6] == 10'h048 || address[15:2] == 14'h0490);
  endfunction

  function automatic longint target_value();
    case (readout_kind)
      KIND_GRANTED: return granted[readout_index];
      KIND_USED: return used[readout_index];
      KIND_UNUSED: return unused[readout_index];
      KIND_COUNTER: return counters[readout_index];
      KIND_HISTOGRAM: return histogram[readout_index];
      KIND_LOAD: return load_model[readout_index];
      default: return 0;
    endcase
  endfunction

  // Values the target held during the access, each a legal answer
  bit     readout_active = 1'b0;
  int     readout_start;
  bit     readout_in_walk;
  longint readout_values        [$];
  int     readouts_done = 0;
  int     readout_worst = 0;
  int     readout_total = 0;
  int     foreign_waits = 0;

  // High-word latch: the counter of the last low-word read and the high
  // words that its answer allows
  bit     latch_valid = 1'b0;
  int     latch_kind;
  int     latch_index;
  longint latch_highs           [$];

  function automatic void note_value();
    longint value = target_value();
    if (readout_values.size() == 0 || readout_values[$] != value) readout_values.push_back(value);
  endfunction

  function automatic void check_answer();
    bit     found = 1'b0;
    longint highs                           [$];
    int     latency = cycle - readout_start;
    if (readout_in_walk) begin
      if (latency > INIT_LIMIT + READOUT_LIMIT)
        fail($sformatf("readout in the walk took %0d cycles", latency));
    end else begin
      if (latency > readout_worst) readout_worst = latency;
      readout_total += latency;
      readouts_done++;
      if (latency > READOUT_LIMIT) fail($sformatf("readout took %0d cycles", latency));
    end

    if (readout_kind == KIND_ZERO) begin
      found = readout_data == 32'd0;
    end else if (readout_kind inside {KIND_COUNTER, KIND_HISTOGRAM, KIND_LOAD}) begin
      foreach (readout_values[i]) found |= readout_data == readout_values[i][31:0];
    end else if (!readout_high) begin
      foreach (readout_values[i]) begin
        if (readout_values[i][31:0] == readout_data) begin
          found = 1'b1;
          highs.push_back(readout_values[i][47:32]);
        end
      end
      latch_valid = found;
      latch_kind  = readout_kind;
      latch_index = readout_index;
      latch_highs = highs;
    end else if (latch_valid && latch_kind == readout_kind && latch_index == readout_index) begin
      foreach (latch_highs[i]) found |= readout_data == {16'd0, latch_highs[i][15:0]};
      latch_valid = 1'b0;
    end else begin
      foreach (readout_values[i]) found |= readout_data == {16'd0, readout_values[i][47:32]};
    end
    if (!found) begin
      fail($sformatf(
           "readout kind %0d index %0d high %0b: %h not among %0d values, first %h last %h",
           readout_kind,
           readout_index,
           readout_high,
           readout_data,
           readout_values.size(),
           readout_values[0],
           readout_values[$]
           ));
    end
  endfunction

  // CLOCKED MODEL AND WATCHDOG
  int reset_cycles = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: %0d cycles", cycle);
    if (!rst_n) begin
      model_clear();
      readout_active = 1'b0;
      latch_valid = 1'b0;
      reset_cycles++;
      if (reset_cycles > 1 && readout_ack !== 1'b0) fail("readout_ack in reset");
    end else begin
      reset_cycles = 0;
      if (readout_request) begin
        if (readout_active) fail("request while one is active");
        decode(readout_address);
        readout_active  = readout_kind != KIND_FOREIGN;
        readout_start   = cycle;
        readout_in_walk = !init_done_stats;
        readout_values.delete();
        note_value();
      end
      model_update();
      if (readout_active) note_value();
      if (readout_ack) begin
        if (!readout_active) fail("readout_ack with no readout of its own");
        else check_answer();
        readout_active = 1'b0;
      end
    end
  end

  // UPDATE TRAFFIC
  int load_mode = LOAD_OFF;
  int idle_percent = 6;
  int index_hot[4] = '{5, 6, 300, ALLOCS - 1};
  bit events_on = 1'b0;
  bit histogram_on = 1'b0;

  function automatic int random_index();
    if ($urandom_range(99) < 70) return index_hot[$urandom_range(3)];
    return $urandom_range(ALLOCS - 1);
  endfunction

  function automatic bit offer(bit toggle);
    case (load_mode)
      LOAD_HALF: return toggle && $urandom_range(3) != 0;
      LOAD_FULL: return $urandom_range(99) >= idle_percent;
      LOAD_SOLID: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Build ends at random, with the sums changing every other cycle, so that
  // only a latch in the right cycle matches the model
  bit builds_on = 1'b0;
  bit load_direct = 1'b0;
  always @(posedge clk) begin
    if (!load_direct) begin
      build_done  <= rst_n && builds_on && $urandom_range(0, 9) == 0;
      build_frame <= $urandom;
      for (int w = 0; w < WAVELENGTHS; w++) begin
        load_pinned[32*w+:32] <= $urandom;
        load_be[32*w+:32] <= $urandom;
        load_idle[32*w+:32] <= $urandom;
        load_unserved[32*w+:32] <= $urandom;
      end
    end
  end

  bit half_phase = 1'b0;
  bit direct_drive = 1'b0;
  always @(posedge clk) begin
    logic [15:0] granted_words;
    half_phase <= !half_phase;
    if (!direct_drive) begin
      sent_valid <= rst_n && init_done_stats && offer(half_phase);
      sent_tag <= {9'(random_index()), 7'($urandom)};
      sent_words <= 16'($urandom);
      sent_flags <= $urandom_range(
          9
      ) == 0 ? (8'd1 << ($urandom_range(
          1
      ) ? F_QUIET : F_EMPTY)) : 8'($urandom) & ~((8'd1 << F_QUIET) | (8'd1 << F_EMPTY));
      granted_words = 16'($urandom);
      outcome_valid <= rst_n && init_done_stats && offer(!half_phase);
      outcome_index <= random_index();
      outcome_granted <= granted_words;
      outcome_used <= 16'($urandom_range(granted_words));
      wait_valid <= histogram_on && $urandom_range(1) == 0;
      wait_bin <= $urandom;
      wait_bytes <= 16'($urandom);
      event_random <= events_on ? EVENT_COUNT'({$urandom, $urandom}) : '0;
    end
  end

  // READOUT DRIVER
  task automatic tick(int count = 1);
    repeat (count) @(posedge clk);
  endtask

  task automatic readout(logic [15:0] address);
    readout_request <= 1'b1;
    readout_address <= address;
    tick();
    readout_request <= 1'b0;
    if (foreign(address)) begin
      repeat (100) begin
        tick();
        if (readout_ack) fail($sformatf("answer for foreign address %h", address));
      end
      foreign_waits++;
    end else begin
      while (!readout_ack) tick();
      tick();
    end
  endtask

  function automatic logic [15:0] statistics_address(int index, int word);
    return 16'h8000 | 16'(index << 5) | 16'(word << 2);
  endfunction

  // Word n of the load report, LOAD_FRAME after the last wavelength
  function automatic logic [15:0] load_address(int n);
    return (n == 4 * WAVELENGTHS) ? 16'h1240 : 16'h1200 + 16'(4 * n);
  endfunction

  function automatic logic [15:0] random_address();
    int choice = $urandom_range(99);
    if (choice < 50) return statistics_address(random_index(), $urandom_range(5));
    if (choice < 70) return 16'h0100 + 16'($urandom_range(EVENT_COUNT - 1) << 2);
    if (choice < 85) return 16'h0E00 + 16'($urandom_range(HIST_BINS - 1) << 2);
    if (choice < 90) return statistics_address($urandom_range(ALLOCS - 1), $urandom_range(7, 6));
    if (choice < 93) return 16'h0100 + 16'($urandom_range(63, EVENT_COUNT) << 2);
    if (choice < 97) return load_address($urandom_range(0, 4 * WAVELENGTHS));
    return 16'h0C00 + 16'($urandom_range(127) << 2);
  endfunction

  task automatic readouts(int count);
    repeat (count) begin
      readout(random_address());
      tick($urandom_range(2));
    end
  endtask

  task automatic do_reset(int length);
    rst_n <= 1'b0;
    tick(length);
    rst_n <= 1'b1;
  endtask

  task automatic wait_init();
    int waited = 0;
    while (!init_done_stats) begin
      tick();
      waited++;
    end
    if (waited > INIT_LIMIT) fail($sformatf("initialization took %0d cycles", waited));
  endtask

  task automatic report(string phase);
    $display("%s: readouts %0d, worst %0d cycles, mean %0d, errors %0d", phase, readouts_done,
             readout_worst, readouts_done ? readout_total / readouts_done : 0, errors);
    readouts_done = 0;
    readout_worst = 0;
    readout_total = 0;
  endtask

  // DIRECTED TESTS
  task automatic test_first_cycle();
    // a readout in the first cycle after reset waits for the walk
    readout(statistics_address(3, 0));
    readout(16'h0104);
    wait_init();
    readout(statistics_address(ALLOCS - 1, 5));
    report("first cycle after reset");
  endtask

  task automatic test_counters();
    // every counter once, then a clear in the cycle of an event
    for (int k = 0; k < EVENT_COUNT; k++) begin
      event_direct <= EVENT_COUNT'(1) << k;
      tick();
    end
    event_direct <= '0;
    tick(3);
    for (int k = 0; k < EVENT_COUNT; k++) readout(16'h0100 + 16'(k << 2));
    event_direct <= '1;
    ctrl_clear_counters <= 1'b1;
    tick();
    event_direct <= '0;
    ctrl_clear_counters <= 1'b0;
    tick(3);
    for (int k = 0; k < EVENT_COUNT; k++) begin
      readout(16'h0100 + 16'(k << 2));
      if (readout_data != 0)
        fail($sformatf("counter %0d is %0d after a clear with an event", k, readout_data));
    end

    // Saturation, from a value preloaded next to the top. The preload goes
    // right after the clock edge that applies a clear, where the checker
    // expects a jump.
    ctrl_clear_counters <= 1'b1;
    tick();
    ctrl_clear_counters <= 1'b0;
    tick();
    @(negedge clk);
    for (int k = 0; k < EVENT_COUNT; k++) begin
      dut.error_count_reg[k] = 32'hFFFF_FFFD;
      counters[k] = 32'hFFFF_FFFD;
    end
    @(posedge clk);
    repeat (5) begin
      event_direct <= '1;
      tick();
    end
    event_direct <= '0;
    tick(3);
    for (int k = 0; k < EVENT_COUNT; k++) begin
      readout(16'h0100 + 16'(k << 2));
      if (readout_data != 32'hFFFF_FFFF)
        fail($sformatf("counter %0d is %h, not saturated", k, readout_data));
    end
    ctrl_clear_counters <= 1'b1;
    tick();
    ctrl_clear_counters <= 1'b0;
    tick(3);
    readout(16'h0100);
    if (readout_data != 0) fail("counter not cleared after saturation");
    report("error counters");
  endtask

  // The two protection counters, STS_WRONG_PORT (24) at 0x0160 and SWITCH
  // (25) at 0x0164, each with its own number of events, and the first word
  // past the last counter
  task automatic test_port_counters();
    ctrl_clear_counters <= 1'b1;
    tick();
    ctrl_clear_counters <= 1'b0;
    tick(2);
    repeat (3) begin
      event_direct <= EVENT_COUNT'(1) << 24;
      tick();
    end
    repeat (5) begin
      event_direct <= EVENT_COUNT'(1) << 25;
      tick();
      event_direct <= '0;
      tick();
    end
    event_direct <= '0;
    tick(3);
    readout(16'h0160);
    if (readout_data != 3) fail($sformatf("STS_WRONG_PORT reads %0d, expected 3", readout_data));
    readout(16'h0164);
    if (readout_data != 5) fail($sformatf("SWITCH reads %0d, expected 5", readout_data));
    readout(16'h015C);
    if (readout_data != 0) fail($sformatf("BLACKOUT_DROP reads %0d, expected 0", readout_data));
    readout(16'h0168);
    if (readout_data != 0) fail($sformatf("word after SWITCH reads %0d, expected 0", readout_data));
    report("counters 24 and 25");
  endtask

  task automatic test_histogram();
    histogram_on = 1'b1;
    tick(500);
    histogram_on = 1'b0;
    tick(3);
    for (int b = 0; b < HIST_BINS; b++) readout(16'h0E00 + 16'(b << 2));
    report("histogram");
  endtask

  task automatic test_load(int mode, int count, string name);
    load_mode = mode;
    events_on = 1'b1;
    histogram_on = 1'b1;
    readouts(count);
    load_mode = LOAD_OFF;
    events_on = 1'b0;
    histogram_on = 1'b0;
    tick(20);
    for (int i = 0; i < 4; i++) begin
      for (int word = 0; word < 6; word++) readout(statistics_address(index_hot[i], word));
    end
    report(name);
  endtask

  // One update on each RAM and one histogram update in the next cycle; the
  // caller lowers the valids with drive_idle, so that no signal gets two
  // writes in one time step
  task automatic drive(int index, logic [15:0] words, int bin);
    sent_valid <= 1'b1;
    sent_tag <= {9'(index), 7'd0};
    sent_words <= words;
    sent_flags <= 8'd0;
    outcome_valid <= 1'b1;
    outcome_index <= 9'(index);
    outcome_granted <= words;
    outcome_used <= 16'd0;
    wait_valid <= bin >= 0;
    wait_bin <= 4'(bin);
    wait_bytes <= 16'hFFFF;
    tick();
  endtask

  task automatic drive_idle();
    sent_valid <= 1'b0;
    outcome_valid <= 1'b0;
    wait_valid <= 1'b0;
  endtask

  // Counters past 2**32: 65,537 updates of 0xFFFF make 2**32 - 1, and the
  // next update carries into the high word. The high-word latch is checked
  // on counter 7, and the carry forwarded to a second update of the same
  // counter at distances 1 to 4 on counters 21 to 24.
  task automatic test_wide_counters();
    int ramp[5] = '{7, 21, 22, 23, 24};
    int step = 0;
    direct_drive = 1'b1;
    do_reset(2);
    wait_init();
    tick();
    for (int round = 0; round < 65537; round++) begin
      foreach (ramp[i]) begin
        drive(ramp[i], 16'hFFFF, step % 2);
        step++;
      end
    end
    drive_idle();
    tick(20);
    foreach (ramp[i]) begin
      if (granted[ramp[i]] != 64'hFFFF_FFFF || unused[ramp[i]] != 64'hFFFF_FFFF)
        fail("ramp missed 2**32 - 1");
    end
    for (int b = 0; b < 2; b++) readout(16'h0E00 + 16'(b << 2));

    // low word, a carry, then the high word twice
    readout(statistics_address(7, 0));
    drive(7, 16'hFFFF, -1);
    drive_idle();
    tick(20);
    readout(statistics_address(7, 1));
    if (readout_data != 0) fail($sformatf("latched high word %h, expected 0", readout_data));
    readout(statistics_address(7, 1));
    if (readout_data != 1) fail($sformatf("live high word %h, expected 1", readout_data));

    // a low-word read of another counter replaces the latch
    readout(statistics_address(7, 4));
    readout(statistics_address(8, 0));
    drive(7, 16'hFFFF, -1);
    drive_idle();
    tick(20);
    readout(statistics_address(7, 5));
    if (readout_data != 1) fail("high word answered from a replaced latch");

    // a carry, then the same counter again after distance - 1 others
    for (int distance = 1; distance <= 4; distance++) begin
      drive(20 + distance, 16'hFFFF, -1);
      for (int other = 1; other < distance; other++) drive(40 + other, 16'd1, -1);
      drive(20 + distance, 16'd1, -1);
    end
    drive_idle();
    tick(20);
    for (int distance = 1; distance <= 4; distance++) begin
      for (int word = 0; word < 6; word++) readout(statistics_address(20 + distance, word));
      if (granted[20+distance] != 64'h1_0000_FFFF) fail("wide model off");
    end
    direct_drive = 1'b0;
    report("wide counters and high-word latch");
  endtask

  // Seven reads of one counter under an update every cycle. Each read takes
  // the slot after its patience and leaves one update in the queue, so the
  // last read finds six queued updates. All of them must have arrived after
  // its request, or the answer misses an update older than the access.
  task automatic test_queued_updates();
    bit reads_done = 1'b0;
    direct_drive = 1'b1;
    drive_idle();
    tick(20);
    fork
      begin
        while (!reads_done) drive(5, 16'h0101, -1);
        drive_idle();
      end
      begin
        tick(4);
        repeat (7) readout(statistics_address(5, 0));
        reads_done = 1'b1;
      end
    join
    tick(20);
    readout(statistics_address(5, 0));
    direct_drive = 1'b0;
    report("reads behind a full update queue");
  endtask

  // One build end with known sums
  task automatic drive_build(logic [31:0] frame, logic [31:0] seed);
    load_direct = 1'b1;
    build_done  <= 1'b1;
    build_frame <= frame;
    for (int w = 0; w < WAVELENGTHS; w++) begin
      load_pinned[32*w+:32] <= seed + 32'(16 * w);
      load_be[32*w+:32] <= seed + 32'(16 * w + 1);
      load_idle[32*w+:32] <= seed + 32'(16 * w + 2);
      load_unserved[32*w+:32] <= 32'hDEAD_0000;
    end
    tick();
    build_done <= 1'b0;
    // The unserved sums settle four cycles after the build end, and change after
    tick(3);
    for (int w = 0; w < WAVELENGTHS; w++) load_unserved[32*w+:32] <= seed + 32'(16 * w + 3);
    tick();
    for (int w = 0; w < WAVELENGTHS; w++) load_unserved[32*w+:32] <= 32'hBEEF_0000;
    tick();
    load_direct = 1'b0;
  endtask

  task automatic expect_load(logic [31:0] frame, logic [31:0] seed, string when);
    for (int n = 0; n <= 4 * WAVELENGTHS; n++) begin
      logic [31:0] expected = (n == 4 * WAVELENGTHS) ? frame : seed + 32'(16 * (n / 4) + n % 4);
      readout(load_address(n));
      if (readout_data !== expected)
        fail($sformatf("%s: load word %0d is %h, expected %h", when, n, readout_data, expected));
    end
  endtask

  task automatic test_load_report();
    do_reset(2);
    wait_init();
    for (int n = 0; n <= 4 * WAVELENGTHS; n++) begin
      readout(load_address(n));
      if (readout_data !== 32'd0) fail($sformatf("load word %0d not 0 after reset", n));
    end
    drive_build(32'h1234_5678, 32'hA000_0000);
    tick(2);
    expect_load(32'h1234_5678, 32'hA000_0000, "after one build");
    ctrl_clear_counters <= 1'b1;
    tick();
    ctrl_clear_counters <= 1'b0;
    tick(2);
    expect_load(32'h1234_5678, 32'hA000_0000, "after CLEAR_COUNTERS");
    drive_build(32'hFFFF_FFFF, 32'hFFFF_FFF0);
    tick(2);
    expect_load(32'hFFFF_FFFF, 32'hFFFF_FFF0, "after a second build");

    // Random build ends under readout traffic, checked by the model
    builds_on = 1'b1;
    load_mode = LOAD_FULL;
    events_on = 1'b1;
    for (int n = 0; n < 300; n++) begin
      readout(load_address($urandom_range(0, 4 * WAVELENGTHS)));
      tick($urandom_range(0, 6));
    end
    builds_on = 1'b0;
    load_mode = LOAD_OFF;
    events_on = 1'b0;
    tick(10);
    for (int n = 0; n <= 4 * WAVELENGTHS; n++) readout(load_address(n));

    // A reset clears the report
    do_reset(1);
    wait_init();
    for (int n = 0; n <= 4 * WAVELENGTHS; n++) begin
      readout(load_address(n));
      if (readout_data !== 32'd0) fail($sformatf("load word %0d not 0 after a reset", n));
    end
    report("load report");
  endtask

  task automatic test_reset_in_traffic();
    load_mode = LOAD_FULL;
    events_on = 1'b1;
    fork
      readouts(30);
      begin
        tick(200);
        do_reset(3);
      end
    join_any
    disable fork;
    readout_request <= 1'b0;
    load_mode = LOAD_OFF;
    events_on = 1'b0;
    readout(statistics_address(5, 0));
    wait_init();
    for (int word = 0; word < 6; word++) readout(statistics_address(5, word));
    readout(16'h0100);
    report("reset in traffic");
  endtask

  initial begin
    do_reset(4);
    test_first_cycle();
    test_counters();
    test_port_counters();
    test_histogram();
    test_load(LOAD_HALF, 400, "updates every other cycle");
    idle_percent = 6;
    test_load(LOAD_FULL, 400, "updates nearly every cycle");
    test_load(LOAD_SOLID, 6, "updates every cycle, solid");
    test_wide_counters();
    test_queued_updates();
    test_reset_in_traffic();
    test_load(LOAD_FULL, 200, "updates after reset");
    test_load_report();
    builds_on = 1'b1;
    test_load(LOAD_FULL, 200, "updates with build ends");
    builds_on = 1'b0;
    if (foreign_waits == 0) fail("no foreign readout tried");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
