// SPAN ORDER
// By wavelength and start word, a quiet window ahead of a grant, then by
// table index.
function automatic bit span_before(span_t x, span_t y);
  if (x.wavelength != y.wavelength) return x.wavelength < y.wavelength;
  if (x.start != y.start) return x.start < y.start;
  if (x.quiet != y.quiet) return x.quiet;
  return x.index < y.index;
endfunction

function automatic void sort_spans(ref span_t spans[$]);
  span_t merged[$];
  int size;
  int middle;
  int stop;
  int left;
  int right;
  size = spans.size();
  for (int width = 1; width < size; width = width * 2) begin
    merged.delete();
    for (int low = 0; low < size; low = low + 2 * width) begin
      middle = (low + width < size) ? low + width : size;
      stop   = (low + 2 * width < size) ? low + 2 * width : size;
      left   = low;
      right  = middle;
      while (left < middle || right < stop) begin
        if (right >= stop || (left < middle && !span_before(spans[right], spans[left]))) begin
          merged.push_back(spans[left]);
          left++;
        end else begin
          merged.push_back(spans[right]);
          right++;
        end
      end
    end
    spans = merged;
  end
endfunction

function automatic int span_end(span_t span);
  return span.start + span.words;
endfunction

function automatic record_t span_record(bit [31:0] frame, span_t span);
  record_t record;
  bit [7:0] flags;
  flags = '0;
  record = '0;
  record[127:96] = frame;
  record[95:80] = 16'(span.start);
  record[79:64] = 16'(span.words);
  flags[FLAG_COLLISION] = span.collision;
  if (span.quiet) begin
    flags[FLAG_QUIET] = 1'b1;
    record[55:48] = 8'd255;
  end else begin
    flags[FLAG_PINNED] = span.pinned;
    flags[FLAG_FIRST] = span.first;
    flags[FLAG_STATUS_REQUEST] = span.status_request;
    record[55:48] = 8'(span.onu);
    record[47:46] = 2'(span.profile);
    record[15:7] = 9'(span.index);
    record[6:0] = 7'(span.slot);
  end
  record[63:56] = flags;
  record[45:32] = 14'(span.alloc_id);
  record[17:16] = 2'(span.wavelength);
  return record;
endfunction

