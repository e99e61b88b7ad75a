// CONSTANTS
localparam int COPY_BOUND = ALLOCS + 64;
localparam int APB_GUARD = 100;          // no access starts this close before a strobe
localparam int SETTLE_CYCLES = 64;

typedef struct {
  bit         immediate;
  bit [31:0]  first;
  tb_config_t cfg;
} stimulus_config_t;

// STATE
tb_config_t       cfg;                 // the configuration the test is building
tb_config_t       zero_config;         // never written
tb_config_t       written;             // the shadow copy as written
stimulus_config_t stimulus_history[$];
tb_config_t       built_config;        // switched in at the latest started build
bit               built_config_valid;
stimulus_config_t waiting_commit;      // accepted while running, not yet switched
bit               commit_waiting;
int unsigned      tb_errors;
bit               ledger_checks = 0;   // ledger registers and counters are compared
bit [31:0]        current_frame;
bit               have_frame;
bit               running;

// Strobe schedule. Each bound is the cycle by which a build has surely ended,
// from the specification's HOLD_BOUND and BUILD_BOUND.
longint           last_strobe_cycle;
int unsigned      lists_before_last_strobe;
longint           build_end_bound;     // build of the last strobed frame
int unsigned      flush_allowance;     // hold cycles for reports flushed at the last strobe
longint           planned_strobe_cycle;
bit               strobe_planned;
longint           apb_free_cycle;      // accesses wait until this cycle after a strobe
int unsigned      post_strobe_guard = HOLD_BOUND + 16;
int unsigned      strobe_margin_max = 200;
int unsigned      deadline_mode = 0;   // 0 random, 1 fixed
bit [15:0]        fixed_deadline = 0;
int unsigned      tod_jitter = 16;
bit               tod_manual = 0;      // the test drives TOD itself
longint           tod_offset_ticks = 0; // added to the TOD of every strobe
longint           watchdog_limit = 10000000; // cycles, +watchdog=N overrides
int unsigned      frames_run;
bit               strobe_beside_access = 0; // a test times an access across the strobe itself
bit               apb_unheld = 0;      // the next accesses may start inside the window above
bit               early_strobe_planned;
longint           early_strobe_cycle;

// Fibers and forced commands
bit               fiber_cut[2];
int               onu_resync_frames = 2;  // strobes an ONU stays silent after losing sync
int unsigned      fiber_cuts;
bit               force_issued;           // a command was accepted, for the latency print
bit [31:0]        force_issued_frame;     // current frame when it was written
bit [31:0]        force_first_frame;
bit               force_issued_port;

// Settings that a test may change take their defaults in the declarations
// above, which are applied before any initial block runs. Each test module is
// a top of its own, so its initial block can run before this one.
initial begin
  tb_errors = 0;
  frames_run = 0;
  fiber_cuts = 0;
  foreach (fiber_cut[p]) fiber_cut[p] = 0;
  void'($value$plusargs("watchdog=%d", watchdog_limit));
  if ($test$plusargs("ledger")) ledger_checks = 1;
  clear_schedule();
end

function automatic void clear_schedule();
  have_frame = 0;
  running = 0;
  current_frame = 0;
  last_strobe_cycle = -1;
  lists_before_last_strobe = 0;
  build_end_bound = 0;
  flush_allowance = 0;
  planned_strobe_cycle = 0;
  strobe_planned = 0;
  apb_free_cycle = 0;
  strobe_missed = 1'b0;
  strobe_prompt = 1'b0;
  strobe_open = 1'b0;
  early_strobe_planned = 0;
  force_issued = 0;
  built_config_valid = 0;
  commit_waiting = 0;
endfunction

function automatic longint now();
  return framer.cycle;
endfunction

// APB WINDOWS
// Commit switches, the PASSED check and the counters of a build follow the
// start of the build after a strobe, which the model places at the strobe.
// Accesses therefore keep clear of a strobe until that build has surely
// started: the strobe is handled once the lists before it are out.
always @(posedge clk) begin
  longint free;
  free = apb_free_cycle;
  if (lists_before_last_strobe > 0) begin
    if (scoreboard.list_end_cycles.size() < lists_before_last_strobe) free = framer.cycle + 2;
    else if (scoreboard.list_end_cycles[lists_before_last_strobe-1] + post_strobe_guard > free)
      free = scoreboard.list_end_cycles[lists_before_last_strobe-1] + post_strobe_guard;
  end
  apb_hold <= !apb_unheld && ((framer.cycle + 1 < free) ||
      (strobe_planned && framer.cycle + APB_GUARD >= planned_strobe_cycle));
end

// FAULT DRIVER
// A level is changed only more than SYNC_DEPTH + 2 cycles away from every
// strobe, so that the strobe's sample is decided. A request waits for the
// first such cycle. Cycles are counted as framer.cycle, in which the
// framer's last_strobe_cycle is the cycle the strobe is high.
localparam int FAULT_MARGIN = SYNC_DEPTH + 4;

bit [1:0] fault_request;
longint   fault_applied_cycle;  // first cycle of the latest level change
int       cycles_since_strobe;
int       cycles_since_fault_change;

initial begin
  fault_request = 2'b00;
  fault_applied_cycle = -FAULT_MARGIN;
  cycles_since_strobe = FAULT_MARGIN;
  cycles_since_fault_change = FAULT_MARGIN;
  port_fault = 2'b00;
end

// Whether a level driven at this edge, first seen in cycle framer.cycle + 1,
// keeps the margin to every strobe driven or planned
function automatic bit fault_window_open();
  longint next;
  next = framer.cycle + 1;
  if (framer.strobe_pending || frame_start) return 0;
  if (framer.last_strobe_cycle >= 0 && next - framer.last_strobe_cycle < FAULT_MARGIN) return 0;
  if (strobe_planned && planned_strobe_cycle - next < FAULT_MARGIN) return 0;
  if (early_strobe_planned && early_strobe_cycle - next < FAULT_MARGIN) return 0;
  return 1;
endfunction

always @(posedge clk) begin
  cycles_since_strobe <= frame_start ? 0 : cycles_since_strobe + 1;
  if (port_fault != fault_request && fault_window_open()) begin
    port_fault <= fault_request;
    fault_applied_cycle = framer.cycle + 1;
    cycles_since_fault_change <= 0;
  end else begin
    cycles_since_fault_change <= cycles_since_fault_change + 1;
  end
end

// The edge rule on the pins: no strobe within SYNC_DEPTH + 2 cycles of a
// fault level change, before or after it
a_fault_edge_after_strobe :
assert property (@(posedge clk) $changed(port_fault) |-> cycles_since_strobe >= SYNC_DEPTH + 2)
else $error("port_fault changed %0d cycles after a strobe", cycles_since_strobe + 1);

a_strobe_after_fault_edge :
assert property (@(posedge clk) frame_start |-> cycles_since_fault_change > SYNC_DEPTH + 2)
else $error("strobe %0d cycles after a port_fault change", cycles_since_fault_change);

// WATCHDOG
// Besides the overall limit, an expected list must make progress: the block
// owes a list for no longer than a stalled build and deadline could explain.
// The count starts again whenever the framer leaves READY_STALL, because a
// stall holds the list back on purpose.
localparam longint STALL_LIMIT = 4 * BUILD_BOUND + 65536;
longint last_progress;

initial last_progress = 0;

always @(posedge clk) begin
  if (framer.cycle > watchdog_limit)
    $fatal(1, "watchdog: %0d cycles passed, the test hangs", watchdog_limit);
  if (scoreboard.expected.size() == 0 || (rec_tvalid && rec_tready) || !rst_n ||
      framer.ready_mode == READY_STALL)
    last_progress <= framer.cycle;
  else if (framer.cycle - last_progress > STALL_LIMIT)
    $fatal(1, "watchdog: no record beat for %0d cycles while a list is owed", STALL_LIMIT);
end

function automatic void tb_fail(string text);
  tb_errors++;
  $error("%s", text);
endfunction

task automatic wait_cycles(input int cycles);
  repeat (cycles) @(posedge clk);
endtask

