// ACCOUNT MOVES
function void dsc_model::flush_bytes(int index, longint bytes);
  flushed[index] += 32'(bytes);
endfunction

// Bytes of an older generation never reach the backlog, because they were
// reported for another Alloc-ID or before a deactivation.
function void dsc_model::to_backlog(int index, longint bytes, bit [3:0] from_generation);
  if (bytes == 0) return;
  if (from_generation != generation[index]) flush_bytes(index, bytes);
  else backlog[index] += bytes;
endfunction

function void dsc_model::settle(int index, dsc_exposure exposure);
  to_backlog(index, exposure.remaining, exposure.generation);
  exposure.remaining = 0;
  exposure.closed = 1'b1;
endfunction

// A strobe that comes during a list can have its build started before the
// list ends. That build must not regrant the bytes settled at the list's end,
// so they wait until it has run, also when its strobe reaches the model later.
function void dsc_model::settle_at_list_end(int index, dsc_exposure exposure, bit strobed);
  if (!strobed || !build_before_list_end || exposure.generation != generation[index] ||
      (!strobe_not_applied && !build_waiting)) begin
    settle(index, exposure);
    return;
  end
  if (strobe_not_applied) settled_late[index] += exposure.remaining;
  else begin
    late_backlog[index] += exposure.remaining;
    late_generation[index] = generation[index];
  end
  exposure.remaining = 0;
  exposure.closed = 1'b1;
endfunction