// BUILD OF ONE FRAME
function dsc_build dsc_model::run_build(bit [31:0] frame);
  dsc_build build;
  dsc_config config_used;
  dsc_config previous;
  bit switched;
  bit port_switch;
  bit [1:0] cause;
  longint slot_bytes[];
  longint carry_out[];
  longint regrant;
  span_t items[$];
  span_t placed[$];
  span_t placed_by[MAX_WAVELENGTHS][$];
  span_t fragments_by[MAX_WAVELENGTHS][$];
  gap_t gaps_by[MAX_WAVELENGTHS][$];
  list_item_t list[$];
  longint capacity[MAX_WAVELENGTHS];
  int placed_words[];
  int fragment_count[];
  int records;
  bit halted;
  int first_group;
  int w;
  int next;
  longint rise;
  longint need;

  // Commit and port switches
  // A build that starts after the strobe of its own frame leaves the
  // automatic request and the forced command to the next build, because
  // that strobe has already taken the active port as the port of the frame.
  previous = active;
  switched = commit_pending && frame_ge(frame, commit_frame);
  cause = '0;
  port_switch = start_after_strobe ? 1'b0 : take_switch(frame, cause);
  start_after_strobe = 1'b0;
  if (switched || port_switch) switch_in(switched, active_port ^ port_switch);
  if (port_switch) begin
    count(SWITCH);
    switches++;
    switch_frame = frame;
    last_cause = cause;
  end
  started_frame = frame;
  build_since_running = 1'b1;
  config_used = active;

  build = new;
  build.frame = frame;
  build.epoch = epoch;
  build.port = active_port;
  build.config_used = config_used;
  build.scheduled = new[fh_allocs];
  build.blackout = new[onus];
  latest_build = build;

  // Moves, delay rises and blackouts
  for (int o = 0; o < onus; o++) begin
    moving[o] = switched && (previous.onu_wavelength[o] != config_used.onu_wavelength[o]);
    rise = longint'(config_used.eqd(o)) - previous.eqd(o);
    blacked_out[o] = moving[o] || rise > 0;
    if (moving[o]) moves++;
    else if (blacked_out[o]) rise_blackouts++;
    if (!blacked_out[o]) continue;
    need = min2(config_used.fl, max2(0, (moving[o] ? config_used.onu_tune[o] : 0) + rise));
    build.blackout[o] = int'(max2(need - end_distance[o], 0));
  end

  // Drain
  slot_bytes = new[fh_allocs * max_splits];
  carry_out = new[fh_allocs];
  drain_bank(frame, config_used, slot_bytes, carry_out);

  // Slot additions
  for (int i = 0; i < fh_allocs; i++) begin
    if (!config_used.fh_live(i)) begin
      flush_bytes(i, carry[i]);
      carry[i] = 0;
      continue;
    end
    if (config_used.fh_regrant_bound[i] != 0 && backlog[i] > config_used.fh_regrant_bound[i])
      regrant_limits++;
    regrant = min2(backlog[i], config_used.fh_regrant_bound[i]);
    backlog[i] -= regrant;
    slot_bytes[i*max_splits] += carry[i] + regrant;
    carry[i] = 0;
  end

  // Pinned grants
  split_slots(config_used, slot_bytes, carry_out, items);
  place_pinned(config_used, items, placed, carry_out, build.blackout);
  for (int i = 0; i < fh_allocs; i++) carry[i] = carry_out[i];

  // Gaps and capacity per wavelength
  foreach (placed[p]) placed_by[placed[p].wavelength].push_back(placed[p]);
  for (w = 0; w < MAX_WAVELENGTHS; w++) begin
    capacity[w] = 0;
    if (w >= wavelengths) continue;
    find_gaps(config_used, placed_by[w], gaps_by[w]);
    for (int g = 0; g < gaps_by[w].size(); g++)
      capacity[w] += gaps_by[w][g].stop - gaps_by[w][g].start;
  end
  build_list(config_used, capacity, list);

  // Fill in group order
  first_group = int'(frame % 32'(wavelengths));
  placed_words = new[allocs];
  fragment_count = new[allocs];
  records = placed.size();
  halted = 1'b0;
  for (int k = 0; k < wavelengths; k++) begin
    w = (first_group + k) % wavelengths;
    fill_gaps(config_used, w, records, halted, gaps_by[w], list, fragments_by[w], placed_words,
              fragment_count);
  end
  keep_history(frame, placed_words);

  // Records by group, in start order within each
  for (int k = 0; k < wavelengths; k++) begin
    w = (first_group + k) % wavelengths;
    next = 0;
    for (int p = 0; p < placed_by[w].size(); p++) begin
      while (next < fragments_by[w].size() && fragments_by[w][next].start < placed_by[w][p].start)
      begin
        build.records.push_back(span_record(frame, fragments_by[w][next]));
        build.record_bytes.push_back(0);
        next++;
      end
      build.records.push_back(span_record(frame, placed_by[w][p]));
      build.record_bytes.push_back(placed_by[w][p].bytes);
      if (placed_by[w][p].pinned) build.scheduled[placed_by[w][p].index] += placed_by[w][p].bytes;
    end
    while (next < fragments_by[w].size()) begin
      build.records.push_back(span_record(frame, fragments_by[w][next]));
      build.record_bytes.push_back(0);
      next++;
    end
  end

  latch_load(build);
  return build;
endfunction

// LOAD REPORT
// From the build's own list, also for a build that is discarded. The block
// latches it at the build's end, which the ports show only by the status
// hold, so with load_at_build_end set the report waits for the testbench.
function void dsc_model::latch_load(dsc_build build);
  load_report_t report;
  record_t record;
  bit [7:0] flags;
  int w;
  for (w = 0; w < MAX_WAVELENGTHS; w++) begin
    report.pinned[w] = '0;
    report.best_effort[w] = '0;
    report.idle[w] = (w < wavelengths) ? 32'(build.config_used.fl) : '0;
    report.unserved[w] = '0;
  end
  foreach (build.records[k]) begin
    record = build.records[k];
    flags = record[63:56];
    w = record[17:16];
    if (flags[FLAG_PINNED]) report.pinned[w] += 32'(record[79:64]);
    else if (!flags[FLAG_QUIET]) report.best_effort[w] += 32'(record[79:64]);
    report.idle[w] -= 32'(record[79:64]);
    if (flags[FLAG_FIRST] && !flags[FLAG_QUIET])
      report.idle[w] -= 32'(build.config_used.profile_overhead[record[47:46]]);
  end
  for (int a = fh_allocs; a < allocs; a++) begin
    if (!build.config_used.best_effort(a)) continue;
    w = build.config_used.wavelength(build.config_used.al_onu[a]);
    report.unserved[w] += 32'(demand[a]);
  end
  report.frame = build.frame;
  if (load_at_build_end) load_built.push_back(report);
  else take_load(report);
endfunction

function void dsc_model::take_load(load_report_t report);
  load_pinned = report.pinned;
  load_best_effort = report.best_effort;
  load_idle = report.idle;
  load_unserved = report.unserved;
  load_frame = report.frame;
