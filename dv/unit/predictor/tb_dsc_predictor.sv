// Unit test of dsc_predictor against a frame-level model of the report store and binning.
module tb_dsc_predictor;

  parameter int FH_ALLOCS = 32;
  parameter int MAX_SPLITS = 16;
  parameter int LOOKAHEAD = 8;
  parameter int REPORT_DEPTH = 1024;
  parameter int FRAMES = 40;
  parameter int WRITES = 50;  // percent of cycles that queue a report while writes are open
  parameter int FULL_BANK = 1;  // run the full bank measurement

  localparam int CYCLE_LIMIT = 3000000;
  localparam int WAIT_LIMIT = 40000;
  localparam int EVENTS = 23;
  localparam int EV_ADV_BANK_FULL = 6;
  localparam int EV_FLUSHED_REPORTS = 22;
  localparam int FRAME_LENGTH = 38880;
  localparam int ROTATION_LEAD = 8;  // cycles from queueing a timed burst to its strobe
  localparam logic [1:0] KIND_START = 2'd0;
  localparam logic [1:0] KIND_NORMAL = 2'd1;
  localparam logic [1:0] KIND_RESYNC = 2'd2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT PORTS
  logic                    init_done_predictor;
  logic                    strobe_event = 1'b0;
  logic [             1:0] strobe_kind = KIND_START;
  logic [            31:0] strobe_frame = '0;
  logic                    store_ready;
  logic                    flush_request = 1'b0;
  logic                    flush_done;
  logic                    store_write_valid = 1'b0;
  logic [            31:0] store_write_frame = '0;
  logic [             4:0] store_write_index = '0;
  logic [            15:0] store_write_word = '0;
  logic [            15:0] store_write_bytes = '0;
  logic                    store_write_late = 1'b0;
  logic [             3:0] store_write_generation = '0;
  logic                    build_start = 1'b0;
  logic [            31:0] build_frame = '0;
  logic [            15:0] cfg_wait_bin = '0;
  logic [            15:0] cfg_epoch = '0;
  logic [   FH_ALLOCS-1:0] cfg_fh_enable = '0;
  logic [FH_ALLOCS*16-1:0] cfg_fh_phase = '0;
  logic [FH_ALLOCS*16-1:0] cfg_fh_spacing = '0;
  logic [ FH_ALLOCS*5-1:0] cfg_fh_splits = '0;
  logic [ FH_ALLOCS*4-1:0] cfg_fh_generation = '0;
  logic [   FH_ALLOCS-1:0] cfg_fh_flush = '0;
  logic                    switch_grant = 1'b0;
  logic [FH_ALLOCS*32-1:0] regrant_bytes = '0;
  logic                    splitter_carry_valid = 1'b0;
  logic [             4:0] splitter_carry_index = '0;
  logic [            31:0] splitter_carry_bytes = '0;
  logic                    packer_carry_valid = 1'b0;
  logic [             4:0] packer_carry_index = '0;
  logic [            31:0] packer_carry_bytes = '0;
  logic                    m_slot_valid;
  logic                    m_slot_ready = 1'b0;
  logic                    m_slot_end;
  logic [             4:0] m_slot_index;
  logic [             3:0] m_slot_number;
  logic [            31:0] m_slot_bytes;
  logic                    ledger_report_valid;
  logic [             4:0] ledger_report_index;
  logic [            15:0] ledger_report_bytes;
  logic                    ledger_flush_valid;
  logic [             4:0] ledger_flush_index;
  logic [            31:0] ledger_flush_bytes;
  logic                    wait_valid;
  logic [             3:0] wait_bin;
  logic [            15:0] wait_bytes;
  logic [      EVENTS-1:0] event_predictor;

  dsc_predictor #(
      .FH_ALLOCS(FH_ALLOCS),
      .MAX_SPLITS(MAX_SPLITS),
      .LOOKAHEAD(LOOKAHEAD),
      .REPORT_DEPTH(REPORT_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done_predictor(init_done_predictor),
      .strobe_event(strobe_event),
      .strobe_kind(strobe_kind),
      .strobe_frame(strobe_frame),
      .store_ready(store_ready),
      .flush_request(flush_request),
      .flush_done(flush_done),
      .store_write_valid(store_write_valid),
      .store_write_frame(store_write_frame),
      .store_write_index(store_write_index),
      .store_write_word(store_write_word),
      .store_write_bytes(store_write_bytes),
      .store_write_late(store_write_late),
      .store_write_generation(store_write_generation),
      .build_start(build_start),
      .build_frame(build_frame),
      .cfg_wait_bin(cfg_wait_bin),
      .cfg_fh_enable(cfg_fh_enable),
      .cfg_fh_phase(cfg_fh_phase),
      .cfg_fh_spacing(cfg_fh_spacing),
      .cfg_fh_splits(cfg_fh_splits),
      .cfg_fh_generation(cfg_fh_generation),
      .cfg_fh_flush(cfg_fh_flush),
      .switch_grant(switch_grant),
      .cfg_epoch(cfg_epoch),
      .regrant_bytes(regrant_bytes),
      .splitter_carry_valid(splitter_carry_valid),
      .splitter_carry_index(splitter_carry_index),
      .splitter_carry_bytes(splitter_carry_bytes),
      .packer_carry_valid(packer_carry_valid),
      .packer_carry_index(packer_carry_index),
      .packer_carry_bytes(packer_carry_bytes),
      .m_slot_valid(m_slot_valid),
      .m_slot_ready(m_slot_ready),
      .m_slot_end(m_slot_end),
      .m_slot_index(m_slot_index),
      .m_slot_number(m_slot_number),
      .m_slot_bytes(m_slot_bytes),
      .ledger_report_valid(ledger_report_valid),
      .ledger_report_index(ledger_report_index),
      .ledger_report_bytes(ledger_report_bytes),
      .ledger_flush_valid(ledger_flush_valid),
      .ledger_flush_index(ledger_flush_index),
      .ledger_flush_bytes(ledger_flush_bytes),
      .wait_valid(wait_valid),
      .wait_bin(wait_bin),
      .wait_bytes(wait_bytes),
      .event_predictor(event_predictor)
  );

  // MODEL STATE
  typedef struct {
    int index;
    int word;
    int bytes;
    bit late;
    int generation;
  } report_t;

  typedef report_t report_queue_t[$];

  typedef struct {
    bit end_beat;
    int index;
    int number;
    longint bytes;
  } slot_t;

  typedef struct {
    int bin;
    int bytes;
  } wait_t;

  report_queue_t banks[int unsigned];  // held frames and their reports in order
  longint carry_next[FH_ALLOCS];  // filled during a build for the next one
  longint carry_current[FH_ALLOCS];  // taken by the build in progress
  longint regrant[FH_ALLOCS];

  report_t report_expected[$];
  slot_t slot_expected[$];
  wait_t wait_expected[$];
  longint flush_expected[FH_ALLOCS];
  longint flush_observed[FH_ALLOCS];
  int flushed_reports_expected = 0;
  int flushed_reports_observed = 0;
  int bank_full_expected = 0;
  int bank_full_observed = 0;

  // Configuration as the model sees it
  bit enable[FH_ALLOCS];
  int phase[FH_ALLOCS];
  int spacing[FH_ALLOCS];
  int splits[FH_ALLOCS];
  int generation[FH_ALLOCS];
  int bin_width = 1;

  // Fields driven for a disabled entry
  int disabled_phase[FH_ALLOCS];
  int disabled_spacing[FH_ALLOCS];
  int disabled_splits[FH_ALLOCS];
  int unsigned field_state = 1;

  int errors = 0;
  int cycle = 0;
  int slot_end_cycle = 0;
  int first_drain_cycle = 0;
  int last_drain_cycle = 0;
  int drained_reports = 0;
  bit running = 1'b0;
  int unsigned current_frame = 0;
  int unsigned frame_number = 100;
  int builds = 0;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  task automatic flush_report(report_t report);
    flush_expected[report.index] += report.bytes;
    flushed_reports_expected++;
  endtask

  // Stored if its frame is held and the bank has room, as the specification's
  // validation step 7 and the report store rules say.
  task automatic model_write(int unsigned frame, report_t report);
    if (!banks.exists(frame)) begin
      fail($sformatf("testbench wrote frame %0d, not held", frame));
      return;
    end
    if (banks[frame].size() >= REPORT_DEPTH) begin
      bank_full_expected++;
    end else begin
      banks[frame].push_back(report);
      report_expected.push_back(report);
    end
  endtask

  // Frames n+1 to n+L+1 are held after strobe n, kept banks keep their reports.
  task automatic model_strobe(int unsigned frame, logic [1:0] kind);
    int unsigned held[$];
    foreach (banks[f]) held.push_back(f);
    foreach (held[k]) begin
      automatic int unsigned f = held[k];
      automatic int unsigned distance = f - (frame + 1);
      if (kind == KIND_START || distance > LOOKAHEAD) begin
        automatic report_queue_t leaving = banks[f];
        foreach (leaving[r]) flush_report(leaving[r]);
        banks.delete(f);
      end
    end
    for (int k = 0; k <= LOOKAHEAD; k++) begin
      if (!banks.exists(frame + 1 + k)) banks[frame+1+k] = {};
    end
  endtask

  function automatic int slot_start(int entry, int number);
    return phase[entry] + number * spacing[entry];
  endfunction

  task automatic model_build(int unsigned frame);
    report_t reports[$];
    longint demand[FH_ALLOCS][MAX_SPLITS];
    if (banks.exists(frame)) begin
      reports = banks[frame];
      banks[frame] = {};
    end
    for (int i = 0; i < FH_ALLOCS; i++) begin
      carry_current[i] = carry_next[i];
      carry_next[i] = 0;
      for (int j = 0; j < MAX_SPLITS; j++) demand[i][j] = 0;
    end
    foreach (reports[r]) begin
      automatic report_t report = reports[r];
      automatic int found = -1;
      if (!enable[report.index] || generation[report.index] != report.generation) begin
        flush_report(report);
        continue;
      end
      for (int j = splits[report.index] - 1; j >= 0; j--) begin
        if (slot_start(report.index, j) >= report.word) found = j;
      end
      if (found < 0) begin
        carry_next[report.index] += report.bytes;
        wait_expected.push_back('{bin: 15, bytes: report.bytes});
      end else begin
        automatic int waited = slot_start(report.index, found) - report.word;
        automatic int bin = waited / bin_width;
        demand[report.index][found] += report.bytes;
        wait_expected.push_back('{bin: (bin > 15) ? 15 : bin, bytes: report.bytes});
      end
    end
    for (int i = 0; i < FH_ALLOCS; i++) begin
      if (!enable[i]) continue;
      for (int j = 0; j < splits[i]; j++) begin
        automatic longint bytes = demand[i][j];
        if (j == 0) bytes += carry_current[i] + regrant[i];
        slot_expected.push_back('{end_beat: 1'b0, index: i, number: j,
                                bytes: bytes & 64'hFFFF_FFFF});
      end
      carry_current[i] = 0;
    end
    slot_expected.push_back('{end_beat: 1'b1, index: 0, number: 0, bytes: 0});
  endtask

  task automatic model_disable();
    foreach (banks[f]) begin
      automatic report_queue_t leaving = banks[f];
      foreach (leaving[r]) flush_report(leaving[r]);
    end
    banks.delete();
    for (int i = 0; i < FH_ALLOCS; i++) begin
      flush_expected[i] += carry_next[i] + carry_current[i];
      carry_next[i] = 0;
      carry_current[i] = 0;
    end
  endtask

  // MONITORS
  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: %0d cycles", cycle);
    if (rst_n) begin
      if ($isunknown(
              {
                event_predictor,
                ledger_report_valid,
                ledger_flush_valid,
                wait_valid,
                m_slot_valid,
                store_ready,
                flush_done,
                init_done_predictor
              }
          ))
        fail("unknown control output");
      if (ledger_report_valid) begin
        if (report_expected.size() == 0) begin
          fail("report pulse with none expected");
        end else begin
          automatic report_t head = report_expected.pop_front();
          if (ledger_report_index != head.index || ledger_report_bytes != head.bytes)
            fail($sformatf(
                 "report %0d/%0d, expected %0d/%0d",
                 ledger_report_index,
                 ledger_report_bytes,
                 head.index,
                 head.bytes
                 ));
        end
      end
      if (ledger_flush_valid) flush_observed[ledger_flush_index] += ledger_flush_bytes;
      if (event_predictor[EV_FLUSHED_REPORTS]) flushed_reports_observed++;
      if (event_predictor[EV_ADV_BANK_FULL]) bank_full_observed++;
      if (event_predictor[EV_FLUSHED_REPORTS] && !ledger_flush_valid)
        fail("FLUSHED_REPORTS without a flush pulse");
      if ((event_predictor & ~((23'd1 << EV_FLUSHED_REPORTS) | (23'd1 << EV_ADV_BANK_FULL))) != 0)
        fail("event outside the predictor's counters");
      // Drain rate, read off the store's output for the figure only
      if (dut.u_store.drain_valid) begin
        if (first_drain_cycle == 0) first_drain_cycle = cycle;
        last_drain_cycle = cycle;
        drained_reports++;
      end
      if (wait_valid) begin
        if (wait_expected.size() == 0) begin
          fail("wait event with none expected");
        end else begin
          automatic wait_t head = wait_expected.pop_front();
          if (wait_bin !== 4'(head.bin) || wait_bytes != head.bytes)
            fail($sformatf(
                 "wait bin %0d bytes %0d, expected bin %0d bytes %0d",
                 wait_bin,
                 wait_bytes,
                 head.bin,
                 head.bytes
                 ));
        end
      end
      if (m_slot_valid && m_slot_ready) begin
        if (slot_expected.size() == 0) begin
          fail("slot beat with none expected");
        end else begin
          automatic slot_t head = slot_expected.pop_front();
          if (m_slot_end != head.end_beat ||
              (!head.end_beat && (m_slot_index != head.index || m_slot_number != head.number ||
                                  m_slot_bytes != head.bytes)))
            fail($sformatf(
                 "slot end %0b %0d/%0d bytes %0d, expected end %0b %0d/%0d bytes %0d",
                 m_slot_end,
                 m_slot_index,
                 m_slot_number,
                 m_slot_bytes,
                 head.end_beat,
                 head.index,
                 head.number,
                 head.bytes
                 ));
          if (m_slot_end) slot_end_cycle = cycle;
        end
        if (!m_slot_end && m_slot_index < FH_ALLOCS && !cfg_fh_enable[m_slot_index])
          fail($sformatf("slot %0d of disabled entry %0d", m_slot_number, m_slot_index));
      end
    end
  end

  // Slot stream held under backpressure
  logic        held_valid = 1'b0;
  logic [41:0] held_beat;
  always @(posedge clk) begin
    if (rst_n && held_valid && !m_slot_valid) fail("slot valid dropped before it was taken");
    if (rst_n && held_valid && m_slot_valid &&
        {m_slot_end, m_slot_index, m_slot_number, m_slot_bytes} != held_beat)
      fail("slot beat changed before it was taken");
    held_valid <= rst_n && m_slot_valid && !m_slot_ready;
    held_beat  <= {m_slot_end, m_slot_index, m_slot_number, m_slot_bytes};
  end

  // WRITE DRIVER
  // The queue stands for the ingest pipeline: the model takes each report
  // when it is queued, and what is still queued at a strobe reaches the store
  // after the strobe event, as reports accepted before the strobe do.
  typedef struct {
    int unsigned frame;
    report_t report;
  } write_t;

  typedef struct {
    int cycle;
    write_t write;
  } timed_write_t;

  write_t write_queue[$];
  timed_write_t timed_queue[$];  // writes driven in a given cycle, ahead of the queue
  int write_rate = 60;  // percent of cycles with a write

  always @(negedge clk) begin
    automatic bit send = 1'b0;
    automatic write_t w;
    store_write_valid <= 1'b0;
    if (rst_n && timed_queue.size() != 0 && timed_queue[0].cycle <= cycle) begin
      automatic timed_write_t timed = timed_queue.pop_front();
      if (timed.cycle != cycle)
        fail($sformatf("write for cycle %0d sent in %0d", timed.cycle, cycle));
      w = timed.write;
      send = 1'b1;
    end else if (rst_n && write_queue.size() != 0 && $urandom_range(0, 99) < write_rate) begin
      w = write_queue.pop_front();
      send = 1'b1;
    end
    if (send) begin
      store_write_valid      <= 1'b1;
      store_write_frame      <= w.frame;
      store_write_index      <= w.report.index;
      store_write_word       <= w.report.word;
      store_write_bytes      <= w.report.bytes;
      store_write_late       <= w.report.late;
      store_write_generation <= w.report.generation;
    end
  end

  function automatic report_t random_report();
    report_t report;
    report.index = $urandom_range(0, FH_ALLOCS - 1);
    report.generation = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 15) :
        generation[report.index];
    report.bytes = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 100) : $urandom_range(1, 65535);
    report.late = ($urandom_range(0, 9) == 0);
    if (report.late) begin
      report.word = 0;
    end else begin
      case ($urandom_range(
          0, 3
      ))
        0: begin
          automatic int s = slot_start(report.index, $urandom_range(0, splits[report.index] - 1));
          report.word = s + $urandom_range(0, 2) - 1;
          if (report.word < 0) report.word = 0;
          if (report.word >= FRAME_LENGTH) report.word = FRAME_LENGTH - 1;
        end
        default: report.word = $urandom_range(0, FRAME_LENGTH - 1);
      endcase
    end
    return report;
  endfunction

  // Writes for frames n+2 to n+L+1 of the current frame n; late reports go to n+2.
  task automatic queue_write(report_t report);
    write_t w;
    w.report = report;
    w.frame = report.late ? current_frame + 2 :
        current_frame + 2 + $urandom_range(0, LOOKAHEAD - 1);
    model_write(w.frame, report);
    write_queue.push_back(w);
  endtask

  bit writes_open = 1'b0;

  task automatic write_source();
    forever begin
      @(negedge clk);
      if (writes_open && write_queue.size() < 8 && $urandom_range(0, 99) < WRITES) begin
        queue_write(random_report());
      end
    end
  endtask

  // CONFIGURATION
  // The commit checks leave a disabled entry free to hold any field value. The
  // model keeps legal fields for each entry, which are driven once it is
  // enabled, and a disabled one is driven with the fields drawn below.
  task automatic drive_config();
    for (int i = 0; i < FH_ALLOCS; i++) begin
      cfg_fh_enable[i] = enable[i];
      cfg_fh_phase[i*16+:16] = enable[i] ? phase[i] : disabled_phase[i];
      cfg_fh_spacing[i*16+:16] = enable[i] ? spacing[i] : disabled_spacing[i];
      cfg_fh_splits[i*5+:5] = enable[i] ? splits[i] : disabled_splits[i];
      cfg_fh_generation[i*4+:4] = generation[i];
    end
    cfg_wait_bin = bin_width;
  endtask

  // These values come from a generator of their own, so that the runs keep
  // the random stream of the configuration, reports and backpressure.
  function automatic int unsigned field_random(int unsigned low, int unsigned high);
    field_state ^= field_state << 13;
    field_state ^= field_state >> 17;
    field_state ^= field_state << 5;
    return low + field_state % (high - low + 1);
  endfunction

  // Disabled entries with SPLITS above MAX_SPLITS or 0, slots past the frame
  // end, SPACING below any overhead, or the model's own legal fields
  task automatic disabled_fields();
    for (int i = 0; i < FH_ALLOCS; i++) begin
      automatic int unsigned kind = field_random(0, 3);
      disabled_phase[i]   = phase[i];
      disabled_spacing[i] = spacing[i];
      disabled_splits[i]  = splits[i];
      if (enable[i]) continue;
      case (kind)
        1: begin
          if (MAX_SPLITS < 31) disabled_splits[i] = field_random(MAX_SPLITS + 1, 31);
          disabled_phase[i]   = field_random(0, 65535);
          disabled_spacing[i] = field_random(0, 65535);
        end
        2: begin
          disabled_splits[i]  = 0;
          disabled_phase[i]   = field_random(0, 65535);
          disabled_spacing[i] = field_random(0, 65535);
        end
        3: begin
          disabled_splits[i]  = field_random(1, 31);
          disabled_phase[i]   = field_random(FRAME_LENGTH - 1, 65535);
          disabled_spacing[i] = field_random(0, 19);
        end
        default: ;
      endcase
    end
  endtask

  task automatic random_slots(int i);
    splits[i] = $urandom_range(1, MAX_SPLITS);
    phase[i]  = $urandom_range(0, 3000);
    if (splits[i] > 1) begin
      spacing[i] = $urandom_range(20, (FRAME_LENGTH - 1 - phase[i]) / (splits[i] - 1));
    end else begin
      spacing[i] = $urandom_range(0, 65535);
    end
  endtask

  // A change of ENABLE moves the generation on and flushes the carry, as
  // the specification's generation rule says.
  task automatic change_config(output logic [FH_ALLOCS-1:0] flush, input int how);
    flush = '0;
    if (how == 4) return;  // set up by the caller
    if (how == 3) begin
      for (int i = 0; i < FH_ALLOCS; i++) begin
        splits[i]  = MAX_SPLITS;
        phase[i]   = $urandom_range(0, 3000);
        spacing[i] = (MAX_SPLITS > 1) ? (FRAME_LENGTH - 1 - phase[i]) / (MAX_SPLITS - 1) : 100;
        if (!enable[i]) begin
          enable[i] = 1'b1;
          generation[i] = (generation[i] + 1) % 16;
          flush[i] = 1'b1;
        end
      end
      return;
    end
    for (int i = 0; i < FH_ALLOCS; i++) begin
      if (how == 2 || $urandom_range(0, 3) == 0) random_slots(i);
      if ((how == 2 && enable[i]) || $urandom_range(0, 7) == 0) begin
        enable[i] = (how == 2) ? 1'b0 : ~enable[i];
        generation[i] = (generation[i] + 1) % 16;
        flush[i] = 1'b1;
      end else if ($urandom_range(0, 15) == 0) begin
        generation[i] = (generation[i] + 1) % 16;
        flush[i] = 1'b1;
      end
    end
    if ($urandom_range(0, 1) == 0) bin_width = $urandom_range(1, 3000);
  endtask

  // Switch before every build, with or without a change
  task automatic switch_config(int how);
    logic [FH_ALLOCS-1:0] flush = '0;
    if (how != 0) begin
      change_config(flush, how);
      disabled_fields();
    end
    @(negedge clk);
    drive_config();
    // The register unit moves the epoch on only when it switches to a new commit
    if (how != 0) cfg_epoch = cfg_epoch + 16'd1;
    cfg_fh_flush = flush;
    switch_grant = 1'b1;
    for (int i = 0; i < FH_ALLOCS; i++) begin
      if (flush[i]) begin
        flush_expected[i] += carry_next[i];
        carry_next[i] = 0;
      end
    end
    @(negedge clk);
    switch_grant = 1'b0;
    cfg_fh_flush = '0;
  endtask

  // FRAME SEQUENCE
  int build_start_cycle = 0;
  int slot_ready_percent = 70;
  bit build_active = 1'b0;

  localparam int UNTIL_STORE_READY = 0;
  localparam int UNTIL_FLUSH_DONE = 1;
  localparam int UNTIL_INIT_DONE = 2;

  task automatic wait_for(int which);
    int waited = 0;
    forever begin
      case (which)
        UNTIL_STORE_READY: if (store_ready === 1'b1) break;
        UNTIL_FLUSH_DONE: if (flush_done === 1'b1) break;
        default: if (init_done_predictor === 1'b1) break;
      endcase
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) $fatal(1, "timed out waiting for condition %0d", which);
    end
  endtask

  task automatic strobe(int unsigned frame, logic [1:0] kind);
    writes_open = 1'b0;
    model_strobe(frame, kind);
    @(negedge clk);
    strobe_event = 1'b1;
    strobe_kind  = kind;
    strobe_frame = frame;
    #1;
    if (store_ready !== 1'b0) fail("store ready in the strobe event cycle");
    @(negedge clk);
    strobe_event = 1'b0;
    current_frame = frame;
    running = 1'b1;
  endtask

  // Consumes the slot stream, then sends the splitter and packer carries.
  task automatic run_build();
    int end_seen = 0;
    int last_entry_pulsed = -1;
    build_active = 1'b1;
    while (!end_seen) begin
      @(negedge clk);
      m_slot_ready = ($urandom_range(0, 99) < slot_ready_percent);
      splitter_carry_valid = 1'b0;
      @(posedge clk);
      if (m_slot_valid && m_slot_ready) begin
        if (m_slot_end) begin
          end_seen = 1;
        end else if (enable[m_slot_index] && m_slot_number == splits[m_slot_index] - 1 &&
                     $urandom_range(
                0, 1
            ) == 0) begin
          automatic int bytes = $urandom_range(0, 50000);
          automatic int index = m_slot_index;
          @(negedge clk);
          splitter_carry_valid = 1'b1;
          splitter_carry_index = index;
          splitter_carry_bytes = bytes;
          carry_next[index] += bytes;
          m_slot_ready = 1'b0;
        end
      end
    end
    @(negedge clk);
    m_slot_ready = 1'b0;
    splitter_carry_valid = 1'b0;
    for (int i = 0; i < FH_ALLOCS; i++) begin
      if (!enable[i] || $urandom_range(0, 2) != 0) continue;
      begin
        automatic int bytes = $urandom_range(1, 40000);
        automatic int other = $urandom_range(0, FH_ALLOCS - 1);
        packer_carry_valid = 1'b1;
        packer_carry_index = i;
        packer_carry_bytes = bytes;
        carry_next[i] += bytes;
        if (enable[other] && $urandom_range(0, 2) == 0) begin
          automatic int more = $urandom_range(1, 40000);
          splitter_carry_valid = 1'b1;
          splitter_carry_index = other;
          splitter_carry_bytes = more;
          carry_next[other] += more;
        end
        @(negedge clk);
        packer_carry_valid   = 1'b0;
        splitter_carry_valid = 1'b0;
      end
    end
    repeat (4) @(negedge clk);
    build_active = 1'b0;
  endtask

  task automatic start_build(int how);
    wait_for(UNTIL_STORE_READY);
    while (write_queue.size() != 0) @(negedge clk);
    repeat (2) @(negedge clk);
    wait_for(UNTIL_STORE_READY);
    switch_config(how);
    repeat ($urandom_range(0, 2)) @(negedge clk);
    for (int i = 0; i < FH_ALLOCS; i++) begin
      regrant[i] = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 30000) : 0;
      regrant_bytes[i*32+:32] = regrant[i];
    end
    model_build(current_frame + 1);
    build_start = 1'b1;
    build_frame = current_frame + 1;
    build_start_cycle = cycle + 1;
    @(negedge clk);
    build_start = 1'b0;
    writes_open = 1'b1;
  endtask

  task automatic frame_step(int unsigned frame, logic [1:0] kind, int how);
    strobe(frame, kind);
    start_build(how);
    run_build();
    repeat ($urandom_range(10, 300)) @(negedge clk);
  endtask

  task automatic check_totals(string where);
    bit was_open = writes_open;
    writes_open = 1'b0;
    while (write_queue.size() != 0) @(negedge clk);
    repeat (20) @(negedge clk);
    writes_open = was_open;
    if (report_expected.size() != 0)
      fail($sformatf("%s: %0d reports not seen", where, report_expected.size()));
    if (slot_expected.size() != 0)
      fail($sformatf("%s: %0d slots not seen", where, slot_expected.size()));
    if (wait_expected.size() != 0)
      fail($sformatf("%s: %0d wait events not seen", where, wait_expected.size()));
    for (int i = 0; i < FH_ALLOCS; i++) begin
      if (flush_observed[i] != flush_expected[i])
        fail($sformatf(
             "%s: entry %0d flushed %0d bytes, expected %0d",
             where,
             i,
             flush_observed[i],
             flush_expected[i]
             ));
    end
    if (flushed_reports_observed != flushed_reports_expected)
      fail($sformatf(
           "%s: FLUSHED_REPORTS %0d, expected %0d",
           where,
           flushed_reports_observed,
           flushed_reports_expected
           ));
    if (bank_full_observed != bank_full_expected)
      fail($sformatf(
           "%s: ADV_BANK_FULL %0d, expected %0d", where, bank_full_observed, bank_full_expected));
  endtask

  task automatic disable_block();
    while (write_queue.size() != 0) @(negedge clk);
    writes_open = 1'b0;
    wait_for(UNTIL_STORE_READY);
    model_disable();
    @(negedge clk);
    flush_request = 1'b1;
    @(negedge clk);
    flush_request = 1'b0;
    wait_for(UNTIL_FLUSH_DONE);
    running = 1'b0;
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    writes_open = 1'b0;
    write_queue.delete();
    banks.delete();
    report_expected.delete();
    slot_expected.delete();
    wait_expected.delete();
    for (int i = 0; i < FH_ALLOCS; i++) begin
      carry_next[i] = 0;
      carry_current[i] = 0;
    end
    repeat (3) @(negedge clk);
    m_slot_ready = 1'b0;
    rst_n = 1'b1;
    @(negedge clk);
    for (int i = 0; i < FH_ALLOCS; i++) flush_expected[i] = flush_observed[i];
    flushed_reports_expected = flushed_reports_observed;
    bank_full_expected = bank_full_observed;
    running = 1'b0;
  endtask

  // DIRECTED BANKS
  // Reports on one slot of entry 0 at distances 1 to 4 in the bank, with
  // other slots between them.
  task automatic queue_distances();
    int target_slot = 0;
    int fillers = 0;
    for (int distance = 1; distance <= 4; distance++) begin
      for (int k = 0; k <= distance; k++) begin
        automatic report_t report;
        report.late = 1'b0;
        report.generation = generation[0];
        report.bytes = 1000 * distance + k;
        if (k == 0 || k == distance) begin
          report.index = 0;
          report.word  = slot_start(0, target_slot);
        end else begin
          report.index = 1 % FH_ALLOCS;
          report.word  = (FH_ALLOCS > 1) ? slot_start(1 % FH_ALLOCS, 0) : FRAME_LENGTH - 1;
          fillers++;
        end
        write_queue.push_back('{frame: current_frame + 2, report: report});
        model_write(current_frame + 2, report);
      end
    end
  endtask

  // Reports of entry 0 at waits that span the wait bins, for a new WAIT_BIN
  // switched in with the build that drains them. Entry 0 gets one slot late in
  // the frame, so each report's wait is the distance to that slot.
  task automatic queue_wait_bins(int width);
    splits[0] = 1;
    phase[0]  = FRAME_LENGTH - 1;
    bin_width = width;
    for (int bin = 0; bin <= 17; bin++) begin
      automatic report_t report;
      automatic int waited = bin * width + ((bin % 2) ? width - 1 : 0);
      if (waited > phase[0]) break;
      report.index = 0;
      report.generation = generation[0];
      report.bytes = 100 + bin;
      report.late = 1'b0;
      report.word = phase[0] - waited;
      write_queue.push_back('{frame: current_frame + 2, report: report});
      model_write(current_frame + 2, report);
    end
  endtask

  // Reports still on their way at a resync whose frames leave the window:
  // the writes reach the store before, during and after its rotation.
  task automatic resync_in_flight(int jump);
    int unsigned target;
    int unsigned next;
    writes_open = 1'b0;
    while (write_queue.size() != 0) @(negedge clk);
    write_rate = 100;
    if (jump < 0) begin
      target = current_frame + LOOKAHEAD + 1;
      next   = current_frame + jump;
    end else begin
      target = current_frame + 2;
      next   = current_frame + jump;
    end
    for (int k = 0; k < 24; k++) begin
      automatic report_t report = random_report();
      report.late = 1'b0;
      write_queue.push_back('{frame: (k % 3 == 2) ? current_frame + 2 + (k % LOOKAHEAD) : target,
                            report: report});
      model_write(write_queue[$].frame, report);
    end
    frame_number = next;
    frame_step(frame_number, KIND_RESYNC, 0);
  endtask

  task automatic queue_full_bank(int extra);
    for (int k = 0; k < REPORT_DEPTH + extra; k++) begin
      automatic report_t report = random_report();
      report.late = 1'b0;
      write_queue.push_back('{frame: current_frame + 2, report: report});
      model_write(current_frame + 2, report);
    end
  endtask

  // A resync to n + L retires frames n + 1 to n + L and keeps n + L + 1. Frame
  // n + 2 is filled to one report short of full, and writes for n + 2, n + L,
  // n + 2 and n + L + 1 are driven in consecutive cycles from offset cycles
  // after the strobe event. The second write for n + 2 must be dropped
  // whichever phase of the bank rotation it meets.
  task automatic rotation_writes(int offset);
    int unsigned full_frame = current_frame + 2;
    int unsigned burst[4];
    int strobe_cycle;
    writes_open = 1'b0;
    while (write_queue.size() != 0) @(negedge clk);
    burst = '{full_frame, current_frame + LOOKAHEAD, full_frame, current_frame + LOOKAHEAD + 1};

    // Fill
    while (banks[full_frame].size() < REPORT_DEPTH - 1) begin
      automatic report_t report = random_report();
      report.late = 1'b0;
      write_queue.push_back('{frame: full_frame, report: report});
      model_write(full_frame, report);
    end
    while (write_queue.size() != 0) @(negedge clk);
    wait_for(UNTIL_STORE_READY);

    // Burst around the strobe
    strobe_cycle = cycle + ROTATION_LEAD;
    foreach (burst[k]) begin
      automatic report_t report = random_report();
      report.late = 1'b0;
      model_write(burst[k], report);
      timed_queue.push_back('{cycle: strobe_cycle + offset + k,
                             write: '{frame: burst[k], report: report}});
    end
    repeat (ROTATION_LEAD - 1) @(negedge clk);
    frame_number = current_frame + LOOKAHEAD;
    strobe(frame_number, KIND_RESYNC);
    while (timed_queue.size() != 0) @(negedge clk);
    start_build(0);
    run_build();
  endtask

  // TEST SEQUENCE

  int wait_widths[2] = '{2400, 1500};

  task automatic next_frame(int how);
    frame_number++;
    frame_step(frame_number, KIND_NORMAL, how);
    builds++;
  endtask

  initial begin
    for (int i = 0; i < FH_ALLOCS; i++) begin
      enable[i] = ($urandom_range(0, 3) != 0);
      generation[i] = $urandom_range(0, 15);
      random_slots(i);
      carry_next[i] = 0;
      carry_current[i] = 0;
      flush_expected[i] = 0;
      flush_observed[i] = 0;
    end
    enable[0] = 1'b1;
    enable[1%FH_ALLOCS] = 1'b1;
    bin_width = 500;
    foreach (phase[i]) field_state = field_state * 31 + phase[i] * 7 + spacing[i] + generation[i];
    if (field_state == 0) field_state = 1;
    disabled_fields();
    drive_config();
    fork
      write_source();
    join_none

    // Reset and initialization walk; a strobe in the first cycle after it
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait_for(UNTIL_INIT_DONE);
    frame_step(frame_number, KIND_START, 0);

    // Forwarding at distances 1 to 4, with full-rate writes
    write_rate = 100;
    slot_ready_percent = 100;
    queue_distances();
    next_frame(0);
    next_frame(0);
    check_totals("distances");

    // Wait bins with a new WAIT_BIN, then with one that caps waits at bin 15
    foreach (wait_widths[k]) begin
      writes_open = 1'b0;
      while (write_queue.size() != 0) @(negedge clk);
      queue_wait_bins(wait_widths[k]);
      next_frame(4);
      next_frame(0);
      check_totals("wait bins");
    end

    // Random frames with switches, resyncs and backpressure
    write_rate = 60;
    slot_ready_percent = 70;
    for (int f = 0; f < FRAMES; f++) begin
      automatic int choice = $urandom_range(0, 19);
      automatic int how = ($urandom_range(0, 3) == 0) ? 1 : 0;
      if (choice == 0) begin
        frame_number += $urandom_range(2, LOOKAHEAD + 3);
        frame_step(frame_number, KIND_RESYNC, how);
      end else if (choice == 1) begin
        frame_number -= $urandom_range(0, LOOKAHEAD + 2);
        frame_step(frame_number, KIND_RESYNC, how);
      end else begin
        next_frame(how);
      end
      slot_ready_percent = $urandom_range(20, 100);
    end
    check_totals("random frames");

    // Resyncs with reports in flight to frames that leave the window
    for (int k = 0; k < 6; k++) begin
      resync_in_flight((k % 2) ? -(1 + k % 3) : 2 + k);
      next_frame(0);
    end
    write_rate = 60;
    check_totals("resync in flight");

    // A strobe while the build's drain and walk are still running
    for (int k = 0; k < 4; k++) begin
      frame_number++;
      strobe(frame_number, KIND_NORMAL);
      start_build(0);
      fork
        run_build();
        begin
          repeat ($urandom_range(0, 200)) @(negedge clk);
          frame_number += (k % 2) ? 1 : 3;
          strobe(frame_number, (k % 2) ? KIND_NORMAL : KIND_RESYNC);
        end
      join
      start_build(0);
      run_build();
    end
    check_totals("overrun");

    // No enabled entry: only the end beat
    next_frame(2);
    next_frame(0);
    check_totals("no entries");
    for (int i = 0; i < FH_ALLOCS; i++) begin
      enable[i] = 1'b1;
      generation[i] = (generation[i] + 1) % 16;
    end
    next_frame(1);

    // Disable walk, then a new start
    disable_block();
    check_totals("disable");
    frame_number += 50;
    frame_step(frame_number, KIND_START, 1);
    next_frame(0);
    check_totals("restart");

    // Reset in mid-traffic, then a start strobe right after the walk
    fork
      begin
        frame_number++;
        frame_step(frame_number, KIND_NORMAL, 0);
      end
      begin
        repeat ($urandom_range(50, 400)) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    // Drop the inputs while reset is low. A carry pulse cut off by the reset
    // would otherwise reach the block once it leaves reset.
    strobe_event = 1'b0;
    build_start = 1'b0;
    switch_grant = 1'b0;
    splitter_carry_valid = 1'b0;
    packer_carry_valid = 1'b0;
    m_slot_ready = 1'b0;
    build_active = 1'b0;
    reset_block();
    fork
      write_source();
    join_none
    wait_for(UNTIL_INIT_DONE);
    frame_number += 7;
    frame_step(frame_number, KIND_START, 0);
    next_frame(0);
    next_frame(1);
    check_totals("reset");

    // Full bank: drain throughput and cycles to the end beat
    if (FULL_BANK) begin
      write_rate = 100;
      slot_ready_percent = 100;
      frame_number++;
      strobe(frame_number, KIND_NORMAL);
      start_build(0);
      writes_open = 1'b0;
      queue_full_bank(5);
      run_build();
      frame_number++;
      strobe(frame_number, KIND_NORMAL);
      first_drain_cycle = 0;
      drained_reports   = 0;
      start_build(3);
      run_build();
      $display(
          "full bank: %0d reports drained in %0d cycles, build start to slot end beat %0d cycles with %0d slots",
          drained_reports, last_drain_cycle - first_drain_cycle + 1,
          slot_end_cycle - build_start_cycle, FH_ALLOCS * MAX_SPLITS);
      check_totals("full bank");
    end

    // Writes for a full retiring bank at every offset from a resync
    write_rate = 100;
    slot_ready_percent = 100;
    for (int offset = -3; offset <= 7; offset++) rotation_writes(offset);
    check_totals("rotation");

    disable_block();
    check_totals("end");
    $display("builds %0d, flushed reports %0d, bank full %0d", builds, flushed_reports_observed,
             bank_full_observed);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
