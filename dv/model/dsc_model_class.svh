// Granted words of one built frame, kept for status reports
class dsc_history;
  bit [31:0] frame;
  int words[];
endclass

class dsc_model;

  // PARAMETERS
  int onus;
  int allocs;
  int fh_allocs;
  int max_splits;
  int lookahead;
  int max_records;
  int report_depth;
  int outcome_frames;
  int wavelengths;

  // CONFIGURATION
  dsc_config shadow;
  dsc_config active;
  bit [3:0] generation[];
  bit [15:0] epoch;
  bit commit_pending;
  bit [31:0] commit_frame;
  bit [31:0] commit_result;  // REFUSED and reason bits of the last commit

  // CONTROL AND STATUS
  bit enable;
  bit running;
  bit [31:0] current_frame;
  bit [31:0] tod_threshold;
  bit [31:0] tod_offset;
  bit [31:0] irq_status;
  bit [31:0] irq_enable;
  bit [31:0] counters[COUNTERS];

  // FRAME TIMELINE
  bit build_waiting;  // the build after the latest strobe is not yet run
  bit build_skipped;  // and it will never start
  bit build_held;     // a COMMIT access in its wait states holds the build back
  bit [31:0] waiting_frame;
  bit [63:0] tod_sample;
  bit [31:0] started_frame;  // frame of the latest started build
  bit build_since_running;   // a build has started since the block began running
  dsc_build unsent;
  dsc_build dropped_build;   // of a strobe that got no list, discarded at the next strobe
  bit dropped_past_resync;   // dropped_build outlived a resync to its frame that got no list
  bit list_after_build;      // the next strobe's list ends after the next build starts
  bit build_before_list_end; // the build after a strobe during the list has started
  bit strobe_not_applied;    // and that strobe has not yet reached the model
  bit start_after_strobe;    // the waiting build starts after the strobe of its own frame
  bit next_before_choice;    // the next build starts before the next strobe's list is chosen
  dsc_schedule_copy schedule_copy;
  record_t last_list[$];
  dsc_config last_list_config;
  bit last_list_port;

  // FRONTHAUL ACCOUNTS
  dsc_bank banks[bit [31:0]];
  longint bank_bytes[];
  longint carry[];
  longint backlog[];
  longint late_backlog[];    // reaches the backlog once the waiting build has run
  bit [3:0] late_generation[];
  longint settled_late[];    // reaches late_backlog at the next strobe
  dsc_exposure exposures[bit [47:0]];
  bit defer_exposures;       // exposures wait for record_sent
  dsc_list_exposure waiting_exposures[$];
  dsc_list_exposure last_exposure;  // of the list in last_list
  bit [31:0] reported[];
  bit [31:0] delivered[];
  bit [31:0] flushed[];

  // STOP WALK
  // A write that clears ENABLE applies the whole stop at once, while the
  // block takes a bounded time over it. With stop_bounds set, reads of what
  // the stop moves accept any value between the old and the new one until
  // the testbench says that the bound has passed.
  bit stop_bounds;
  bit stop_running_open;     // STATUS.RUNNING may still read 1
  bit stop_ledger_open;      // FLUSHED and OUTSTANDING may still hold the old bytes
  int stop_reports;          // reports stored when the bank flush starts
  bit [31:0] stop_flushed_before[];
  bit [31:0] stop_outstanding_before[];
  bit [31:0] stop_flushed_reports_before;

  // STATISTICS
  bit [47:0] granted_words[];
  bit [47:0] used_words[];
  bit [47:0] unused_words[];
  bit [31:0] wait_histogram[WAIT_BINS];
  bit [15:0] latch_value;
  int latch_address;

  // BEST-EFFORT STATE
  longint demand[];
  longint deficit[];
  int since_placed[];
  dsc_history history[$];
  int start_index;

  // WAVELENGTHS AND TUNING
  int end_distance[];        // D of the list chosen for the latest strobe
  dsc_build latest_build;    // the latest started build
  bit moving[];              // ONUs that move at the latest build
  bit blacked_out[];         // ONUs blacked out at the latest build
  bit [31:0] load_pinned[MAX_WAVELENGTHS];
  bit [31:0] load_best_effort[MAX_WAVELENGTHS];
  bit [31:0] load_idle[MAX_WAVELENGTHS];
  bit [31:0] load_unserved[MAX_WAVELENGTHS];
  bit [31:0] load_frame;
  load_report_t load_built[$];  // built, not yet known to have ended
  bit load_at_build_end;        // load_built waits for load_builds_ended

  // PROTECTION SWITCHING
  bit active_port;           // port of the latest build started
  bit auto_enable;
  bit [7:0] hold_off;
  bit [31:0] force_frame_reg;
  bit force_port_reg;
  int fault_count[2];
  bit auto_request;          // request of the latest strobe, not yet taken
  bit force_pending;
  bit force_port;
  bit [31:0] force_frame;
  bit force_refused;
  bit [1:0] last_cause;
  bit [31:0] switch_frame;
  bit [31:0] port_frames[$];  // frames of the last OUTCOME_FRAMES + 1 strobes
  bit port_of_frame[$];       // and their ports
  bit [1:0] fault_level;      // synchronized levels for PROTECT_STATUS reads
  bit fault_level_known;

  // OBSERVATIONS FOR COVERAGE
  // Counted only, never read back by the model.
  int unsigned collision_cuts;
  int unsigned collision_drops;
  int unsigned frame_end_caps;   // last slots whose demand ran past FL
  int unsigned regrant_limits;   // regrants held to REGRANT_BOUND
  int unsigned moves;
  int unsigned blackout_drops;
  int unsigned rise_blackouts;   // ONUs blacked out by a delay rise alone
  int unsigned switches;
  int unsigned wrong_port_drops;

  // API
  extern function new(int onus, int allocs, int fh_allocs, int max_splits, int lookahead,
                      int max_records, int report_depth, int outcome_frames,
                      int wavelengths = 1);
  extern function void reset();
  extern function bit apb_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
  extern function bit apb_write_before_build(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
  extern function bit apb_read(bit [15:0] addr, output bit [31:0] data,
                               output bit [31:0] care_mask);
  extern function void adv_message(beat_t beats[$]);
  extern function void sts_message(beat_t beats[$]);
  // Bit p of fault is the level the testbench drove on port_fault[p]
  // SYNC_DEPTH cycles before the strobe's cycle. Only an accepted strobe
  // samples it.
  extern function void strobe(bit [31:0] frame, bit [15:0] deadline, bit [63:0] tod,
                              build_timing_e timing, bit [1:0] fault = 2'b00);
  extern function void get_list(output record_t records[$]);
  // Port of the list get_list returns, the TDEST of every beat of it
  extern function bit list_port();
  extern function bit [31:0] counter(int k);
  extern function void ledger(int index, output bit [31:0] reported, output bit [31:0] delivered,
                              output bit [31:0] flushed, output bit [31:0] outstanding);

  // TESTBENCH EXTRAS
  extern function void early_strobe();
  extern function void build_never_started();
  extern function void build_discarded();
  extern function bit irq();
  extern function dsc_config list_config();
  extern function bit check_list(record_t records[$], output string problem);
  extern function bit check_records(record_t records[$], dsc_config config_used,
                                    output string problem);
  extern function bit check_ledger(output string problem);
  extern function longint outstanding_bytes(int index);
  extern function int blackout_end(int onu);
  extern function bit [31:0] load_word(int wavelength, int offset);
  // The builds started so far have ended, so their load reports are latched
  extern function void load_builds_ended();
  // A load report word read while a build may still run: the latched value
  // or that of a build not yet known to have ended, which is then latched
  extern function bit load_read_open(bit [15:0] addr, bit [31:0] seen);
  // Synchronized fault levels that PROTECT_STATUS.FAULT reads show from now
  // on; masked from the reads while not known.
  extern function void fault_read_level(bit [1:0] level, bit known);
  extern function void running_bound_passed();
  extern function void ledger_bound_passed();
  // Whether a read of addr falls in an open stop window, and the values it
  // may return there
  extern function bit stop_range(bit [15:0] addr, output bit [31:0] low, output bit [31:0] high);

  // REGISTERS
  extern function void count(int k);
  extern function void raise(int bit_index);
  extern function void start_commit();
  extern function void switch_config();
  extern function void switch_in(bit commit, bit next_port);
  extern function bit [31:0] read_word(bit [15:0] addr, output bit [31:0] care_mask,
                                       output bit error);
  extern function bit write_word(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);

  // FRAME TIMELINE
  extern function void run_waiting_build();
  extern function void take_tod(bit [31:0] frame);
  extern function void send_list(bit [31:0] frame, build_timing_e timing, bit start_or_resync);
  extern function void send_built(dsc_build build);
  extern function void send_repeat(bit [31:0] frame, dsc_build discarded);
  extern function void discard_build(dsc_build build);
  extern function void discard_dropped();
  extern function void backlog_at_list_end(int index, longint bytes);
  extern function void release_late_backlog();
  extern function void drop_list(bit [31:0] frame, dsc_build discarded);
  extern function void flush_banks_outside(bit [31:0] frame);
  extern function void stop_running();
  extern function record_t empty_record(bit [31:0] frame, bit miss);
  extern function void take_end_distance(bit [31:0] frame, dsc_build build, bit repeated);

  // BUILD
  extern function dsc_build run_build(bit [31:0] frame);
  extern function void drain_bank(bit [31:0] frame, dsc_config config_used,
                                  ref longint slot_bytes[], ref longint carry_out[]);
  extern function void split_slots(dsc_config config_used, ref longint slot_bytes[],
                                   ref longint carry_out[], ref span_t items[$]);
  extern function void place_pinned(dsc_config config_used, ref span_t items[$],
                                    ref span_t placed[$], ref longint carry_out[],
                                    input int blackout[]);
  extern function void find_gaps(dsc_config config_used, ref span_t placed[$], ref gap_t gaps[$]);
  extern function longint list_grant(dsc_config config_used, int index, longint wanted,
                                     bit status_request, int part,
                                     ref longint capacity[MAX_WAVELENGTHS], ref int listed[],
                                     ref int last_onu[MAX_WAVELENGTHS], ref int item_of[],
                                     ref list_item_t items[$]);
  extern function void return_unplaced(dsc_config config_used, list_item_t item, int remaining);
  extern function void build_list(dsc_config config_used, longint capacity[MAX_WAVELENGTHS],
                                  ref list_item_t items[$]);
  extern function void fill_gaps(dsc_config config_used, int wavelength, ref int records,
                                 ref bit halted, ref gap_t gaps[$], ref list_item_t items[$],
                                 ref span_t fragments[$], ref int placed_words[],
                                 ref int fragment_count[]);
  extern function void keep_history(bit [31:0] frame, ref int placed_words[]);
  extern function void latch_load(dsc_build build);
  extern function void take_load(load_report_t report);

  // PROTECTION SWITCHING
  extern function void protect_reset();
  extern function void protect_stop();
  extern function void sample_faults(bit [1:0] fault);
  extern function void keep_port(bit [31:0] frame);
  extern function bit wrong_port(bit [31:0] frame, bit port);
  extern function void issue_force();
  extern function bit take_switch(bit [31:0] frame, output bit [1:0] cause);
  extern function bit port_switch_due(bit [31:0] frame);
  extern function bit build_switches(bit [31:0] frame);
  extern function bit [31:0] protect_status(output bit [31:0] care_mask);

  // LEDGER
  extern function void flush_bytes(int index, longint bytes);
  extern function void to_backlog(int index, longint bytes, bit [3:0] from_generation);
  extern function void settle(int index, dsc_exposure exposure);
  extern function void settle_at_list_end(int index, dsc_exposure exposure, bit strobed);
  extern function void expose(int index, bit [31:0] frame, longint bytes, longint tag_bytes[int],
                               bit [3:0] from_generation);
  extern function bit exposure_room(bit [31:0] frame, bit [31:0] current);
  extern function void expose_in_room(int index, bit [31:0] frame, bit [31:0] current,
                                      longint bytes, longint tag_bytes[int],
                                      bit [3:0] from_generation);
  extern function void list_expose(int index, bit [31:0] frame, longint bytes,
                                   longint tag_bytes[int]);
  extern function dsc_list_exposure take_list_exposure();
  extern function void record_sent(dsc_list_exposure list, record_t record, bit [31:0] current);
  extern function void list_sent(dsc_list_exposure list, bit [31:0] current);
  extern function longint settling_bytes(dsc_list_exposure list);
  extern function void flush_waiting_exposures();
  extern function void strobe_over_list(dsc_list_exposure list, bit [31:0] frame);
  extern function void close_timeouts(bit [31:0] frame);
  extern function void apply_outcome(bit [31:0] frame, bit [15:0] tag, bit received, int used);
  extern function void apply_status(bit [31:0] frame, bit [15:0] tag, int occupancy);

endclass