endfunction

function int dsc_model::blackout_end(int onu);
  run_waiting_build();
  if (latest_build == null || onu < 0 || onu >= onus) return 0;
  return latest_build.blackout[onu];
endfunction

// DRAIN AND BINNING
function void dsc_model::drain_bank(bit [31:0] frame, dsc_config config_used,
                                    ref longint slot_bytes[], ref longint carry_out[]);
  stored_report_t report;
  int slot;
  int start;
  int bin;
  if (!banks.exists(frame)) return;

  foreach (banks[frame].reports[r]) begin
    report = banks[frame].reports[r];
    bank_bytes[report.index] -= report.bytes;
    if (!config_used.fh_live(report.index) || report.generation != generation[report.index]) begin
      flush_bytes(report.index, report.bytes);
      count(FLUSHED_REPORTS);
      continue;
    end

    slot = -1;
    for (int j = 0; j < config_used.fh_splits[report.index]; j++) begin
      start = config_used.slot_start(report.index, j);
      if (start >= report.word) begin
        slot = j;
        break;
      end
    end

    if (slot >= 0) begin
      slot_bytes[report.index*max_splits+slot] += report.bytes;
      bin = (config_used.wait_bin == 0) ? WAIT_BINS - 1 : (start - report.word) / config_used.wait_bin;
      if (bin > WAIT_BINS - 1) bin = WAIT_BINS - 1;
    end else begin
      carry_out[report.index] += report.bytes;
      bin = WAIT_BINS - 1;
    end
    wait_histogram[bin] = (longint'(wait_histogram[bin]) + report.bytes > 64'hFFFF_FFFF) ?
        32'hFFFF_FFFF : wait_histogram[bin] + 32'(report.bytes);
  end
  banks.delete(frame);
endfunction

