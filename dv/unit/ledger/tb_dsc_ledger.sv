// Directed and random test of dsc_ledger against a byte-place model of the specification's ledger.
module tb_dsc_ledger;

  parameter int FH_ALLOCS = 32;
  parameter int MAX_SPLITS = 16;
  parameter int OUTCOME_FRAMES = 4;
  parameter int RANDOM_FRAMES = 240;
  parameter int CHECK_EVERY = 12;
  parameter int CONTEXTS = 6;
  parameter int QUEUE_DEPTH = 16;

  localparam int CYCLE_LIMIT = 4_000_000;
  localparam int READOUT_LIMIT = 64;
  localparam int BUILD_GUARD = 24;  // quiet cycles before a regrant
  localparam int OUTCOME_GUARD = 8;
  localparam int SETTLE_CYCLES = 400;
  localparam longint TAG_BYTES_LIMIT = 40_000;

  localparam int F_PINNED = 0;
  localparam int F_FIRST = 1;
  localparam int F_QUIET = 3;
  localparam int F_REPEAT = 4;
  localparam int F_EMPTY = 6;
  localparam int F_MISS = 7;

  localparam int SRC_BUILD = 0;
  localparam int SRC_REPEAT = 1;
  localparam int SRC_EMPTY = 2;
  localparam int SRC_NONE = 3;

  localparam int EV_DUPLICATE = 10;
  localparam int EV_STALE = 11;
  localparam int EV_UNKNOWN = 12;
  localparam int EV_TIMEOUT = 13;

  localparam int EK_RECORD = 0;
  localparam int EK_RECORD_DONE = 1;
  localparam int EK_DONE = 2;
  localparam int EK_DISCARD = 3;
  localparam int EK_CHOICE = 4;

  typedef struct {
    int          kind;
    logic [31:0] frame;
    logic [15:0] tag;
    logic [7:0]  flags;
    int          source;
    bit          first;   // first record of a list
    bit          passed;  // a discard that a strobe passed in the emitter
  } emit_t;

  typedef struct {
    logic [31:0] frame;
    logic [15:0] tag;
    bit          received;
    int          used;
  } outcome_t;

  typedef struct {
    int     index;
    int     slot;
    longint bytes;
  } bytes_t;

  typedef logic [15:0] tag_queue_t[$];

  // DUT
  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    running = 1'b0;
  logic                    build_start = 1'b0;
  logic [            31:0] build_frame = '0;
  logic                    build_done = 1'b0;
  logic                    strobe_event = 1'b0;
  logic [            31:0] strobe_frame = '0;
  logic                    switch_grant = 1'b0;
  logic [FH_ALLOCS*24-1:0] cfg_fh_regrant_bound = '0;
  logic [   FH_ALLOCS-1:0] cfg_fh_flush = '0;
  logic                    ledger_report_valid = 1'b0;
  logic [             4:0] ledger_report_index = '0;
  logic [            15:0] ledger_report_bytes = '0;
  logic                    ledger_flush_valid = 1'b0;
  logic [             4:0] ledger_flush_index = '0;
  logic [            31:0] ledger_flush_bytes = '0;
  logic                    carry_valid = 1'b0;
  logic [             4:0] carry_index = '0;
  logic [            31:0] carry_bytes = '0;
  logic                    scheduled_valid = 1'b0;
  logic [             4:0] scheduled_index = '0;
  logic [             3:0] scheduled_slot = '0;
  logic [            31:0] scheduled_bytes = '0;
  logic                    sent_valid = 1'b0;
  logic [            31:0] sent_frame = '0;
  logic [            15:0] sent_tag = '0;
  logic [             7:0] sent_flags = '0;
  logic                    list_done = 1'b0;
  logic [            31:0] list_frame = '0;
  logic [             1:0] list_source = '0;
  logic                    build_discard = 1'b0;
  logic                    discard_passed = 1'b0;
  wire                     sent_ready;
  logic                    list_choice_valid = 1'b0;
  logic [            31:0] list_choice_frame = '0;
  logic [             1:0] list_choice_source = '0;
  logic                    outcome_valid = 1'b0;
  logic [             8:0] outcome_index = '0;
  logic [             6:0] outcome_slot = '0;
  logic [            31:0] outcome_frame = '0;
  logic                    outcome_received = 1'b0;
  logic [            15:0] outcome_used = '0;
  logic                    readout_request = 1'b0;
  logic [            15:0] readout_address = '0;

  wire                     init_done_ledger;
  wire  [FH_ALLOCS*32-1:0] regrant_bytes;
  wire                     readout_ack;
  wire  [            31:0] readout_data;
  wire  [            22:0] event_ledger;

  always #5 clk = ~clk;

  localparam int RUN_COPIES = 4;

  dsc_ledger #(
      .FH_ALLOCS     (FH_ALLOCS),
      .MAX_SPLITS    (MAX_SPLITS),
      .OUTCOME_FRAMES(OUTCOME_FRAMES),
      .CONTEXTS      (CONTEXTS),
      .QUEUE_DEPTH   (QUEUE_DEPTH),
      .RUN_COPIES    (RUN_COPIES)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done_ledger    (init_done_ledger),
      .running             ({RUN_COPIES{running}}),
      .build_start         ({(CONTEXTS + 1){build_start}}),
      .build_frame         (build_frame),
      .build_done          (build_done),
      .strobe_event        (strobe_event),
      .strobe_frame        (strobe_frame),
      .switch_grant        (switch_grant),
      .cfg_fh_regrant_bound(cfg_fh_regrant_bound),
      .cfg_fh_flush        (cfg_fh_flush),
      .ledger_report_valid (ledger_report_valid),
      .ledger_report_index (ledger_report_index),
      .ledger_report_bytes (ledger_report_bytes),
      .ledger_flush_valid  (ledger_flush_valid),
      .ledger_flush_index  (ledger_flush_index),
      .ledger_flush_bytes  (ledger_flush_bytes),
      .splitter_carry_valid(carry_valid),
      .splitter_carry_index(carry_index),
      .splitter_carry_bytes(carry_bytes),
      .packer_carry_valid  (carry_valid),
      .packer_carry_index  (carry_index),
      .packer_carry_bytes  (carry_bytes),
      .scheduled_valid     (scheduled_valid),
      .scheduled_index     (scheduled_index),
      .scheduled_slot      (scheduled_slot),
      .scheduled_bytes     (scheduled_bytes),
      .sent_valid          (sent_valid),
      .sent_frame          (sent_frame),
      .sent_tag            (sent_tag),
      .sent_flags          (sent_flags),
      .list_done           (list_done),
      .list_frame          (list_frame),
      .list_source         (list_source),
      .build_discard       (build_discard),
      .discard_passed      (discard_passed),
      .sent_ready          (sent_ready),
      .list_choice_valid   (list_choice_valid),
      .list_choice_frame   (list_choice_frame),
      .list_choice_source  (list_choice_source),
      .outcome_valid       (outcome_valid),
      .outcome_index       (outcome_index),
      .outcome_slot        (outcome_slot),
      .outcome_frame       (outcome_frame),
      .outcome_received    (outcome_received),
      .outcome_used        (outcome_used),
      .regrant_bytes       (regrant_bytes),
      .readout_request     (readout_request),
      .readout_address     (readout_address),
      .readout_ack         (readout_ack),
      .readout_data        (readout_data),
      .event_ledger        (event_ledger)
  );

  // TESTBENCH STATE
  int cycle_count = 0;
  int errors = 0;
  int seen_duplicate = 0;
  int seen_stale = 0;
  int seen_unknown = 0;
  int seen_timeout = 0;

  emit_t emit_queue[$];
  outcome_t outcome_queue[$];
  bytes_t report_queue[$];
  bytes_t flush_queue[$];
  bytes_t sched_queue[$];

  bit pend_strobe = 1'b0;
  logic [31:0] pend_strobe_frame;
  bit pend_passing = 1'b0;  // the strobe passes one that got no list
  bit pend_drop = 1'b0;
  logic [31:0] pend_drop_frame;
  bit pend_switch = 1'b0;
  logic [FH_ALLOCS-1:0] pend_flush_mask;
  bit pend_start = 1'b0;
  logic [31:0] pend_start_frame;
  bit pend_done = 1'b0;
  int check_regrant = 0;  // cycles until the regrant of a build start is checked
  bit pend_regrant_check = 1'b0;
  bit pend_readout = 1'b0;
  bit pend_stop = 1'b0;
  logic [15:0] pend_readout_address;
  bit trace;
  int trace_entry = -1;

  bit freeze_ends = 1'b0;  // holds list ends and discards back
  bit background = 1'b0;  // random reports and bank flushes
  int last_record_cycle = -10;
  int last_end_cycle = -100;
  int last_outcome_cycle = -100;
  int last_strobe_cycle = -100;
  int last_choice_cycle = -100;
  int emit_gap_percent = 30;
  int reports_held = 0;  // cycles an emitter event waited for sent_ready
  int lists_waiting = 0;  // queued lists whose first record is not out
  bit list_open_in_queue = 1'b0;
  int lists_of_frame[logic [31:0]];  // queued or streaming lists per frame

  `include "ledger_model.svh"


  // TESTBENCH PLANS, NOT SEEN BY THE MODEL
  // Outcomes of a frame come a frame after its list on the line, and never
  // within LIST_TO_OUTCOME cycles of the list end here.
  localparam int LIST_TO_OUTCOME = 32;
  int         exposed_cycle[MODEL_FRAMES];
  // Bytes planned for a build stay reserved until scheduled, so a bank flush
  // never takes them.
  longint     r_reserved   [   FH_ALLOCS];
  tag_queue_t planned_tags [logic          [31:0]];
  tag_queue_t copy_tags;
  bit         outcome_sent [longint];

  // RARE PATHS
  // The ledger's two rarest paths, seen inside the design: a frame closed at
  // the end of its list, and every build context taking a build.
  int seen_close_at_end = 0;
  int seen_contexts_full = 0;
  bit contexts_full;
  bit contexts_full_before = 1'b0;

  always_comb begin
    contexts_full = 1'b1;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (dut.context_state[c*2+:2] == 2'd0) contexts_full = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_control.close_at_end) seen_close_at_end++;
      if (contexts_full && !contexts_full_before) seen_contexts_full++;
    end
    contexts_full_before <= rst_n && contexts_full;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle_count > CYCLE_LIMIT) $fatal(1, "watchdog: %0d cycles", cycle_count);
  end

  // EVENT MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      if (event_ledger[EV_DUPLICATE]) seen_duplicate++;
      if (event_ledger[EV_STALE]) seen_stale++;
      if (event_ledger[EV_UNKNOWN]) seen_unknown++;
      if (event_ledger[EV_TIMEOUT]) seen_timeout++;
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("%0d: %s", cycle_count, message);
  endfunction

  function automatic longint r_available(int index);
    return m_pool[index] - r_reserved[index];
  endfunction

  function automatic logic [15:0] make_tag(int index, int slot);
    return {index[8:0], slot[6:0]};
  endfunction

  // ONE CYCLE
  // Inputs are driven after the clock edge and the model takes the same events
  // in the order the ledger applies them: byte pulses, outcome, list event,
  // strobe, flush, build end and build start. The regrant of a build start is
  // checked three cycles later.
  function automatic void drive_cycle();
    bytes_t   item;
    outcome_t outcome;
    emit_t    emit;
    bit       emit_now;
    bit       record_after_choice;

    cycle_count++;
    if (check_regrant > 0) check_regrant--;
    if (check_regrant == 0 && pend_regrant_check) begin
      for (int i = 0; i < entry_count; i++) begin
        if (regrant_bytes[i*32+:32] != 32'(m_regrant[i]))
          fail($sformatf(
               "regrant of entry %0d is %0d, expected %0d", i, regrant_bytes[i*32+:32], m_regrant[i]
               ));
      end
      pend_regrant_check = 1'b0;
    end

    clear_pulses();
    if (!rst_n) return;

    if (pend_readout) begin
      readout_request = 1'b1;
      readout_address = pend_readout_address;
      pend_readout    = 1'b0;
    end

    if (background && rst_n) begin
      if ($urandom_range(99) < 6) begin
        item.index = $urandom_range(FH_ALLOCS - 1);
        item.bytes = $urandom_range(4000, 1);
        report_queue.push_back(item);
      end
      if ($urandom_range(99) < 2) begin
        item.index = $urandom_range(FH_ALLOCS - 1);
        if (r_available(item.index) > 0) begin
          item.bytes = $urandom_range(int'(min2(r_available(item.index), 3000)), 1);
          flush_queue.push_back(item);
        end
      end
    end

    if (report_queue.size() > 0) begin
      item = report_queue.pop_front();
      ledger_report_valid = 1'b1;
      ledger_report_index = 5'(item.index);
      ledger_report_bytes = 16'(item.bytes);
      model_report(item.index, item.bytes);
    end

    // a flush never takes more than the bank holds, counting the scheduling
    // still queued
    // A bank flush may draw on regranted bytes, which the ledger hands out
    // three cycles after build_start, so it waits until the cycle before.
    if (flush_queue.size() > 0 && check_regrant < 2 &&
        r_available(flush_queue[0].index) >= flush_queue[0].bytes) begin
      item = flush_queue.pop_front();
      ledger_flush_valid = 1'b1;
      ledger_flush_index = 5'(item.index);
      ledger_flush_bytes = 32'(item.bytes);
      model_bank_flush(item.index, item.bytes);
    end

    if (sched_queue.size() > 0 && $urandom_range(99) < 85) begin
      item = sched_queue.pop_front();
      scheduled_valid = 1'b1;
      scheduled_index = 5'(item.index);
      scheduled_slot = 4'(item.slot);
      scheduled_bytes = 32'(item.bytes);
      r_reserved[item.index] -= item.bytes;
      if (r_reserved[item.index] < 0) r_reserved[item.index] = 0;
      model_scheduled(item.index, item.slot, item.bytes);
    end

    if (outcome_queue.size() > 0) begin
      outcome            = outcome_queue.pop_front();
      outcome_valid      = 1'b1;
      outcome_index      = outcome.tag[15:7];
      outcome_slot       = outcome.tag[6:0];
      outcome_frame      = outcome.frame;
      outcome_received   = outcome.received;
      outcome_used       = 16'(outcome.used);
      last_outcome_cycle = cycle_count;
      model_outcome(outcome.frame, outcome.tag, outcome.received, outcome.used);
    end

    // As the emitter's, the choice of a strobe that gets no list comes in the
    // cycle after the strobe that passes it.
    if (pend_drop) begin
      list_choice_valid  = 1'b1;
      list_choice_frame  = pend_drop_frame;
      list_choice_source = 2'(SRC_NONE);
      pend_drop          = 1'b0;
      if (trace) $display("%0d no list for %0d", cycle_count, pend_drop_frame);
      model_choice(pend_drop_frame, SRC_NONE);
    end else if (emit_queue.size() > 0) begin
      emit = emit_queue[0];
      record_after_choice = (cycle_count - last_choice_cycle >= 4);
      // A choice cannot wait for sent_ready. As the emitter's, it comes at
      // least two cycles after its strobe and four ahead of a record.
      case (emit.kind)
        EK_RECORD: emit_now = (cycle_count - last_record_cycle >= 2) && record_after_choice;
        EK_RECORD_DONE:
        emit_now = (cycle_count - last_record_cycle >= 2) && record_after_choice && !freeze_ends;
        EK_CHOICE: emit_now = (cycle_count - last_strobe_cycle >= 2);
        default: emit_now = !freeze_ends;
      endcase
      if (emit_now && $urandom_range(99) < emit_gap_percent) emit_now = 1'b0;
      if (!sent_ready && emit.kind != EK_CHOICE) begin
        emit_now = 1'b0;
        reports_held++;
      end
      if (emit_now) begin
        void'(emit_queue.pop_front());
        if (emit.first) lists_waiting--;
        if (emit.kind == EK_RECORD || emit.kind == EK_RECORD_DONE) begin
          sent_valid = 1'b1;
          sent_frame = emit.frame;
          sent_tag = emit.tag;
          sent_flags = emit.flags;
          last_record_cycle = cycle_count;
          model_record(emit.frame, emit.tag, emit.flags);
        end
        if (emit.kind == EK_RECORD_DONE || emit.kind == EK_DONE) begin
          list_done = 1'b1;
          list_frame = emit.frame;
          list_source = 2'(emit.source);
          last_end_cycle = cycle_count;
          if (lists_of_frame.exists(emit.frame)) lists_of_frame[emit.frame]--;
          if (trace) $display("%0d list end %0d source %0d", cycle_count, emit.frame, emit.source);
          model_list_done(emit.frame, emit.source);
          if (find_frame(emit.frame) >= 0) exposed_cycle[find_frame(emit.frame)] = cycle_count;
        end
        if (emit.kind == EK_CHOICE) begin
          list_choice_valid  = 1'b1;
          list_choice_frame  = emit.frame;
          list_choice_source = 2'(emit.source);
          last_choice_cycle  = cycle_count;
          if (trace) $display("%0d choice %0d source %0d", cycle_count, emit.frame, emit.source);
          model_choice(emit.frame, emit.source);
        end
        if (emit.kind == EK_DISCARD) begin
          build_discard  = 1'b1;
          discard_passed = emit.passed;
          list_frame     = emit.frame;
          last_end_cycle = cycle_count;
          if (trace) $display("%0d discard %0d passed %0b", cycle_count, emit.frame, emit.passed);
          if (emit.passed) model_discard_passed(emit.frame);
          else model_discard(emit.frame);
        end
      end
    end

    if (pend_stop) begin
      running   = 1'b0;
      pend_stop = 1'b0;
      if (trace) $display("%0d stop", cycle_count);
      model_stop();
    end

    if (pend_strobe) begin
      running        = 1'b1;
      strobe_event   = 1'b1;
      strobe_frame   = pend_strobe_frame;
      pend_strobe    = 1'b0;
      last_end_cycle = cycle_count;
      last_strobe_cycle = cycle_count;
      pend_drop      = pend_passing;
      pend_passing   = 1'b0;
      if (trace) $display("%0d strobe %0d", cycle_count, pend_strobe_frame);
      model_strobe(pend_strobe_frame);
    end

    if (pend_switch) begin
      switch_grant = 1'b1;
      cfg_fh_flush = pend_flush_mask;
      for (int i = 0; i < entry_count; i++) cfg_fh_regrant_bound[i*24+:24] = 24'(m_bound[i]);
      pend_switch = 1'b0;
      if (trace) $display("%0d switch, flush %h", cycle_count, pend_flush_mask);
      model_generation_flush(pend_flush_mask);
    end

    if (pend_done) begin
      build_done = 1'b1;
      pend_done  = 1'b0;
      if (trace) $display("%0d build done", cycle_count);
      model_build_done();
    end

    if (pend_start) begin
      build_start = 1'b1;
      build_frame = pend_start_frame;
      pend_start = 1'b0;
      check_regrant = 3;
      pend_regrant_check = 1'b1;
      if (trace) $display("%0d build start %0d", cycle_count, pend_start_frame);
      model_build_start(pend_start_frame);
    end

    for (int i = 0; i < entry_count; i++) begin
      if (!model_conserves(i)) fail($sformatf("model loses bytes of entry %0d", i));
    end
  endfunction

  // The only process that drives the ledger, one step after every clock edge.
  // Sequences hand it their events and wait for it.
  event driven;

  always @(posedge clk) begin
    #1;
    drive_cycle();
    ->driven;
  end

  task automatic cycle();
    @(driven);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) cycle();
  endtask

  // RESET
  function automatic void clear_pulses();
    ledger_report_valid = 1'b0;
    ledger_flush_valid  = 1'b0;
    scheduled_valid     = 1'b0;
    outcome_valid       = 1'b0;
    sent_valid          = 1'b0;
    list_done           = 1'b0;
    build_discard       = 1'b0;
    discard_passed      = 1'b0;
    list_choice_valid   = 1'b0;
    strobe_event        = 1'b0;
    switch_grant        = 1'b0;
    cfg_fh_flush        = '0;
    build_start         = 1'b0;
    build_done          = 1'b0;
    readout_request     = 1'b0;
  endfunction

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    running = 1'b0;
    pend_stop = 1'b0;
    clear_pulses();
    emit_queue.delete();
    lists_waiting = 0;
    list_open_in_queue = 1'b0;
    lists_of_frame.delete();
    outcome_queue.delete();
    report_queue.delete();
    flush_queue.delete();
    sched_queue.delete();
    planned_tags.delete();
    copy_tags.delete();
    outcome_sent.delete();
    pend_strobe = 1'b0;
    pend_passing = 1'b0;
    pend_drop = 1'b0;
    pend_switch = 1'b0;
    pend_start = 1'b0;
    pend_done = 1'b0;
    pend_readout = 1'b0;
    check_regrant = 0;
    pend_regrant_check = 1'b0;
    freeze_ends = 1'b0;
    repeat (cycles) begin
      cycle();
      if (init_done_ledger) fail("init_done_ledger high during reset");
    end
    model_reset();
    for (int i = 0; i < entry_count; i++) begin
      m_bound[i] = longint'(cfg_fh_regrant_bound[i*24+:24]);
      r_reserved[i] = 0;
    end
    seen_duplicate = 0;
    seen_stale = 0;
    seen_unknown = 0;
    seen_timeout = 0;
    last_record_cycle = cycle_count - 10;
    last_end_cycle = cycle_count - 100;
    last_outcome_cycle = cycle_count - 100;
    last_strobe_cycle = cycle_count - 100;
    last_choice_cycle = cycle_count - 100;
    rst_n = 1'b1;
  endtask

  // READOUT
  task automatic read_counter(int index, int field, output logic [31:0] value);
    int waited;
    pend_readout = 1'b1;
    pend_readout_address = 16'h0C00 + 16'(16 * index + 4 * field);
    cycle();
    waited = 0;
    while (!readout_ack) begin
      cycle();
      waited++;
      if (waited > READOUT_LIMIT) begin
        fail($sformatf("readout of 0x%04h not answered", pend_readout_address));
        value = 'x;
        return;
      end
    end
    value = readout_data;
  endtask

  task automatic expect_no_answer(logic [15:0] address);
    pend_readout = 1'b1;
    pend_readout_address = address;
    cycle();
    repeat (READOUT_LIMIT + 8) begin
      cycle();
      if (readout_ack) fail($sformatf("readout of 0x%04h answered by the ledger", address));
    end
  endtask

  // CHECKPOINT
  // With every queue empty and the ledger settled, every count and event total
  // must equal the model's.
  task automatic checkpoint(string where);
    logic [31:0] value;
    longint expected[4];
    while (emit_queue.size() + outcome_queue.size() + sched_queue.size() + report_queue.size() +
           flush_queue.size() > 0)
      cycle();
    idle(SETTLE_CYCLES);
    for (int i = 0; i < entry_count; i++) begin
      expected[0] = m_reported[i];
      expected[1] = m_delivered[i];
      expected[2] = m_flushed[i];
      expected[3] = m_reported[i] - m_delivered[i] - m_flushed[i];
      for (int field = 0; field < 4; field++) begin
        read_counter(i, field, value);
        if (value !== 32'(expected[field]))
          fail($sformatf(
               "%s: entry %0d field %0d reads %0d, expected %0d",
               where,
               i,
               field,
               value,
               32'(expected[field])
               ));
      end
    end
    if (seen_duplicate != m_duplicate || seen_stale != m_stale || seen_unknown != m_unknown ||
        seen_timeout != m_timeout)
      fail($sformatf(
           "%s: events dup %0d stale %0d unknown %0d timeout %0d, expected %0d %0d %0d %0d",
           where,
           seen_duplicate,
           seen_stale,
           seen_unknown,
           seen_timeout,
           m_duplicate,
           m_stale,
           m_unknown,
           m_timeout
           ));
  endtask

  // SEQUENCE STEPS
  task automatic strobe(logic [31:0] frame);
    while (outcome_queue.size() > 0) cycle();
    pend_strobe = 1'b1;
    pend_strobe_frame = frame;
    cycle();
  endtask

  // A strobe that passes the strobe of frame passed before its list began
  task automatic strobe_passing(logic [31:0] frame, logic [31:0] passed);
    pend_passing    = 1'b1;
    pend_drop_frame = passed;
    strobe(frame);
  endtask

  // A regrant needs the ledger settled: no list end, discard or strobe in the
  // last BUILD_GUARD cycles and no outcome in the last OUTCOME_GUARD.
  task automatic start_build(logic [31:0] frame, logic [FH_ALLOCS-1:0] flush_mask, bit new_bounds);
    freeze_ends = 1'b1;
    while (cycle_count - last_end_cycle < BUILD_GUARD ||
           cycle_count - last_outcome_cycle < OUTCOME_GUARD || outcome_queue.size() > 0 ||
           sched_queue.size() > 0)
      cycle();
    if (flush_mask != '0 || new_bounds) begin
      pend_switch = 1'b1;
      pend_flush_mask = flush_mask;
      cycle();
    end
    pend_start = 1'b1;
    pend_start_frame = frame;
    cycle();
    freeze_ends = 1'b0;
    idle(3);  // the regrant is valid from here on
  endtask

  task automatic schedule(int index, int slot, longint bytes);
    bytes_t item;
    item.index = index;
    item.slot  = slot;
    item.bytes = bytes;
    sched_queue.push_back(item);
  endtask

  task automatic end_build();
    while (sched_queue.size() > 0) cycle();
    pend_done = 1'b1;
    cycle();
  endtask

  task automatic emit(int kind, logic [31:0] frame, logic [15:0] tag, logic [7:0] flags,
                      int source);
    emit_t item;
    item.kind   = kind;
    item.frame  = frame;
    item.tag    = tag;
    item.flags  = flags;
    item.source = source;
    item.passed = 1'b0;
    item.first  = (kind != EK_DISCARD) && (kind != EK_CHOICE) && !list_open_in_queue;
    if (item.first) begin
      lists_waiting++;
      if (!lists_of_frame.exists(frame)) lists_of_frame[frame] = 0;
      lists_of_frame[frame]++;
    end
    if (kind != EK_DISCARD && kind != EK_CHOICE) list_open_in_queue = (kind == EK_RECORD);
    emit_queue.push_back(item);
  endtask

  // A discard decided before the latest strobe, which reached the ledger first
  task automatic emit_passed_discard(logic [31:0] frame);
    emit(EK_DISCARD, frame, '0, '0, 0);
    emit_queue[$].passed = 1'b1;
  endtask

  // The emitter's choice of a list, ahead of its first record
  task automatic choose_list(logic [31:0] frame, int source);
    emit(EK_CHOICE, frame, 16'h0000, 8'h00, source);
  endtask

  // A list from a build: its pinned tags in a random order among fill and
  // quiet records. The last record carries list_done half the time.
  task automatic send_build_list(logic [31:0] frame, tag_queue_t tags, int noise);
    choose_list(frame, SRC_BUILD);
    send_chosen_build_list(frame, tags, noise);
  endtask

  task automatic send_chosen_build_list(logic [31:0] frame, tag_queue_t tags, int noise);
    logic [15:0] pinned[$];
    int          order [$];
    int          count;
    pinned = tags;
    pinned.shuffle();
    count = pinned.size() + noise;
    if (count == 0) begin
      emit(EK_RECORD_DONE, frame, 16'h0000, 8'(1 << F_EMPTY), SRC_BUILD);
      copy_tags.delete();
      return;
    end
    for (int r = 0; r < count; r++) order.push_back(r);
    order.shuffle();
    for (int r = 0; r < count; r++) begin
      logic [15:0] tag;
      logic [ 7:0] flags;
      if (order[r] < pinned.size()) begin
        tag   = pinned[order[r]];
        flags = 8'(1 << F_PINNED);
      end else if ($urandom_range(3) == 0) begin
        tag   = 16'h0000;
        flags = 8'(1 << F_QUIET);
      end else begin
        tag   = make_tag($urandom_range(511, FH_ALLOCS), $urandom_range(5));
        flags = 8'(1 << F_FIRST);
      end
      emit((r == count - 1 && $urandom_range(1)) ? EK_RECORD_DONE : EK_RECORD, frame, tag, flags,
           SRC_BUILD);
    end
    if (emit_queue[$].kind != EK_RECORD_DONE) emit(EK_DONE, frame, 16'h0000, 8'h00, SRC_BUILD);
    copy_tags = tags;
  endtask

  task automatic send_repeat_list(logic [31:0] frame);
    choose_list(frame, SRC_REPEAT);
    send_chosen_repeat_list(frame);
  endtask

  task automatic send_chosen_repeat_list(logic [31:0] frame);
    int count;
    count = copy_tags.size();
    for (int r = 0; r < count; r++) begin
      emit((r == count - 1) ? EK_RECORD_DONE : EK_RECORD, frame, copy_tags[r],
           8'((1 << F_PINNED) | (1 << F_REPEAT) | (1 << F_MISS)), SRC_REPEAT);
    end
    if (count == 0) begin
      emit(EK_RECORD_DONE, frame, 16'h0000, 8'((1 << F_QUIET) | (1 << F_REPEAT) | (1 << F_MISS)),
           SRC_REPEAT);
    end
  endtask

  task automatic send_empty_list(logic [31:0] frame, bit miss);
    choose_list(frame, SRC_EMPTY);
    emit(EK_RECORD_DONE, frame, 16'h0000, 8'((1 << F_EMPTY) | (miss << F_MISS)), SRC_EMPTY);
  endtask

  task automatic send_outcome(logic [31:0] frame, int index, int slot, bit received, int used);
    outcome_t outcome;
    outcome.frame    = frame;
    outcome.tag      = make_tag(index, slot);
    outcome.received = received;
    outcome.used     = received ? used : 0;
    outcome_queue.push_back(outcome);
  endtask

  task automatic drain();
    while (emit_queue.size() + outcome_queue.size() + sched_queue.size() > 0) cycle();
    idle(BUILD_GUARD);
  endtask

  task automatic set_bound(int index, longint bound);
    m_bound[index] = bound;
  endtask

  task automatic expect_value(string what, longint value, longint expected);
    if (value != expected) fail($sformatf("%s is %0d, expected %0d", what, value, expected));
  endtask

  task automatic expect_counter(string what, int index, int field, longint expected);
    logic [31:0] value;
    read_counter(index, field, value);
    if (value !== 32'(expected))
      fail($sformatf(
           "%s: entry %0d field %0d reads %0d, expected %0d",
           what,
           index,
           field,
           value,
           32'(expected)
           ));
  endtask

  `include "ledger_directed.svh"
  `include "ledger_random.svh"

  // MAIN
  initial begin
    trace = $test$plusargs("trace");
    void'($value$plusargs("trace_entry=%d", trace_entry));
    for (int i = 0; i < entry_count; i++) cfg_fh_regrant_bound[i*24+:24] = 24'hFF_FFFF;
    apply_reset(4);
    run_directed();
`ifndef LEDGER_REPEAT_AFTER_EVICTION
`ifndef LEDGER_NO_CONTEXT
    run_random();
`endif
`endif
    if (errors == 0) begin
      $display("ledger test: %0d cycles, %0d list-end closures, %0d times every context in use",
               cycle_count, seen_close_at_end, seen_contexts_full);
      $display("ledger test: %0d cycles in which an emitter event waited for sent_ready",
               reports_held);
      $display("TEST PASSED");
    end else begin
      $fatal(1, "ledger test: %0d errors", errors);
    end
    $finish;
  end

endmodule
