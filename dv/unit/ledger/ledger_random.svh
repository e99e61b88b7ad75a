// RANDOM FRAMES
// Each step strobes a frame, queues its list (from the build, repeated or
// empty), runs the next build and then the outcomes of the exposed frames.
// Lists overlap strobes and builds, builds overrun into a miss now and then,
// reports and bank flushes come at any time, and one reset lands mid-traffic.

bit r_started;
logic [31:0] r_previous;
bit r_ready;
logic [31:0] r_ready_frame;
bit r_overrun;
logic [31:0] r_overrun_frame;
bytes_t r_overrun_items[$];
bit r_copy;

task automatic r_clear();
  r_started = 1'b0;
  r_ready   = 1'b0;
  r_overrun = 1'b0;
  r_overrun_items.delete();
  r_copy = 1'b0;
  for (int i = 0; i < entry_count; i++) r_reserved[i] = 0;
endtask

task automatic r_strobe_number(output logic [31:0] frame);
  int pick;
  pick = $urandom_range(99);
  if (!r_started) frame = ($urandom_range(3) == 0) ? 32'hFFFF_FFF8 : $urandom();
  else if (pick < 85) frame = r_previous + 1;
  else if (pick < 91) frame = r_previous + 32'($urandom_range(6, 2));
  else if (pick < 95) frame = r_previous - 32'($urandom_range(3, 1));
  else if (pick < 98) frame = r_previous;
  else frame = r_previous + 32'd1000;
endtask