// SPLIT AND CAP
function automatic void fit_slot(longint demand_bytes, int fixed, int cap, output int words,
                                 output longint bytes);
  if (fixed >= cap) begin
    words = cap;
    bytes = 0;
  end else begin
    bytes = min2(demand_bytes, 4 * longint'(cap - fixed));
    words = int'(ceil_div(bytes, 4)) + fixed;
  end
endfunction

function void dsc_model::split_slots(dsc_config config_used, ref longint slot_bytes[],
                                     ref longint carry_out[], ref span_t items[$]);
  span_t item;
  longint excess;
  longint demand_bytes;
  int splits;
  int overhead;
  items.delete();

  for (int i = 0; i < fh_allocs; i++) begin
    if (!config_used.fh_live(i)) continue;
    splits   = config_used.fh_splits[i];
    overhead = config_used.fh_overhead(i);
    excess   = 0;
    for (int j = 0; j < splits; j++) begin
      item = '{default: 0};
      item.pinned = 1'b1;
      item.index = i;
      item.slot = j;
      item.start = config_used.slot_start(i, j);
      item.cap = (j < splits - 1) ? config_used.fh_spacing[i] - overhead : config_used.fl - item.start;
      item.fixed = config_used.fh_fixed[i];
      item.onu = config_used.fh_onu[i];
      item.profile = config_used.fh_profile[i];
      item.alloc_id = config_used.fh_alloc_id[i];
      item.wavelength = config_used.wavelength(item.onu);
      demand_bytes = slot_bytes[i*max_splits+j] + excess;
      fit_slot(demand_bytes, item.fixed, item.cap, item.words, item.bytes);
      if (j == splits - 1 && longint'(item.fixed) + ceil_div(demand_bytes, 4) > item.cap)
        frame_end_caps++;
      excess = demand_bytes - item.bytes;
      items.push_back(item);
    end
    carry_out[i] += excess;
  end
endfunction

// Cuts a placed grant to end at the given word. Returns 0 when no word is
// left, after its bytes have gone to the spill.
function automatic bit cut_span(ref span_t span, input int boundary, ref longint spill[]);
  int words;
  longint kept;
  words = boundary - span.start;
  if (words <= 0) begin
    spill[span.index] += span.bytes;
    span.bytes = 0;
    return 1'b0;
  end
  kept = min2(span.bytes, 4 * max2(words - span.fixed, 0));
  spill[span.index] += span.bytes - kept;
  span.bytes = kept;
  span.words = words;
  return 1'b1;
endfunction

// PINNED PLACEMENT
function void dsc_model::place_pinned(dsc_config config_used, ref span_t items[$],
                                      ref span_t placed[$], ref longint carry_out[],
                                      input int blackout[]);
  span_t timeline[$];
  span_t placed_stack[$];
  span_t window;
  span_t grant;
  span_t below;
  longint spill[];
  longint demand_bytes;
  int boundary;
  int top;
  int wavelength;
  bit dropped;

  spill = new[fh_allocs];
  placed.delete();
  for (int q = 0; q < QUIET_WINDOWS; q++) begin
    if (!config_used.quiet_enable[q]) continue;
    window = '{default: 0};
    window.quiet = 1'b1;
    window.index = q;
    window.start = config_used.quiet_start[q];
    window.span_start = window.start;
    window.words = config_used.quiet_length[q];
    window.alloc_id = config_used.quiet_alloc_id[q];
    window.wavelength = config_used.quiet_wavelength[q];
    window.onu = -1;
    timeline.push_back(window);
  end
  foreach (items[k]) timeline.push_back(items[k]);
  sort_spans(timeline);

  // One stack per wavelength, each closed when the next wavelength begins
  wavelength = 0;
  foreach (timeline[k]) begin
    if (timeline[k].wavelength != wavelength) begin
      foreach (placed_stack[p]) placed.push_back(placed_stack[p]);
      placed_stack.delete();
      wavelength = timeline[k].wavelength;
    end

    if (timeline[k].quiet) begin
      window = timeline[k];
      while (placed_stack.size() > 0 && span_end(
          placed_stack[placed_stack.size()-1]
      ) > window.start) begin
        top = placed_stack.size() - 1;
        placed_stack[top].collision = 1'b1;
        window.collision = 1'b1;
        count(COLLISION);
        below = placed_stack[top];
        if (cut_span(below, window.start, spill)) begin
          placed_stack[top] = below;
          collision_cuts++;
        end else begin
          void'(placed_stack.pop_back());
          collision_drops++;
        end
      end
      placed_stack.push_back(window);
      continue;
    end

    grant = timeline[k];
    if (spill[grant.index] != 0) begin
      demand_bytes = grant.bytes + spill[grant.index];
      fit_slot(demand_bytes, grant.fixed, grant.cap, grant.words, grant.bytes);
      spill[grant.index] = demand_bytes - grant.bytes;
    end
    if (grant.words == 0) continue;

    // Blackout of a moving ONU, ahead of membership and collisions
    if (grant.start - config_used.profile_overhead[grant.profile] < blackout[grant.onu]) begin
      spill[grant.index] += grant.bytes;
      count(BLACKOUT_DROP);
      blackout_drops++;
      continue;
    end

    // Membership
    top = placed_stack.size() - 1;
    if (top >= 0 && !placed_stack[top].quiet && placed_stack[top].onu == grant.onu && span_end(
            placed_stack[top]
        ) == grant.start) begin
      grant.span_start = grant.start;
      grant.first = 1'b0;
    end else begin
      grant.span_start = grant.start - config_used.profile_overhead[grant.profile];
      grant.first = 1'b1;
    end

    // Collisions
    dropped  = 1'b0;
    boundary = grant.span_start;
    while (placed_stack.size() > 0 && span_end(
        placed_stack[placed_stack.size()-1]
    ) > boundary) begin
      top = placed_stack.size() - 1;
      placed_stack[top].collision = 1'b1;
      count(COLLISION);
      if (placed_stack[top].quiet || placed_stack[top].index < grant.index) begin
        spill[grant.index] += grant.bytes;
        dropped = 1'b1;
        collision_drops++;
        break;
      end
      grant.collision = 1'b1;
      below = placed_stack[top];
      if (cut_span(below, boundary, spill)) begin
        placed_stack[top] = below;
        collision_cuts++;
      end else begin
        void'(placed_stack.pop_back());
        collision_drops++;
      end
    end
    if (!dropped) placed_stack.push_back(grant);
  end

  for (int i = 0; i < fh_allocs; i++) carry_out[i] += spill[i];
  foreach (placed_stack[p]) placed.push_back(placed_stack[p]);
endfunction

// GAPS
function void dsc_model::find_gaps(dsc_config config_used, ref span_t placed[$], ref gap_t gaps[$]);
  gap_t gap;
  int   position;
  int   left_onu;
  gaps.delete();
  position = 0;
  left_onu = -1;
  foreach (placed[p]) begin
    if (placed[p].span_start > position) begin
      gap.start = position;
      gap.stop = placed[p].span_start;
      gap.left_onu = left_onu;
      gaps.push_back(gap);
    end
    position = span_end(placed[p]);
    left_onu = placed[p].quiet ? -1 : placed[p].onu;
  end
  if (config_used.fl > position) begin
    gap.start = position;
    gap.stop = config_used.fl;
    gap.left_onu = left_onu;
    gaps.push_back(gap);
  end
endfunction