// APB ACCESS
// Every access is checked by the scoreboard against the model.
task automatic write(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb = 4'hF);
  bit err;
  apb.write(addr, data, err, strb);
endtask

task automatic read(input bit [15:0] addr, output bit [31:0] data);
  bit err;
  apb.read(addr, data, err);
endtask

task automatic write_checked(input bit [15:0] addr, input bit [31:0] data, input bit expect_error,
                             input bit [3:0] strb = 4'hF);
  bit err;
  apb.write(addr, data, err, strb);
  if (err !== expect_error)
    tb_fail($sformatf("write 0x%04h: PSLVERR %b, the test expected %b", addr, err, expect_error));
endtask

// RESET
task automatic reset_dut(input int cycles = 10);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
  clear_schedule();
  cfg = zero_config;
  written = cfg;
  stimulus_history.delete();
  receiver.onus.clear();
  // A reset starts with both fibers whole and no fault
  foreach (fiber_cut[p]) begin
    fiber_cut[p] = 0;
    receiver.cut[p] = 0;
  end
  fault_request = 2'b00;
  @(posedge clk);
endtask

// Reset for the tests that steer the framer by hand: ledger checks, deadline
// 0 at every strobe and the framer always ready
task automatic reset_deadline_zero();
  ledger_checks = 1;
  deadline_mode = 1;
  fixed_deadline = 16'd0;
  framer.ready_mode = READY_RANDOM;
  framer.ready_percent = 100;
  reset_dut();
  wait_init();
endtask

task automatic wait_init();
  bit [31:0] status;
  int polls;
  polls = 0;
  do begin
    read(REG_STATUS, status);
    polls++;
    if (polls > INIT_BOUND) begin
      tb_fail("INIT_DONE never set");
      return;
    end
  end while (!status[STATUS_INIT_DONE]);
endtask

// CONFIGURATION
// A working configuration: one upstream frame of 38,880 words at a ratio of
// 81 words per 320 radio ticks, every fronthaul entry spread over the frame.
function automatic void default_config(input int fh_entries, input int splits,
                                       input bit [31:0] first_frame);
  int fl, width;
  cfg = zero_config;
  fl = 38880;
  cfg.timing.fl = 16'(fl);
  cfg.timing.num = 24'd81;
  cfg.timing.den = 24'd320;
  cfg.timing.a0 = {24'($urandom()), $urandom()};
  cfg.timing.f0 = first_frame;
  cfg.min_grant = 16'd8;
  cfg.poll_words = 16'd16;
  cfg.poll_interval = 16'd0;
  cfg.wait_bin = 16'd256;
  cfg.guard[0] = 8'd4;
  cfg.preamble[0] = 8'd8;
  cfg.delimiter[0] = 8'd2;
  cfg.guard[1] = 8'd8;
  cfg.preamble[1] = 8'd16;
  cfg.delimiter[1] = 8'd4;
  cfg.guard[2] = 8'd2;
  cfg.preamble[2] = 8'd4;
  cfg.delimiter[2] = 8'd1;
  cfg.guard[3] = 8'd16;
  cfg.preamble[3] = 8'd20;
  cfg.delimiter[3] = 8'd4;
  for (int o = 0; o < ONUS; o++) begin
    cfg.onu_active[o] = 1;
    cfg.onu_ranged0[o] = 1;
    cfg.onu_eqd[o] = 16'($urandom_range(3000));
  end
  if (splits > MAX_SPLITS) splits = MAX_SPLITS;
  if (fh_entries > FH_ALLOCS) fh_entries = FH_ALLOCS;
  width = (fl / splits) / (fh_entries > 0 ? fh_entries : 1);
  for (int i = 0; i < fh_entries; i++) begin
    cfg.fh_enable[i] = 1;
    cfg.fh_alloc_id[i] = 14'(1000 + 7 * i);
    cfg.fh_onu[i] = 8'(i % ONUS);
    cfg.fh_profile[i] = 2'(i % 3);
    cfg.fh_splits[i] = 5'(splits);
    cfg.fh_spacing[i] = 16'(fl / splits);
    cfg.fh_phase[i] = 16'(profile_overhead(cfg, cfg.fh_profile[i]) + 2 + i * width);
    cfg.fh_fixed[i] = 16'(0);
    cfg.fh_regrant[i] = 24'd0;
  end
endfunction

// Writes every word of the configuration that differs from the shadow copy.
// The tuning and port 1 tables are written only where they change, so that a
// test that moves no ONU or ranges none on port 1 never touches them.
task automatic write_config(input bit all_words = 0);
  bit [15:0] addrs[$], old_addrs[$];
  bit [31:0] words[$], old_words[$];
  bit tuning;
  config_words(cfg, ONUS, FH_ALLOCS, addrs, words);
  config_words(written, ONUS, FH_ALLOCS, old_addrs, old_words);
  foreach (addrs[w]) begin
    tuning = (addrs[w] >= TABLE_TUNING && addrs[w] < TABLE_TUNING + 16'(4 * ONUS)) ||
        (addrs[w] >= TABLE_PORT1 && addrs[w] < TABLE_PORT1 + 16'(4 * ONUS));
    if ((all_words && !tuning) || words[w] != old_words[w]) write_checked(addrs[w], words[w], 0);
  end
  written = cfg;
endtask

task automatic write_alloc(input int index, input bit [13:0] alloc_id, input bit [7:0] onu,
                           input bit [1:0] class_index, input bit [1:0] profile, input bit enable,
                           input bit [15:0] assured, input bit [15:0] maximum,
                           input bit [7:0] weight);
  bit [15:0] base;
  base = TABLE_ALLOC + 16'(16 * index);
  write(base, {enable, 3'd0, profile, class_index, onu, 2'd0, alloc_id});
  write(base + 4, {maximum, assured});
  write(base + 8, {24'd0, weight});
endtask

// Commit C; while not running the switch is at once
task automatic commit(input bit [31:0] first, input bit expect_refused = 0);
  bit [31:0] status;
  bit err;
  stimulus_config_t entry;
  apb.write(REG_COMMIT, first, err);
  if (err) begin
    tb_fail($sformatf("commit for frame %0d refused with PSLVERR", first));
    return;
  end
  // While not running the switch follows the access, within the copy time
  if (!running) wait_cycles(COPY_BOUND + 16);
  read(REG_COMMIT_STATUS, status);
  if (status[COMMIT_REFUSED] != expect_refused)
    tb_fail($sformatf("commit for frame %0d: REFUSED %b, the test expected %b (status 0x%08h)",
                      first, status[COMMIT_REFUSED], expect_refused, status));
  if (status[COMMIT_REFUSED]) return;
  entry.immediate = !running;
  entry.first = first;
  entry.cfg = cfg;
  stimulus_history.push_back(entry);
  if (entry.immediate) begin
    built_config = cfg;
    built_config_valid = 1;
  end else begin
    waiting_commit = entry;
    commit_waiting = 1;
  end
endtask

// The configuration of the build of frame f, which starts after the next
// strobe. Configurations follow the switches in time, since a resync to an
// earlier number builds old frame numbers under the newer tables.
function automatic tb_config_t config_for(bit [31:0] frame);
  if (commit_waiting && frame_diff(frame, waiting_commit.first) >= 0) return waiting_commit.cfg;
  if (built_config_valid) return built_config;
  return cfg;
endfunction

// The switch at the build that an accepted strobe of frame n starts
function automatic void build_started(bit [31:0] number);
  if (commit_waiting && frame_diff(number + 1, waiting_commit.first) >= 0) begin
    built_config = waiting_commit.cfg;
    built_config_valid = 1;
    commit_waiting = 0;
  end
endfunction

function automatic tb_config_t active_config();
  return config_for(current_frame + 1);
endfunction

// New ratio from frame C on, anchored at the old start of C so that time
// runs on without a jump of more than one tick
function automatic void change_ratio(input bit [23:0] num, input bit [23:0] den,
                                     input bit [31:0] first);
  bit [63:0] rint;
  bit [23:0] rrem;
  frame_start_time(cfg.timing, first, rint, rrem);
  cfg.timing.a0 = rint;
  cfg.timing.f0 = first;
  cfg.timing.num = num;
  cfg.timing.den = den;
endfunction

// New slot layout for the entries in use: SPLITS slots spread over the
// frame, every entry in its own stretch of each spacing
function automatic void change_spacing(input int entries, input int splits);
  int fl, width;
  fl = int'(cfg.timing.fl);
  if (splits > MAX_SPLITS) splits = MAX_SPLITS;
  width = (fl / splits) / entries;
  for (int i = 0; i < entries; i++) begin
    cfg.fh_splits[i] = 5'(splits);
    cfg.fh_spacing[i] = 16'(fl / splits);
    cfg.fh_phase[i] = 16'(profile_overhead(cfg, cfg.fh_profile[i]) + 2 + i * width +
                          $urandom_range(width / 4));
  end
endfunction

// A random configuration that passes the commit checks: slots of each entry
// within its own stretch of the spacing, or anywhere when `overlap` is set
function automatic void random_layout(input int entries, input bit overlap);
  int fl;
  fl = int'(cfg.timing.fl);
  for (int i = 0; i < FH_ALLOCS; i++) begin
    int splits, spacing, overhead, width, phase_max;
    cfg.fh_enable[i] = (i < entries);
    cfg.fh_alloc_id[i] = 14'(1000 + 7 * i);
    if (i >= entries) continue;
    cfg.fh_profile[i] = 2'($urandom_range(3));
    overhead = profile_overhead(cfg, cfg.fh_profile[i]);
    splits = $urandom_range(MAX_SPLITS, 1);
    spacing = fl / splits - $urandom_range(50);
    if (spacing <= overhead) spacing = overhead + 1;
    width = overlap ? spacing : spacing / entries;
    phase_max = fl - 1 - (splits - 1) * spacing;
    cfg.fh_splits[i] = 5'(splits);
    cfg.fh_spacing[i] = 16'(spacing);
    cfg.fh_phase[i] = 16'(overhead + (overlap ? 0 : i * width) +
                          $urandom_range(width > overhead + 2 ? width - overhead - 2 : 0));
    if (cfg.fh_phase[i] > phase_max) cfg.fh_phase[i] = 16'(phase_max);
    cfg.fh_fixed[i] = ($urandom_range(3) == 0) ? 16'($urandom_range(12)) : 16'd0;
  end
endfunction

function automatic void random_ratio(input bit [31:0] first);
  bit [23:0] num, den;
  if ($urandom_range(1)) begin
    num = 24'($urandom_range(120, 50));
    den = 24'($urandom_range(500, 200));
  end else begin
    num = 24'($urandom_range(2000000, 1000000));
    den = 24'($urandom_range(16000000, 2 * int'(num)));
  end
  change_ratio(num, den, first);
endfunction

function automatic void random_delays(input int changes);
  repeat (changes) cfg.onu_eqd[$urandom_range(ONUS - 1)] = 16'($urandom_range(int'(cfg.timing.fl)));
endfunction

function automatic void random_quiet_windows();
  int start;
  start = 0;
  for (int q = 0; q < 4; q++) begin
    cfg.quiet_enable[q] = ($urandom_range(2) == 0);
    start += $urandom_range(9000, 100);
    cfg.quiet_start[q] = 16'(start);
    cfg.quiet_length[q] = 16'($urandom_range(40, 1));
    cfg.quiet_alloc_id[q] = 14'($urandom_range(16383));
    start += 40;
  end
endfunction

task automatic enable();
  write(REG_CTRL, 32'h1);
endtask

// STOP
// Clears ENABLE at once, also inside the window after a strobe, and returns
// the write's last cycle as the scoreboard counts it. A commit still pending
// is switched in at the stop.
task automatic stop(output longint write_cycle);
  apb_unheld = 1;
  write_checked(REG_CTRL, 32'h0, 0);
  apb_unheld = 0;
  @(posedge clk);
  write_cycle = scoreboard.apb_done_cycle;
  running = 0;
  have_frame = 0;
  // The stop flushes every held byte, so the ONUs' data is never granted
  for (int i = 0; i < FH_ALLOCS; i++) void'(receiver.onus.forget(i, current_frame - 32'h7FFF_FFFF));
  if (commit_waiting) begin
    built_config = waiting_commit.cfg;
    built_config_valid = 1;
    commit_waiting = 0;
  end
endtask

// Polls STATUS back to back until RUNNING reads 0. Returns the setup cycles
// of the last read that showed 1 and of the first that showed 0: RUNNING
// fell after the cycle following the first and by the cycle following the
// second. The scoreboard may hold the write that cleared ENABLE behind an
// open decision, so until it has taken that write the watchdog is the
// States section's bound with the longest build in progress.
task automatic wait_stopped(input longint write_cycle, output longint last_high,
                            output longint first_low);
  bit [31:0] status;
  longint give_up;
  last_high = -1;
  first_low = -1;
  apb_unheld = 1;
  forever begin
    read(REG_STATUS, status);
    if (!status[STATUS_RUNNING]) begin
      first_low = scoreboard.apb_setup_cycle;
      break;
    end
    last_high = scoreboard.apb_setup_cycle;
    if (scoreboard.stop_active && scoreboard.stop_write_cycle == write_cycle)
      give_up = scoreboard.stop_running_bound + 64;
    else
      give_up = write_cycle + HOLD_BOUND + REPORT_DEPTH * (LOOKAHEAD + 2) + BUILD_BOUND +
          4 * FH_ALLOCS + 48 + 64;
    if (scoreboard.cycle > give_up) begin
      tb_fail($sformatf("RUNNING still reads 1 %0d cycles after ENABLE was cleared",
                        scoreboard.cycle - write_cycle));
      break;
    end
  end
  apb_unheld = 0;
endtask

// Enable again once RUNNING has fallen; the next strobe is the start strobe
// of `first`. The build in progress at the stop has ended by the fall, so
// neither the access nor the strobe waits for the bounds of earlier builds.
task automatic restart(input bit [31:0] first);
  build_end_bound = 0;
  apb_free_cycle = 0;
  apb_unheld = 1;
  enable();
  apb_unheld = 0;
  current_frame = first - 1;
endtask

// Configure, commit at once and enable; the first strobe follows
task automatic bring_up(input int fh_entries, input int splits, input bit [31:0] first_frame);
  wait_init();
  default_config(fh_entries, splits, first_frame);
  write_config(1);
  commit(first_frame);
  enable();
  current_frame = first_frame - 1;
endtask

// Bring-up of the tests that hold a list: two slots and FIXED 4 words per
// entry, REGRANT 2,000 when `regrant` is set, deadline 0 at every strobe
// and the output ready half the time
task automatic bring_up_held(input int fh_entries, input bit regrant);
  ledger_checks = 1;
  deadline_mode = 1;
  fixed_deadline = 16'd0;
  framer.ready_percent = 50;
  reset_dut();
  wait_init();
  default_config(fh_entries, 2, $urandom());
  for (int i = 0; i < fh_entries; i++) begin
    cfg.fh_fixed[i] = 16'd4;
    if (regrant) cfg.fh_regrant[i] = 24'd2000;
  end
  write_config(1);
  commit(cfg.timing.f0);
  enable();
  current_frame = cfg.timing.f0 - 1;
endtask

// Commit at `first_frame`, enable, and make it the frame of the next strobe
task automatic start_from(input bit [31:0] first_frame);
  commit(first_frame);
  enable();
  current_frame = first_frame - 1;
endtask

// Every best-effort Alloc-ID backlogged, with grants of 16 to 47 words and a
// random weight
task automatic backlog_best_effort();
  for (int a = FH_ALLOCS; a < ALLOCS; a++) begin
    write_alloc(a, 14'(3000 + a), 8'(a % ONUS), 2'(a % 4), 2'd2, 1, 16'd4, 16'(16 + a % 32),
                8'($urandom_range(8, 1)));
    receiver.onus.arrive_best_effort(a, 1000000);
  end
endtask

// STROBES
function automatic bit [15:0] pick_deadline();
  int choice;
  if (deadline_mode == 1) return fixed_deadline;
  choice = $urandom_range(9);
  if (choice < 3) return 16'd0;
  if (choice < 6) return 16'($urandom_range(2000));
  return 16'($urandom());
endfunction

// TOD near the exact start of the frame
task automatic set_tod(input bit [31:0] frame);
  tb_config_t c;
  bit [63:0] rint;
  bit [23:0] rrem;
  int jitter;
  if (tod_manual) return;
  c = config_for(frame + 1);
  frame_start_time(c.timing, frame, rint, rrem);
  jitter = $urandom_range(2 * tod_jitter) - int'(tod_jitter);
  tod_source.set(rint + 64'(longint'(jitter) + tod_offset_ticks));
endtask

// Strobe frame `number`. Without a spacing the strobe comes at the earliest
// cycle at which the specification's bounds still put the build before the
// deadline. With a spacing it comes that many cycles after the last strobe,
// and `missed` says how the test built it. An open strobe is one whose
// timing the specification does not decide; the scoreboard follows the block.
task automatic strobe_frame(input bit [31:0] number, input int deadline = -1,
                            input int spacing = -1, input bit missed = 0,
                            input bit open_timing = 0);
  bit [15:0] chosen_deadline;
  longint handled, bound, target;
  bit prompt;

  // Strobe of the previous frame is handled when the lists before it end
  if (last_strobe_cycle >= 0) begin
    while (scoreboard.list_end_cycles.size() < lists_before_last_strobe) @(posedge clk);
    handled = last_strobe_cycle;
    if (lists_before_last_strobe > 0 &&
        scoreboard.list_end_cycles[lists_before_last_strobe-1] > handled)
      handled = scoreboard.list_end_cycles[lists_before_last_strobe-1];
    bound = handled + HOLD_BOUND + longint'(flush_allowance);
    if (build_end_bound + COPY_BOUND > bound) bound = build_end_bound + COPY_BOUND;
    bound += BUILD_BOUND;
  end else begin
    bound = 0;
  end

  chosen_deadline = (deadline >= 0) ? 16'(deadline) : pick_deadline();
  if (spacing >= 0) begin
    target = last_strobe_cycle + spacing;
  end else begin
    target = now() + 2;
    if (last_strobe_cycle >= 0 && target < last_strobe_cycle + MIN_STROBE_SPACING)
      target = last_strobe_cycle + MIN_STROBE_SPACING;
    if (target < build_end_bound) target = build_end_bound;
    if (target < bound - longint'(chosen_deadline)) target = bound - longint'(chosen_deadline);
    target += longint'($urandom_range(strobe_margin_max));
  end
  prompt = (spacing < 0) && (target >= bound);

  planned_strobe_cycle = target;
  strobe_planned = 1;
  set_tod(number);
  while (now() + 1 < target || (apb.busy && !strobe_beside_access) ||
         now() + 1 - fault_applied_cycle < FAULT_MARGIN)
    @(posedge clk);
  strobe_missed <= missed;
  strobe_prompt <= prompt;
  strobe_open <= open_timing;
  lists_before_last_strobe = scoreboard.list_end_cycles.size() + scoreboard.expected.size();
  // Each report flushed at the strobe lengthens the hold by a cycle. Only a
  // resync or a build that never started leaves banks to flush.
  flush_allowance = (have_frame && (number != current_frame + 1 || missed || open_timing)) ?
      REPORT_DEPTH * (LOOKAHEAD + 1) : 0;
  framer.strobe(number, chosen_deadline);
  build_started(number);
  last_strobe_cycle = framer.last_strobe_cycle;
  strobe_planned = 0;
  apb_free_cycle = last_strobe_cycle + post_strobe_guard + longint'(flush_allowance);
  if (bound + COPY_BOUND + 16 > apb_free_cycle) apb_free_cycle = bound + COPY_BOUND + 16;
  build_end_bound = bound;
  current_frame = number;
  have_frame = 1;
  running = 1;
  frames_run++;
endtask

// Strobe n + 1 at MIN_STROBE_SPACING after strobe n with deadline 0. The
// build of n + 1, started after strobe n, takes at least R + S cycles, which
// stays below the spacing even with a full bank and every slot of the default
// build (1,024 + 512), so the specification does not decide the miss. Returns
// whether the block missed, once the list has begun.
task automatic open_strobe(output bit missed);
  int unsigned misses_before, strobes_before;
  misses_before = scoreboard.open_misses;
  strobes_before = scoreboard.open_strobes;
  strobe_frame(current_frame + 1, 0, MIN_STROBE_SPACING, 0, 1);
  while (scoreboard.open_strobes == strobes_before || scoreboard.undecided) @(posedge clk);
  missed = (scoreboard.open_misses != misses_before);
endtask

// A strobe too soon after the last one, which the block ignores
task automatic early_strobe(input int spacing, input bit [31:0] number);
  early_strobe_cycle = last_strobe_cycle + spacing;
  early_strobe_planned = 1;
  while (now() + 1 < last_strobe_cycle + spacing || apb.busy ||
         now() + 1 - fault_applied_cycle < FAULT_MARGIN)
    @(posedge clk);
  framer.strobe(number, pick_deadline());
  early_strobe_planned = 0;
endtask

task automatic next_frame(input int deadline = -1);
  strobe_frame(current_frame + 1, deadline);
endtask

// HELD LISTS
// The framer stalls from the next strobe on, and the task returns once the
// first beat of that strobe's list waits.
task automatic hold_next_list();
  framer.ready_mode = READY_STALL;
  next_frame();
  while (rec_tvalid !== 1'b1) @(posedge clk);
endtask

task automatic hold_framer();
  @(negedge clk);
  framer.ready_mode = READY_STALL;
endtask

task automatic release_framer();
  @(negedge clk);
  framer.ready_mode = READY_RANDOM;
  framer.ready_percent = 100;
endtask

// The framer takes the list being sent one beat at a time until only its
// last beat waits
task automatic take_all_but_last();
  framer.ready_from = 0;
  forever begin
    while (rec_tvalid !== 1'b1) @(posedge clk);
    if (rec_tlast === 1'b1) break;
    framer.ready_beats = 1;
    framer.ready_mode = READY_COUNT;
    @(posedge clk);
    while (framer.ready_beats != 0) @(posedge clk);
    @(posedge clk);
  end
endtask

// The first pinned record of an entry in list k of the lists sent, printed.
// List k must be for `frame`.
function automatic bit expect_sent_record(input int k, input bit [31:0] frame, input int entry,
                                          output tb_record_t record);
  bit [31:0] seen;
  record = '0;
  if (!sent.list_frame(k, seen) || seen != frame) begin
    tb_fail($sformatf("list %0d is not for frame %0d: %s", k, frame, sent.list_text(k)));
    return 0;
  end
  if (!sent.entry_record(k, entry, record)) begin
    tb_fail($sformatf("list %0d of frame %0d has no record of entry %0d", k, frame, entry));
    return 0;
  end
  $display("list %0d, frame %0d: %s", k, frame, record_text(record));
  return 1;
endfunction

function automatic void expect_sent_empty(input int k, input bit [31:0] frame);
  if (k >= sent.lists.size() || sent.lists[k].records.size() != 1 ||
      sent.lists[k].records[0] != empty_record(frame))
    tb_fail($sformatf("list %0d: the test expected the empty record of frame %0d, seen %s", k,
                      frame, sent.list_text(k)));
endfunction

// The cycle by which every build started during a hold has surely ended
function automatic longint held_builds_end();
  return last_strobe_cycle + HOLD_BOUND + longint'(flush_allowance) + COPY_BOUND + BUILD_BOUND;
endfunction

task automatic wait_held_builds();
  longint release_cycle;
  release_cycle = held_builds_end();
  while (now() < release_cycle) @(posedge clk);
endtask

// A strobe over a held list. strobe_frame first waits for the lists owed at
// the strobe before, which a held list never ends, so that count is taken
// as met.
task automatic strobe_while_held(input bit [31:0] number, input int deadline, input int spacing,
                                 input bit open_timing);
  lists_before_last_strobe = scoreboard.list_end_cycles.size();
  strobe_frame(number, deadline, spacing, 0, open_timing);
endtask

// Waits until every build so far has surely ended and the inputs are quiet
task automatic settle();
  longint bound;
  while (scoreboard.list_end_cycles.size() < lists_before_last_strobe) @(posedge clk);
  bound = build_end_bound;
  if (last_strobe_cycle >= 0 && last_strobe_cycle + HOLD_BOUND + BUILD_BOUND > bound)
    bound = last_strobe_cycle + HOLD_BOUND + BUILD_BOUND;
  while (now() < bound) @(posedge clk);
  quiet_inputs();
endtask

task automatic quiet_inputs();
  int idle_cycles;
  idle_cycles = 0;
  while (idle_cycles < SETTLE_CYCLES) begin
    @(posedge clk);
    if (du.idle() && receiver.stream.idle() && !rec_tvalid) idle_cycles++;
    else idle_cycles = 0;
  end
endtask

// ADVANCE REPORTS
// A report whose data reaches the OLT at word `word` of frame `frame`
task automatic report_at(input int entry, input bit [31:0] frame, input int word,
                         input int bytes, input bit timely = 1);
  tb_config_t c;
  bit [63:0] arrival;
  int unsigned eqd;
  bit port;
  c = active_config();
  conversion_port(port);
  eqd = onu_delay(c, c.fh_onu[entry], port);
  while (!arrival_for(c.timing, frame, word, eqd, $urandom_range(999) / 1000.0, arrival)) begin
    word++;
    if (word >= int'(c.timing.fl)) begin
      word = 0;
      frame++;
    end
  end
  du.send_report(c.fh_onu[entry], c.fh_alloc_id[entry], arrival, 16'(bytes));
  receiver.onus.add_chunk(entry, frame, word, bytes, timely, int'(eqd), port);
endtask

// The port whose delays convert a report sent now: that of the build after
// the latest strobe, once the scoreboard has given the model that strobe
task automatic conversion_port(output bit port);
  while (scoreboard.strobes_seen != framer.strobes) @(posedge clk);
  if (!scoreboard.undecided) scoreboard.model.run_waiting_build();
  port = scoreboard.model.active_port;
endtask

// Random reports for the enabled entries with active ONUs, at least two
// frames ahead
task automatic random_reports(input int count, input int bytes_max = 1200);
  tb_config_t c;
  int candidates[$];
  int k_low, k;
  bit port;
  c = active_config();
  conversion_port(port);
  for (int i = 0; i < FH_ALLOCS; i++)
    if (c.fh_enable[i] && onu_served(c, c.fh_onu[i], port)) candidates.push_back(i);
  if (candidates.size() == 0) return;
  k_low = (LOOKAHEAD + 1 < 3) ? LOOKAHEAD + 1 : 3;
  repeat (count) begin
    int entry;
    entry = candidates[$urandom_range(candidates.size() - 1)];
    k = $urandom_range(LOOKAHEAD + 1, k_low);
    report_at(entry, current_frame + k, $urandom_range(int'(c.timing.fl) - 1),
              $urandom_range(bytes_max, 1));
  end
endtask

task automatic wait_reports_sent();
  while (!du.idle()) @(posedge clk);
endtask

// Frames of random reports
task automatic run_frames(input int frames, input int reports_per_frame, input int bytes_max = 1200);
  repeat (frames) begin
    next_frame();
    random_reports(reports_per_frame, bytes_max);
  end
endtask

// Light traffic over entries 0 to entries - 1: `count` draws, each a report
// of up to `bytes_max` bytes `nearest` to LOOKAHEAD + 1 frames ahead. A draw
// of entry `skipped` sends nothing, which leaves that entry to the test. FL
// is an argument because a test may keep the old FL until its commit is
// built.
task automatic entry_traffic(input int count, input int entries, input int frame_words,
                             input int skipped = -1, input int nearest = 3,
                             input int bytes_max = 400);
  int k_low, entry;
  k_low = (LOOKAHEAD + 1 < nearest) ? LOOKAHEAD + 1 : nearest;
  repeat (count) begin
    entry = $urandom_range(entries - 1);
    if (entry == skipped) continue;
    report_at(entry, current_frame + $urandom_range(LOOKAHEAD + 1, k_low),
              $urandom_range(frame_words - 1), $urandom_range(bytes_max, 1));
  end
endtask

// Reports during a held list, two frames ahead and more, so that the builds
// around the hold schedule bytes too
task automatic hold_traffic(input int count, input int entries);
  entry_traffic(count, entries, int'(active_config().timing.fl), -1, 2, 1200);
endtask

// Frames of light traffic, `reports` draws after each strobe
task automatic traffic_frames(input int frames, input int reports, input int entries,
                              input int frame_words, input int skipped = -1);
  repeat (frames) begin
    next_frame();
    entry_traffic(reports, entries, frame_words, skipped);
  end
endtask

// Light traffic until strobe `frame` has been made
task automatic traffic_to_frame(input bit [31:0] frame, input int reports, input int entries,
                                input int frame_words, input int skipped = -1);
  while (frame_diff(frame, current_frame) > 0)
    traffic_frames(1, reports, entries, frame_words, skipped);
endtask

function automatic int frame_count(input int default_frames);
  int frames;
  frames = default_frames;
  void'($value$plusargs("frames=%d", frames));
  return frames;
endfunction

// The records the block sent for frame f, for the tests' own checks
function automatic bit sent_records(bit [31:0] frame, output tb_record_t records[$]);
  records.delete();
  if (!scoreboard.recent.exists(frame)) return 0;
  records = scoreboard.recent[frame];
  return 1;
endfunction

// The pinned record of entry i and slot j in frame f, if sent
function automatic bit find_pinned(bit [31:0] frame, int entry, int slot, output tb_record_t found);
  tb_record_t records[$];
  void'(sent_records(frame, records));
  foreach (records[r])
    if (rec_flags(records[r])[FLAG_PINNED] && rec_entry(records[r]) == entry &&
        rec_slot(records[r]) == slot) begin
      found = records[r];
      return 1;
    end
  return 0;
endfunction

// The make target of a test declared for both builds
function automatic string make_target(input string base);
  return (BUILD_NAME == "default") ? {"test-", base} : {"test-", base, "_", BUILD_NAME};
endfunction

// FRONTHAUL WAIT
// Bytes measured and those late, returning the share in time in percent
function automatic real wait_share(output longint bytes, output longint late);
  bytes = receiver.onus.wait_bytes;
  late = receiver.onus.wait_late_bytes;
  return (bytes == 0) ? 0.0 : 100.0 * real'(bytes - late) / real'(bytes);
endfunction

// The late bytes of every measured frame that has any, numbered from the
// switch at S
function automatic void print_frame_misses(input bit [31:0] first, input bit [31:0] after,
                                           input bit [31:0] switch_frame);
  for (bit [31:0] f = first; frame_diff(after, f) > 0; f++)
    if (receiver.onus.frame_late_bytes.exists(f) && receiver.onus.frame_late_bytes[f] != 0)
      $display("fronthaul wait misses of frame S + %0d: %0d of %0d bytes",
               frame_diff(f, switch_frame), receiver.onus.frame_late_bytes[f],
               receiver.onus.frame_wait_bytes[f]);
endfunction

function automatic void expect_queues_empty(input int entries);
  for (int i = 0; i < entries; i++)
    if (receiver.onus.queued(i) != 0)
      tb_fail($sformatf("entry %0d still holds %0d bytes", i, receiver.onus.queued(i)));
endfunction

// TARGET MEASUREMENTS
// The one- and four-wavelength tests of each target share these. `label`
// follows the figure's name in the printed line, and `test` is the test file.

// Fronthaul wait of reports one lookahead ahead of their data, for every
// entry in use, over `frames` frames
task automatic measure_fronthaul_wait(input int entries, input int frames, input string label,
                                      input string test);
  real share;
  longint bytes, late;
  for (int i = 0; i < entries; i++)
    receiver.onus.wait_limit[i] = int'(cfg.fh_spacing[i]) +
        profile_overhead(cfg, cfg.fh_profile[i]);
  receiver.onus.wait_frame_length = int'(cfg.timing.fl);
  receiver.onus.measure_wait = 1;

  run_frames(2, 0);
  for (int n = 0; n < frames; n++) begin
    next_frame();
    for (int i = 0; i < entries; i++)
      repeat (4)
        report_at(i, current_frame + LOOKAHEAD + 1, $urandom_range(cfg.timing.fl - 1),
                  $urandom_range(100, 1));
  end
  run_frames(LOOKAHEAD + 3, 0);
  settle();

  share = wait_share(bytes, late);
  $display("fronthaul wait%s (make %s): %0d of %0d bytes (%0.3f%%) granted within one spacing plus one burst overhead of their arrival, %0d bytes late; target 99.9%%",
           label, make_target(test), bytes - late, bytes, share, late);
  expect_queues_empty(entries);
  if (bytes == 0 || share < 99.9) tb_fail("fronthaul wait target missed");
endtask

// Status reports of every best-effort entry's backlog after two frames, so
// that the lists of the measured frames are full
task automatic backlog_status();
  for (int a = FH_ALLOCS; a < ALLOCS; a++)
    receiver.send_status_report(16'(a << 7), current_frame, 24'(receiver.onus.backlog[a]));
endtask

// Record deadline over six frames of MAX_RECORDS records. The build time is
// printed when `show_build` is set and checked in any case.
task automatic measure_record_deadline(input string label, input string test,
                                       input bit show_build);
  int full_lists, lists;
  longint worst;
  bit [31:0] build_cycles;
  run_frames(2, 0);
  backlog_status();
  run_frames(2, 0);

  worst = 0;
  full_lists = 0;
  lists = 6;
  for (int n = 0; n < lists; n++) begin
    next_frame();
    settle();
    if (scoreboard.list_latency_records == MAX_RECORDS) begin
      full_lists++;
      if (scoreboard.list_latency_last > worst) worst = scoreboard.list_latency_last;
    end
  end
  $display("record deadline%s (make %s): %0d of %0d frames of %0d records left within %0d cycles of the strobe with the output ready half the time; target %0d cycles",
           label, make_target(test), full_lists, lists, MAX_RECORDS, worst,
           RECORD_DEADLINE_TARGET);
  read(REG_BUILD_CYCLES, build_cycles);
  if (show_build)
    $display("build time (make %s): longest build %0d cycles; bound %0d", make_target(test),
             build_cycles[31:16], BUILD_BOUND);
  if (int'(build_cycles[31:16]) > BUILD_BOUND)
    tb_fail($sformatf("a build took %0d cycles, more than %0d", build_cycles[31:16], BUILD_BOUND));
  if (full_lists == 0) tb_fail("no frame of MAX_RECORDS records was sent");
  if (worst > RECORD_DEADLINE_TARGET)
    tb_fail($sformatf("a list took %0d cycles, more than %0d", worst, RECORD_DEADLINE_TARGET));
endtask

// Strobe and a full bank for the frame three ahead, one report for each
// entry of `bank` in turn
task automatic worst_case_frame(input int bank[$]);
  next_frame();
  foreach (bank[r])
    report_at(bank[r], current_frame + 3, $urandom_range(cfg.timing.fl - 1), $urandom_range(64, 1),
              0);
endtask

// Worst-case build over six frames, in which every pinned item must collide.
// `where` says where the items collide.
task automatic measure_worst_case_build(input int bank[$], input string label, input string where,
                                       input string test);
  int pinned_items, lists, full_lists, worst_build;
  longint worst_leave;
  bit [31:0] build_cycles;
  pinned_items = FH_ALLOCS * MAX_SPLITS;
  repeat (2) worst_case_frame(bank);
  backlog_status();
  repeat (2) worst_case_frame(bank);

  worst_leave = 0;
  worst_build = 0;
  full_lists = 0;
  lists = 6;
  for (int n = 0; n < lists; n++) begin
    tb_record_t records[$];
    int pinned, collided;
    worst_case_frame(bank);
    settle();
    read(REG_BUILD_CYCLES, build_cycles);
    if (int'(build_cycles[15:0]) > worst_build) worst_build = int'(build_cycles[15:0]);
    void'(sent_records(current_frame, records));
    pinned = 0;
    collided = 0;
    foreach (records[r])
      if (rec_flags(records[r])[FLAG_PINNED]) begin
        pinned++;
        if (rec_flags(records[r])[FLAG_COLLISION]) collided++;
      end
    if (pinned != pinned_items || collided != pinned)
      tb_fail($sformatf("frame %0d: %0d pinned records, %0d with COLLISION, the test expected %0d of each",
                        current_frame, pinned, collided, pinned_items));
    if (scoreboard.list_latency_records == MAX_RECORDS) begin
      full_lists++;
      if (scoreboard.list_latency_last > worst_leave) worst_leave = scoreboard.list_latency_last;
    end
  end

  read(REG_BUILD_CYCLES, build_cycles);
  $display("worst-case build%s (make %s): banks of %0d reports, every one of %0d pinned items collides%s, %0d of %0d lists hold %0d records",
           label, make_target(test), REPORT_DEPTH, pinned_items, where, full_lists, lists,
           MAX_RECORDS);
  $display("worst-case build%s (make %s): build %0d cycles (longest since reset %0d); BUILD_BOUND %0d",
           label, make_target(test), worst_build, build_cycles[31:16], BUILD_BOUND);
  $display("worst-case build%s (make %s): %0d records left within %0d cycles of the strobe, output ready half the time; target %0d",
           label, make_target(test), MAX_RECORDS, worst_leave, RECORD_DEADLINE_TARGET);
  if (int'(build_cycles[31:16]) > BUILD_BOUND)
    tb_fail($sformatf("a build took %0d cycles, more than BUILD_BOUND %0d", build_cycles[31:16],
                      BUILD_BOUND));
  if (full_lists == 0) tb_fail("no list of MAX_RECORDS records was sent");
  if (worst_leave > RECORD_DEADLINE_TARGET)
    tb_fail($sformatf("a full list took %0d cycles, more than %0d", worst_leave,
                      RECORD_DEADLINE_TARGET));
endtask

// WAVELENGTHS
// Bring-up with the ONUs spread over the wavelengths: the wavelengths follow in
// a second commit, after a first one with every ONU on wavelength 0, so that
// the wavelength fields also change in a switch made while the block is
// stopped, which moves no ONU.
task automatic commit_at_start();
  tb_config_t target;
  target = cfg;
  for (int o = 0; o < ONUS; o++) cfg.onu_wavelength[o] = 2'd0;
  write_config(1);
  commit(cfg.timing.f0);
  cfg = target;
  write_config();
  commit(cfg.timing.f0);
endtask

// The setters change `cfg` only. A test writes and commits it as any other
// change, and an ONU moves at the build that switches the commit in.
function automatic void set_onu_wavelength(input int onu, input int wavelength,
                                           input int tune_words = -1);
  cfg.onu_wavelength[onu] = 2'(wavelength);
  if (tune_words >= 0) cfg.onu_tune[onu] = 16'(tune_words);
endfunction

function automatic void set_tune_words(input int onu, input int words);
  cfg.onu_tune[onu] = 16'(words);
endfunction

function automatic void set_quiet_wavelength(input int window, input int wavelength);
  cfg.quiet_wavelength[window] = 2'(wavelength);
endfunction

// ONU o on wavelength (o + offset) mod WAVELENGTHS
function automatic void spread_onus(input int offset = 0);
  for (int o = 0; o < ONUS; o++) cfg.onu_wavelength[o] = 2'((o + offset) % WAVELENGTHS);
endfunction

function automatic int wavelength_of(input int onu);
  return int'(cfg.onu_wavelength[onu]);
endfunction

// The configuration that the next commit is checked against
function automatic tb_config_t committed_config();
  if (commit_waiting) return waiting_commit.cfg;
  if (built_config_valid) return built_config;
  return written;
endfunction

// The rise that the tuning check counts: from the smallest active delay to
// the largest new one, over the ports on which the ONU is ranged in each
// copy, 0 if either copy ranges it on no port
function automatic int tuning_rise(input tb_config_t previous, input tb_config_t next,
                                   input int onu);
  int largest, smallest;
  largest = -1;
  smallest = -1;
  for (int p = 0; p < 2; p++) begin
    if (onu_ranged(next, onu, p[0]) && onu_delay(next, onu, p[0]) > largest)
      largest = onu_delay(next, onu, p[0]);
    if (onu_ranged(previous, onu, p[0]) &&
        (smallest < 0 || onu_delay(previous, onu, p[0]) < smallest))
      smallest = onu_delay(previous, onu, p[0]);
  end
  if (largest < 0 || smallest < 0 || largest < smallest) return 0;
  return largest - smallest;
endfunction

// The commit check on tuning while running: TUNE_WORDS plus that rise
// within the shorter FL of the active and the new copy
function automatic bit tuning_fits(input tb_config_t previous, input tb_config_t next,
                                   input int onu);
  int rise, shorter;
  if (!running || previous.onu_wavelength[onu] == next.onu_wavelength[onu]) return 1;
  rise = tuning_rise(previous, next, onu);
  shorter = (previous.timing.fl < next.timing.fl) ? int'(previous.timing.fl) : int'(next.timing.fl);
  return int'(next.onu_tune[onu]) + rise <= shorter;
endfunction

// Random moves that pass the tuning check: a random ONU, another wavelength
// and TUNE_WORDS up to what the check allows, at most `tune_max`
function automatic void random_moves(input int changes, input int tune_max = 65535);
  tb_config_t previous;
  int onu, room, rise, shorter;
  if (WAVELENGTHS < 2) return;
  previous = committed_config();
  repeat (changes) begin
    onu = $urandom_range(ONUS - 1);
    cfg.onu_wavelength[onu] = 2'((int'(cfg.onu_wavelength[onu]) + $urandom_range(WAVELENGTHS - 1, 1))
                                 % WAVELENGTHS);
    if (cfg.onu_wavelength[onu] == previous.onu_wavelength[onu]) continue;
    rise = tuning_rise(previous, cfg, onu);
    shorter = (previous.timing.fl < cfg.timing.fl) ? int'(previous.timing.fl) : int'(cfg.timing.fl);
    room = shorter - rise;
    if (room < 0) begin
      cfg.onu_eqd[onu] = previous.onu_eqd[onu];
      cfg.onu_eqd1[onu] = previous.onu_eqd1[onu];
      cfg.onu_ranged0[onu] = previous.onu_ranged0[onu];
      cfg.onu_ranged1[onu] = previous.onu_ranged1[onu];
      room = shorter - tuning_rise(previous, cfg, onu);
    end
    // Delays far apart on two ranged ports can leave no room at all
    if (room < 0) begin
      cfg.onu_wavelength[onu] = previous.onu_wavelength[onu];
      continue;
    end
    if (room > tune_max) room = tune_max;
    cfg.onu_tune[onu] = 16'($urandom_range(room));
  end
endfunction

// Load report of one wavelength as read over APB, PINNED_WORDS first. The
// report follows the end of a build, so the task settles first unless told
// not to; the scoreboard compares every word with the model.
task automatic read_load_report(input int wavelength, output bit [31:0] words[4],
                                input bit settle_first = 1);
  if (settle_first) settle();
  for (int k = 0; k < 4; k++) read(TABLE_LOAD + 16'(16 * wavelength + 4 * k), words[k]);
endtask

task automatic read_load_frame(output bit [31:0] frame, input bit settle_first = 1);
  if (settle_first) settle();
  read(REG_LOAD_FRAME, frame);
endtask

// The model's side of the same values, latched by the latest build known to
// have ended
function automatic void load_builds_settled();
  if (scoreboard.latest_info.status_released && !scoreboard.undecided && !scoreboard.choice_open)
    scoreboard.model.load_builds_ended();
endfunction

function automatic void expected_load_report(input int wavelength, output bit [31:0] words[4]);
  load_builds_settled();
  for (int k = 0; k < 4; k++) words[k] = scoreboard.model.load_word(wavelength, 4 * k);
endfunction

function automatic bit [31:0] expected_load_frame();
  load_builds_settled();
  void'(scoreboard.model.load_word(0, 0));
  return scoreboard.model.load_frame;
endfunction

function automatic bit [31:0] expected_blackout_drops();
  return scoreboard.model.counter(CNT_BLACKOUT_DROP);
endfunction

// Blackout end B of an ONU in the latest started build, 0 if it did not move
function automatic int expected_blackout_end(input int onu);
  return scoreboard.model.blackout_end(onu);
endfunction

function automatic bit expected_moving(input int onu);
  void'(scoreboard.model.blackout_end(onu));
  return scoreboard.model.moving[onu];
endfunction

// The records of frame f on one wavelength, in list order
function automatic bit sent_records_on(bit [31:0] frame, int wavelength,
                                       output tb_record_t records[$]);
  tb_record_t all[$];
  records.delete();
  if (!sent_records(frame, all)) return 0;
  foreach (all[r]) if (rec_wavelength(all[r]) == wavelength) records.push_back(all[r]);
  return 1;
endfunction

// PROTECTION SWITCHING
// The setters change `cfg` only; a test writes and commits it as any other
// change.
function automatic void set_onu_ports(input int onu, input bit ranged0, input bit ranged1,
                                      input int eqd0 = -1, input int eqd1 = -1);
  cfg.onu_ranged0[onu] = ranged0;
  cfg.onu_ranged1[onu] = ranged1;
  if (eqd0 >= 0) cfg.onu_eqd[onu] = 16'(eqd0);
  if (eqd1 >= 0) cfg.onu_eqd1[onu] = 16'(eqd1);
endfunction

// Every ONU ranged on both ports, with EQD1 drawn in [low, high] up to FL
function automatic void range_both_ports(input int low, input int high);
  int fl;
  fl = int'(cfg.timing.fl);
  if (high > fl) high = fl;
  if (low > high) low = high;
  for (int o = 0; o < ONUS; o++) begin
    cfg.onu_ranged0[o] = 1;
    cfg.onu_ranged1[o] = 1;
    cfg.onu_eqd1[o] = 16'($urandom_range(high, low));
  end
endfunction

task automatic set_auto_switch(input bit auto_enable, input int hold_off);
  write_checked(REG_PROTECT_CTRL, {16'd0, 8'(hold_off), 7'd0, auto_enable}, 0);
endtask

task automatic read_protect_status(output bit [31:0] value);
  read(REG_PROTECT_STATUS, value);
endtask

task automatic read_switch_frame(output bit [31:0] value);
  read(REG_SWITCH_FRAME, value);
endtask

// A forced command to `port` from frame `first_frame`: FORCE_FRAME, then
// FORCE. PROTECT_STATUS is read back and its FORCE_REFUSED bit must be as
// the test expects; an accepted command must be pending for its port.
task automatic force_switch(input bit port, input bit [31:0] first_frame,
                            input bit expect_refused = 0);
  bit [31:0] status;
  write_checked(REG_FORCE_FRAME, first_frame, 0);
  write_checked(REG_FORCE, {31'd0, port}, 0);
  read(REG_PROTECT_STATUS, status);
  if (status[PROTECT_FORCE_REFUSED] != expect_refused)
    tb_fail($sformatf("forced command to port %0d from frame %0d in frame %0d: FORCE_REFUSED %b, the test expected %b",
                      port, first_frame, current_frame, status[PROTECT_FORCE_REFUSED],
                      expect_refused));
  if (!expect_refused && (!status[PROTECT_FORCE_PENDING] || status[PROTECT_FORCE_PORT] != port))
    tb_fail($sformatf("forced command to port %0d from frame %0d: PROTECT_STATUS 0x%08h shows no such command pending",
                      port, first_frame, status));
  if (!status[PROTECT_FORCE_REFUSED]) begin
    force_issued = 1;
    force_issued_frame = current_frame;
    force_first_frame = first_frame;
    force_issued_port = port;
  end
endtask

// PROTECT_STATUS and SWITCH_FRAME, checked against the model by the
// scoreboard and against the test's own values where given
task automatic check_protect(input int active_port = -1, input int last_cause = -1,
                             input longint switch_frame = -1);
  bit [31:0] status, frame;
  read(REG_PROTECT_STATUS, status);
  read(REG_SWITCH_FRAME, frame);
  if (active_port >= 0 && status[PROTECT_ACTIVE_PORT] != active_port[0])
    tb_fail($sformatf("ACTIVE_PORT %0d, the test expected %0d", status[PROTECT_ACTIVE_PORT],
                      active_port));
  if (last_cause >= 0 && int'(status[PROTECT_LAST_CAUSE+:2]) != last_cause)
    tb_fail($sformatf("LAST_CAUSE %0d, the test expected %0d", status[PROTECT_LAST_CAUSE+:2],
                      last_cause));
  if (switch_frame >= 0 && frame != 32'(switch_frame))
    tb_fail($sformatf("SWITCH_FRAME %0d, the test expected %0d", frame, switch_frame));
endtask

// The model's active port, that of the latest build started
function automatic bit expected_active_port();
  if (!scoreboard.undecided) scoreboard.model.run_waiting_build();
  return scoreboard.model.active_port;
endfunction

// Drives port_fault[port] and returns once the level is on the pin
task automatic set_fault(input bit port, input bit level);
  fault_request[port] = level;
  wait (port_fault[port] === level);
endtask

// A cut of the port's fiber: its receivers hear nothing from now on, the
// ONUs synced to it lose sync, and its fault rises
task automatic cut_fiber(input bit port);
  fiber_cut[port] = 1;
  receiver.cut[port] = 1;
  receiver.onus.lose_sync(port, onu_resync_frames);
  fiber_cuts++;
  set_fault(port, 1);
endtask

task automatic restore_fiber(input bit port);
  fiber_cut[port] = 0;
  receiver.cut[port] = 0;
  set_fault(port, 0);
endtask

// TDEST of the list sent for frame f, and the model's port for it
function automatic bit sent_port(input bit [31:0] frame, output bit port);
  port = 0;
  if (!scoreboard.recent_port.exists(frame)) return 0;
  port = scoreboard.recent_port[frame];
  return 1;
endfunction

function automatic bit expected_port(input bit [31:0] frame, output bit port);
  port = 0;
  if (!scoreboard.recent_expected_port.exists(frame)) return 0;
  port = scoreboard.recent_expected_port[frame];
  return 1;
endfunction

// The first frame from `first` to `last` whose list went to `port`, -1 if none
function automatic longint first_list_on(input bit port, input bit [31:0] first,
                                         input bit [31:0] last);
  bit seen;
  for (bit [31:0] f = first; frame_diff(last, f) >= 0; f++)
    if (sent_port(f, seen) && seen == port) return longint'(f);
  return -1;
endfunction

// CHECKS
task automatic expect_counter(input int k, input bit [31:0] value);
  bit [31:0] seen;
  read(REG_COUNTER_BASE + 16'(4 * k), seen);
  if (seen != value)
    tb_fail($sformatf("counter %s reads %0d, the test expected %0d", counter_name(k), seen, value));
endtask

task automatic check_counters();
  bit [31:0] value;
  for (int k = 0; k < COUNTERS; k++) begin
    if (!ledger_checks && LEDGER_COUNTERS[k]) continue;
    read(REG_COUNTER_BASE + 16'(4 * k), value);
  end
endtask

function automatic int unsigned wrong_port_copies();
  int unsigned total;
  total = 0;
  foreach (receiver.channels[c]) total += receiver.channels[c].wrong_port_copies;
  return total;
endfunction

task automatic read_counter(input int k, output bit [31:0] value);
  read(REG_COUNTER_BASE + 16'(4 * k), value);
endtask

// Conservation of fronthaul bytes, on the block's registers and against the
// ONU models' own accounting
task automatic check_ledger(input bit all_reports_stored = 1);
  bit [31:0] reported, delivered, flushed, outstanding;
  for (int i = 0; i < FH_ALLOCS; i++) begin
    read(TABLE_LEDGER + 16'(16 * i), reported);
    read(TABLE_LEDGER + 16'(16 * i + 4), delivered);
    read(TABLE_LEDGER + 16'(16 * i + 8), flushed);
    read(TABLE_LEDGER + 16'(16 * i + 12), outstanding);
    if (32'(delivered + flushed + outstanding) != reported)
      tb_fail($sformatf("entry %0d: delivered %0d + flushed %0d + outstanding %0d != reported %0d",
                        i, delivered, flushed, outstanding, reported));
    if (all_reports_stored && reported != 32'(receiver.onus.reported[i]))
      tb_fail($sformatf("entry %0d: REPORTED %0d, the ONU reported %0d bytes", i, reported,
                        receiver.onus.reported[i]));
    if (longint'(delivered) > receiver.onus.sent[i])
      tb_fail($sformatf("entry %0d: DELIVERED %0d, the ONU sent %0d bytes", i, delivered,
                        receiver.onus.sent[i]));
  end
endtask

// An entry's ledger words, printed, against the test's DELIVERED, FLUSHED
// and OUTSTANDING, and REPORTED where the test gives it
task automatic expect_ledger(input int entry, input int delivered, input int flushed,
                             input int outstanding, input string when,
                             input longint reported = -1);
  bit [31:0] value[4];
  for (int k = 0; k < 4; k++) read(TABLE_LEDGER + 16'(16 * entry + 4 * k), value[k]);
  $display("entry %0d %s: REPORTED %0d DELIVERED %0d FLUSHED %0d OUTSTANDING %0d", entry, when,
           value[0], value[1], value[2], value[3]);
  if ((reported >= 0 && value[0] != 32'(reported)) || value[1] != 32'(delivered) ||
      value[2] != 32'(flushed) || value[3] != 32'(outstanding))
    tb_fail($sformatf("entry %0d %s: REPORTED %0d DELIVERED %0d FLUSHED %0d OUTSTANDING %0d, the test expected %0d %0d %0d %0d",
                      entry, when, value[0], value[1], value[2], value[3], reported, delivered,
                      flushed, outstanding));
endtask

// An entry's GRANTED statistics word
task automatic read_granted(input int entry, output longint words);
  bit [31:0] low, high;
  read(TABLE_STATISTICS + 16'(32 * entry), low);
  read(TABLE_STATISTICS + 16'(32 * entry + 4), high);
  words = longint'({high, low});
endtask

// Every entry's ledger words, each compared with the model by the
// scoreboard as it is read, and their totals
task automatic print_ledger_totals(input int entries);
  bit [31:0] value;
  longint total[4];
  foreach (total[k]) total[k] = 0;
  for (int i = 0; i < entries; i++)
    for (int k = 0; k < 4; k++) begin
      read(TABLE_LEDGER + 16'(16 * i + 4 * k), value);
      total[k] += longint'(value);
    end
  $display("ledger after the outcomes, %0d entries: REPORTED %0d DELIVERED %0d FLUSHED %0d OUTSTANDING %0d bytes",
           entries, total[0], total[1], total[2], total[3]);
endtask

// Every list sent, every counter read back, then the verdict
task automatic finish_test();
  longint give_up;
  give_up = now() + 4 * BUILD_BOUND;
  while ((scoreboard.expected.size() != 0 || scoreboard.undecided || rec_tvalid) &&
         now() < give_up)
    @(posedge clk);
  settle();
  check_counters();
  if (ledger_checks) check_ledger(0);
  wait_cycles(4);
  scoreboard.final_check();
  $display("frames strobed: %0d, cycles: %0d, build %s", frames_run, now(), BUILD_NAME);
  if (fiber_cuts != 0 || scoreboard.port_lists[1] != 0)
    $display("protection: %0d fiber cuts, %0d bursts reported missing for a cut, %0d for ONUs out of sync, %0d ONU resyncs, %0d wrong-port copies sent",
             fiber_cuts, receiver.cut_bursts, receiver.unheard_bursts, receiver.onus.resyncs,
             wrong_port_copies());
  if (scoreboard.errors != 0 || tb_errors != 0 || framer.errors + framer1.errors != 0 ||
      receiver.errors() != 0)
    $fatal(1, "TEST FAILED: %0d scoreboard, %0d framer, %0d receiver and ONU and %0d test errors",
           scoreboard.errors, framer.errors + framer1.errors, receiver.errors(), tb_errors);
  $display("TEST PASSED");
  $finish;
endtask