task automatic r_plan_build(logic [31:0] frame, output bytes_t items[$]);
  tag_queue_t tags;
  int         entries[$];
  items.delete();
  for (int i = 0; i < entry_count; i++) entries.push_back(i);
  entries.shuffle();
  foreach (entries[e]) begin
    int     i;
    int     count;
    int     slots [$];
    longint share;
    i = entries[e];
    if ($urandom_range(99) >= 55) continue;
    for (int j = 0; j < split_count; j++) slots.push_back(j);
    slots.shuffle();
    count = $urandom_range(MAX_SPLITS, 1);
    share = r_available(i) / count;
    if (share > TAG_BYTES_LIMIT) share = TAG_BYTES_LIMIT;
    for (int n = 0; n < count; n++) begin
      bytes_t item;
      item.index = i;
      item.slot  = slots[n];
      item.bytes = ($urandom_range(9) == 0 || share == 0) ? 0 : $urandom_range(int'(share));
      r_reserved[i] += item.bytes;
      items.push_back(item);
      tags.push_back(make_tag(i, slots[n]));
    end
  end
  items.shuffle();
  planned_tags[frame] = tags;
endtask

task automatic r_list(logic [31:0] frame, bit normal);
  bit discard_first;
  tag_queue_t tags;
  discard_first = $urandom_range(1);
  if (!normal) begin
    if (r_ready && discard_first) emit(EK_DISCARD, r_ready_frame, '0, '0, 0);
    send_empty_list(frame, 1'b0);
    if (r_ready && !discard_first) emit(EK_DISCARD, r_ready_frame, '0, '0, 0);
  end else if (r_ready && r_ready_frame == frame && $urandom_range(99) < 88) begin
    if (planned_tags.exists(frame)) tags = planned_tags[frame];
    // now and then an entry's tags are missing from the list it was built for
    if (tags.size() > 0 && $urandom_range(99) < 5) begin
      logic [8:0] dropped;
      dropped = tags[0][15:7];
      for (int n = tags.size() - 1; n >= 0; n--) if (tags[n][15:7] == dropped) tags.delete(n);
    end
    send_build_list(frame, tags, $urandom_range(6));
    r_copy = 1'b1;
  end else begin
    if (r_ready && discard_first) emit(EK_DISCARD, r_ready_frame, '0, '0, 0);
    if (r_copy && $urandom_range(99) < 85) send_repeat_list(frame);
    else send_empty_list(frame, 1'b1);
    if (r_ready && !discard_first) emit(EK_DISCARD, r_ready_frame, '0, '0, 0);
  end
  r_ready = 1'b0;
endtask

task automatic r_outcomes();
  outcome_t planned [$];
  outcome_t outcome;
  longint   key;
  for (int k = 0; k < frame_count; k++) begin
    // an outcome of a frame whose list is sent again cannot tell the two apart
    if (!x_valid[k] || cycle_count - exposed_cycle[k] < LIST_TO_OUTCOME || (lists_of_frame.exists(
            x_frame[k]
        ) && lists_of_frame[x_frame[k]] > 0))
      continue;
    for (int i = 0; i < entry_count; i++) begin
      if (!x_has[k][i]) continue;
      for (int j = 0; j < split_count; j++) begin
        if (!x_sent[k][i][j]) continue;
        key = {x_frame[k], 16'(i), 16'(j)};
        if (outcome_sent.exists(key) || $urandom_range(99) >= 70) continue;
        outcome_sent[key] = 1'b1;
        outcome.frame = x_frame[k];
        outcome.tag = make_tag(i, j);
        outcome.received = ($urandom_range(99) < 85);
        outcome.used = outcome.received ?
            int'(min2(longint'($urandom_range(int'(x_bytes[k][i][j] / 4) + 3)), 65535)) : 0;
        planned.push_back(outcome);
        if ($urandom_range(99) < 4) planned.push_back(outcome);
      end
    end
  end

  // outcomes the ledger drops
  if ($urandom_range(99) < 30) begin
    outcome.frame = r_previous + 32'($urandom_range(3, 1));
    outcome.tag = make_tag($urandom_range(FH_ALLOCS - 1), $urandom_range(MAX_SPLITS - 1));
    outcome.received = 1'b1;
    outcome.used = 7;
    planned.push_back(outcome);
    outcome.frame = r_previous - 32'($urandom_range(40, OUTCOME_FRAMES + 1));
    planned.push_back(outcome);
    outcome.frame = r_previous;
    outcome.tag   = make_tag($urandom_range(511, FH_ALLOCS), $urandom_range(15));
    planned.push_back(outcome);
    outcome.tag = make_tag($urandom_range(FH_ALLOCS - 1), $urandom_range(127, MAX_SPLITS));
    planned.push_back(outcome);
  end

  planned.shuffle();
  foreach (planned[n]) outcome_queue.push_back(planned[n]);
  while (outcome_queue.size() > 0) cycle();
endtask

task automatic r_frame();
  logic   [         31:0] frame;
  bit                     normal;
  bytes_t                 items      [$];
  logic   [FH_ALLOCS-1:0] flush_mask;
  bit                     new_bounds;

  // The emitter drops a request it has not begun by the next strobe, so every
  // queued list is under way before a strobe.
  r_strobe_number(frame);
  if ($urandom_range(99) < 70) while (emit_queue.size() > 0) cycle();
  while (lists_waiting > 0) cycle();
  normal = r_started && frame == r_previous + 1;
  strobe(frame);
  r_list(frame, normal);
  r_started  = 1'b1;
  r_previous = frame;

  // an overrun build ends after the strobe that missed it, and is discarded
  if (r_overrun) begin
    foreach (r_overrun_items[n]) sched_queue.push_back(r_overrun_items[n]);
    r_overrun_items.delete();
    end_build();
    emit(EK_DISCARD, r_overrun_frame, '0, '0, 0);
    r_overrun = 1'b0;
  end

  idle($urandom_range(40, 8));
  flush_mask = '0;
  if ($urandom_range(99) < 6) flush_mask[$urandom_range(FH_ALLOCS-1)] = 1'b1;
  new_bounds = ($urandom_range(99) < 10);
  if (new_bounds) begin
    for (int n = 0; n < 3; n++) begin
      set_bound($urandom_range(FH_ALLOCS - 1), ($urandom_range(1) == 0) ? $urandom_range(20000
                ) : 24'hFF_FFFF);
    end
  end
  start_build(frame + 1, flush_mask, new_bounds);
  r_plan_build(frame + 1, items);

  if ($urandom_range(99) < 8) begin
    for (int n = 0; n < items.size(); n++) begin
      if (n < items.size() / 2) sched_queue.push_back(items[n]);
      else r_overrun_items.push_back(items[n]);
    end
    r_overrun = 1'b1;
    r_overrun_frame = frame + 1;
  end else begin
    foreach (items[n]) sched_queue.push_back(items[n]);
    end_build();
    r_ready = 1'b1;
    r_ready_frame = frame + 1;
    r_outcomes();
  end
endtask

// A disable between frames: the list has ended and no build runs. The ready
// build is discarded once the block has stopped.
task automatic r_stop();
  while (r_overrun) r_frame();
  while (emit_queue.size() > 0) cycle();
  idle(BUILD_GUARD);
  pend_stop = 1'b1;
  cycle();
  idle($urandom_range(4));
  if (r_ready) emit(EK_DISCARD, r_ready_frame, '0, '0, 0);
  r_ready = 1'b0;
  r_started = 1'b0;
  r_copy = 1'b0;
  copy_tags.delete();
  idle(40);
endtask

task automatic run_random();
  logic [31:0] value;
  $display("random: %0d frames", RANDOM_FRAMES);
  apply_reset(3);
  r_clear();
  model_clear_counts();
  background = 1'b1;
  for (int k = 0; k < RANDOM_FRAMES; k++) begin
    if (k == RANDOM_FRAMES / 4 || k == 3 * RANDOM_FRAMES / 4) r_stop();
    if (k == RANDOM_FRAMES / 2) begin
      // reset in mid-traffic, then a readout in the first cycle after it
      idle($urandom_range(30));
      apply_reset($urandom_range(4, 1));
      r_clear();
      read_counter(0, R, value);
      if (value !== 32'd0) fail("REPORTED not zero after a reset in traffic");
    end
    r_frame();
    if (k % CHECK_EVERY == CHECK_EVERY - 1) begin
      background = 1'b0;
      checkpoint($sformatf("random frame %0d", k));
      background = 1'b1;
    end
  end
  background = 1'b0;
  while (r_overrun) r_frame();
  checkpoint("random end");
  $display("random: %0d repeat links, %0d deferred discards, %0d late bytes, %0d closures",
           n_repeat_links, n_deferred, n_late_bytes, n_closures);
  $display("random: since the reset %0d duplicate, %0d stale, %0d unknown, %0d timeout events",
           m_duplicate, m_stale, m_unknown, m_timeout);
endtask
