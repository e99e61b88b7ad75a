`timescale 1ns / 1ps

module dsc_scoreboard #(
    parameter int ONUS = 128,
    parameter int ALLOCS = 512,
    parameter int FH_ALLOCS = 32,
    parameter int MAX_SPLITS = 16,
    parameter int LOOKAHEAD = 8,
    parameter int MAX_RECORDS = 1024,
    parameter int REPORT_DEPTH = 1024,
    parameter int OUTCOME_FRAMES = 4,
    parameter int WAVELENGTHS = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic [31:0] apb_prdata,
    input logic        apb_pready,
    input logic        apb_pslverr,
    input logic        adv_tvalid,
    input logic        adv_tready,
    input logic [63:0] adv_tdata,
    input logic        adv_tlast,
    input logic        sts_tvalid,
    input logic        sts_tready,
    input logic [63:0] sts_tdata,
    input logic        sts_tlast,
    input logic        rec_tvalid,
    input logic        rec_tready,
    input logic [63:0] rec_tdata,
    input logic        rec_tlast,
    input logic        rec_tdest,
    input logic        frame_start,
    input logic [31:0] frame_number,
    input logic [15:0] record_deadline,
    input logic [63:0] tod,
    input logic        irq,
    input logic [ 1:0] port_fault,
    input logic        strobe_missed,   // the test built this strobe to miss its deadline
    input logic        strobe_prompt,   // the frame is built before the strobe
    input logic        strobe_open      // the specification leaves this strobe's timing open
);

  import dsc_tb_pkg::*;
  import dsc_model_pkg::dsc_model;
  import dsc_model_pkg::record_t;
  import dsc_model_pkg::dsc_list_exposure;
  import dsc_model_pkg::BUILD_ON_TIME;
  import dsc_model_pkg::BUILD_MISSED;
  import dsc_model_pkg::BUILD_DROPPED;

  typedef struct {
    tb_record_t records[$];
    longint     strobe_cycle;
    bit [31:0]  frame;
    bit         port;
    int         config_index;  // history entry that built the list, -1 if unknown
    int unsigned serial;       // strobe that chose it
    bit         built;         // from a build, not a repeat or an empty record
    dsc_list_exposure exposure;  // made as its records are sent
  } expected_t;

  // A message, access or early strobe that the model takes in port order
  typedef enum {
    EVENT_ADVANCE,
    EVENT_STATUS,
    EVENT_APB,
    EVENT_EARLY
  } event_kind_e;

  typedef struct {
    event_kind_e kind;
    bit [63:0]   beats[$];
    bit [15:0]   addr;
    bit          write;
    bit [31:0]   wdata;
    bit [3:0]    strb;
    bit [31:0]   rdata;
    bit          slverr;
    bit          irq;
    bit [1:0]    fault_level;  // synchronized fault levels at the access, if known
    bit          fault_known;
    longint      setup_cycle;   // first cycle of the access
    longint      done_cycle;    // cycle in which PREADY ended it
    longint      strobe_cycle;  // latest accepted strobe at its end
    bit          released;      // the advance hold after that strobe had ended by the setup
    bit          status_released; // and so had the status hold, with no strobe during the access
    longint      release_cycle; // end of that hold, -1 while it lasts at the access's end
    bit [31:0]   floor;         // counter reads: the count that must be in by the setup
    bit          floor_known;
    bit [31:0]   setup_count;   // and the model's count at the setup
  } event_t;

  typedef enum {
    ORDER_AFTER,
    ORDER_BEFORE,
    ORDER_OPEN
  } commit_order_e;

  typedef struct {
    bit          immediate;  // switched while not running: applies to every later frame
    bit [31:0]   first;
    bit [31:0]   image[bit [15:0]];
  } config_t;

  // EMITTER BUFFERS
  // What each of the last two accepted strobes showed at the ports, to tell
  // whether the build after a strobe had a buffer and whether a build ended
  // before its own strobe. The specification's bounds leave some cases open.
  typedef enum {
    FACT_NO,
    FACT_YES,
    FACT_OPEN
  } fact_e;

  typedef enum {
    OUTCOME_NONE,
    OUTCOME_BUILT,    // the list of its own build
    OUTCOME_MISSED,   // a repeat or the empty record with MISS
    OUTCOME_DROPPED,  // no list, a later strobe came first
    OUTCOME_EMPTY     // the empty record of a start strobe or a resync
  } outcome_e;

  typedef struct {
    int unsigned serial;
    bit [31:0]   frame;
    longint      cycle;
    bit          normal;
    bit [15:0]   deadline;
    bit          owed;             // a list was owed at the strobe
    int unsigned owed_lists;       // lists its own list waits for
    fact_e       front_built;      // the list in front of its own is from a build
    int unsigned ends;             // lists ended by the strobe
    bit          released;         // the advance hold after the strobe has ended
    longint      release_cycle;
    int unsigned ends_at_release;
    bit          choice_known;
    longint      choice_cycle;     // its list was chosen no later than this
    outcome_e    outcome;
    fact_e       no_buffer;        // its build started with no buffer
    fact_e       ended_before;     // its build ended before the strobe
    bit          built_late;       // the test made its build end after the strobe
    bit          status_released;  // the status stream was ready after the strobe
    bit          status_held;      // the status hold of the strobe before lasted to this one
    bit          start_open;       // its build may start after it and would switch the port
  } strobe_info_t;

  dsc_model    model;

  longint      cycle;
  bit          in_reset;
  int unsigned reset_edges;
  bit powered_up = 1'b0;  // a reset has ended since time 0
  bit [63:0]   adv_beats[$];
  bit [63:0]   sts_beats[$];
  bit [63:0]   rec_beat0;
  bit          rec_have_beat0;
  tb_record_t  rec_list[$];
  bit          rec_port;         // TDEST of the list being received
  bit          rec_port_known;
  expected_t   expected[$];
  longint      list_end_cycles[$];  // end of every expected list since reset
  tb_record_t  recent[bit [31:0]][$];  // the latest lists seen, by frame
  bit          recent_port[bit [31:0]];  // and their TDEST
  bit          recent_expected_port[bit [31:0]];
  bit [31:0]   recent_order[$];
  bit [63:0]   last_rec_tdata;
  bit          last_rec_tlast;
  logic        last_rec_tdest;
  bit          last_rec_stalled;

  // Run state seen at the ports
  bit          enabled;
  bit          running;
  bit          have_strobe;
  bit [31:0]   previous_frame;
  longint      last_accepted_strobe;
  int unsigned early_strobes;

  // Configuration mirror for the invariants
  bit [31:0]   shadow[bit [15:0]];
  config_t     history[$];
  int          build_config[bit [31:0]];  // history entry that built each frame
  bit          commit_pending;
  bit [31:0]   commit_frame;
  config_t     pending_config;
  bit [31:0]   irq_enable;

  // First beat promise
  bit          first_beat_due;
  longint      first_beat_deadline;

  // A strobe whose build may or may not end in time, or may have been
  // discarded. The model hears of it once the first record of its list shows
  // which way the block went, or once the next strobe shows that it gets no
  // list. Messages and accesses meanwhile wait in held_events.
  bit          undecided;
  event_t      held_events[$];
  bit          list_owed_at_strobe;  // a list was still owed at the latest strobe
  bit [31:0]   undecided_frame;
  bit [15:0]   undecided_deadline;
  bit [63:0]   undecided_tod;
  bit [1:0]    undecided_fault;
  longint      undecided_cycle;
  int unsigned open_strobes;
  int unsigned open_misses;
  int unsigned dropped_lists;
  strobe_info_t older_info;
  strobe_info_t previous_info;
  strobe_info_t latest_info;
  int unsigned strobe_serial;
  bit          list_begun;       // the first beat of a list has been valid

  // A status beat waiting this long at a strobe, with the stream not ready
  // since the strobe before, shows that the status hold of that strobe
  // still lasts.
  localparam int STATUS_WAIT_MARGIN = 64;
  int unsigned status_waiting;   // cycles the status beat has waited, up to this one
  int unsigned early_discards;   // builds discarded before their own strobe

  // LATE BUILDS
  // Whether a build ended after its own strobe is open where the strobe
  // comes within BUILD_BOUND of the hold before it. A test that makes the
  // build of the next strobe's frame end after that strobe says so before
  // the strobe, and checks it at the ports by the status hold.
  bit          late_build_due;
  bit [31:0]   late_build_frame;

  // CHOICE AROUND THE NEXT STROBE
  // The undecided strobe's list is chosen when the lists it waits for have
  // ended, and its first beat may follow up to FIRST_BEAT_BOUND cycles later.
  // When those lists have ended by the next strobe, the FRAME of the next
  // list tells whether that strobe or the undecided one took it. Until then
  // the next strobe waits for the model, and later events in choice_events.
  bit          choice_open;
  event_t      choice_events[$];
  bit [31:0]   next_frame;
  bit [15:0]   next_deadline;
  bit [63:0]   next_tod;
  bit [1:0]    next_fault;
  longint      next_cycle;
  int unsigned choices_at_strobe;  // settled by the FRAME of the next list
  int unsigned choices_kept;       // of them, lists of the undecided strobe

  // COMMIT OR FORCE ACCESS AT A BUILD START
  // A build start waits for a COMMIT access in its wait states and for a
  // FORCE write in progress. An access set up after the strobe, before the
  // advance hold shows that the build has started, may fall on either side
  // of the start. The PASSED bit of the next COMMIT_STATUS read, or the
  // FORCE_REFUSED bit of the next PROTECT_STATUS read, shows which, and
  // events wait in commit_held. A FORCE write is open only when its S is
  // the frame of that build, the one case in which the side decides.
  bit          adv_released;       // the advance hold after the latest accepted strobe has ended
  longint      adv_release_cycle;  // first cycle with TREADY high after it
  longint      apb_setup_cycle;
  longint      apb_done_cycle;
  bit          apb_setup_released;
  bit          commit_open;
  event_t      open_commit;
  event_t      commit_held[$];
  bit [15:0]   open_decider;       // the status read that settles the open access
  int unsigned commits_before_build;
  int unsigned commits_open;
  int unsigned commits_open_before;
  int unsigned forces_before_build;
  int unsigned forces_open;
  int unsigned forces_open_before;

  // BUILD START AT A HELD LIST'S END
  // Bytes settled at the end of a list held over a strobe go to the build
  // after that strobe only if it starts after the list's end. The ports show
  // a start before it by the end of the advance hold, a ready status stream
  // or a COMMIT for that build's frame refused with PASSED. They show a
  // start after it by a COMMIT access set up by the strobe and still in its
  // wait states. Any other such list end with bytes settled fails. These are
  // read at the ports, because the model may hear of the strobe only after
  // the list's end.
  longint      build_shown_started;  // end of that refused COMMIT, -1 if none since the latest strobe
  bit [31:0]   port_commit_frame;    // C as last written without PSLVERR
  bit [31:0]   built_frame_high;     // latest frame of a build started before the latest strobe
  bit          built_frame_known;
  bit          start_commit_due;     // a COMMIT for the waiting build awaits its status read
  longint      start_commit_done;
  int unsigned settled_list_ends;
  int unsigned settled_before_build;  // of them, list ends before the build started

  // BUILD START AFTER ITS OWN STROBE
  // A build requested before the strobe of its own frame may start after it
  // and then takes no port request. The ports show the start only while the
  // advance hold after the strobe before ends ahead of the strobe. Otherwise,
  // when that build would switch the port, the strobe waits for its list,
  // whose TDEST shows which way the block went.
  int unsigned starts_open;
  int unsigned starts_after;
  int unsigned choices_open;     // missed lists chosen while the next build may have started

  // COUNTER READS UNDER TRAFFIC
  // With loose_counter_reads set, a read of a counter word may return the
  // count of any cycle of its access. Every message accepted before a strobe
  // is applied once the advance hold after it has ended, so the count at the
  // latest such strobe before the setup, and every earlier read, bound it
  // from below. The model's count at the end of the access bounds it from
  // above.
  bit          loose_counter_reads = 0;
  bit [15:0]   loose_addresses[$];            // words whose counts are kept at each strobe
  bit [31:0]   strobe_counts[bit [15:0]];     // at the latest accepted strobe
  bit [31:0]   released_counts[bit [15:0]];   // at the latest strobe whose hold has ended
  bit [31:0]   last_read[bit [15:0]];
  bit [31:0]   apb_setup_floor;
  bit          apb_setup_floor_known;
  bit [31:0]   apb_setup_count;
  int unsigned loose_reads;
  int unsigned loose_reads_moving;            // the count changed within the access
  int unsigned loose_reads_below;             // reads short of the model's count at their end

  // LOAD REPORT READS
  // The block latches the load report at a build's end, which the ports show
  // only as the end of the status hold after the strobe. A read set up
  // before that hold ends may return the report of the build before or that
  // of any build started since, and a newer one seen is latched from then on.
  bit          apb_setup_status_released;
  int unsigned load_reads_open;               // read while a build may still run
  int unsigned load_reads_newer;              // of them, showing a build not yet known to have ended
  // STOP WALK
  // After the write that clears ENABLE, RUNNING falls within the States
  // section's bound, counted from the later of the write and the end of the
  // build in progress, which the ports bound by BUILD_BOUND after the advance
  // hold ends. The ledger's flush follows within STOP_LEDGER_BOUND of the
  // fall and the best-effort state within ALLOCS + 4. Reads in between take
  // any value that the model allows, and the inputs stay held while RUNNING
  // reads 1. Cycles follow the read rule: a read set up in cycle s returns
  // the state of cycle s + 1.
  localparam int STOP_LEDGER_BOUND = 256;
  localparam int STOP_FLUSH_BASE = 4 * FH_ALLOCS + 48;
  localparam int STOP_BEST_EFFORT_BOUND = ALLOCS + 4;
  bit          stop_active;
  longint      stop_write_cycle;     // the write's last cycle
  longint      stop_build_end;       // latest end of the build in progress, -1 if none
  longint      stop_running_bound;   // reads set up from here on see RUNNING 0
  longint      stop_fall_cycle;      // first cycle known to show RUNNING 0, -1 until seen
  longint      stop_ledger_bound;
  longint      stop_high_until;      // latest cycle seen with RUNNING 1
  longint      stop_first_beat;      // first input beat after the write, -1 if none
  int unsigned stop_walks;
  int unsigned stop_window_reads;

  // Tuning gaps, in ONU time from the start of the first frame of the run of
  // consecutive lists. The lists sent are checked, and so are the model's
  // own, as an independent check of its blackouts.
  typedef struct {
    longint      busy_until[ONUS];  // end of the ONU's latest burst or tuning
    bit [31:0]   busy_frame[ONUS];  // and the frame it belongs to
    bit          busy_known[ONUS];
    bit          tuning_due[ONUS];  // moved, first burst on the new wavelength not yet seen
    longint      tuned_at[ONUS];    // ONU time at which that move's tuning ends
    bit [31:0]   tuning_frame;
    bit          tuning_port;       // port of the list of tuning_frame
    bit          have_tuning_frame;
    longint      tuning_origin;
    int unsigned tuning_checks;
    int unsigned overlap_checks;
    int unsigned moves;
  } tuning_state_t;

  tuning_state_t sent_tuning;
  tuning_state_t model_tuning;
  int unsigned   tuning_checks;
  int unsigned   moves_seen;

  // FAULT LEVELS
  // fault_history[k] is port_fault as sampled k edges ago, the level of the
  // cycle k before the current one. A strobe seen at this edge was high in
  // the cycle that just ended, so its sample is fault_history[SYNC_DEPTH].
  bit [1:0]    fault_history[8];
  int unsigned fault_steady;     // edges since port_fault last changed
  bit [1:0]    read_level;       // what the model was last told for reads
  bit          read_known;
  int unsigned strobes_seen;     // frame_start pulses, reset or not

  // Results
  int unsigned errors;
  int unsigned lists_checked;
  int unsigned records_checked;
  int unsigned apb_checked;
  int unsigned adv_messages;
  int unsigned sts_messages;
  int unsigned model_strobes;
  longint      list_latency_last;
  longint      list_latency_max;
  int unsigned list_latency_records;
  int unsigned invariant_lists;
  int unsigned pinned_checked;
  int unsigned ledger_checks;      // model conservation checks, one per list
  int unsigned port_lists[2];      // lists sent on each port
  int unsigned overlap_checks;     // bursts checked at the ONUs

  initial begin
    model = new(ONUS, ALLOCS, FH_ALLOCS, MAX_SPLITS, LOOKAHEAD, MAX_RECORDS, REPORT_DEPTH,
                OUTCOME_FRAMES, WAVELENGTHS);
    model.defer_exposures = 1;
    model.load_at_build_end = 1;
    model.stop_bounds = 1;
    stop_walks = 0;
    stop_window_reads = 0;
    errors = 0;
    lists_checked = 0;
    records_checked = 0;
    apb_checked = 0;
    adv_messages = 0;
    sts_messages = 0;
    model_strobes = 0;
    list_latency_last = 0;
    list_latency_max = 0;
    list_latency_records = 0;
    invariant_lists = 0;
    pinned_checked = 0;
    ledger_checks = 0;
    port_lists[0] = 0;
    port_lists[1] = 0;
    overlap_checks = 0;
    strobes_seen = 0;
    foreach (fault_history[k]) fault_history[k] = 2'b00;
    fault_steady = 0;
    read_level = 2'b00;
    read_known = 0;
    tuning_checks = 0;
    moves_seen = 0;
    open_strobes = 0;
    open_misses = 0;
    dropped_lists = 0;
    early_discards = 0;
    choices_at_strobe = 0;
    choices_kept = 0;
    strobe_serial = 0;
    commits_before_build = 0;
    commits_open = 0;
    commits_open_before = 0;
    forces_before_build = 0;
    forces_open = 0;
    forces_open_before = 0;
    settled_list_ends = 0;
    settled_before_build = 0;
    starts_open = 0;
    starts_after = 0;
    choices_open = 0;
    loose_reads = 0;
    loose_reads_below = 0;
    loose_reads_moving = 0;
    load_reads_open = 0;
    load_reads_newer = 0;
    cycle = 0;
    in_reset = 0;
    reset_edges = 0;
    clear_state();
  end

  function automatic void expect_late_build(bit [31:0] frame);
    late_build_due = 1;
    late_build_frame = frame;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("scoreboard: %s (cycle %0d)", text, cycle);
  endfunction

  function automatic void clear_state();
    adv_beats.delete();
    sts_beats.delete();
    rec_list.delete();
    rec_have_beat0 = 0;
    rec_port_known = 0;
    expected.delete();
    list_end_cycles.delete();
    recent.delete();
    recent_port.delete();
    recent_expected_port.delete();
    recent_order.delete();
    enabled = 0;
    running = 0;
    have_strobe = 0;
    previous_frame = 0;
    last_accepted_strobe = -1;
    early_strobes = 0;
    shadow.delete();
    history.delete();
    build_config.delete();
    commit_pending = 0;
    commit_frame = 0;
    irq_enable = 0;
    first_beat_due = 0;
    last_rec_stalled = 0;
    undecided = 0;
    held_events.delete();
    list_owed_at_strobe = 0;
    late_build_due = 0;
    previous_info = '{default: 0, outcome: OUTCOME_NONE, front_built: FACT_OPEN, no_buffer: FACT_NO,
                      ended_before: FACT_OPEN};
    latest_info = previous_info;
    older_info = previous_info;
    choice_open = 0;
    choice_events.delete();
    list_begun = 0;
    status_waiting = 0;
    adv_released = 0;
    adv_release_cycle = -1;
    apb_setup_cycle = 0;
    apb_setup_released = 0;
    apb_setup_status_released = 0;
    commit_open = 0;
    commit_held.delete();
    build_shown_started = -1;
    port_commit_frame = 0;
    built_frame_known = 0;
    start_commit_due = 0;
    strobe_counts.delete();
    released_counts.delete();
    last_read.delete();
    apb_setup_floor_known = 0;
    read_level = 2'b00;
    read_known = 0;
    clear_tuning(sent_tuning);
    clear_tuning(model_tuning);
    stop_active = 0;
    stop_fall_cycle = -1;
    stop_first_beat = -1;
  endfunction

  function automatic void clear_tuning(ref tuning_state_t state);
    state.have_tuning_frame = 0;
    state.tuning_port = 0;
    state.tuning_checks = 0;
    state.overlap_checks = 0;
    state.moves = 0;
    foreach (state.busy_known[o]) begin
      state.busy_known[o] = 0;
      state.tuning_due[o] = 0;
    end
  endfunction

  // CONFIGURATION MIRROR
  function automatic bit is_shadowed(bit [15:0] addr);
    if (addr >= REG_FRAME_LENGTH && addr <= REG_WAIT_BIN) return 1;
    if (addr >= TABLE_FRONTHAUL && addr < TABLE_FRONTHAUL + 16 * FH_ALLOCS) return 1;
    if (addr >= TABLE_ONU && addr < TABLE_ONU + 4 * ONUS) return 1;
    if (addr >= TABLE_TUNING && addr < TABLE_TUNING + 4 * ONUS) return 1;
    if (addr >= TABLE_PORT1 && addr < TABLE_PORT1 + 4 * ONUS) return 1;
    if (addr >= TABLE_PROFILE && addr < TABLE_PROFILE + 16) return 1;
    if (addr >= TABLE_QUIET && addr < TABLE_QUIET + 32) return 1;
    if (addr >= TABLE_ALLOC && addr < TABLE_ALLOC + 16 * ALLOCS) return 1;
    return 0;
  endfunction

  function automatic bit [31:0] shadow_word(bit [15:0] addr);
    return shadow.exists(addr) ? shadow[addr] : 32'h0;
  endfunction

  // The configuration that built frame f. A resync to an earlier number
  // builds old numbers under newer tables, so the frame's own build decides.
  function automatic void config_for_frame(bit [31:0] frame, output config_t found,
                                           output bit ok);
    ok = 0;
    if (build_config.exists(frame)) begin
      found = history[build_config[frame]];
      ok = 1;
      return;
    end
    for (int h = history.size() - 1; h >= 0; h--) begin
      if (history[h].immediate || frame_diff(frame, history[h].first) >= 0) begin
        found = history[h];
        ok = 1;
        return;
      end
    end
  endfunction

  function automatic bit [31:0] word_of(config_t c, bit [15:0] addr);
    return c.image.exists(addr) ? c.image[addr] : 32'h0;
  endfunction

  function automatic int overhead(config_t c, int profile);
    bit [31:0] p;
    p = word_of(c, TABLE_PROFILE + 16'(4 * profile));
    return int'(p[7:0]) + int'(p[15:8]) + int'(p[23:16]);
  endfunction

  // Frame length, and an ONU's delay on a port, tuning time and a profile's
  // overhead, in the configuration that built a frame
  function automatic bit frame_length(bit [31:0] frame, output int length);
    config_t c;
    bit ok;
    config_for_frame(frame, c, ok);
    length = ok ? int'(word_of(c, REG_FRAME_LENGTH) & 32'hFFFF) : 0;
    return ok;
  endfunction

  function automatic bit frame_facts(bit [31:0] frame, bit port, output int eqd[ONUS],
                                     output int tune[ONUS], output int oh[4]);
    config_t c;
    bit ok;
    config_for_frame(frame, c, ok);
    for (int o = 0; o < ONUS; o++) begin
      eqd[o] = onu_eqd(c, o, port);
      tune[o] = int'(word_of(c, TABLE_TUNING + 16'(4 * o)) & 32'hFFFF);
    end
    for (int p = 0; p < 4; p++) oh[p] = overhead(c, p);
    return ok;
  endfunction

  function automatic int onu_eqd(config_t c, int onu, bit port);
    bit [15:0] table_base;
    table_base = port ? TABLE_PORT1 : TABLE_ONU;
    return int'(word_of(c, table_base + 16'(4 * onu)) & 32'hFFFF);
  endfunction

  // ACTIVE and the port's RANGED bit
  function automatic bit onu_served(config_t c, int onu, bit port);
    bit [31:0] word;
    word = word_of(c, TABLE_ONU + 16'(4 * onu));
    return word[31] && (port ? word[30] : word[29]);
  endfunction

  function automatic int onu_wavelength(config_t c, int onu);
    bit [31:0] word;
    word = word_of(c, TABLE_ONU + 16'(4 * onu));
    return int'(word[17:16]);
  endfunction

  function automatic void commit_seen(bit [31:0] first);
    bit [31:0] status, mask;
    config_t c;
    void'(model.apb_read(REG_COMMIT_STATUS, status, mask));
    if (status[COMMIT_REFUSED]) return;
    c.image = shadow;
    c.first = first;
    if (!running) begin
      c.immediate = 1;
      history.push_back(c);
    end else begin
      c.immediate = 0;
      pending_config = c;
      commit_pending = 1;
      commit_frame = first;
    end
  endfunction

  // APB
  function automatic void apb_done(event_t access, bit before_build = 0);
    bit expected_error;
    bit stopping;
    bit [31:0] data, mask;
    bit [15:0] addr;
    addr = access.addr;
    apb_checked++;
    if (access.write) begin
      stopping = addr == REG_CTRL && access.strb[0] && !access.wdata[CTRL_ENABLE] && enabled &&
          model.running;
      expected_error = before_build ?
          model.apb_write_before_build(addr, access.wdata, access.strb) :
          model.apb_write(addr, access.wdata, access.strb);
      if (stopping && !expected_error) stop_begins(access.done_cycle);
      if (access.slverr !== expected_error)
        fail($sformatf("APB write 0x%04h = 0x%08h strobes %b: PSLVERR %b, expected %b", addr,
                       access.wdata, access.strb, access.slverr, expected_error));
      if (!expected_error) begin
        if (is_shadowed(addr)) shadow[addr] = apply_strobes(shadow_word(addr), access.wdata,
                                                            access.strb);
        if (addr == REG_CTRL && access.strb[0]) begin
          enabled = access.wdata[CTRL_ENABLE];
          if (!enabled) running = 0;
          // A commit still pending when the block stops is switched at once
          if (!enabled && commit_pending) begin
            pending_config.immediate = 1;
            history.push_back(pending_config);
            commit_pending = 0;
          end
        end
        if (addr == REG_IRQ_ENABLE)
          irq_enable = apply_strobes(irq_enable, access.wdata, access.strb);
        if (addr == REG_COMMIT) begin
          commit_seen(model_commit_value());
          if (before_build) commit_at_waiting_build();
        end
      end
    end else begin
      if (is_load(addr) && access.status_released) model.load_builds_ended();
      if (stop_active) stop_read(access);
      expected_error = model.apb_read(addr, data, mask);
      if (access.slverr !== expected_error)
        fail($sformatf("APB read 0x%04h: PSLVERR %b, expected %b", addr, access.slverr,
                       expected_error));
      else if (!expected_error && stop_active && stop_window_read(access))
        ;
      else if (!expected_error && loose_counter_reads && is_count(addr))
        check_loose_read(access, data);
      else if (!expected_error && is_load(addr) && !access.status_released)
        check_open_load_read(access, data);
      else if (!expected_error && ((access.rdata ^ data) & mask) != 0)
        fail($sformatf("APB read 0x%04h: 0x%08h, expected 0x%08h under mask 0x%08h", addr,
                       access.rdata, data, mask));
      if (!expected_error && addr == REG_IRQ_STATUS && access.irq !== |(access.rdata & irq_enable))
        fail($sformatf("irq %b with IRQ_STATUS 0x%08h and IRQ_ENABLE 0x%08h", access.irq,
                       access.rdata, irq_enable));
    end
  endfunction

  // STOP WALK
  function automatic void stop_begins(longint write_cycle);
    if (latest_info.status_released || last_accepted_strobe < 0) stop_build_end = -1;
    else if (adv_released) stop_build_end = adv_release_cycle + BUILD_BOUND;
    else stop_build_end = last_accepted_strobe + HOLD_BOUND + REPORT_DEPTH * (LOOKAHEAD + 1) +
        BUILD_BOUND;
    stop_active = 1;
    stop_walks++;
    stop_write_cycle = write_cycle;
    // The model counts the stored reports once its build has run, as the
    // block does after the build in progress has ended.
    stop_running_bound = (stop_build_end > write_cycle ? stop_build_end : write_cycle) +
        STOP_FLUSH_BASE + longint'(model.stop_reports);
    stop_fall_cycle = -1;
    stop_ledger_bound = stop_running_bound + STOP_LEDGER_BOUND;
    stop_high_until = write_cycle;
    stop_first_beat = -1;
  endfunction

  function automatic void stop_beat_check();
    if (stop_first_beat >= 0 && stop_first_beat <= stop_high_until)
      fail($sformatf("input beat accepted in cycle %0d, %0d cycles after ENABLE was cleared, while RUNNING still read 1 in cycle %0d",
                     stop_first_beat, stop_first_beat - stop_write_cycle, stop_high_until));
  endfunction

  // Bounds passed by the setup of a read, and what a STATUS read shows
  function automatic void stop_read(event_t access);
    longint setup;
    setup = access.setup_cycle;
    if (model.stop_running_open && setup >= stop_running_bound) begin
      model.running_bound_passed();
      stop_fall_cycle = stop_running_bound + 1;
    end
    if (model.stop_ledger_open && setup >= stop_ledger_bound) begin
      model.ledger_bound_passed();
      stop_active = 0;
    end
    if (access.addr != REG_STATUS || !model.stop_running_open || access.slverr) return;
    if (access.rdata[STATUS_RUNNING]) begin
      stop_high_until = setup + 1;
      stop_beat_check();
    end else begin
      stop_fall_cycle = setup + 1;
      stop_ledger_bound = setup + STOP_LEDGER_BOUND;
      model.running_bound_passed();
    end
  endfunction

  // A read inside an open window, checked against the model's range
  function automatic bit stop_window_read(event_t access);
    bit [31:0] low, high;
    if (!model.stop_range(access.addr, low, high)) return 0;
    stop_window_reads++;
    if (access.rdata < low || access.rdata > high)
      fail($sformatf("APB read 0x%04h %0d cycles after ENABLE was cleared: %0d, outside %0d to %0d",
                     access.addr, access.setup_cycle - stop_write_cycle, access.rdata, low, high));
    return 1;
  endfunction

  // The build after the latest strobe switches a commit that came before it
  function automatic void commit_at_waiting_build();
    if (!commit_pending || frame_diff(previous_frame + 1, commit_frame) < 0) return;
    pending_config.first = previous_frame + 1;
    history.push_back(pending_config);
    commit_pending = 0;
    build_config[previous_frame + 1] = history.size() - 1;
  endfunction

  // Where a COMMIT write falls against the start of the build after the
  // latest strobe. The earliest start is in the cycle after the strobe.
  function automatic commit_order_e commit_order(event_t e);
    if (e.setup_cycle <= e.strobe_cycle && e.done_cycle >= e.strobe_cycle + 2) return ORDER_BEFORE;
    if (e.addr == REG_FORCE && e.setup_cycle <= e.strobe_cycle) return ORDER_BEFORE;
    if (e.setup_cycle > e.strobe_cycle && e.released) return ORDER_AFTER;
    if (e.setup_cycle > e.strobe_cycle + HOLD_BOUND) return ORDER_AFTER;
    return ORDER_OPEN;
  endfunction

  // PSLVERR shows a commit still pending, so the write came before the build
  // that switches it. With none pending, the next COMMIT_STATUS read decides.
  // The advance hold ends only once the build has started, and a build start
  // waits for a COMMIT access in its wait states. A hold that ended while the
  // access was in them therefore puts the build ahead of the access.
  function automatic void check_commit_before(event_t e);
    if (e.release_cycle > e.setup_cycle && e.release_cycle <= e.done_cycle)
      fail($sformatf("%s write in cycles %0d to %0d taken ahead of the build, but the advance hold ended in cycle %0d",
                     (e.addr == REG_FORCE) ? "FORCE" : "COMMIT", e.setup_cycle, e.done_cycle,
                     e.release_cycle));
  endfunction

  function automatic void open_commit_write(event_t e);
    commits_open++;
    if (e.slverr) begin
      commits_open_before++;
      check_commit_before(e);
      apb_done(e, 1);
    end else if (model.commit_pending) begin
      apb_done(e, 0);
    end else begin
      commit_open = 1;
      open_commit = e;
      open_decider = REG_COMMIT_STATUS;
    end
  endfunction

  // Before the build the late check compares S with the latest started
  // build's frame, after it with the frame of the build itself
  function automatic void open_force_write(event_t e);
    bit [31:0] first;
    first = model.force_frame_reg;
    if (model.build_since_running && frame_diff(first, model.waiting_frame) == 0) begin
      forces_open++;
      commit_open = 1;
      open_commit = e;
      open_decider = REG_PROTECT_STATUS;
    end else begin
      apb_done(e, 0);
    end
  endfunction

  function automatic void decide_commit(bit before_build);
    event_t later[$];
    commit_open = 0;
    if (before_build) begin
      if (open_commit.addr == REG_FORCE) forces_open_before++;
      else commits_open_before++;
      check_commit_before(open_commit);
    end
    apb_done(open_commit, before_build);
    later = commit_held;
    commit_held.delete();
    foreach (later[k]) feed(later[k]);
  endfunction

  function automatic void feed(event_t e);
    if (!commit_open) begin
      apply_event(e);
    end else if (e.kind == EVENT_APB && !e.write && e.addr == open_decider && !e.slverr) begin
      decide_commit((open_decider == REG_COMMIT_STATUS) ? !e.rdata[COMMIT_REASON_PASSED] :
                                                          !e.rdata[PROTECT_FORCE_REFUSED]);
      feed(e);
    end else begin
      commit_held.push_back(e);
    end
  endfunction

  // COUNTER READS
  // The model's count at a counter word, read without the side effects of an
  // access. OUTSTANDING and the high words are not counts that only grow.
  function automatic bit counter_word(bit [15:0] addr, output bit [31:0] value);
    int index;
    value = '0;
    if (addr >= REG_COUNTER_BASE && addr < REG_COUNTER_BASE + 16'(4 * COUNTERS)) begin
      value = model.counters[(addr-REG_COUNTER_BASE)/4];
      return 1;
    end
    if (addr >= TABLE_HISTOGRAM && addr < TABLE_HISTOGRAM + 16'h0040) begin
      value = model.wait_histogram[(addr-TABLE_HISTOGRAM)/4];
      return 1;
    end
    if (addr >= TABLE_LEDGER && addr < TABLE_LEDGER + 16'(16 * FH_ALLOCS)) begin
      index = (addr - TABLE_LEDGER) / 16;
      case ((addr - TABLE_LEDGER) % 16)
        0: value = model.reported[index];
        4: value = model.delivered[index];
        8: value = model.flushed[index];
        default: return 0;
      endcase
      return 1;
    end
    if (addr >= TABLE_STATISTICS && 32'(addr) < 32'(TABLE_STATISTICS) + 32 * ALLOCS &&
        (addr - TABLE_STATISTICS) % 8 == 0) begin
      index = (addr - TABLE_STATISTICS) / 32;
      case (((addr - TABLE_STATISTICS) % 32) / 8)
        0: value = model.granted_words[index][31:0];
        1: value = model.used_words[index][31:0];
        2: value = model.unused_words[index][31:0];
        default: return 0;
      endcase
      return 1;
    end
    return 0;
  endfunction

  function automatic void take_counts(ref bit [31:0] counts[bit [15:0]]);
    bit [31:0] value;
    counts.delete();
    model.run_waiting_build();
    foreach (loose_addresses[k])
      if (counter_word(loose_addresses[k], value)) counts[loose_addresses[k]] = value;
  endfunction

  function automatic bit is_count(bit [15:0] addr);
    bit [31:0] unused;
    return counter_word(addr, unused);
  endfunction

  function automatic void check_loose_read(event_t access, bit [31:0] upper);
    bit [31:0] lower;
    lower = access.floor_known ? access.floor : 32'd0;
    if (last_read.exists(access.addr) && last_read[access.addr] > lower)
      lower = last_read[access.addr];
    if (access.rdata < lower || access.rdata > upper)
      fail($sformatf("APB read 0x%04h in cycles %0d to %0d: %0d, outside %0d to %0d", access.addr,
                     access.setup_cycle, access.done_cycle, access.rdata, lower, upper));
    if (access.rdata < upper) loose_reads_below++;
    if (access.setup_count != upper) loose_reads_moving++;
    last_read[access.addr] = access.rdata;
    loose_reads++;
  endfunction

  // LOAD REPORT READS
  function automatic bit is_load(bit [15:0] addr);
    return addr >= TABLE_LOAD && addr <= REG_LOAD_FRAME;
  endfunction

  function automatic void check_open_load_read(event_t access, bit [31:0] latched);
    load_reads_open++;
    if (access.rdata == latched) return;
    if (model.load_read_open(access.addr, access.rdata)) load_reads_newer++;
    else
      fail($sformatf("APB read 0x%04h in cycles %0d to %0d, during a build: 0x%08h, expected 0x%08h or the report of a build started since",
                     access.addr, access.setup_cycle, access.done_cycle, access.rdata, latched));
  endfunction

  // A strobe whose status hold has ended saw the build after it end, and with
  // it every build before
  function automatic void builds_ended_before(strobe_info_t s);
    if (s.status_released) model.load_builds_ended();
  endfunction

  // EVENTS
  function automatic void apply_event(event_t e);
    case (e.kind)
      EVENT_ADVANCE: begin
        model.adv_message(e.beats);
        adv_messages++;
      end
      EVENT_STATUS: begin
        model.sts_message(e.beats);
        sts_messages++;
      end
      EVENT_APB: begin
        if (!e.write && (e.fault_level != read_level || e.fault_known != read_known)) begin
          read_level = e.fault_level;
          read_known = e.fault_known;
          model.fault_read_level(read_level, read_known);
        end
        if (e.write && (e.addr == REG_COMMIT || e.addr == REG_FORCE) && model.running &&
            model.build_waiting && !model.build_skipped)
          case (commit_order(e))
            ORDER_BEFORE: begin
              if (e.addr == REG_FORCE) forces_before_build++;
              else commits_before_build++;
              apb_done(e, 1);
            end
            ORDER_OPEN: begin
              if (e.addr == REG_FORCE) open_force_write(e);
              else open_commit_write(e);
            end
            default: apb_done(e, 0);
          endcase
        else apb_done(e, 0);
      end
      default: model.early_strobe();
    endcase
  endfunction

  function automatic void model_event(event_t e);
    if (choice_open) choice_events.push_back(e);
    else if (undecided) held_events.push_back(e);
    else feed(e);
  endfunction

  function automatic bit [31:0] model_commit_value();
    bit [31:0] data, mask;
    void'(model.apb_read(REG_COMMIT, data, mask));
    return data;
  endfunction

  // STROBE
  function automatic void strobe_seen();
    bit normal;
    bit build_unsure;
    bit resync_waits;
    bit start_open;
    event_t early;
    // The model sees no cycle times, so the testbench tells it of early strobes
    if (running && last_accepted_strobe >= 0 &&
        cycle - last_accepted_strobe < MIN_STROBE_SPACING) begin
      early.kind = EVENT_EARLY;
      model_event(early);
      early_strobes++;
      return;
    end
    // An undecided strobe gets no list if the lists it waits for have not
    // all ended, or if they ended in this cycle and the next list is not its
    // own. The ports cannot tell a strobe of the same number apart.
    if (choice_open) begin
      fail($sformatf("strobe %0d came before the list after strobe %0d showed which strobe took it",
                     frame_number, next_frame));
      settle_choice(next_frame);
    end
    if (undecided) begin
      if (lists_ended_since(latest_info) >= latest_info.owed_lists && frame_number != undecided_frame)
        choice_open = 1;
      else decide(0, 1);
    end
    if (commit_open) begin
      fail($sformatf("no status read between a %s write at a build start and the next strobe",
                     (open_commit.addr == REG_FORCE) ? "FORCE" : "COMMIT"));
      decide_commit(0);
    end
    normal = running && have_strobe && frame_number == previous_frame + 1;
    start_open = normal && !choice_open && !adv_released && model.build_waiting &&
        !model.build_skipped && model.waiting_frame == frame_number &&
        model.port_switch_due(frame_number);
    if (normal && !choice_open && !adv_released && !model.build_waiting &&
        model.latest_build != null && model.latest_build.frame == frame_number &&
        model.switch_frame == frame_number)
      fail($sformatf("the model switched the port at the build of %0d before strobe %0d showed whether that build started ahead of it",
                     frame_number, frame_number));
    // The build of this frame started after the previous strobe. If a list
    // was still owed then, it may have started with an ended build waiting
    // and no buffer left, and then it is discarded.
    build_unsure = normal && list_owed_at_strobe;
    list_owed_at_strobe = expected.size() != 0 || rec_list.size() != 0 || rec_have_beat0 ||
                          choice_open;
    // The empty record of a resync waits behind a list still owed, and the
    // next strobe may come first and take its place.
    resync_waits = enabled && running && have_strobe && !normal && list_owed_at_strobe;
    if (enabled && !running && stop_fall_cycle >= 0 &&
        cycle < stop_fall_cycle + STOP_BEST_EFFORT_BOUND)
      fail($sformatf("start strobe %0d cycles after RUNNING fell, before the best-effort state is surely cleared",
                     cycle - stop_fall_cycle));
    if (enabled) begin
      last_accepted_strobe = cycle;
      adv_released = 0;
      adv_release_cycle = -1;
      build_shown_started = -1;
      start_commit_due = 0;
      if (have_strobe && running &&
          (!built_frame_known || frame_diff(previous_frame + 1, built_frame_high) > 0)) begin
        built_frame_high = previous_frame + 1;
        built_frame_known = 1;
      end
      older_info = previous_info;
      previous_info = latest_info;
      latest_info = '{default: 0, outcome: OUTCOME_NONE, front_built: FACT_OPEN,
                      no_buffer: FACT_NO, ended_before: FACT_OPEN};
      latest_info.serial = ++strobe_serial;
      latest_info.frame = frame_number;
      latest_info.cycle = cycle;
      latest_info.normal = normal;
      latest_info.deadline = record_deadline;
      latest_info.owed = list_owed_at_strobe;
      latest_info.owed_lists = expected.size() + 32'(choice_open);
      latest_info.front_built = list_in_front_built();
      latest_info.ends = list_end_cycles.size();
      latest_info.built_late = late_build_due && frame_number == late_build_frame;
      late_build_due = 0;
      latest_info.status_held = !previous_info.status_released &&
          status_waiting >= STATUS_WAIT_MARGIN;
      latest_info.start_open = start_open;
      if (start_open) starts_open++;
      if (loose_counter_reads) take_counts(strobe_counts);
      if (running && commit_pending && frame_diff(frame_number + 1, commit_frame) >= 0) begin
        pending_config.first = frame_number + 1;
        history.push_back(pending_config);
        commit_pending = 0;
      end
      running = 1;
      have_strobe = 1;
      previous_frame = frame_number;
      if (list_begun && expected.size() != 0)
        model.strobe_over_list(expected[0].exposure, frame_number);
      if (history.size() != 0) build_config[frame_number + 1] = history.size() - 1;
    end
    if (choice_open) begin
      next_frame = frame_number;
      next_deadline = record_deadline;
      next_tod = tod;
      next_fault = fault_history[SYNC_DEPTH];
      next_cycle = cycle;
      open_strobes++;
      return;
    end
    if (((strobe_open || build_unsure || start_open) && normal) || resync_waits) begin
      undecided = 1;
      undecided_frame = frame_number;
      undecided_deadline = record_deadline;
      undecided_tod = tod;
      undecided_fault = fault_history[SYNC_DEPTH];
      undecided_cycle = cycle;
      open_strobes++;
      return;
    end
    builds_ended_before(enabled ? previous_info : latest_info);
    model_strobe(frame_number, record_deadline, tod, strobe_missed, cycle,
                 fault_history[SYNC_DEPTH]);
    latest_info.outcome = !normal ? OUTCOME_EMPTY : strobe_missed ? OUTCOME_MISSED : OUTCOME_BUILT;
    if (normal && !strobe_missed && strobe_prompt && expected.size() == 1 && rec_list.size() == 0
        && !rec_have_beat0) begin
      first_beat_due = 1;
      first_beat_deadline = cycle + FIRST_BEAT_BOUND;
    end
  endfunction

  function automatic void model_strobe(bit [31:0] frame, bit [15:0] deadline, bit [63:0] sample,
                                       bit missed, longint strobe_cycle, bit [1:0] fault);
    record_t list[$];
    expected_t entry;
    model.strobe(frame, deadline, sample, missed ? BUILD_MISSED : BUILD_ON_TIME, fault);
    model_strobes++;
    model.get_list(list);
    if (list.size() == 0) return;
    entry.records = list;
    entry.strobe_cycle = strobe_cycle;
    entry.frame = frame;
    entry.port = model.list_port();
    entry.config_index = build_config.exists(frame) ? build_config[frame] : -1;
    entry.serial = latest_info.serial;
    entry.built = latest_info.normal && !missed;
    entry.exposure = model.take_list_exposure();
    expected.push_back(entry);
  endfunction

  // BUFFERS AND DISCARDS
  function automatic fact_e fact_and(fact_e a, fact_e b);
    if (a == FACT_NO || b == FACT_NO) return FACT_NO;
    if (a == FACT_YES && b == FACT_YES) return FACT_YES;
    return FACT_OPEN;
  endfunction

  // Whether the one list owed at the latest strobe is from a build. With
  // an open choice, the next list settles it.
  function automatic fact_e list_in_front_built();
    if (choice_open || expected.size() != 1) return FACT_OPEN;
    return expected[0].built ? FACT_YES : FACT_NO;
  endfunction

  // The list of strobe s still waited behind a list from a build when the
  // build after s started. That build starts before the advance hold after s
  // ends, so a list that ended in between leaves it open. An empty record or
  // a repeat in front holds no buffer, whether or not it ended by then.
  function automatic fact_e waited_at_next_build(strobe_info_t s);
    if (!s.normal || !s.owed || s.front_built == FACT_NO) return FACT_NO;
    if (s.released && s.ends_at_release == s.ends) return s.front_built;
    return FACT_OPEN;
  endfunction

  // The build of strobe s had ended and was kept for its list when the next
  // build started
  function automatic fact_e build_kept(strobe_info_t s);
    if (!s.normal) return FACT_NO;
    case (s.outcome)
      OUTCOME_BUILT: return FACT_YES;
      OUTCOME_DROPPED: begin
        if (s.no_buffer == FACT_YES) return FACT_NO;
        if (s.ended_before == FACT_YES) return (s.no_buffer == FACT_NO) ? FACT_YES : FACT_OPEN;
        if (s.ended_before == FACT_NO && s.deadline == 0) return FACT_NO;
        return FACT_OPEN;
      end
      default: return FACT_NO;
    endcase
  endfunction

  // Whether an ONU is blacked out in the model's build of the latest strobe's
  // frame, which started after the strobe before it
  function automatic fact_e latest_blackout();
    if (commit_open || model.build_held) return FACT_OPEN;
    model.run_waiting_build();
    if (model.latest_build == null || model.latest_build.frame != latest_info.frame) return FACT_NO;
    foreach (model.blacked_out[o]) if (model.blacked_out[o]) return FACT_YES;
    return FACT_NO;
  endfunction

  // A build ends within BUILD_BOUND of its start, which comes before the
  // advance hold after the strobe before ends, or of the list choice of that
  // strobe if the build waits for it. A strobe that got no list was chosen at
  // the latest strobe, so such a build ended after it. The status hold after
  // the strobe before lasts until the build has ended, so a status stream
  // ready before the strobe shows an end before it, and a status beat still
  // waiting at the strobe shows none.
  function automatic fact_e latest_ended_before(fact_e blackout);
    longint bound;
    if (latest_info.built_late) return FACT_NO;
    if (previous_info.status_released) return FACT_YES;
    if (latest_info.status_held) return FACT_NO;
    if (!previous_info.released) return FACT_OPEN;
    bound = previous_info.release_cycle;
    if (blackout != FACT_NO) begin
      if (previous_info.outcome == OUTCOME_DROPPED) return FACT_NO;
      if (blackout == FACT_OPEN || !previous_info.choice_known) return FACT_OPEN;
      if (previous_info.choice_cycle > bound) bound = previous_info.choice_cycle;
    end
    return (latest_info.cycle > bound + BUILD_BOUND) ? FACT_YES : FACT_OPEN;
  endfunction

  function automatic longint latest_scheduled_bytes();
    longint bytes;
    bytes = 0;
    if (model.unsent != null && model.unsent.frame == latest_info.frame)
      foreach (model.unsent.scheduled[i]) bytes += model.unsent.scheduled[i];
    return bytes;
  endfunction

  // A build that started while a list from a build was being sent and
  // another ended build waited has no buffer and is discarded when it ends.
  // Before its own strobe its bytes go to the backlog at once, and the model
  // hears of it ahead of the strobe. After the strobe they wait for the
  // strobe's list, or for the next strobe if it gets none, as for a late
  // build.
  function automatic void decide_discard(bit missed, bit dropped);
    fact_e blackout, early;
    if (!latest_info.normal) return;
    blackout = latest_blackout();
    latest_info.ended_before = latest_ended_before(blackout);
    latest_info.no_buffer = fact_and(waited_at_next_build(previous_info), build_kept(previous_info));
    if (dropped) early = fact_and(latest_info.no_buffer, latest_info.ended_before);
    else if (!missed) early = FACT_NO;
    else if (latest_info.ended_before == FACT_YES) early = FACT_YES;
    else if (latest_info.ended_before == FACT_NO || latest_info.no_buffer == FACT_NO) early = FACT_NO;
    else early = FACT_OPEN;
    if (!missed && !dropped && latest_info.no_buffer == FACT_YES && latest_info.ended_before == FACT_YES)
      fail($sformatf("the build of %0d had no buffer and ended before its strobe, so it is discarded, but its list was sent",
                     latest_info.frame));
    if (missed && latest_info.no_buffer == FACT_NO && latest_info.ended_before == FACT_YES)
      fail($sformatf("the build of %0d had a buffer and ended before its strobe, but the strobe's list is missed",
                     latest_info.frame));
    if (early == FACT_OPEN && latest_scheduled_bytes() != 0)
      fail($sformatf("cannot tell whether the build of %0d, which scheduled %0d bytes, was discarded before its strobe",
                     latest_info.frame, latest_scheduled_bytes()));
    if (early == FACT_YES) begin
      model.build_discarded();
      early_discards++;
    end
  endfunction

  // A list begins: its strobe's choice was made by now
  function automatic void list_began();
    int unsigned serial;
    if (choice_open) return;
    if (expected.size() != 0) serial = expected[0].serial;
    else if (undecided) serial = latest_info.serial;
    else return;
    if (previous_info.serial == serial && !previous_info.choice_known) begin
      previous_info.choice_known = 1;
      previous_info.choice_cycle = cycle;
    end
    if (latest_info.serial == serial && !latest_info.choice_known) begin
      latest_info.choice_known = 1;
      latest_info.choice_cycle = cycle;
    end
  endfunction

  // Lists ended since strobe s, a list ending in this cycle included
  function automatic int unsigned lists_ended_since(strobe_info_t s);
    return list_end_cycles.size() - s.ends +
        32'(rec_tvalid === 1'b1 && rec_tready === 1'b1 && rec_tlast === 1'b1 && rec_have_beat0);
  endfunction

  // The first record after an open choice names its strobe. The undecided
  // strobe is decided with its own and the previous strobe's port facts, and
  // the next strobe then becomes the undecided one.
  function automatic void settle_choice(bit [31:0] frame);
    strobe_info_t next_info;
    bit kept;
    kept = frame == undecided_frame;
    if (!kept && frame != next_frame)
      fail($sformatf("list for %0d after strobe %0d, whose list was open, and strobe %0d",
                     frame, undecided_frame, next_frame));
    choice_open = 0;
    choices_at_strobe++;
    next_info = latest_info;
    latest_info = previous_info;
    previous_info = older_info;
    if (kept) begin
      choices_kept++;
      latest_info.choice_known = 1;
      latest_info.choice_cycle = next_cycle;
      decide(rec_tdata[56+FLAG_MISS], 0);
      next_info.front_built = (latest_info.outcome == OUTCOME_BUILT) ? FACT_YES : FACT_NO;
    end else begin
      decide(0, 1);
      latest_info.choice_cycle = next_cycle;
      next_info.owed_lists--;
      next_info.front_built = FACT_NO;
    end
    older_info = previous_info;
    previous_info = latest_info;
    latest_info = next_info;
    undecided = 1;
    undecided_frame = next_frame;
    undecided_deadline = next_deadline;
    undecided_tod = next_tod;
    undecided_fault = next_fault;
    undecided_cycle = next_cycle;
    held_events = choice_events;
    choice_events.delete();
  endfunction

  // A missed list is chosen at the deadline, or at the end of the lists in
  // front if they end later. The advance hold after the strobe ends once the
  // next build has started, which is never before the second cycle after
  // the strobe. In between the order is open, and the first record, called
  // with this, shows it: the empty record where the copy would otherwise be
  // repeated.
  function automatic bit next_before_choice(bit missed);
    longint choice;
    int unsigned last;
    if (!missed || !latest_info.normal) return 0;
    choice = latest_info.cycle + longint'(latest_info.deadline);
    if (latest_info.owed_lists != 0) begin
      last = latest_info.ends + latest_info.owed_lists - 1;
      if (last < list_end_cycles.size() && list_end_cycles[last] > choice)
        choice = list_end_cycles[last];
    end
    if (latest_info.released && latest_info.release_cycle <= choice) return 1;
    if (choice <= latest_info.cycle + 1) return 0;
    choices_open++;
    return rec_tdata[56+FLAG_EMPTY];
  endfunction

  // The first record of the undecided strobe's list carries MISS exactly when
  // the block missed the deadline. The held events follow the strobe.
  function automatic void decide(bit missed, bit dropped);
    record_t list[$];
    undecided = 0;
    if (missed || dropped) open_misses++;
    if (latest_info.start_open) begin
      if (dropped)
        fail($sformatf("strobe %0d got no list, so its TDEST cannot show whether the build of %0d, which switches the port, started ahead of the strobe",
                       undecided_frame, undecided_frame));
      else if (rec_port == model.active_port) begin
        model.start_after_strobe = 1;
        starts_after++;
      end
    end
    decide_discard(missed, dropped);
    builds_ended_before(previous_info);
    latest_info.outcome = dropped ? OUTCOME_DROPPED : !latest_info.normal ? OUTCOME_EMPTY :
        missed ? OUTCOME_MISSED : OUTCOME_BUILT;
    if (dropped) begin
      latest_info.choice_known = 1;
      latest_info.choice_cycle = cycle;
      dropped_lists++;
      model.strobe(undecided_frame, undecided_deadline, undecided_tod, BUILD_DROPPED,
                   undecided_fault);
      model_strobes++;
    end else begin
      // A missed list, or the empty record of a resync, that begins after
      // the advance hold of its strobe has ended, and so after the next build
      // has started, ends after that start as well.
      model.list_after_build = (missed || !latest_info.normal) && latest_info.released;
      model.next_before_choice = next_before_choice(missed);
      model_strobe(undecided_frame, undecided_deadline, undecided_tod, missed, undecided_cycle,
                   undecided_fault);
      model.list_after_build = 0;
      model.next_before_choice = 0;
    end
    foreach (held_events[k]) feed(held_events[k]);
    held_events.delete();
  endfunction

  // RECORDS
  // A COMMIT for the frame of the build after the latest strobe, later than
  // every build that may have started before that strobe, is refused with
  // PASSED exactly when that build started before the access ended.
  function automatic void watch_start_commit();
    if (apb_pslverr) return;
    if (apb_pwrite && {apb_paddr[15:2], 2'b00} == REG_COMMIT) begin
      port_commit_frame = apply_strobes(port_commit_frame, apb_pwdata, apb_pstrb);
      start_commit_due = running && have_strobe && apb_setup_cycle > last_accepted_strobe &&
          port_commit_frame == previous_frame + 1 &&
          (!built_frame_known || frame_diff(port_commit_frame, built_frame_high) > 0);
      start_commit_done = cycle;
    end else if (!apb_pwrite && {apb_paddr[15:2], 2'b00} == REG_COMMIT_STATUS && start_commit_due) begin
      start_commit_due = 0;
      if (apb_prdata[COMMIT_REASON_PASSED] && build_shown_started < 0)
        build_shown_started = start_commit_done;
    end
  endfunction

  // Whether the build after the latest strobe had started when the list
  // ending in this cycle, held over that strobe, ended. The earliest start
  // is in the cycle after the strobe, and a start waits for a COMMIT access
  // in its wait states.
  function automatic fact_e build_started_at_list_end();
    if (adv_released || latest_info.status_released) return FACT_YES;
    if (build_shown_started >= 0 && build_shown_started <= cycle) return FACT_YES;
    if (cycle <= last_accepted_strobe) return FACT_NO;
    if (apb_psel && apb_penable && apb_pwrite && {apb_paddr[15:2], 2'b00} == REG_COMMIT &&
        apb_setup_cycle <= last_accepted_strobe && (!apb_pready || cycle >= last_accepted_strobe + 2))
      return FACT_NO;
    return FACT_OPEN;
  endfunction

  function automatic fact_e held_list_build_started(expected_t entry);
    fact_e started;
    longint bytes;
    bit model_built;
    started = build_started_at_list_end();
    bytes = model.settling_bytes(entry.exposure);
    if (bytes == 0) return started;
    model_built = !undecided && !choice_open && !model.build_waiting;
    settled_list_ends++;
    if (started == FACT_NO) settled_before_build++;
    if (started == FACT_OPEN)
      fail($sformatf("cannot tell whether the build after strobe %0d had started when the held list of %0d ended, with %0d bytes settled at its end",
                     previous_frame, entry.frame, bytes));
    if (started == FACT_NO && model_built)
      fail($sformatf("the model ran the build after strobe %0d before the held list of %0d ended, but that build starts after the list's end and must regrant its %0d settled bytes",
                     previous_frame, entry.frame, bytes));
    return started;
  endfunction

  function automatic void list_done();
    expected_t entry;
    int newer_config;
    bit swapped;
    if (expected.size() == 0) begin
      fail($sformatf("list of %0d records with none expected, first: %s", rec_list.size(),
                     record_text(rec_list[0])));
      check_invariants(rec_list, rec_port);
      return;
    end
    entry = expected.pop_front();
    model.build_before_list_end = held_list_build_started(entry) == FACT_YES;
    model.strobe_not_applied = undecided || choice_open;
    model.list_sent(entry.exposure, previous_frame);
    model.build_before_list_end = 0;
    model.strobe_not_applied = 0;
    list_end_cycles.push_back(cycle);
    keep_recent(rec_frame(rec_list[0]), rec_list, rec_port, entry.port);
    lists_checked++;
    port_lists[rec_port]++;
    if (rec_port !== entry.port)
      fail($sformatf("list for strobe %0d sent with TDEST %0d, expected port %0d", entry.frame,
                     rec_port, entry.port));
    compare_list(entry.records, rec_list, entry.frame);
    // A resync back builds the frame number again, perhaps under newer
    // tables, while the framer still holds a list of the older build. The
    // list is checked against the tables of the build it was chosen from.
    swapped = entry.config_index >= 0 && build_config.exists(entry.frame);
    if (swapped) begin
      newer_config = build_config[entry.frame];
      build_config[entry.frame] = entry.config_index;
    end
    check_invariants(rec_list, rec_port);
    check_onu_bursts(sent_tuning, rec_list, rec_port, "list sent");
    check_onu_bursts(model_tuning, entry.records, entry.port, "model's list");
    if (swapped) build_config[entry.frame] = newer_config;
    moves_seen = sent_tuning.moves;
    tuning_checks = sent_tuning.tuning_checks;
    overlap_checks = sent_tuning.overlap_checks;
    // Conservation in the model after every list, cuts and switches included.
    // Until the advance hold shows that the build after the strobe has
    // started, a COMMIT write may still come before it, so the model checks
    // without running that build.
    if (!undecided) begin
      string problem;
      ledger_checks++;
      model.build_held = commit_open ||
          (apb_psel && apb_pwrite && {apb_paddr[15:2], 2'b00} == REG_COMMIT) ||
          (!adv_released && last_accepted_strobe >= 0 && cycle <= last_accepted_strobe + HOLD_BOUND);
      if (!model.check_ledger(problem)) fail($sformatf("model ledger after strobe %0d: %s",
                                                       entry.frame, problem));
      model.build_held = 0;
    end
    list_latency_last = cycle - entry.strobe_cycle;
    list_latency_records = rec_list.size();
    if (list_latency_last > list_latency_max) list_latency_max = list_latency_last;
  endfunction

  function automatic void keep_recent(bit [31:0] frame, tb_record_t list[$], bit port,
                                      bit expected_port);
    if (recent.exists(frame)) recent.delete(frame);
    recent[frame] = list;
    recent_port[frame] = port;
    recent_expected_port[frame] = expected_port;
    recent_order.push_back(frame);
    if (recent_order.size() > 64) begin
      bit [31:0] oldest;
      oldest = recent_order.pop_front();
      if (oldest != frame && recent.exists(oldest)) begin
        recent.delete(oldest);
        recent_port.delete(oldest);
        recent_expected_port.delete(oldest);
      end
    end
  endfunction

  function automatic void compare_list(tb_record_t want[$], tb_record_t seen[$],
                                       bit [31:0] frame);
    int shown;
    shown = 0;
    if (want.size() != seen.size())
      fail($sformatf("list for strobe %0d has %0d records, expected %0d", frame, seen.size(),
                     want.size()));
    for (int r = 0; r < want.size() || r < seen.size(); r++) begin
      if (r < want.size() && r < seen.size() && want[r] == seen[r]) begin
        records_checked++;
        continue;
      end
      if (shown < 8) begin
        if (r < want.size() && r < seen.size())
          fail($sformatf("strobe %0d record %0d:\n  seen     %s\n  expected %s", frame, r,
                         record_text(seen[r]), record_text(want[r])));
        else if (r < seen.size())
          fail($sformatf("strobe %0d extra record %0d: %s", frame, r, record_text(seen[r])));
        else
          fail($sformatf("strobe %0d missing record %0d: %s", frame, r, record_text(want[r])));
      end
      shown++;
    end
  endfunction

  // INVARIANTS
  // Bursts of one wavelength never overlap with their overhead, every span
  // lies inside the frame, and every pinned record starts on its slot word.
  // A list goes to one port, so this holds per wavelength and port.
  function automatic void check_invariants(tb_record_t list[$], bit port);
    config_t c;
    bit ok;
    int fl, w;
    int previous_end[WAVELENGTHS];
    int previous_onu[WAVELENGTHS];
    int burst_end[WAVELENGTHS];
    bit previous_grant[WAVELENGTHS];
    if (list.size() == 0) return;
    if (list.size() == 1 && rec_flags(list[0])[FLAG_EMPTY]) return;
    config_for_frame(rec_frame(list[0]), c, ok);
    if (!ok) begin
      fail($sformatf("no committed configuration for frame %0d", rec_frame(list[0])));
      return;
    end
    invariant_lists++;
    fl = int'(word_of(c, REG_FRAME_LENGTH) & 32'hFFFF);
    foreach (previous_end[k]) begin
      previous_end[k] = 0;
      previous_onu[k] = -1;
      previous_grant[k] = 0;
      burst_end[k] = -1;
    end
    foreach (list[r]) begin
      tb_record_t record;
      bit [7:0] flags;
      int start, size, low, high;
      record = list[r];
      flags = rec_flags(record);
      start = rec_start(record);
      size = rec_size(record);
      if (rec_frame(record) != rec_frame(list[0]))
        fail($sformatf("record %0d of a list for frame %0d: %s", r, rec_frame(list[0]),
                       record_text(record)));
      if (flags[FLAG_EMPTY]) begin
        fail($sformatf("empty record inside a list: %s", record_text(record)));
        continue;
      end
      w = rec_wavelength(record);
      if (w >= WAVELENGTHS) begin
        fail($sformatf("record %0d on wavelength %0d: %s", r, w, record_text(record)));
        continue;
      end
      if (!flags[FLAG_QUIET] && rec_onu(record) < ONUS && w != onu_wavelength(c, rec_onu(record)))
        fail($sformatf("record %0d not on its ONU's wavelength %0d: %s", r,
                       onu_wavelength(c, rec_onu(record)), record_text(record)));
      low = start;
      high = start + size;
      if (flags[FLAG_QUIET]) begin
        previous_grant[w] = 0;
      end else if (flags[FLAG_FIRST]) begin
        low = start - overhead(c, rec_profile(record));
        previous_grant[w] = 1;
      end else begin
        if (!previous_grant[w] || previous_onu[w] != rec_onu(record) || burst_end[w] != start)
          fail($sformatf("record %0d continues no burst of its ONU: %s", r,
                         record_text(record)));
        previous_grant[w] = 1;
      end
      if (low < 0 || high > fl)
        fail($sformatf("record %0d span [%0d, %0d) leaves the frame of %0d words: %s", r, low,
                       high, fl, record_text(record)));
      if (low < previous_end[w])
        fail($sformatf("record %0d span [%0d, %0d) overlaps the span ending at %0d on wavelength %0d: %s",
                       r, low, high, previous_end[w], w, record_text(record)));
      if (high > previous_end[w]) previous_end[w] = high;
      previous_onu[w] = rec_onu(record);
      burst_end[w] = high;
      if (flags[FLAG_PINNED]) check_pinned(c, port, record, r);
    end
  endfunction

  // BURSTS AT THE ONUS
  // No two bursts of one ONU overlap at the ONU, and every move keeps its
  // tuning gap. A burst at OLT word s leaves the ONU at s - E, with E the
  // ONU's delay on the port of the list. Times run from the start of the
  // first frame of a run of lists whose numbers advance by at most eight.
  // An ONU that moves at frame Y starts tuning when its latest burst ends,
  // or at the start of Y - 1 if that is later, and is ready TUNE_WORDS later.
  function automatic void check_onu_bursts(ref tuning_state_t st, input tb_record_t list[$],
                                           input bit port, input string who);
    config_t c, previous;
    bit ok, previous_ok;
    bit [31:0] frame;
    int distance, length, onu;
    int eqd[ONUS];
    int tunes[ONUS];
    int previous_eqd[ONUS];
    int previous_tunes[ONUS];
    int oh[4];
    longint first_word, end_word, previous_origin, last_busy;
    if (list.size() == 0) return;
    frame = rec_frame(list[0]);
    config_for_frame(frame, c, ok);
    if (!ok) return;

    // Origin of this frame in ONU time
    distance = st.have_tuning_frame ? frame_diff(frame, st.tuning_frame) : 0;
    if (st.have_tuning_frame && distance == 0) return;
    previous_origin = st.tuning_origin;
    if (st.have_tuning_frame && distance > 0 && distance <= 8) begin
      for (int k = 0; k < distance; k++) begin
        void'(frame_length(st.tuning_frame + 32'(k), length));
        previous_origin = st.tuning_origin;
        st.tuning_origin += length;
      end
    end else begin
      st.tuning_origin = 0;
      foreach (st.busy_known[o]) begin
        st.busy_known[o] = 0;
        st.tuning_due[o] = 0;
      end
    end

    // Moves at this frame
    foreach (st.tuning_due[o]) st.tuning_due[o] = 0;
    void'(frame_facts(frame, port, eqd, tunes, oh));
    config_for_frame(frame - 1, previous, previous_ok);
    if (previous_ok && st.have_tuning_frame && distance == 1) begin
      void'(frame_facts(frame - 1, st.tuning_port, previous_eqd, previous_tunes, oh));
      for (int o = 0; o < ONUS; o++) begin
        if (onu_wavelength(c, o) == onu_wavelength(previous, o)) continue;
        st.moves++;
        last_busy = previous_origin - previous_eqd[o];
        if (st.busy_known[o] && st.busy_until[o] > last_busy) last_busy = st.busy_until[o];
        st.tuned_at[o] = last_busy + tunes[o];
        st.busy_until[o] = st.tuned_at[o];
        st.busy_frame[o] = frame;
        st.busy_known[o] = 1;
        st.tuning_due[o] = 1;
      end
    end

    // Bursts
    st.tuning_frame = frame;
    st.tuning_port = port;
    st.have_tuning_frame = 1;
    void'(frame_facts(frame, port, eqd, tunes, oh));
    foreach (list[r]) begin
      bit [7:0] flags;
      flags = rec_flags(list[r]);
      onu = rec_onu(list[r]);
      if (flags[FLAG_QUIET] || flags[FLAG_EMPTY] || onu >= ONUS) continue;
      first_word = st.tuning_origin + rec_start(list[r]) -
          (flags[FLAG_FIRST] ? oh[rec_profile(list[r])] : 0) - eqd[onu];
      end_word = st.tuning_origin + rec_start(list[r]) + rec_size(list[r]) - eqd[onu];
      st.overlap_checks++;
      if (st.tuning_due[onu]) begin
        st.tuning_checks++;
        st.tuning_due[onu] = 0;
        if (first_word < st.tuned_at[onu])
          fail($sformatf("%s: ONU %0d leaves for wavelength %0d %0d words before its tuning ends: %s",
                         who, onu, rec_wavelength(list[r]), st.tuned_at[onu] - first_word,
                         record_text(list[r])));
      end else if (st.busy_known[onu] && first_word < st.busy_until[onu]) begin
        fail($sformatf("%s: ONU %0d on port %0d sends %0d words before its burst of frame %0d ends at the ONU: %s",
                       who, onu, port, st.busy_until[onu] - first_word, st.busy_frame[onu],
                       record_text(list[r])));
      end
      if (!st.busy_known[onu] || end_word > st.busy_until[onu]) begin
        st.busy_until[onu] = end_word;
        st.busy_frame[onu] = frame;
      end
      st.busy_known[onu] = 1;
    end
  endfunction

  function automatic void check_pinned(config_t c, bit port, tb_record_t record, int r);
    int entry, slot;
    bit [31:0] word0, word1, word2;
    int phase, spacing, splits;
    entry = rec_entry(record);
    slot = rec_slot(record);
    pinned_checked++;
    if (entry >= FH_ALLOCS) begin
      fail($sformatf("pinned record %0d of entry %0d: %s", r, entry, record_text(record)));
      return;
    end
    word0 = word_of(c, TABLE_FRONTHAUL + 16'(16 * entry));
    word1 = word_of(c, TABLE_FRONTHAUL + 16'(16 * entry + 4));
    word2 = word_of(c, TABLE_FRONTHAUL + 16'(16 * entry + 8));
    phase = int'(word1[15:0]);
    spacing = int'(word1[31:16]);
    splits = int'(word2[4:0]);
    if (!word0[31] || slot >= splits)
      fail($sformatf("pinned record %0d for a disabled entry or a slot past SPLITS: %s", r,
                     record_text(record)));
    else if (!onu_served(c, int'(word0[23:16]), port))
      fail($sformatf("pinned record %0d for an entry whose ONU is not served on port %0d: %s", r,
                     port, record_text(record)));
    else if (rec_start(record) != phase + slot * spacing)
      fail($sformatf("pinned record %0d not on its slot word %0d: %s", r, phase + slot * spacing,
                     record_text(record)));
    if (rec_alloc_id(record) != word0[13:0] || rec_onu(record) != word0[23:16] ||
        rec_profile(record) != word2[9:8])
      fail($sformatf("pinned record %0d does not carry its entry's Alloc-ID, ONU and profile: %s",
                     r, record_text(record)));
  endfunction

  // MONITOR
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (frame_start) strobes_seen++;
    for (int k = $size(fault_history) - 1; k > 0; k--) fault_history[k] = fault_history[k-1];
    fault_history[0] = port_fault;
    fault_steady = (fault_history[0] != fault_history[1]) ? 0 : fault_steady + 1;
    if (!rst_n) begin
      if (!in_reset) begin
        model.reset();
        clear_state();
        reset_edges = 0;
      end
      in_reset = 1;
      reset_edges++;
      // Only the first edge of the power-up reset may show unknown outputs;
      // every edge of a later reset, also of a one-cycle one, is checked.
      if ((reset_edges > 1 || powered_up) && (adv_tready !== 1'b0 || sts_tready !== 1'b0 || rec_tvalid !== 1'b0 ||
          apb_pready !== 1'b0))
        fail($sformatf("port active in reset: adv_tready %b sts_tready %b rec_tvalid %b pready %b",
                       adv_tready, sts_tready, rec_tvalid, apb_pready));
    end else begin
      in_reset = 0;
      powered_up = 1'b1;

      // Messages before a strobe of the same cycle
      if (stop_active && stop_first_beat < 0 && cycle > stop_write_cycle &&
          ((adv_tvalid && adv_tready) || (sts_tvalid && sts_tready))) begin
        stop_first_beat = cycle;
        stop_beat_check();
      end
      if (adv_tvalid && adv_tready) begin
        adv_beats.push_back(adv_tdata);
        if (adv_tlast) begin
          event_t message;
          message.kind = EVENT_ADVANCE;
          message.beats = adv_beats;
          model_event(message);
          adv_beats.delete();
        end
      end
      if (sts_tvalid && sts_tready) begin
        sts_beats.push_back(sts_tdata);
        if (sts_tlast) begin
          event_t message;
          message.kind = EVENT_STATUS;
          message.beats = sts_beats;
          model_event(message);
          sts_beats.delete();
        end
      end
      // Advance hold and access setup
      if (adv_tready && !adv_released && last_accepted_strobe >= 0) begin
        adv_released = 1;
        adv_release_cycle = cycle;
        released_counts = strobe_counts;
        latest_info.released = 1;
        latest_info.release_cycle = cycle;
        latest_info.ends_at_release = list_end_cycles.size();
      end
      if (sts_tready && last_accepted_strobe >= 0) latest_info.status_released = 1;
      status_waiting = (sts_tvalid && !sts_tready) ? status_waiting + 1 : 0;
      if (apb_psel && !apb_penable) begin
        apb_setup_cycle = cycle;
        apb_setup_released = adv_released;
        apb_setup_status_released = latest_info.status_released || last_accepted_strobe < 0;
        apb_setup_floor_known = released_counts.exists({apb_paddr[15:2], 2'b00});
        if (apb_setup_floor_known) apb_setup_floor = released_counts[{apb_paddr[15:2], 2'b00}];
        if (loose_counter_reads) void'(counter_word({apb_paddr[15:2], 2'b00}, apb_setup_count));
      end

      if (apb_psel && apb_penable && apb_pready) begin
        event_t access;
        apb_done_cycle = cycle;
        access.kind = EVENT_APB;
        access.addr = {apb_paddr[15:2], 2'b00};
        access.write = apb_pwrite;
        access.wdata = apb_pwdata;
        access.strb = apb_pstrb;
        access.rdata = apb_prdata;
        access.slverr = apb_pslverr;
        access.irq = irq;
        // The read shows the synchronizer's output, the level of two cycles
        // before, so only a level steady for longer is known.
        access.fault_level = fault_history[0];
        access.fault_known = fault_steady > SYNC_DEPTH + 1;
        access.setup_cycle = apb_setup_cycle;
        access.done_cycle = cycle;
        access.strobe_cycle = last_accepted_strobe;
        access.released = apb_setup_released;
        access.status_released = apb_setup_status_released &&
            (last_accepted_strobe < 0 || last_accepted_strobe < apb_setup_cycle);
        access.release_cycle = adv_release_cycle;
        access.floor = apb_setup_floor;
        access.floor_known = apb_setup_floor_known;
        access.setup_count = apb_setup_count;
        model_event(access);
        watch_start_commit();
      end
      if (frame_start) strobe_seen();

      // Record stream
      if (last_rec_stalled && (rec_tvalid !== 1'b1 || rec_tdata !== last_rec_tdata ||
                               rec_tlast !== last_rec_tlast || rec_tdest !== last_rec_tdest))
        fail("record beat changed or withdrawn before it moved");
      if (rec_tvalid) first_beat_due = 0;
      if (rec_tvalid === 1'b1 && !list_begun) begin
        list_begun = 1;
        list_began();
      end
      else if (first_beat_due && cycle > first_beat_deadline) begin
        fail($sformatf("no record beat within %0d cycles of a strobe with its frame built",
                       FIRST_BEAT_BOUND));
        first_beat_due = 0;
      end
      last_rec_stalled = rec_tvalid && !rec_tready;
      last_rec_tdata = rec_tdata;
      last_rec_tlast = rec_tlast;
      last_rec_tdest = rec_tdest;
      if (rec_tvalid && rec_tready) begin
        if (!rec_port_known) begin
          rec_port = rec_tdest;
          rec_port_known = 1;
          if (rec_tdest !== 1'b0 && rec_tdest !== 1'b1) fail("TDEST unknown on a record beat");
        end else if (rec_tdest !== rec_port) begin
          fail($sformatf("TDEST changed from %0d to %b in mid-list", rec_port, rec_tdest));
        end
        if (!rec_have_beat0) begin
          rec_beat0 = rec_tdata;
          rec_have_beat0 = 1;
          if (rec_tlast) fail("TLAST on the first beat of a record");
        end else begin
          if (choice_open && expected.size() == 0 && rec_list.size() == 0)
            settle_choice(rec_beat0[63:32]);
          if (undecided && expected.size() == 0 && rec_list.size() == 0)
            decide(rec_tdata[56+FLAG_MISS], 0);
          rec_list.push_back({rec_beat0, rec_tdata});
          if (expected.size() != 0)
            model.record_sent(expected[0].exposure, {rec_beat0, rec_tdata}, previous_frame);
          rec_have_beat0 = 0;
          if (rec_list.size() > MAX_RECORDS)
            fail($sformatf("list longer than MAX_RECORDS (%0d)", MAX_RECORDS));
        end
        if (rec_tlast && rec_list.size() != 0) begin
          list_done();
          rec_list.delete();
        end
        if (rec_tlast) begin
          rec_port_known = 0;
          list_begun = 0;
        end
      end
    end
  end

  // END OF TEST
  function automatic void final_check();
    if (undecided) fail($sformatf("no list for the undecided strobe %0d", undecided_frame));
    if (choice_open) fail($sformatf("no list after strobe %0d to show which strobe took it", next_frame));
    if (commit_open) fail("a COMMIT or FORCE write at a build start was never followed by its status read");
    if (expected.size() != 0)
      fail($sformatf("%0d expected lists never sent, the first for strobe %0d", expected.size(),
                     expected[0].frame));
    if (adv_beats.size() != 0 || sts_beats.size() != 0 || rec_have_beat0 || rec_list.size() != 0)
      fail("a message or list was left unfinished");
    begin
      string text;
      text = "";
      for (int k = 0; k < COUNTERS; k++)
        if (model.counter(k) != 0) text = {text, $sformatf(" %s=%0d", counter_name(k), model.counter(k))};
      $display("expected counters:%s", text);
    end
    $display("scoreboard: %0d open strobes, %0d of them missed and %0d without a list, %0d builds discarded before their strobe",
             open_strobes, open_misses, dropped_lists, early_discards);
    if (choices_at_strobe != 0)
      $display("scoreboard: %0d lists chosen around the next strobe, %0d of them for the strobe before it",
               choices_at_strobe, choices_kept);
    if (settled_list_ends != 0)
      $display("scoreboard: %0d held lists ended with bytes settled, %0d of them before the build after their strobe started",
               settled_list_ends, settled_before_build);
    if (commits_before_build + commits_open != 0)
      $display("scoreboard: %0d COMMIT writes in their wait states at a build start, %0d set up before the build had surely started (%0d of them taken before it)",
               commits_before_build, commits_open, commits_open_before);
    if (load_reads_open != 0)
      $display("scoreboard: %0d load report reads during a build, %0d of them showing a build not yet known to have ended",
               load_reads_open, load_reads_newer);
    if (forces_before_build + forces_open != 0)
      $display("scoreboard: %0d FORCE writes set up by the strobe before a build start, %0d set up before the build had surely started with S its frame (%0d of them taken before it)",
               forces_before_build, forces_open, forces_open_before);
    if (choices_open != 0)
      $display("scoreboard: %0d missed lists chosen while the next build may have started, taken from their first record",
               choices_open);
    if (starts_open != 0)
      $display("scoreboard: %0d switching builds that may have started after their own strobe, %0d of them did by TDEST",
               starts_open, starts_after);
    if (loose_reads != 0)
      $display("scoreboard: %0d counter reads under traffic within their bounds, %0d met an update of their counter, %0d were below the model's count at their end",
               loose_reads, loose_reads_moving, loose_reads_below);
    if (stop_walks != 0)
      $display("scoreboard: %0d stops, %0d reads inside their flush bounds", stop_walks,
               stop_window_reads);
    $display("scoreboard: %0d moves seen, %0d tuning gaps checked, %0d in the model's lists",
             moves_seen, tuning_checks, model_tuning.tuning_checks);
    $display("scoreboard: %0d lists on port 0 and %0d on port 1, %0d bursts checked at the ONUs (%0d in the model's lists), %0d model ledger checks",
             port_lists[0], port_lists[1], overlap_checks, model_tuning.overlap_checks,
             ledger_checks);
    $display("scoreboard: %0d lists (%0d records) matched, %0d lists checked for overlap, %0d pinned records on their words, %0d APB accesses, %0d advance and %0d status messages, %0d strobes to the model, %0d errors",
             lists_checked, records_checked, invariant_lists, pinned_checked, apb_checked,
             adv_messages, sts_messages, model_strobes, errors);
  endfunction

endmodule
