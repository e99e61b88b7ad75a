// Directed and random test of dsc_emitter against a list model of the emission rules.
module tb_dsc_emitter;

  parameter int MAX_RECORDS = 1024;
  parameter int COPY_RECORDS = 512;
  parameter int RANDOM_FRAMES = 300;

  localparam int CYCLE_LIMIT = 3_000_000;
  localparam int FIRST_BEAT_LIMIT = 16;
  localparam int FULL_FRAME_LIMIT = 6000;

  localparam int F_PINNED = 0;
  localparam int F_FIRST = 1;
  localparam int F_STATUS = 2;
  localparam int F_QUIET = 3;
  localparam int F_REPEAT = 4;
  localparam int F_COLLISION = 5;
  localparam int F_EMPTY = 6;
  localparam int F_MISS = 7;

  localparam logic [1:0] K_START = 2'd0;
  localparam logic [1:0] K_NORMAL = 2'd1;
  localparam logic [1:0] K_RESYNC = 2'd2;

  localparam int SRC_BUILD = 0;
  localparam int SRC_REPEAT = 1;
  localparam int SRC_EMPTY = 2;
  localparam int SRC_NONE = 3;

  localparam int ST_PROGRESS = 0;
  localparam int ST_READY = 1;
  localparam int ST_SENT = 2;
  localparam int ST_DISCARDED = 3;

  localparam int READY_ALWAYS = 0;
  localparam int READY_RANDOM = 1;
  localparam int READY_ALTERNATE = 2;
  localparam int READY_BURSTY = 3;

  typedef logic [127:0] record_queue_t[$];
  typedef bit pin_queue_t[$];

  // DUT
  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         running = 1'b0;
  logic [ 15:0] cfg_epoch = '0;
  logic         active_port = 1'b0;
  logic         strobe_event = 1'b0;
  logic [  1:0] strobe_kind = K_START;
  logic [ 31:0] strobe_frame = '0;
  logic [ 15:0] strobe_deadline = '0;
  logic         build_start = 1'b0;
  logic [ 31:0] build_frame = '0;
  logic         build_done = 1'b0;
  logic         record_write_valid = 1'b0;
  logic [127:0] record_write_data = '0;
  logic         record_write_pinned = 1'b0;
  logic         tready = 1'b0;
  logic         sent_ready = 1'b1;

  wire          init_done_emitter;
  wire          tvalid;
  wire  [ 63:0] tdata;
  wire          tlast;
  wire          tdest;
  wire          sent_valid;
  wire  [ 31:0] sent_frame;
  wire  [ 15:0] sent_tag;
  wire  [ 15:0] sent_words;
  wire  [  7:0] sent_flags;
  wire          list_done;
  wire  [ 31:0] list_frame;
  wire  [  1:0] list_source;
  wire          build_discard;
  wire          discard_passed;
  wire          list_choice_valid;
  wire  [ 31:0] list_choice_frame;
  wire  [  1:0] list_choice_source;
  wire  [ 25:0] event_emitter;

  always #5 clk = ~clk;

  dsc_emitter #(
      .MAX_RECORDS (MAX_RECORDS),
      .COPY_RECORDS(COPY_RECORDS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done_emitter  (init_done_emitter),
      .running            (running),
      .cfg_epoch          (cfg_epoch),
      .active_port        (active_port),
      .strobe_event       (strobe_event),
      .strobe_kind        (strobe_kind),
      .strobe_frame       (strobe_frame),
      .strobe_deadline    (strobe_deadline),
      .build_start        (build_start),
      .build_frame        (build_frame),
      .build_done         (build_done),
      .record_write_valid (record_write_valid),
      .record_write_data  (record_write_data),
      .record_write_pinned(record_write_pinned),
      .m_axis_rec_tvalid  (tvalid),
      .m_axis_rec_tready  (tready),
      .m_axis_rec_tdata   (tdata),
      .m_axis_rec_tlast   (tlast),
      .m_axis_rec_tdest   (tdest),
      .sent_valid         (sent_valid),
      .sent_frame         (sent_frame),
      .sent_tag           (sent_tag),
      .sent_words         (sent_words),
      .sent_flags         (sent_flags),
      .list_done          (list_done),
      .list_frame         (list_frame),
      .list_source        (list_source),
      .build_discard      (build_discard),
      .discard_passed      (discard_passed),
      .sent_ready         (sent_ready),
      .list_choice_valid  (list_choice_valid),
      .list_choice_frame  (list_choice_frame),
      .list_choice_source (list_choice_source),
      .event_emitter      (event_emitter)
  );

  // MODEL STATE
  int                   cycle = 0;
  int                   errors = 0;
  int                   build_count = 0;
  int                   current_build = -1;
  logic          [31:0] b_frame                   [int];
  logic          [15:0] b_epoch                   [int];
  int                   b_status                  [int];
  bit                   b_buffer                  [int];
  bit                   b_doomed                  [int];
  int                   b_done_cycle              [int];
  record_queue_t        b_records                 [int];
  pin_queue_t           b_pins                    [int];

  int                   ready_ids                 [$];
  int                   last_strobe_cycle = 0;

  bit                   p_valid = 1'b0;
  logic          [ 1:0] p_kind;
  logic          [31:0] p_frame;
  bit                   p_port;
  int                   p_strobe_cycle;
  int                   p_deadline;
  int                   p_latency_reference;

  record_queue_t        copy_records;
  logic          [15:0] copy_epoch;

  // expected lists, the oldest first; their records in one queue
  record_queue_t        expected_records;
  int                   expected_count            [$];
  logic          [31:0] expected_frame            [$];
  int                   expected_source           [$];
  int                   expected_reference        [$];
  bit                   expected_port             [$];

  int                   expected_discards         [logic [31:0]];
  logic          [31:0] choice_frame_expected     [$];
  int                   choice_source_expected    [$];
  logic          [31:0] choice_frame_seen         [$];
  int                   choice_source_seen        [$];
  int                   expected_misses = 0;
  int                   observed_misses = 0;
  int                   observed_discards = 0;

  // stream monitor
  bit                   in_list = 1'b0;
  bit                   second_beat = 1'b0;
  logic          [63:0] first_half;
  int                   list_records_seen = 0;
  int                   list_first_cycle;
  record_queue_t        sent_records;
  logic          [31:0] done_frame                [$];
  int                   done_source               [$];
  int                   lists_started = 0;
  int                   lists_finished = 0;
  int                   max_latency = 0;
  int                   last_list_first_cycle = 0;
  int                   last_list_end_cycle = 0;
  int                   source_count              [3];
  int                   port_count                [2];
  bit                   port_moved = 1'b0;
  int                   last_source = -1;

  int                   ready_mode = READY_ALWAYS;
  int                   ready_percent = 50;
  int                   sent_ready_percent = 100;
  int                   reports_waited = 0;
  int                   wavelength_seen = 0;

  function automatic bit model_busy();
    return expected_count.size() != 0;
  endfunction

  function automatic logic [127:0] empty_record(logic [31:0] frame, logic [7:0] flags);
    logic [127:0] record = '0;
    record[127:96] = frame;
    record[63:56]  = flags;
    return record;
  endfunction

  function automatic void model_reset();
    current_build = -1;
    ready_ids.delete();
    p_valid = 1'b0;
    copy_records.delete();
    expected_records.delete();
    expected_count.delete();
    expected_frame.delete();
    expected_source.delete();
    expected_reference.delete();
    expected_port.delete();
    expected_discards.delete();
    expected_misses = 0;
    observed_misses = 0;
    observed_discards = 0;
    in_list = 1'b0;
    second_beat = 1'b0;
    list_records_seen = 0;
    sent_records.delete();
    done_frame.delete();
    done_source.delete();
    choice_frame_expected.delete();
    choice_source_expected.delete();
    choice_frame_seen.delete();
    choice_source_seen.delete();
  endfunction

  function automatic void expect_choice(logic [31:0] frame, int source);
    choice_frame_expected.push_back(frame);
    choice_source_expected.push_back(source);
  endfunction

  function automatic void leave_ready(int id);
    foreach (ready_ids[i]) begin
      if (ready_ids[i] == id) begin
        ready_ids.delete(i);
        break;
      end
    end
  endfunction

  function automatic void discard_build(int id);
    if (b_status[id] == ST_READY) leave_ready(id);
    b_status[id] = ST_DISCARDED;
    if (expected_discards.exists(b_frame[id])) expected_discards[b_frame[id]]++;
    else expected_discards[b_frame[id]] = 1;
  endfunction

  function automatic void expect_list(logic [31:0] frame, int source, record_queue_t records,
                                      int reference);
    foreach (records[i]) expected_records.push_back(records[i]);
    expected_count.push_back(records.size());
    expected_frame.push_back(frame);
    expected_source.push_back(source);
    expected_reference.push_back(reference);
    expected_port.push_back(p_port);
  endfunction

  // A list decision in cycle t sees the state left by cycle t - 1.
  function automatic void model_decide();
    record_queue_t records;
    pin_queue_t pins;
    logic [127:0] record;
    int chosen;
    chosen = -1;
    if (!p_valid || model_busy() || !running) return;
    if (p_kind != K_NORMAL) begin
      records.push_back(empty_record(p_frame, 8'd1 << F_EMPTY));
      expect_list(p_frame, SRC_EMPTY, records, -1);
      expect_choice(p_frame, SRC_EMPTY);
      p_valid = 1'b0;
      return;
    end
    foreach (ready_ids[i]) begin
      if (b_frame[ready_ids[i]] == p_frame) chosen = ready_ids[i];
    end
    if (chosen >= 0) begin
      leave_ready(chosen);
      b_status[chosen] = ST_SENT;
      if (b_records[chosen].size() == 0) begin
        records.push_back(empty_record(p_frame, 8'd1 << F_EMPTY));
      end else begin
        records = b_records[chosen];
      end
      copy_records.delete();
      pins = b_pins[chosen];
      foreach (pins[i]) begin
        if (pins[i] && copy_records.size() < COPY_RECORDS)
          copy_records.push_back(b_records[chosen][i]);
      end
      copy_epoch = b_epoch[chosen];
      expect_list(p_frame, SRC_BUILD, records, p_latency_reference);
      expect_choice(p_frame, SRC_BUILD);
      p_valid = 1'b0;
    end else if (cycle >= p_strobe_cycle + p_deadline) begin
      expected_misses++;
      if (copy_records.size() != 0 && copy_epoch == cfg_epoch) begin
        foreach (copy_records[i]) begin
          record = copy_records[i];
          record[127:96] = p_frame;
          record[56+F_REPEAT] = 1'b1;
          record[56+F_MISS] = 1'b1;
          records.push_back(record);
        end
        expect_list(p_frame, SRC_REPEAT, records, -1);
        expect_choice(p_frame, SRC_REPEAT);
      end else begin
        records.push_back(empty_record(p_frame, (8'd1 << F_EMPTY) | (8'd1 << F_MISS)));
        expect_list(p_frame, SRC_EMPTY, records, -1);
        expect_choice(p_frame, SRC_EMPTY);
      end
      if (current_build >= 0 && b_frame[current_build] == p_frame) b_doomed[current_build] = 1'b1;
      p_valid = 1'b0;
    end
  endfunction

  function automatic void model_step();
    int taken;
    int id;
    int kill[$];
    bit strobe_now;
    bit late;
    bit passed;
    strobe_now = strobe_event && running;
    taken = 0;
    foreach (ready_ids[i]) begin
      if (b_buffer[ready_ids[i]]) taken++;
    end
    if (model_busy() && expected_source[0] == SRC_BUILD) taken++;

    model_decide();

    // build end
    if (build_done && current_build >= 0) begin
      id = current_build;
      // in time up to strobe_deadline cycles after frame_start, the cycle
      // before strobe_event
      late = p_valid && p_kind == K_NORMAL && p_frame == b_frame[id] &&
          cycle >= p_strobe_cycle + p_deadline;
      late |= strobe_now && strobe_kind == K_NORMAL && strobe_frame == b_frame[id] &&
          strobe_deadline == 16'd0;
      passed = strobe_now && (strobe_kind != K_NORMAL || strobe_frame != b_frame[id]);
      current_build = -1;
      if (!b_buffer[id] || b_doomed[id] || late || passed || !running) begin
        discard_build(id);
      end else begin
        b_status[id] = ST_READY;
        b_done_cycle[id] = cycle;
        ready_ids.push_back(id);
      end
    end

    // build start
    if (build_start) begin
      id = build_count++;
      current_build = id;
      b_frame[id] = build_frame;
      b_epoch[id] = cfg_epoch;
      b_status[id] = ST_PROGRESS;
      b_buffer[id] = taken < 2;
      b_doomed[id] = !running;
      b_records[id] = {};
      b_pins[id] = {};
    end

    if (record_write_valid && current_build >= 0 && b_records[current_build].size() < MAX_RECORDS) begin
      b_records[current_build].push_back(record_write_data);
      b_pins[current_build].push_back(record_write_pinned);
    end

    // strobe
    if (strobe_now) begin
      if (p_valid) begin
        expected_misses++;
        expect_choice(p_frame, SRC_NONE);
      end
      p_valid = 1'b1;
      p_kind = strobe_kind;
      p_frame = strobe_frame;
      p_port = active_port;
      p_strobe_cycle = cycle;
      p_deadline = strobe_deadline;
      p_latency_reference = -1;
      last_strobe_cycle = cycle;
      foreach (ready_ids[i]) begin
        if (!model_busy() && strobe_kind == K_NORMAL && b_frame[ready_ids[i]] == strobe_frame) begin
          p_latency_reference = cycle - 1;
        end
        if (strobe_kind != K_NORMAL || b_frame[ready_ids[i]] != strobe_frame)
          kill.push_back(ready_ids[i]);
      end
      foreach (kill[i]) discard_build(kill[i]);
      if (current_build >= 0 && (strobe_kind != K_NORMAL || b_frame[current_build] != strobe_frame)) begin
        b_doomed[current_build] = 1'b1;
      end
    end

    if (!running) begin
      if (p_valid) expect_choice(p_frame, SRC_NONE);
      p_valid = 1'b0;
      copy_records.delete();
      while (ready_ids.size() != 0) discard_build(ready_ids[0]);
      if (current_build >= 0) b_doomed[current_build] = 1'b1;
    end
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void monitor_step();
    logic [127:0] record;
    logic [127:0] expected;
    logic [ 31:0] frame;
    int           source;
    int           latency;
    bit           last;

    if (tvalid && !in_list) begin
      in_list = 1'b1;
      list_first_cycle = cycle;
      lists_started++;
      if (expected_count.size() == 0) begin
        fail("list started with none expected");
      end else if (expected_reference[0] >= 0) begin
        latency = cycle - expected_reference[0];
        if (latency > max_latency) max_latency = latency;
        if (latency > FIRST_BEAT_LIMIT)
          fail($sformatf("first beat %0d cycles after the strobe", latency));
      end
    end

    // every beat of a list carries the port of its strobe
    if (tvalid && expected_port.size() != 0 && tdest !== expected_port[0]) begin
      fail($sformatf("TDEST %b on a list of frame %0d, expected %0b", tdest, expected_frame[0],
                     expected_port[0]));
    end
    if (in_list && expected_port.size() != 0 && active_port != expected_port[0]) port_moved = 1'b1;

    if (tvalid && tready) begin
      if (!second_beat) begin
        first_half = tdata;
        if (tlast) fail("TLAST on a first beat");
      end else if (expected_count.size() == 0 || expected_records.size() == 0) begin
        fail("record with none expected");
      end else begin
        record = {first_half, tdata};
        expected = expected_records.pop_front();
        last = (list_records_seen + 1 == expected_count[0]);
        if (record !== expected) begin
          fail($sformatf(
               "record %0d of frame %0d: got %h expected %h",
               list_records_seen,
               expected_frame[0],
               record,
               expected
               ));
        end
        if (tlast !== last) begin
          fail($sformatf(
               "TLAST %0b on record %0d of %0d", tlast, list_records_seen, expected_count[0]));
        end
        list_records_seen++;
        sent_records.push_back(record);
        if (record[17:16] != 2'd0) wavelength_seen++;
        if (last) begin
          done_frame.push_back(expected_frame[0]);
          done_source.push_back(expected_source[0]);
          source_count[expected_source[0]]++;
          port_count[expected_port[0]]++;
          last_source = expected_source[0];
          void'(expected_count.pop_front());
          void'(expected_frame.pop_front());
          void'(expected_source.pop_front());
          void'(expected_reference.pop_front());
          void'(expected_port.pop_front());
          list_records_seen = 0;
          in_list = 1'b0;
          lists_finished++;
          last_list_first_cycle = list_first_cycle;
          last_list_end_cycle   = cycle;
        end
      end
      second_beat = !second_beat;
    end

    if ((sent_valid || list_done || build_discard) && !sent_ready) reports_waited++;

    if (sent_valid && sent_ready) begin
      if (sent_records.size() == 0) begin
        fail("sent_valid with no record sent");
      end else begin
        record = sent_records.pop_front();
        if (sent_frame !== record[127:96] || sent_words !== record[79:64] ||
            sent_flags !== record[63:56] || sent_tag !== record[15:0]) begin
          fail(
              $sformatf(
              "sent %h/%h/%h/%h for record %h", sent_frame, sent_words, sent_flags, sent_tag, record
              ));
        end
      end
    end

    if (list_done && sent_ready) begin
      if (done_frame.size() == 0) begin
        fail("list_done with no list ended");
      end else begin
        frame  = done_frame.pop_front();
        source = done_source.pop_front();
        if (list_frame !== frame || list_source !== source[1:0]) begin
          fail($sformatf(
               "list_done frame %0d source %0d, expected %0d %0d",
               list_frame,
               list_source,
               frame,
               source
               ));
        end
      end
    end

    if (build_discard && sent_ready) begin
      observed_discards++;
      if (expected_discards.exists(list_frame) && expected_discards[list_frame] > 0) begin
        expected_discards[list_frame]--;
      end else begin
        fail($sformatf("unexpected discard of frame %0d", list_frame));
      end
    end

    if (list_choice_valid) begin
      choice_frame_seen.push_back(list_choice_frame);
      choice_source_seen.push_back(int'(list_choice_source));
    end
    while (choice_frame_seen.size() != 0 && choice_frame_expected.size() != 0) begin
      if (choice_frame_seen[0] !== choice_frame_expected[0] ||
          choice_source_seen[0] != choice_source_expected[0]) begin
        fail($sformatf("list choice frame %0d source %0d, expected %0d %0d", choice_frame_seen[0],
                       choice_source_seen[0], choice_frame_expected[0], choice_source_expected[0]));
      end
      void'(choice_frame_seen.pop_front());
      void'(choice_source_seen.pop_front());
      void'(choice_frame_expected.pop_front());
      void'(choice_source_expected.pop_front());
    end
    if (choice_frame_seen.size() > 1) fail("list choice with no strobe waiting for one");

    if (event_emitter[15]) observed_misses++;
    if ((event_emitter & ~(26'd1 << 15)) != 0) fail("event outside DEADLINE_MISS");
  endfunction

  // CLOCKED MODEL, MONITOR AND WATCHDOG
  int reset_cycles = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: %0d cycles", cycle);
    if (!rst_n) begin
      reset_cycles++;
      if (reset_cycles > 1 && (tvalid !== 1'b0 || init_done_emitter !== 1'b0)) begin
        fail("TVALID or init_done high in reset");
      end
      model_reset();
    end else begin
      // init_done rises at the first clock edge out of reset
      if (reset_cycles == 0 && init_done_emitter !== 1'b1)
        fail("init_done_emitter low after reset");
      reset_cycles = 0;
      model_step();
      monitor_step();
    end
  end

  // READY DRIVERS
  always @(posedge clk) sent_ready <= ($urandom_range(99) < sent_ready_percent);

  int burst_left = 0;
  always @(posedge clk) begin
    case (ready_mode)
      READY_ALWAYS: tready <= 1'b1;
      READY_RANDOM: tready <= ($urandom_range(99) < ready_percent);
      READY_ALTERNATE: tready <= !tready;
      default: begin
        if (burst_left == 0) begin
          burst_left <= $urandom_range(400, 20);
          tready <= !tready;
        end else begin
          burst_left <= burst_left - 1;
        end
      end
    endcase
  end

  // STIMULUS
  // Records come in wavelength groups, each in start-word order, and the
  // groups rotate from the frame's own wavelength.
  int start_word;
  int group_wavelength;
  bit [3:0] groups_used;

  function automatic void groups_begin(logic [31:0] frame);
    start_word = 0;
    group_wavelength = int'(frame % 4);
    groups_used = 4'b0001 << group_wavelength;
  endfunction

  function automatic void group_step();
    int next;
    if (&groups_used || $urandom_range(99) >= 4) return;
    next = group_wavelength;
    do next = (next + $urandom_range(3, 1)) % 4; while (groups_used[next]);
    group_wavelength = next;
    groups_used[next] = 1'b1;
    start_word = 0;
  endfunction

  function automatic logic [127:0] random_record(logic [31:0] frame, bit pinned, bit quiet);
    logic [127:0] record;
    logic [  7:0] flags;
    record = '0;
    flags  = 8'd0;
    group_step();
    start_word += $urandom_range(60, 1);
    record[127:96] = frame;
    record[95:80]  = start_word[15:0];
    record[79:64]  = $urandom_range(500, 0);
    if (quiet) begin
      flags[F_QUIET] = 1'b1;
      flags[F_COLLISION] = $urandom_range(3) == 0;
      record[55:48] = 8'd255;
    end else begin
      flags[F_PINNED] = pinned;
      flags[F_FIRST] = $urandom_range(1);
      flags[F_COLLISION] = pinned && $urandom_range(7) == 0;
      flags[F_STATUS] = !pinned && $urandom_range(7) == 0;
      record[55:48] = $urandom;
      record[47:46] = $urandom;
      record[45:32] = $urandom;
      record[15:0] = $urandom;
    end
    record[17:16] = 2'(group_wavelength);
    record[63:56] = flags;
    return record;
  endfunction

  task automatic tick(int count = 1);
    repeat (count) @(posedge clk);
  endtask

  // Each task starts right after a clock edge and returns right after one;
  // a signal driven there is seen in the next cycle.
  task automatic strobe(logic [1:0] kind, logic [31:0] frame, int deadline);
    strobe_event <= 1'b1;
    strobe_kind <= kind;
    strobe_frame <= frame;
    strobe_deadline <= deadline[15:0];
    tick();
    strobe_event <= 1'b0;
  endtask

  task automatic build_begin(logic [31:0] frame);
    groups_begin(frame);
    build_start <= 1'b1;
    build_frame <= frame;
    tick();
    build_start <= 1'b0;
  endtask

  task automatic build_records(logic [31:0] frame, int count, int pinned_percent, int gap_max);
    bit quiet;
    bit pinned;
    int gap;
    // valid is lowered only for a gap, never twice in one time step
    for (int i = 0; i < count; i++) begin
      quiet = ($urandom_range(99) < 5);
      pinned = !quiet && ($urandom_range(99) < pinned_percent);
      gap = gap_max > 0 ? $urandom_range(gap_max) : 0;
      if (gap > 0) begin
        record_write_valid <= 1'b0;
        tick(gap);
      end
      record_write_valid  <= 1'b1;
      record_write_data   <= random_record(frame, pinned, quiet);
      record_write_pinned <= pinned || quiet;
      tick();
    end
    record_write_valid <= 1'b0;
  endtask

  task automatic build_end();
    build_done <= 1'b1;
    tick();
    build_done <= 1'b0;
  endtask

  task automatic build(logic [31:0] frame, int count, int pinned_percent, int gap_max,
                       int done_delay);
    build_begin(frame);
    build_records(frame, count, pinned_percent, gap_max);
    tick(done_delay);
    build_end();
  endtask

  task automatic wait_lists(int count, int limit = 400000);
    int waited;
    waited = 0;
    while (lists_finished < count) begin
      tick();
      waited++;
      if (waited > limit) begin
        fail($sformatf("waited %0d cycles for list %0d", limit, count));
        return;
      end
    end
  endtask

  task automatic settle(int cycles = 50);
    tick(cycles);
  endtask

  task automatic check_bookkeeping(string phase);
    int pending;
    pending = 0;
    foreach (expected_discards[frame]) pending += expected_discards[frame];
    if (pending != 0) fail($sformatf("%s: %0d expected discards not seen", phase, pending));
    if (expected_misses != observed_misses) begin
      fail($sformatf(
           "%s: %0d deadline misses counted, %0d expected", phase, observed_misses, expected_misses
           ));
    end
    if (expected_count.size() != 0)
      fail($sformatf("%s: %0d lists not sent", phase, expected_count.size()));
    if (choice_frame_expected.size() != 0 || choice_frame_seen.size() != 0) begin
      fail($sformatf("%s: %0d list choices expected and %0d seen unmatched", phase,
                     choice_frame_expected.size(), choice_frame_seen.size()));
    end
    if (p_valid) fail($sformatf("%s: a strobe still waits", phase));
    $display("%s: done, lists %0d, discards %0d, misses %0d, errors %0d", phase, lists_finished,
             observed_discards, observed_misses, errors);
  endtask

  task automatic do_reset(int length);
    rst_n <= 1'b0;
    running <= 1'b0;
    strobe_event <= 1'b0;
    build_start <= 1'b0;
    build_done <= 1'b0;
    record_write_valid <= 1'b0;
    tick(length);
    rst_n <= 1'b1;
  endtask

  task automatic expect_source(int source, string what);
    if (last_source != source)
      fail($sformatf("%s: list source %0d, expected %0d", what, last_source, source));
  endtask

  // DIRECTED TESTS
  task automatic test_normal();
    int first;
    first = lists_finished;
    ready_mode = READY_ALWAYS;
    strobe(K_START, 99, 100);
    wait_lists(first + 1);
    expect_source(SRC_EMPTY, "start strobe");
    build(100, 40, 30, 0, 2);
    tick(10);
    strobe(K_NORMAL, 100, 1000);
    wait_lists(first + 2);
    expect_source(SRC_BUILD, "normal list");
    if (last_list_end_cycle - last_list_first_cycle != 2 * 40 - 1) begin
      fail($sformatf(
           "40 records took %0d cycles at full speed",
           last_list_end_cycle - last_list_first_cycle + 1
           ));
    end

    ready_mode = READY_RANDOM;
    ready_percent = 30;
    build(101, 200, 40, 1, 1);
    strobe(K_NORMAL, 101, 1000);
    wait_lists(first + 3);
    expect_source(SRC_BUILD, "list under backpressure");
    settle();
    check_bookkeeping("normal list");
  endtask

  task automatic test_late_build();
    int first;
    first = lists_finished;
    ready_mode = READY_RANDOM;
    ready_percent = 70;

    // the build ends after the strobe, well before the deadline
    build_begin(102);
    strobe(K_NORMAL, 102, 500);
    build_records(102, 30, 50, 5);
    tick(60);
    build_end();
    wait_lists(first + 1);
    expect_source(SRC_BUILD, "build ending before its deadline");

    // the build ends exactly strobe_deadline cycles after frame_start
    build_begin(103);
    build_records(103, 10, 50, 0);
    strobe(K_NORMAL, 103, 300);
    tick(298);
    build_end();
    wait_lists(first + 2);
    expect_source(SRC_BUILD, "build ending on the deadline");

    // one cycle later it is late: the copy of frame 103 is repeated as 104
    build_begin(104);
    build_records(104, 10, 50, 0);
    strobe(K_NORMAL, 104, 300);
    tick(299);
    build_end();
    wait_lists(first + 3);
    expect_source(SRC_REPEAT, "build ending one cycle after the deadline");

    // deadline 0 decides at once
    build_begin(105);
    strobe(K_NORMAL, 105, 0);
    build_end();
    wait_lists(first + 4);
    expect_source(SRC_REPEAT, "deadline 0");

    // a build ending with strobe_event is one cycle after frame_start
    build_begin(106);
    build_records(106, 4, 50, 0);
    fork
      strobe(K_NORMAL, 106, 0);
      build_end();
    join
    wait_lists(first + 5);
    expect_source(SRC_REPEAT, "build ending with strobe_event, deadline 0");
    build_begin(107);
    build_records(107, 4, 50, 0);
    fork
      strobe(K_NORMAL, 107, 1);
      build_end();
    join
    wait_lists(first + 6);
    expect_source(SRC_BUILD, "build ending with strobe_event, deadline 1");
    settle();
    check_bookkeeping("late build");
  endtask

  task automatic test_miss_cases();
    int first;
    first = lists_finished;
    ready_mode = READY_RANDOM;
    ready_percent = 60;

    // a miss after an epoch change gives the empty record
    build(107, 20, 60, 0, 1);
    strobe(K_NORMAL, 107, 100);
    wait_lists(first + 1);
    cfg_epoch <= cfg_epoch + 1'b1;
    tick(2);
    build_begin(108);
    strobe(K_NORMAL, 108, 20);
    build_records(108, 5, 50, 0);
    tick(200);
    build_end();
    wait_lists(first + 2);
    expect_source(SRC_EMPTY, "miss after an epoch change");

    // an empty build sends the empty record and leaves an empty copy
    build(109, 0, 0, 0, 1);
    strobe(K_NORMAL, 109, 100);
    wait_lists(first + 3);
    expect_source(SRC_BUILD, "empty build");
    build_begin(110);
    strobe(K_NORMAL, 110, 10);
    build_records(110, 5, 100, 0);
    tick(100);
    build_end();
    wait_lists(first + 4);
    expect_source(SRC_EMPTY, "miss with an empty copy");

    // more records than a buffer holds: the rest are dropped
    ready_mode = READY_ALWAYS;
    build(113, MAX_RECORDS + 3, 50, 0, 1);
    strobe(K_NORMAL, 113, 100);
    wait_lists(first + 5);
    first++;

    // more pinned records than the copy holds
    ready_mode = READY_ALWAYS;
    build(111, COPY_RECORDS + 40, 100, 0, 1);
    strobe(K_NORMAL, 111, 100);
    wait_lists(first + 5);
    build_begin(112);
    strobe(K_NORMAL, 112, 5);
    build_records(112, 3, 100, 0);
    tick(50);
    build_end();
    wait_lists(first + 6);
    expect_source(SRC_REPEAT, "repeat of a full copy");
    settle();
    check_bookkeeping("miss cases");
  endtask

  task automatic test_resync();
    int first;
    first = lists_finished;
    ready_mode = READY_RANDOM;
    ready_percent = 50;

    // an ended build is passed by a resync
    build(114, 10, 50, 0, 1);
    strobe(K_RESYNC, 200, 1000);
    wait_lists(first + 1);
    expect_source(SRC_EMPTY, "resync");

    // a build in progress at a resync is discarded when it ends
    build_begin(201);
    build_records(201, 20, 50, 3);
    strobe(K_RESYNC, 300, 1000);
    tick(100);
    build_end();
    wait_lists(first + 2);

    // a repeated number sends one more empty record
    build(301, 10, 50, 0, 1);
    strobe(K_RESYNC, 300, 1000);
    wait_lists(first + 3);
    expect_source(SRC_EMPTY, "repeated number");
    build(301, 10, 50, 0, 1);
    strobe(K_NORMAL, 301, 1000);
    wait_lists(first + 4);
    expect_source(SRC_BUILD, "normal strobe after a resync");
    settle();
    check_bookkeeping("resync");
  endtask

  task automatic test_strobe_during_list();
    int first;
    first = lists_finished;
    ready_mode = READY_RANDOM;
    ready_percent = 10;

    // a strobe during a long list waits for its end; its build was in time
    build(302, 300, 30, 0, 1);
    strobe(K_NORMAL, 302, 1000);
    tick(20);
    build(303, 20, 30, 0, 1);
    strobe(K_NORMAL, 303, 100);
    wait_lists(first + 2);
    expect_source(SRC_BUILD, "strobe during a list, build in time");

    // the deadline passes during the list with the build unfinished
    build(304, 300, 30, 0, 1);
    strobe(K_NORMAL, 304, 1000);
    tick(20);
    build_begin(305);
    strobe(K_NORMAL, 305, 100);
    build_records(305, 20, 30, 0);
    tick(400);
    build_end();
    wait_lists(first + 4);
    expect_source(SRC_REPEAT, "strobe during a list, deadline passed");

    // two strobes during one list: the first is dropped with a miss, and a
    // build started while both buffers were taken is discarded
    ready_percent = 5;
    build(306, 400, 30, 0, 1);
    strobe(K_NORMAL, 306, 1000);
    tick(20);
    build(307, 10, 30, 0, 1);
    strobe(K_NORMAL, 307, 100);
    tick(20);
    build(308, 10, 30, 0, 1);
    strobe(K_NORMAL, 308, 5000);
    ready_percent = 50;
    wait_lists(first + 6);
    expect_source(SRC_REPEAT, "strobe after a dropped strobe");
    settle();
    check_bookkeeping("strobe during a list");
  endtask

  task automatic test_running();
    int first;
    first = lists_finished;
    ready_mode = READY_ALWAYS;
    build(309, 10, 50, 0, 1);
    strobe(K_NORMAL, 309, 100);
    wait_lists(first + 1);
    build(310, 10, 50, 0, 1);
    running <= 1'b0;
    tick(5);
    strobe(K_NORMAL, 310, 100);
    tick(30);
    running <= 1'b1;
    tick();
    strobe(K_START, 400, 100);
    wait_lists(first + 2);
    expect_source(SRC_EMPTY, "start strobe after enable");
    build_begin(401);
    strobe(K_NORMAL, 401, 10);
    build_records(401, 5, 50, 0);
    tick(50);
    build_end();
    wait_lists(first + 3);
    expect_source(SRC_EMPTY, "miss with no copy after enable");
    settle();
    check_bookkeeping("disable and enable");
  endtask

  task automatic test_throughput(int mode, string name);
    int first;
    int total;
    first = lists_finished;
    ready_mode = mode;
    ready_percent = 50;
    build(500, MAX_RECORDS, 40, 0, 1);
    strobe(K_NORMAL, 500, 1000);
    wait_lists(first + 1);
    // cycles from the frame_start cycle, one before strobe_event, to the last beat
    total = last_list_end_cycle - (last_strobe_cycle - 1);
    $display("%s: %0d records in %0d cycles after the strobe, first beat after %0d", name,
             MAX_RECORDS, total, last_list_first_cycle - (last_strobe_cycle - 1));
    if (total > FULL_FRAME_LIMIT)
      fail($sformatf("%s: %0d records took %0d cycles", name, MAX_RECORDS, total));
    settle();
    check_bookkeeping(name);
  endtask

  task automatic test_reset_mid_list();
    int first;
    ready_mode = READY_RANDOM;
    ready_percent = 20;

    // reset in a list, then a start strobe in the first cycle after reset
    build(600, 100, 50, 0, 1);
    strobe(K_NORMAL, 600, 1000);
    tick(80);
    do_reset(3);
    first = lists_finished;
    running <= 1'b1;
    strobe(K_START, 700, 100);
    wait_lists(first + 1);
    expect_source(SRC_EMPTY, "start strobe right after reset");
    build(701, 10, 50, 0, 1);
    strobe(K_NORMAL, 701, 100);
    wait_lists(first + 2);
    expect_source(SRC_BUILD, "list after reset");

    // reset in a build, then a build start in the first cycle after reset
    build(702, 50, 50, 0, 1);
    strobe(K_NORMAL, 702, 1000);
    build_begin(703);
    build_records(703, 10, 50, 0);
    do_reset(2);
    first = lists_finished;
    running <= 1'b1;
    build(800, 10, 50, 0, 1);
    strobe(K_NORMAL, 800, 100);
    wait_lists(first + 1);
    expect_source(SRC_BUILD, "build started right after reset");
    settle();
    check_bookkeeping("reset in a list and in a build");
  endtask

  // The wavelength field passes unchanged in a list from a build and in a
  // repeat, whose records keep their saved order, and is 0 in the empty record.
  task automatic test_wavelength();
    int first;
    int shown;
    first = lists_finished;
    shown = wavelength_seen;
    ready_mode = READY_RANDOM;
    ready_percent = 60;
    build(901, 80, 60, 0, 1);
    strobe(K_NORMAL, 901, 1000);
    wait_lists(first + 1);
    expect_source(SRC_BUILD, "list with wavelengths");
    if (wavelength_seen == shown) fail("no record of the list had a wavelength");
    shown = wavelength_seen;
    build_begin(902);
    strobe(K_NORMAL, 902, 5);
    build_records(902, 3, 50, 0);
    tick(50);
    build_end();
    wait_lists(first + 2);
    expect_source(SRC_REPEAT, "repeat with wavelengths");
    if (wavelength_seen == shown) fail("no record of the repeat had a wavelength");
    strobe(K_RESYNC, 903, 100);
    wait_lists(first + 3);
    expect_source(SRC_EMPTY, "empty record after wavelengths");
    settle();
    check_bookkeeping("wavelength field");
  endtask

  // A list goes to the active port at its strobe, also when the port changes
  // while the list waits for its build or streams, and a replaced strobe's
  // port is not used.
  task automatic test_port();
    int first;
    first = lists_finished;
    ready_mode = READY_RANDOM;
    ready_percent = 30;

    active_port <= 1'b1;
    tick();
    strobe(K_RESYNC, 1000, 100);
    wait_lists(first + 1);
    expect_source(SRC_EMPTY, "empty record on port 1");

    build(1001, 100, 40, 0, 1);
    active_port <= 1'b0;
    tick();
    strobe(K_NORMAL, 1001, 1000);
    repeat (6) begin
      tick(15);
      active_port <= !active_port;
    end
    wait_lists(first + 2);
    expect_source(SRC_BUILD, "list on port 0 with the port changing");

    active_port <= 1'b1;
    build_begin(1002);
    strobe(K_NORMAL, 1002, 800);
    active_port <= 1'b0;
    build_records(1002, 10, 60, 0);
    tick(50);
    build_end();
    wait_lists(first + 3);
    expect_source(SRC_BUILD, "late build on the port of its strobe");

    build_begin(1003);
    strobe(K_NORMAL, 1003, 3000);
    tick(10);
    active_port <= 1'b1;
    tick();
    strobe(K_NORMAL, 1004, 5);
    build_records(1003, 5, 50, 0);
    tick(30);
    build_end();
    wait_lists(first + 4);
    settle();
    check_bookkeeping("port of a list");
    if (port_count[0] == 0 || port_count[1] == 0)
      fail($sformatf("lists by port %0d and %0d", port_count[0], port_count[1]));
    if (!port_moved) fail("the active port never changed during a list");
  endtask

  // The ledger takes reports slowly, around list ends and discards
  task automatic test_ledger_wait();
    int waited;
    waited = reports_waited;
    sent_ready_percent = 25;
    test_resync();
    test_strobe_during_list();
    sent_ready_percent = 100;
    if (reports_waited == waited) fail("no report waited for sent_ready");
  endtask

  // The port changes at random, also in strobe cycles and inside lists
  bit port_random = 1'b0;
  always @(posedge clk) if (port_random && $urandom_range(299) == 0) active_port <= !active_port;

  // RANDOM TEST
  // A small time base: a strobe comes once the previous list has begun, each
  // strobe asks for a build of the next frame, and builds run one at a time,
  // some long enough to miss their deadline.
  int strobes_sent = 0;
  logic [31:0] random_frame;
  bit random_active = 1'b0;

  task automatic random_strobes(int frames);
    int choice;
    int deadline;
    strobe(K_RESYNC, random_frame, 100);
    strobes_sent++;
    for (int i = 1; i < frames; i++) begin
      choice = $urandom_range(99);
      while (lists_started < strobes_sent) tick();
      tick($urandom_range(choice < 30 ? 100 : 1500, 10));
      if (choice < 5) begin
        random_frame = random_frame + $urandom_range(5) - 2;
        strobe(K_RESYNC, random_frame, 100);
      end else begin
        choice = $urandom_range(99);
        deadline = choice < 60 ? 4000 : (choice < 90 ? $urandom_range(800) : $urandom_range(3));
        random_frame = random_frame + 1;
        strobe(K_NORMAL, random_frame, deadline);
      end
      strobes_sent++;
      if ($urandom_range(9) == 0) begin
        ready_mode = $urandom_range(READY_BURSTY);
        ready_percent = $urandom_range(90, 10);
        sent_ready_percent = $urandom_range(1) ? 100 : $urandom_range(90, 20);
      end
    end
    while (lists_started < strobes_sent) tick();
    random_active = 1'b0;
  endtask

  task automatic random_builds();
    int asked;
    int count;
    int choice;
    asked = strobes_sent;
    while (random_active) begin
      if (strobes_sent > asked) begin
        choice = $urandom_range(99);
        tick($urandom_range(200, 5));
        asked = strobes_sent;
        if ($urandom_range(9) == 0) cfg_epoch <= cfg_epoch + 1'b1;
        count = choice < 10 ?
            0 : (choice < 85 ? $urandom_range(60, 1) : $urandom_range(MAX_RECORDS, 100));
        build(random_frame + 1, count, $urandom_range(100), $urandom_range(3), $urandom_range(9
              ) == 0 ? $urandom_range(3000, 500) : $urandom_range(20, 1));
      end else begin
        tick();
      end
    end
  endtask

  task automatic test_random();
    random_frame  = $urandom;
    strobes_sent  = lists_started;
    random_active = 1'b1;
    port_random   = 1'b1;
    fork
      random_strobes(RANDOM_FRAMES);
      random_builds();
    join
    port_random = 1'b0;
    tick(10);
    strobe(K_RESYNC, random_frame + 100, 100);
    wait_lists(lists_finished + 1);
    settle(100);
    check_bookkeeping("random");
    $display("random: lists by source build %0d, repeat %0d, empty %0d", source_count[SRC_BUILD],
             source_count[SRC_REPEAT], source_count[SRC_EMPTY]);
    $display("random: lists by port %0d and %0d", port_count[0], port_count[1]);
  endtask

  initial begin
    do_reset(4);
    tick(2);
    running <= 1'b1;
    tick(2);
    test_normal();
    test_late_build();
    test_miss_cases();
    test_resync();
    test_strobe_during_list();
    test_running();
    test_throughput(READY_RANDOM, "throughput at random 50% ready");
    test_throughput(READY_ALTERNATE, "throughput at alternate-cycle ready");
    test_reset_mid_list();
    test_wavelength();
    test_port();
    test_ledger_wait();
    test_random();
    $display("first beat after a strobe with its build ended: at most %0d cycles", max_latency);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
