// STROBES
function void dsc_model::strobe(bit [31:0] frame, bit [15:0] deadline, bit [63:0] tod,
                                build_timing_e timing, bit [1:0] fault = 2'b00);
  bit start_or_resync;
  last_list.delete();
  last_exposure = null;

  if (build_waiting && build_skipped) build_waiting = 1'b0;
  else run_waiting_build();
  start_after_strobe = 1'b0;
  release_late_backlog();
  for (int i = 0; i < fh_allocs; i++) begin
    if (settled_late[i] == 0) continue;
    late_backlog[i] += settled_late[i];
    late_generation[i] = generation[i];
    settled_late[i] = 0;
  end

  // A resync to the number of a strobe that got no list leaves that strobe's
  // build to the list chosen for the resync, so send_list moves its bytes.
  // Once such a resync got no list either, the next strobe takes them.
  if (!(enable && running && dropped_build != null && dropped_build.frame == frame &&
        !dropped_past_resync))
    discard_dropped();

  if (!enable) return;

  start_or_resync = !running || (frame != current_frame + 32'd1);
  if (running && start_or_resync) count(RESYNC);
  running = 1'b1;

  // The port of the frame is that of the latest build started
  keep_port(frame);
  last_list_port = active_port;
  sample_faults(fault);

  close_timeouts(frame);
  send_list(frame, timing, start_or_resync);
  current_frame = frame;
  flush_banks_outside(frame);

  build_waiting = 1'b1;
  build_skipped = 1'b0;
  waiting_frame = frame + 32'd1;
  tod_sample = tod;
endfunction

function void dsc_model::early_strobe();
  if (running) count(STROBE_EARLY);
endfunction

// The testbench calls this after a strobe whose next build it has kept from
// starting, because the following strobe comes first.
function void dsc_model::build_never_started();
  if (!build_waiting || build_skipped) return;
  build_skipped = 1'b1;
  take_tod(current_frame);
endfunction

// The testbench calls this before the strobe of the build after the latest
// strobe when that build had no buffer and ended before its strobe. It was
// discarded when it ended, while its frame was not yet the current one, so
// its bytes reach the backlog ahead of the next build and no repeat of its
// frame takes them.
function void dsc_model::build_discarded();
  run_waiting_build();
  if (unsent == null) return;
  discard_build(unsent);
  unsent = null;
endfunction

function void dsc_model::get_list(output record_t records[$]);
  records = last_list;
endfunction

function bit dsc_model::list_port();
  return last_list_port;
endfunction

function dsc_config dsc_model::list_config();
  return last_list_config;
endfunction

// Every call after a strobe is taken to come after the next build has started,
// so the build runs here, ahead of the first message or access that follows.
function void dsc_model::run_waiting_build();
  if (!build_waiting || build_skipped || build_held) return;
  build_waiting = 1'b0;
  if (unsent != null) discard_build(unsent);
  unsent = run_build(waiting_frame);
  take_tod(current_frame);
  release_late_backlog();
endfunction

// TOD MONITOR
function void dsc_model::take_tod(bit [31:0] frame);
  bit [63:0] start_int;
  bit [23:0] start_rem;
  longint offset;
  longint magnitude;
  if (active.num == 0 || active.den == 0) return;
  frame_start_time(active.anchor_tick, active.anchor_frame, 16'(active.fl), active.num, active.den,
                   frame, start_int, start_rem);
  offset = tod_words(tod_sample - start_int, active.num, active.den, start_rem);
  tod_offset = offset[31:0];
  magnitude = (offset < 0) ? -offset : offset;
  if (magnitude > longint'(tod_threshold)) count(TOD_ALARM);
endfunction

// EMISSION
function void dsc_model::send_list(bit [31:0] frame, build_timing_e timing, bit start_or_resync);
  dsc_build build;
  build  = unsent;
  unsent = null;

  if (start_or_resync) begin
    if (build != null) discard_build(build);
    // The emitter keeps one strobe waiting, so the empty record of a resync
    // that waits behind a held list is lost when the next strobe comes. A
    // build kept for it from the replaced strobe then waits for that strobe.
    if (timing == BUILD_DROPPED) begin
      count(DEADLINE_MISS);
      drop_list(frame, null);
      dropped_past_resync = dropped_build != null;
      return;
    end
    last_list.push_back(empty_record(frame, 1'b0));
    last_list_config = active;
    take_end_distance(frame, null, 1'b0);
    if (dropped_build != null) begin
      for (int i = 0; i < fh_allocs; i++) backlog_at_list_end(i, dropped_build.scheduled[i]);
      dropped_build = null;
    end
    return;
  end

  if (build != null && build.frame == frame && timing == BUILD_ON_TIME) begin
    send_built(build);
    return;
  end

  count(DEADLINE_MISS);
  if (build != null && build.frame != frame) begin
    discard_build(build);
    build = null;
  end
  if (timing == BUILD_DROPPED) begin
    drop_list(frame, build);
    return;
  end
  send_repeat(frame, build);
endfunction

// No list for the strobe. Its choice is made at the later strobe, after the
// next build has started, so no blackout of its own build is kept. Its build
// is discarded at that strobe too, when the frame is no longer the current
// one, so the build that started in between takes none of its bytes.
function void dsc_model::drop_list(bit [31:0] frame, dsc_build discarded);
  if (discarded != null) dropped_build = discarded;
  foreach (end_distance[o])
    end_distance[o] = (discarded != null) ? discarded.config_used.fl : active.fl;
endfunction

function void dsc_model::send_built(dsc_build build);
  longint tag_bytes[int];
  longint bytes;
  record_t record;
  bit [7:0] flags;

  schedule_copy = new;
  schedule_copy.epoch = build.epoch;
  schedule_copy.config_used = build.config_used;
  last_list_config = build.config_used;
  take_end_distance(build.frame, build, 1'b0);

  if (build.records.size() == 0) last_list.push_back(empty_record(build.frame, 1'b0));

  foreach (build.records[k]) begin
    record = build.records[k];
    flags  = record[63:56];
    last_list.push_back(record);
    if (!flags[FLAG_QUIET]) granted_words[record[15:7]] += record[79:64];
    if (flags[FLAG_PINNED] || flags[FLAG_QUIET]) begin
      schedule_copy.records.push_back(record);
      schedule_copy.record_bytes.push_back(build.record_bytes[k]);
    end
  end

  for (int i = 0; i < fh_allocs; i++) begin
    tag_bytes.delete();
    foreach (build.records[k]) begin
      record = build.records[k];
      flags  = record[63:56];
      if (flags[FLAG_PINNED] && record[15:7] == i) tag_bytes[record[6:0]] = build.record_bytes[k];
    end
    bytes = build.scheduled[i];
    if (tag_bytes.num() == 0) to_backlog(i, bytes, generation[i]);
    else list_expose(i, build.frame, bytes, tag_bytes);
  end
endfunction

function void dsc_model::send_repeat(bit [31:0] frame, dsc_build discarded);
  longint tag_bytes[int];
  longint bytes;
  record_t record;
  bit [7:0] flags;
  bit [15:0] choice_epoch;

  // The EPOCH is that of the choice. The next build may have switched by
  // then, when the choice waited for a list in front or for the deadline.
  choice_epoch = epoch;
  if (next_before_choice && build_switches(frame + 32'd1)) choice_epoch = epoch + 16'd1;

  if (schedule_copy == null || schedule_copy.records.size() == 0 ||
      schedule_copy.epoch != choice_epoch) begin
    last_list.push_back(empty_record(frame, 1'b1));
    last_list_config = active;
    take_end_distance(frame, null, 1'b0);
    if (discarded != null)
      for (int i = 0; i < fh_allocs; i++) backlog_at_list_end(i, discarded.scheduled[i]);
    return;
  end

  last_list_config = schedule_copy.config_used;
  take_end_distance(frame, null, 1'b1);
  foreach (schedule_copy.records[k]) begin
    record = schedule_copy.records[k];
    record[127:96] = frame;
    record[56+FLAG_REPEAT] = 1'b1;
    record[56+FLAG_MISS] = 1'b1;
    flags = record[63:56];
    last_list.push_back(record);
    if (!flags[FLAG_QUIET]) granted_words[record[15:7]] += record[79:64];
  end

  for (int i = 0; i < fh_allocs; i++) begin
    tag_bytes.delete();
    foreach (schedule_copy.records[k]) begin
      record = schedule_copy.records[k];
      flags  = record[63:56];
      if (flags[FLAG_PINNED] && record[15:7] == i)
        tag_bytes[record[6:0]] = schedule_copy.record_bytes[k];
    end
    bytes = (discarded != null) ? discarded.scheduled[i] : 0;
    if (tag_bytes.num() > 0) list_expose(i, frame, bytes, tag_bytes);
    else backlog_at_list_end(i, bytes);
  end
endfunction

function void dsc_model::discard_build(dsc_build build);
  for (int i = 0; i < fh_allocs; i++)
  if (build.scheduled[i] != 0) to_backlog(i, build.scheduled[i], generation[i]);
endfunction

function void dsc_model::discard_dropped();
  dropped_past_resync = 1'b0;
  if (dropped_build == null) return;
  discard_build(dropped_build);
  dropped_build = null;
endfunction

// A missed list takes the bytes of its discarded build, and those that it
// does not expose reach the backlog at its end. The build after the strobe
// holds them only if it starts after that end, so when the testbench has
// seen it start first they wait until that build has run.
function void dsc_model::backlog_at_list_end(int index, longint bytes);
  if (bytes == 0) return;
  if (!list_after_build) begin
    to_backlog(index, bytes, generation[index]);
    return;
  end
  late_backlog[index] += bytes;
  late_generation[index] = generation[index];
endfunction

function void dsc_model::release_late_backlog();
  for (int i = 0; i < fh_allocs; i++) begin
    to_backlog(i, late_backlog[i], late_generation[i]);
    late_backlog[i] = 0;
  end
endfunction

// END DISTANCE
// D of every ONU for the list chosen for strobe `frame`: from the build's own
// list, from a repeat (0), or from an empty record, which keeps the blackout
// of the latest started build only if that build is of the same frame.
function void dsc_model::take_end_distance(bit [31:0] frame, dsc_build build, bit repeated);
  int frame_length;
  int finish[];
  int onu;
  record_t record;
  bit [7:0] flags;
  finish = new[onus];
  if (repeated) begin
    foreach (end_distance[o]) end_distance[o] = 0;
    return;
  end

  if (build != null) begin
    frame_length = build.config_used.fl;
    foreach (finish[o]) finish[o] = build.blackout[o];
    foreach (build.records[k]) begin
      record = build.records[k];
      flags = record[63:56];
      onu = record[55:48];
      if (flags[FLAG_QUIET] || flags[FLAG_EMPTY] || onu >= onus) continue;
      if (int'(record[95:80]) + int'(record[79:64]) > finish[onu])
        finish[onu] = int'(record[95:80]) + int'(record[79:64]);
    end
  end else if (latest_build != null && latest_build.frame == frame) begin
    frame_length = latest_build.config_used.fl;
    foreach (finish[o]) finish[o] = latest_build.blackout[o];
  end else begin
    frame_length = active.fl;
    foreach (finish[o]) finish[o] = 0;
  end
  foreach (end_distance[o]) end_distance[o] = frame_length - finish[o];
endfunction

function record_t dsc_model::empty_record(bit [31:0] frame, bit miss);
  record_t record;
  record = '0;
  record[127:96] = frame;
  record[56+FLAG_EMPTY] = 1'b1;
  record[56+FLAG_MISS] = miss;
  return record;
endfunction

// BANKS
function void dsc_model::flush_banks_outside(bit [31:0] frame);
  bit [31:0] stale[$];
  int distance;
  foreach (banks[f]) begin
    distance = frame_diff(f, frame);
    if (distance < 1 || distance > lookahead + 1) stale.push_back(f);
  end
  foreach (stale[k]) begin
    foreach (banks[stale[k]].reports[r]) begin
      flush_bytes(banks[stale[k]].reports[r].index, banks[stale[k]].reports[r].bytes);
      bank_bytes[banks[stale[k]].reports[r].index] -= banks[stale[k]].reports[r].bytes;
      count(FLUSHED_REPORTS);
    end
    banks.delete(stale[k]);
  end
endfunction

// DISABLE
function void dsc_model::stop_running();
  run_waiting_build();
  build_waiting = 1'b0;
  build_skipped = 1'b0;
  if (!running) return;
  running = 1'b0;
  build_since_running = 1'b0;
  protect_stop();

  // Old values of what the stop walk moves, for reads inside its bounds
  stop_reports = 0;
  foreach (banks[f]) stop_reports += banks[f].reports.size();
  for (int i = 0; i < fh_allocs; i++) begin
    stop_flushed_before[i] = flushed[i];
    stop_outstanding_before[i] = 32'(outstanding_bytes(i));
  end
  stop_flushed_reports_before = counters[FLUSHED_REPORTS];
  stop_running_open = stop_bounds;
  stop_ledger_open = stop_bounds;

  if (unsent != null) begin
    for (int i = 0; i < fh_allocs; i++) flush_bytes(i, unsent.scheduled[i]);
    unsent = null;
  end
  if (dropped_build != null) begin
    for (int i = 0; i < fh_allocs; i++) flush_bytes(i, dropped_build.scheduled[i]);
    dropped_build = null;
  end
  dropped_past_resync = 1'b0;
  for (int i = 0; i < fh_allocs; i++) begin
    flush_bytes(i, late_backlog[i] + settled_late[i]);
    late_backlog[i] = 0;
    settled_late[i] = 0;
  end

  foreach (banks[f]) begin
    foreach (banks[f].reports[r]) begin
      flush_bytes(banks[f].reports[r].index, banks[f].reports[r].bytes);
      bank_bytes[banks[f].reports[r].index] -= banks[f].reports[r].bytes;
      count(FLUSHED_REPORTS);
    end
  end
  banks.delete();
  for (int i = 0; i < fh_allocs; i++) begin
    flush_bytes(i, carry[i]);
    carry[i] = 0;
    flush_bytes(i, backlog[i]);
    backlog[i] = 0;
  end
  foreach (exposures[key])
  if (!exposures[key].closed) flush_bytes(key[47:32], exposures[key].remaining);
  exposures.delete();
  flush_waiting_exposures();

  for (int a = 0; a < allocs; a++) begin
    demand[a] = 0;
    deficit[a] = 0;
    since_placed[a] = 0;
  end
  history.delete();
endfunction

// ADVANCE REPORTS
function void dsc_model::adv_message(beat_t beats[$]);
  bit [63:0] arrival;
  bit [63:0] info;
  int onu;
  int alloc_id;
  longint bytes;
  int index;
  bit [63:0] start_int;
  bit [23:0] start_rem;
  bit [63:0] delta;
  longint words;
  longint shifted;
  longint k;
  bit [31:0] target;
  int word;
  bit late;
  stored_report_t report;

  run_waiting_build();
  if (!running) begin
    count(IDLE_DROP);
    return;
  end

  // Form
  if (beats.size() != 2) begin
    count(ADV_MALFORMED);
    return;
  end
  arrival = beats[0];
  info = beats[1];
  onu = info[55:48];
  alloc_id = info[45:32];
  bytes = info[15:0];
  if (info[63:60] != 4'd1 || info[59:56] != 0 || info[47:46] != 0 || info[31:16] != 0 ||
      bytes == 0 || onu >= onus) begin
    count(ADV_MALFORMED);
    return;
  end

  // Entry, ONU and activity
  index = -1;
  for (int i = 0; i < fh_allocs; i++)
  if (active.fh_enable[i] && active.fh_alloc_id[i] == alloc_id) begin
    index = i;
    break;
  end
  if (index < 0) begin
    count(ADV_UNKNOWN);
    return;
  end
  if (active.fh_onu[index] != onu) begin
    count(ADV_ONU_MISMATCH);
    return;
  end
  if (!active.active(onu)) begin
    count(ADV_ONU_INACTIVE);
    return;
  end

  // Conversion
  if (active.num == 0 || active.den == 0 || active.fl == 0) begin
    count(ADV_OUT_OF_WINDOW);
    return;
  end
  frame_start_time(active.anchor_tick, active.anchor_frame, 16'(active.fl), active.num, active.den,
                   current_frame, start_int, start_rem);
  delta = arrival - start_int;
  if (longint'(delta) < -64'sd2147483648 || longint'(delta) >= 64'sd2147483648) begin
    count(ADV_OUT_OF_WINDOW);
    return;
  end
  words = report_words(longint'(delta), active.num, active.den, start_rem);
  shifted = words + active.eqd(onu);
  k = floor_div(shifted, active.fl);
  late = 1'b0;
  if (k >= 2 && k <= lookahead + 1) begin
    target = current_frame + 32'(k);
    word   = int'(shifted - k * active.fl);
  end else if (k >= -lookahead && k <= 1) begin
    target = current_frame + 32'd2;
    word   = 0;
    late   = 1'b1;
  end else begin
    count(ADV_OUT_OF_WINDOW);
    return;
  end

  // Bank
  if (late) count(ADV_LATE);
  if (!banks.exists(target)) banks[target] = new;
  if (banks[target].reports.size() >= report_depth) begin
    count(ADV_BANK_FULL);
    return;
  end
  report.index = index;
  report.word = word;
  report.bytes = bytes;
  report.late = late;
  report.generation = generation[index];
  banks[target].reports.push_back(report);
  reported[index] += 32'(bytes);
  bank_bytes[index] += bytes;
endfunction

// STATUS REPORTS AND OUTCOMES
function void dsc_model::sts_message(beat_t beats[$]);
  bit [63:0] head;
  bit [63:0] body;
  bit [31:0] frame;
  bit [15:0] tag;
  int granted;
  int used;
  int index;

  run_waiting_build();
  if (!running) begin
    count(IDLE_DROP);
    return;
  end

  if (beats.size() != 2) begin
    count(STS_MALFORMED);
    return;
  end
  head  = beats[0];
  body  = beats[1];
  frame = head[31:0];
  tag   = head[47:32];
  granted = body[31:16];
  used = body[15:0];
  if (head[59:49] != 0 || !(head[63:60] inside {4'd2, 4'd3}) ||
      (head[63:60] == 4'd2 && body[63:24] != 0) ||
      (head[63:60] == 4'd3 && (body[63:33] != 0 || used > granted || (!body[32] && used != 0))))
      begin
    count(STS_MALFORMED);
    return;
  end

  // A message from the receiver of the other port reaches neither the ledger,
  // the DBA nor the statistics.
  if (wrong_port(frame, head[48])) begin
    count(STS_WRONG_PORT);
    wrong_port_drops++;
    return;
  end

  case (head[63:60])
    4'd2: apply_status(frame, tag, body[23:0]);
    4'd3: begin
      index = tag[15:7];
      if (index < allocs) begin
        used_words[index] += 48'(used);
        unused_words[index] += 48'(granted - used);
      end
      apply_outcome(frame, tag, body[32], used);
    end
    default: ;
  endcase
endfunction