// EXPOSURE
function void dsc_model::expose(int index, bit [31:0] frame, longint bytes, longint tag_bytes[int],
                                bit [3:0] from_generation);
  dsc_exposure exposure;
  bit [47:0] key;
  key = {16'(index), frame};

  // A frame number sent twice, after a resync, replaces the older exposure.
  if (exposures.exists(key) && !exposures[key].closed) flush_bytes(index, exposures[key].remaining);

  exposure = new;
  exposure.frame = frame;
  exposure.generation = from_generation;
  exposure.remaining = bytes;
  exposure.tag_bytes = tag_bytes;
  foreach (tag_bytes[j]) exposure.tag_received[j] = 1'b0;
  exposure.open_tags = tag_bytes.num();
  exposure.closed = 1'b0;
  exposures[key] = exposure;
endfunction

// ROOM
// The ledger holds exposures of outcome_frames + 1 frame numbers, closed ones
// included, because they still tell a duplicate outcome. A list of a number
// not held finds no room only after a resync back by more than outcome_frames,
// and then flushes every exposure of a frame after the current one, without
// OUT_TIMEOUT.
function bit dsc_model::exposure_room(bit [31:0] frame, bit [31:0] current);
  bit held[bit [31:0]];
  bit [47:0] later[$];
  foreach (exposures[key]) held[key[31:0]] = 1'b1;
  if (held.exists(frame) || held.num() <= outcome_frames) return 1'b1;

  foreach (exposures[key]) if (frame_gt(key[31:0], current)) later.push_back(key);
  foreach (later[k]) begin
    if (!exposures[later[k]].closed) flush_bytes(later[k][47:32], exposures[later[k]].remaining);
    exposures.delete(later[k]);
  end

  held.delete();
  foreach (exposures[key]) held[key[31:0]] = 1'b1;
  return held.num() <= outcome_frames;
endfunction

function void dsc_model::expose_in_room(int index, bit [31:0] frame, bit [31:0] current,
                                        longint bytes, longint tag_bytes[int],
                                        bit [3:0] from_generation);
  if (exposure_room(frame, current)) expose(index, frame, bytes, tag_bytes, from_generation);
  else backlog_at_list_end(index, bytes);
endfunction

// SENT RECORDS
// With defer_exposures set, an entry's exposure is made when its first pinned
// record of the list is sent, so that outcomes of an older list of the same
// number that come while this one is held still meet the older exposure.
function void dsc_model::list_expose(int index, bit [31:0] frame, longint bytes,
                                     longint tag_bytes[int]);
  if (!defer_exposures) begin
    expose_in_room(index, frame, frame, bytes, tag_bytes, generation[index]);
    return;
  end
  if (last_exposure == null) begin
    last_exposure = new;
    last_exposure.frame = frame;
    last_exposure.live = 1'b1;
    waiting_exposures.push_back(last_exposure);
  end
  last_exposure.bytes[index] = bytes;
  last_exposure.tag_bytes[index] = tag_bytes;
  last_exposure.generation[index] = generation[index];
endfunction

function dsc_list_exposure dsc_model::take_list_exposure();
  dsc_list_exposure list;
  list = last_exposure;
  last_exposure = null;
  return list;
endfunction

// An entry's exposure holds the tags of its records sent so far. The first
// pinned record of the entry makes it, and each later one adds its tag, so an
// outcome for a tag whose record has not moved yet is unknown.
function void dsc_model::record_sent(dsc_list_exposure list, record_t record, bit [31:0] current);
  int index;
  int slot;
  bit [7:0] flags;
  bit [47:0] key;
  longint sent_tags[int];
  longint unsent_tags[int];
  if (list == null || !list.live) return;
  flags = record[63:56];
  index = record[15:7];
  slot = record[6:0];
  if (!flags[FLAG_PINNED] || !list.tag_bytes.exists(index) || !list.tag_bytes[index].exists(slot))
    return;
  key = {16'(index), list.frame};

  if (list.bytes.exists(index)) begin
    sent_tags[slot] = list.tag_bytes[index][slot];
    expose_in_room(index, list.frame, current, list.bytes[index], sent_tags,
                   list.generation[index]);
    if (exposures.exists(key)) exposures[key].sending = 1'b1;
    list.exposed.push_back(index);
    list.bytes.delete(index);
    list.generation.delete(index);
  end else if (exposures.exists(key) && exposures[key].sending) begin
    exposures[key].tag_bytes[slot] = list.tag_bytes[index][slot];
    exposures[key].tag_received[slot] = 1'b0;
    exposures[key].open_tags++;
  end
  // Through a copy, because Verilator cannot delete in a nested associative array
  unsent_tags = list.tag_bytes[index];
  unsent_tags.delete(slot);
  if (unsent_tags.num() == 0) list.tag_bytes.delete(index);
  else list.tag_bytes[index] = unsent_tags;
endfunction

function void dsc_model::list_sent(dsc_list_exposure list, bit [31:0] current);
  int entries[$];
  bit [47:0] key;
  if (list == null || !list.live) return;
  foreach (list.bytes[i]) entries.push_back(i);
  foreach (entries[k]) begin
    expose_in_room(entries[k], list.frame, current, list.bytes[entries[k]],
                   list.tag_bytes[entries[k]], list.generation[entries[k]]);
    list.exposed.push_back(entries[k]);
  end
  list.bytes.delete();
  list.tag_bytes.delete();
  list.live = 1'b0;

  // Exposures settled while the list was sent
  foreach (list.exposed[k]) begin
    key = {16'(list.exposed[k]), list.frame};
    if (!exposures.exists(key) || !exposures[key].sending) continue;
    exposures[key].sending = 1'b0;
    if (!exposures[key].closed && exposures[key].open_tags == 0)
      settle_at_list_end(list.exposed[k], exposures[key], list.strobed);
  end

  // Timeout held back to the list's end
  if (list.timed_out)
    foreach (list.exposed[k]) begin
      key = {16'(list.exposed[k]), list.frame};
      if (!exposures.exists(key)) continue;
      if (!exposures[key].closed) begin
        flush_bytes(list.exposed[k], exposures[key].remaining);
        count(OUT_TIMEOUT);
      end
      exposures.delete(key);
    end

  foreach (waiting_exposures[k])
    if (waiting_exposures[k] == list) begin
      waiting_exposures.delete(k);
      break;
    end
endfunction

// Bytes that the end of a list held over a strobe moves to the backlog from
// exposures whose every tag was received while it was sent
function longint dsc_model::settling_bytes(dsc_list_exposure list);
  bit [47:0] key;
  longint bytes;
  bytes = 0;
  if (list == null || !list.live || !list.strobed) return 0;
  foreach (list.exposed[k]) begin
    key = {16'(list.exposed[k]), list.frame};
    if (!exposures.exists(key)) continue;
    if (exposures[key].sending && !exposures[key].closed && exposures[key].open_tags == 0 &&
        exposures[key].generation == generation[list.exposed[k]])
      bytes += exposures[key].remaining;
  end
  return bytes;
endfunction

function void dsc_model::strobe_over_list(dsc_list_exposure list, bit [31:0] frame);
  if (list == null || !list.live) return;
  list.strobed = 1'b1;
  if (frame_diff(frame, list.frame) > outcome_frames) list.timed_out = 1'b1;
endfunction

function void dsc_model::flush_waiting_exposures();
  foreach (waiting_exposures[k]) begin
    foreach (waiting_exposures[k].bytes[i]) flush_bytes(i, waiting_exposures[k].bytes[i]);
    waiting_exposures[k].bytes.delete();
    waiting_exposures[k].tag_bytes.delete();
    waiting_exposures[k].live = 1'b0;
  end
  waiting_exposures.delete();
  last_exposure = null;
endfunction

function void dsc_model::close_timeouts(bit [31:0] frame);
  bit [47:0] expired[$];
  // An exposure whose list is still being sent times out at the list's end
  foreach (exposures[key])
  if (!exposures[key].sending && frame_diff(frame, exposures[key].frame) > outcome_frames)
    expired.push_back(key);
  foreach (expired[k]) begin
    if (!exposures[expired[k]].closed) begin
      flush_bytes(expired[k][47:32], exposures[expired[k]].remaining);
      count(OUT_TIMEOUT);
    end
    exposures.delete(expired[k]);
  end
endfunction

// OUTCOMES
function void dsc_model::apply_outcome(bit [31:0] frame, bit [15:0] tag, bit received, int used);
  dsc_exposure exposure;
  bit [47:0] key;
  int index;
  int slot;
  longint credit;
  index = tag[15:7];
  slot  = tag[6:0];
  if (index >= allocs) begin
    count(OUT_UNKNOWN);
    return;
  end
  if (index >= fh_allocs) return;

  key = {16'(index), frame};
  if (!exposures.exists(key)) begin
    if (frame_diff(current_frame, frame) > outcome_frames) count(OUT_STALE);
    else count(OUT_UNKNOWN);
    return;
  end
  exposure = exposures[key];
  if (!exposure.tag_bytes.exists(slot)) begin
    count(OUT_UNKNOWN);
    return;
  end
  if (exposure.tag_received[slot]) begin
    count(OUT_DUPLICATE);
    return;
  end

  credit = 0;
  if (received)
    credit = min2(min2(4 * longint'(used), exposure.tag_bytes[slot]), exposure.remaining);
  delivered[index] += 32'(credit);
  exposure.remaining -= credit;
  exposure.tag_received[slot] = 1'b1;
  exposure.open_tags--;

  // Every tag of an exposure is known only once its list has ended, so one
  // whose list is still being sent settles at the list's end.
  if (exposure.open_tags == 0 && !exposure.sending) settle(index, exposure);
endfunction

// STATUS REPORTS
function void dsc_model::apply_status(bit [31:0] frame, bit [15:0] tag, int occupancy);
  int index;
  longint later;
  index = tag[15:7];
  if (index < fh_allocs || index >= allocs || !active.best_effort(
          index
      ) || history.size() == 0 || frame_gt(
          frame, history[history.size()-1].frame
      )) begin
    count(STS_UNKNOWN);
    return;
  end
  if (frame_gt(history[0].frame, frame)) begin
    count(STS_STALE);
    return;
  end

  later = 0;
  foreach (history[h]) if (frame_gt(history[h].frame, frame)) later += history[h].words[index];
  demand[index] = max2(longint'(occupancy) - later, 0);
endfunction

// ACCOUNTS
function longint dsc_model::outstanding_bytes(int index);
  longint total;
  total = bank_bytes[index] + carry[index] + backlog[index] + late_backlog[index] +
      settled_late[index];
  if (unsent != null) total += unsent.scheduled[index];
  if (dropped_build != null) total += dropped_build.scheduled[index];
  foreach (exposures[key]) if (key[47:32] == index) total += exposures[key].remaining;
  foreach (waiting_exposures[k])
    if (waiting_exposures[k].bytes.exists(index)) total += waiting_exposures[k].bytes[index];
  return total;
endfunction

function void dsc_model::ledger(int index, output bit [31:0] reported, output bit [31:0] delivered,
                                output bit [31:0] flushed, output bit [31:0] outstanding);
  run_waiting_build();
  reported = this.reported[index];
  delivered = this.delivered[index];
  flushed = this.flushed[index];
  outstanding = 32'(outstanding_bytes(index));
endfunction
