// DIRECTED CASES
// Each case starts from reset at frame 100 with the start strobe and its empty
// record, and ends at a checkpoint against the model. The named figures are
// also checked against hand-worked values.

localparam int R = 0;  // REPORTED field
localparam int D = 1;  // DELIVERED
localparam int FL = 2;  // FLUSHED
localparam int O = 3;  // OUTSTANDING

logic [31:0] frame_now;

task automatic begin_case(string name);
  $display("case: %s", name);
  for (int i = 0; i < entry_count; i++) cfg_fh_regrant_bound[i*24+:24] = 24'hFF_FFFF;
  apply_reset(3);
  frame_now = 32'd100;
  strobe(frame_now);
  send_empty_list(frame_now, 1'b0);
  drain();
endtask

// Strobe of the next frame and the list of its build.
task automatic next_frame_with_list(tag_queue_t tags);
  frame_now = frame_now + 1;
  strobe(frame_now);
  send_build_list(frame_now, tags, 2);
  drain();
endtask

task automatic build_next(logic [FH_ALLOCS-1:0] flush_mask, bit new_bounds);
  start_build(frame_now + 1, flush_mask, new_bounds);
endtask

function automatic tag_queue_t tags_of(int index, int first, int count);
  tag_queue_t tags;
  for (int j = first; j < first + count; j++) tags.push_back(make_tag(index, j));
  return tags;
endfunction

function automatic tag_queue_t join_tags(tag_queue_t a, tag_queue_t b);
  tag_queue_t tags;
  tags = a;
  foreach (b[n]) tags.push_back(b[n]);
  return tags;
endfunction

// Design review, second review: one slot received with more used words than its
// bytes, the other missing. Only the slot's bytes are credited and the
// missing slot's bytes are regranted.
task automatic case_used_above_slot();
  int second;
  begin_case("received slot above its bytes, missing slot regranted");
  second = (MAX_SPLITS > 1) ? 1 : 0;
  model_report_queue(0, 300);
  build_next('0, 1'b0);
  schedule(0, 0, 100);
  if (second != 0) schedule(0, second, 200);
  end_build();
  next_frame_with_list(tags_of(0, 0, second + 1));
  send_outcome(frame_now, 0, 0, 1'b1, 60);
  if (second != 0) send_outcome(frame_now, 0, second, 1'b0, 0);
  drain();
  build_next('0, 1'b0);
  expect_value("case 1 regrant", regrant_bytes[31:0], (second != 0) ? 200 : 0);
  end_build();
  expect_counter("case 1", 0, D, 100);
  checkpoint("case 1");
endtask

// Rounding: slots of 401 bytes are granted 101 words and used in full, which
// earns 401 bytes each. One slot is missing and regranted.
task automatic case_rounding();
  tag_queue_t tags;
  begin_case("rounding of 401-byte slots, one missing");
  model_report_queue(0, 401 * MAX_SPLITS);
  build_next('0, 1'b0);
  for (int j = 0; j < split_count; j++) schedule(0, j, 401);
  end_build();
  next_frame_with_list(tags_of(0, 0, MAX_SPLITS));
  for (int j = 0; j < split_count; j++) begin
    if (j == MAX_SPLITS - 1) send_outcome(frame_now, 0, j, 1'b0, 0);
    else send_outcome(frame_now, 0, j, 1'b1, 101);
  end
  drain();
  build_next('0, 1'b0);
  expect_value("rounding regrant", regrant_bytes[31:0], 401);
  end_build();
  expect_counter("rounding", 0, D, 401 * (MAX_SPLITS - 1));
  checkpoint("rounding");
endtask

// Design review, second review: an entry with scheduled bytes but no tag in a
// repeated list, and an empty record sent for a miss after a commit. Both
// move the discarded build's bytes to the backlog at once.
task automatic case_repeat_without_entry();
  int other;
  begin_case("entry without a tag in a repeated list");
  other = (FH_ALLOCS > 1) ? 1 : 0;
  model_report_queue(0, 500);
  if (other != 0) model_report_queue(other, 500);
  build_next('0, 1'b0);
  schedule(other, 0, 100);
  end_build();
  next_frame_with_list(tags_of(other, 0, 1));

  // the build of the next frame misses its deadline and the copy repeats
  build_next('0, 1'b0);
  schedule(0, 0, 150);
  if (other != 0) schedule(other, 0, 120);
  end_build();
  frame_now = frame_now + 1;
  strobe(frame_now);
  emit(EK_DISCARD, frame_now, '0, '0, 0);
  send_repeat_list(frame_now);
  drain();

  // a miss after a commit sends the empty record, and all of the build goes
  // to the backlog
  build_next('0, 1'b0);
  if (other != 0) expect_value("entry 0 regrant after the repeat", regrant_bytes[31:0], 150);
  schedule(0, 0, 77);
  end_build();
  frame_now = frame_now + 1;
  strobe(frame_now);
  send_empty_list(frame_now, 1'b1);
  emit(EK_DISCARD, frame_now, '0, '0, 0);
  drain();
  build_next('0, 1'b0);
  expect_value("regrant after the empty record", regrant_bytes[31:0], 77);
  end_build();
  checkpoint("case 2");
endtask

// Design review, second review: a generation change flushes the backlog, and an
// exposure of the old generation that closes later is flushed as well.
task automatic case_generation_change();
  begin_case("generation change flushes backlog and old exposure");
  model_report_queue(0, 1000);
  build_next('0, 1'b0);
  schedule(0, 0, 300);
  end_build();
  next_frame_with_list(tags_of(0, 0, 1));
  send_outcome(frame_now, 0, 0, 1'b0, 0);
  drain();

  // new backlog of 300; an exposure of 200 stays open over the switch
  set_bound(0, 0);
  build_next('0, 1'b1);
  schedule(0, 0, 200);
  end_build();
  next_frame_with_list(tags_of(0, 0, 1));
  set_bound(0, 24'hFF_FFFF);
  build_next(1, 1'b1);
  expect_value("regrant after the generation change", regrant_bytes[31:0], 0);
  end_build();
  send_outcome(frame_now, 0, 0, 1'b1, 10);
  drain();
  expect_counter("case 3", 0, FL, 300 + 160);
  build_next('0, 1'b0);
  expect_value("regrant of the flushed exposure", regrant_bytes[31:0], 0);
  end_build();
  checkpoint("case 3");
endtask

// Duplicate, stale and unknown outcomes, and best-effort outcomes ignored.
task automatic case_dropped_outcomes();
  int last_slot;
  begin_case("duplicate, stale and unknown outcomes");
  last_slot = MAX_SPLITS - 1;
  model_report_queue(0, 2000);
  build_next('0, 1'b0);
  schedule(0, 0, 400);
  if (last_slot > 0) schedule(0, last_slot, 400);
  end_build();
  next_frame_with_list((last_slot > 0) ? join_tags(tags_of(0, 0, 1), tags_of(0, last_slot, 1)
                       ) : tags_of(0, 0, 1));
  send_outcome(frame_now, 0, 0, 1'b1, 50);
  send_outcome(frame_now, 0, 0, 1'b1, 50);  // duplicate
  send_outcome(frame_now + 7, 0, 0, 1'b1, 1);  // frame never sent
  send_outcome(frame_now - 1, 0, 0, 1'b1, 1);  // sent, with no pinned record
  send_outcome(frame_now - 20, 0, 0, 1'b1, 1);  // long closed
  send_outcome(frame_now, 0, MAX_SPLITS, 1'b1, 1);  // slot beyond the splits
  send_outcome(frame_now, FH_ALLOCS, 0, 1'b1, 1);  // best effort, ignored
  if (MAX_SPLITS > 2) send_outcome(frame_now, 0, 1, 1'b0, 0);  // tag never sent
  drain();
  expect_value("duplicates", m_duplicate, 1);
  expect_value("stale", m_stale, 1);
  expect_value("unknown", m_unknown, (MAX_SPLITS > 2) ? 4 : 3);
  checkpoint("dropped outcomes");

  // an outcome of a frame closed after the limit is stale
  for (int n = 0; n <= OUTCOME_FRAMES; n++) begin
    frame_now = frame_now + 1;
    strobe(frame_now);
    send_empty_list(frame_now, 1'b0);
    drain();
  end
  send_outcome(frame_now - OUTCOME_FRAMES - 1, 0, last_slot, 1'b1, 1);
  drain();
  expect_value("stale after closing", m_stale, 2);
  checkpoint("closed frame");
endtask

// A repeated list with more grants than the discarded build: the exposure is
// the build's bytes, each tag capped by its bytes from the copied build, and
// it closes only when every repeated tag is received.
task automatic case_repeat_more_grants();
  int tags;
  begin_case("repeat with more grants than the discarded build");
  tags = (MAX_SPLITS >= 4) ? 4 : MAX_SPLITS;
  model_report_queue(0, 1000);
  build_next('0, 1'b0);
  for (int j = 0; j < tags; j++) schedule(0, j, 100);
  end_build();
  next_frame_with_list(tags_of(0, 0, tags));
  for (int j = 0; j < tags; j++) send_outcome(frame_now, 0, j, 1'b1, 25);
  drain();

  build_next('0, 1'b0);
  schedule(0, 0, 50);
  end_build();
  frame_now = frame_now + 1;
  strobe(frame_now);
  send_repeat_list(frame_now);
  emit(EK_DISCARD, frame_now, '0, '0, 0);
  drain();
  send_outcome(frame_now, 0, 0, 1'b0, 0);
  if (tags > 1) send_outcome(frame_now, 0, 1, 1'b1, 5);
  if (tags > 2) send_outcome(frame_now, 0, 2, 1'b0, 0);
  drain();
  build_next('0, 1'b0);
  expect_value("regrant while a repeated tag is open", regrant_bytes[31:0],
               (tags == 1) ? 50 : ((tags > 3) ? 0 : 30));
  end_build();
  if (tags > 3) send_outcome(frame_now, 0, 3, 1'b0, 0);
  drain();
  build_next('0, 1'b0);
  end_build();
  checkpoint("repeat with more grants");
endtask

// Timeout: an exposure with a tag outstanding stays open for OUTCOME_FRAMES
// frames and is flushed at the next strobe.
task automatic case_timeout();
  logic [31:0] exposed;
  begin_case("timeout after OUTCOME_FRAMES");
  model_report_queue(0, 1000);
  build_next('0, 1'b0);
  schedule(0, 0, 250);
  end_build();
  next_frame_with_list(tags_of(0, 0, 1));
  exposed = frame_now;
  for (int n = 1; n <= OUTCOME_FRAMES; n++) begin
    frame_now = frame_now + 1;
    strobe(frame_now);
    send_empty_list(frame_now, 1'b0);
    drain();
  end
  checkpoint("before the timeout");
  expect_value("timeouts before the limit", seen_timeout, 0);
  frame_now = frame_now + 1;
  strobe(frame_now);
  send_empty_list(frame_now, 1'b0);
  drain();
  checkpoint("after the timeout");
  expect_value("timeouts after the limit", seen_timeout, 1);
  expect_counter("timeout", 0, FL, 250);
  send_outcome(exposed, 0, 0, 1'b1, 10);
  drain();
  expect_value("stale after the timeout", m_stale, 1);
  checkpoint("outcome after the timeout");
endtask

// Regrant bound: a backlog of 1000 bytes leaves 300 per build.
task automatic case_regrant_bound();
  longint expected[5] = '{300, 300, 300, 100, 0};
  tag_queue_t none;
  begin_case("regrant bound");
  model_report_queue(0, 1000);
  build_next('0, 1'b0);
  schedule(0, 0, 1000);
  end_build();
  next_frame_with_list(tags_of(0, 0, 1));
  send_outcome(frame_now, 0, 0, 1'b0, 0);
  drain();
  set_bound(0, 300);
  for (int n = 0; n < 5; n++) begin
    build_next('0, n == 0);
    expect_value($sformatf("bounded regrant %0d", n), regrant_bytes[31:0], expected[n]);
    end_build();
    // the regrant comes back as a carry, never scheduled here
    frame_now = frame_now + 1;
    strobe(frame_now);
    send_build_list(frame_now, none, 1);
    drain();
  end
  checkpoint("regrant bound");
endtask

// A build still running when its frame misses: the repeated list links its
// entries, bytes scheduled afterwards join the exposure and the discard comes
// after the list.
task automatic case_repeat_during_build();
  begin_case("repeat while the missed build runs");
  model_report_queue(0, 3000);
  build_next('0, 1'b0);
  schedule(0, 0, 200);
  end_build();
  next_frame_with_list(tags_of(0, 0, 1));
  send_outcome(frame_now, 0, 0, 1'b1, 50);
  drain();

  build_next('0, 1'b0);
  schedule(0, 0, 300);
  while (sched_queue.size() > 0) cycle();
  frame_now = frame_now + 1;
  strobe(frame_now);
  send_repeat_list(frame_now);
  while (emit_queue.size() > 0) cycle();
  if (MAX_SPLITS > 1) schedule(0, 1, 400);
  else schedule(0, 0, 400);
  end_build();
  emit(EK_DISCARD, frame_now, '0, '0, 0);
  drain();
  send_outcome(frame_now, 0, 0, 1'b1, 1000);
  drain();
  expect_counter("repeat during build", 0, D, 200 + 200);
  build_next('0, 1'b0);
  expect_value("regrant after the linked repeat", regrant_bytes[31:0], 500);
  end_build();
  checkpoint("repeat during build");
endtask

// A discard of the missed build ahead of its repeated list waits for the list.
task automatic case_discard_before_repeat();
  begin_case("discard ahead of the repeated list");
  model_report_queue(0, 3000);
  build_next('0, 1'b0);
  schedule(0, 0, 200);
  end_build();
  next_frame_with_list(tags_of(0, 0, 1));
  send_outcome(frame_now, 0, 0, 1'b1, 50);
  drain();
  build_next('0, 1'b0);
  schedule(0, 0, 333);
  end_build();
  frame_now = frame_now + 1;
  strobe(frame_now);
  emit(EK_DISCARD, frame_now, '0, '0, 0);
  idle(40);
  send_repeat_list(frame_now);
  drain();
  send_outcome(frame_now, 0, 0, 1'b1, 20);
  drain();
  expect_counter("discard before repeat", 0, D, 200 + 80);
  checkpoint("discard before repeat");
endtask

// Readout corners: an access in the first cycle after reset, an entry past
// the fronthaul entries and an address outside the ledger's range.
task automatic case_readout();
  logic [31:0] value;
  $display("case: readout");
  rst_n   = 1'b0;
  running = 1'b0;
  repeat (3) cycle();
  // the request is sampled with the first high reset input
  rst_n = 1'b1;
  model_reset();
  readout_request = 1'b1;
  readout_address = 16'h0C00 + 16'(16 * (FH_ALLOCS - 1) + 4);
  cycle();
  if (!init_done_ledger) fail("init_done_ledger low in the first cycle after reset");
  for (int n = 0; n <= READOUT_LIMIT && !readout_ack; n++) cycle();
  if (!readout_ack || readout_data !== 32'd0) fail("readout in the first cycle after reset");
  if (FH_ALLOCS < 32) begin
    read_counter(FH_ALLOCS, 0, value);
    if (value !== 32'd0) fail("readout past the fronthaul entries not zero");
  end
  expect_no_answer(16'h0BFC);
  expect_no_answer(16'h0E00);
  expect_no_answer(16'h8000);
endtask

// Disable: every byte the ledger holds is flushed when running falls, and a
// build discarded afterwards goes to the flushed count, not the backlog.
task automatic case_disable();
  begin_case("disable flushes scheduled, exposed and backlog bytes");
  model_report_queue(0, 4000);
  build_next('0, 1'b0);
  schedule(0, 0, 500);
  if (MAX_SPLITS > 1) schedule(0, 1, 300);
  end_build();
  next_frame_with_list(tags_of(0, 0, (MAX_SPLITS > 1) ? 2 : 1));
  send_outcome(frame_now, 0, 0, 1'b0, 0);
  drain();
  build_next('0, 1'b0);
  schedule(0, 0, 700);
  end_build();
  pend_stop = 1'b1;
  cycle();
  idle(3);
  emit(EK_DISCARD, frame_now + 1, '0, '0, 0);
  drain();
  checkpoint("after the disable");
  expect_counter("disable", 0, O, m_pool[0]);

  // running again from a start strobe, with nothing left to regrant
  frame_now = 32'd500;
  strobe(frame_now);
  send_empty_list(frame_now, 1'b0);
  drain();
  build_next('0, 1'b0);
  expect_value("regrant after the disable", regrant_bytes[31:0], 0);
  schedule(0, 0, 100);
  end_build();
  next_frame_with_list(tags_of(0, 0, 1));
  send_outcome(frame_now, 0, 0, 1'b1, 25);
  drain();
  checkpoint("running again");
endtask

// A resync far back keeps the frames after it open, with no timeout. The
// next frame sent finds no free slot and gives them up, flushed.
task automatic case_far_resync();
  logic [31:0] top;
  begin_case("resync far back gives up the later frames");
  model_report_queue(0, 6000);
  for (int n = 0; n <= OUTCOME_FRAMES; n++) begin
    build_next('0, 1'b0);
    schedule(0, 0, 100 + n);
    end_build();
    next_frame_with_list(tags_of(0, 0, 1));
  end
  top = frame_now;
  frame_now = frame_now - OUTCOME_FRAMES - 6;
  strobe(frame_now);
  send_empty_list(frame_now, 1'b0);
  drain();
  checkpoint("after the resync back");
  expect_value("timeouts at the resync back", seen_timeout, 0);
  build_next('0, 1'b0);
  schedule(0, 0, 77);
  end_build();
  next_frame_with_list(tags_of(0, 0, 1));
  send_outcome(top, 0, 0, 1'b1, 10);
  send_outcome(frame_now, 0, 0, 1'b1, 10);
  drain();
  checkpoint("later frames given up");
  expect_value("timeouts after giving up", seen_timeout, 0);
endtask

// A frame sent again after a resync back replaces its older exposure, whose
// remaining bytes are flushed with no timeout.
task automatic case_frame_sent_again();
  begin_case("frame sent again replaces its exposure");
  model_report_queue(0, 3000);
  build_next('0, 1'b0);
  schedule(0, 0, 400);
  end_build();
  next_frame_with_list(tags_of(0, 0, 1));
  build_next('0, 1'b0);
  schedule(0, 0, 250);
  end_build();
  frame_now = frame_now - 1;
  strobe(frame_now);
  send_empty_list(frame_now, 1'b0);
  emit(EK_DISCARD, frame_now + 2, '0, '0, 0);
  drain();
  build_next('0, 1'b0);
  schedule(0, 0, 150);
  end_build();
  next_frame_with_list(tags_of(0, 0, 1));
  send_outcome(frame_now, 0, 0, 1'b1, 1000);
  drain();
  expect_counter("frame sent again", 0, D, 150);
  checkpoint("frame sent again");
  expect_value("timeouts when a frame is sent again", seen_timeout, 0);
endtask

// A strobe that closes a frame whose list is still being sent, here a resync
// forward by more than OUTCOME_FRAMES: the frame closes when its list ends,
// and each entry with a tag outstanding counts one timeout. No outcome of a
// list comes before its end, so every exposed byte is flushed.
task automatic case_close_at_list_end();
  int other;
  int closures;
  logic [31:0] sent;
  begin_case("strobe closes a frame whose list is still being sent");
  other = (FH_ALLOCS > 1) ? 1 : 0;
  model_report_queue(0, 2000);
  if (other != 0) model_report_queue(other, 1000);
  build_next('0, 1'b0);
  schedule(0, 0, 300);
  if (other != 0) schedule(other, 0, 200);
  end_build();
  frame_now = frame_now + 1;
  sent = frame_now;
  strobe(frame_now);
  choose_list(sent, SRC_BUILD);
  emit(EK_RECORD, sent, make_tag(0, 0), 8'(1 << F_PINNED), SRC_BUILD);
  if (other != 0) emit(EK_RECORD, sent, make_tag(other, 0), 8'(1 << F_PINNED), SRC_BUILD);
  while (emit_queue.size() > 0) cycle();
  idle(16);
  closures = seen_close_at_end;
  frame_now = frame_now + OUTCOME_FRAMES + 1;
  strobe(frame_now);
  idle(16);
  emit(EK_DONE, sent, 16'h0000, 8'h00, SRC_BUILD);
  send_empty_list(frame_now, 1'b0);
  drain();
  expect_value("closures at a list end", seen_close_at_end - closures, 1);
  expect_value("timeouts at the list end", seen_timeout, (other != 0) ? 2 : 1);
  expect_counter("list-end closure, entry 0", 0, FL, 300);
  if (other != 0) expect_counter("list-end closure, other entry", other, FL, 200);
  checkpoint("list-end closure");
  send_outcome(sent, 0, 0, 1'b1, 25);
  drain();
  expect_value("stale after the list-end closure", m_stale, 1);
  checkpoint("outcome after the list-end closure");
endtask

// Lists held by the framer across a resync to an earlier number until the
// second build of their frame has ended. Each list takes the build it was
// chosen from. The held list takes the first build, the list after it the
// second, a discard of the second build while the held list waits takes that
// build, and a held repeated list keeps the discarded build of its own strobe.
task automatic case_held_list_resync_back();
  logic [31:0] held;
  begin_case("lists held across a resync to an earlier number");
  model_report_queue(0, 20000);

  // first build of 101 held, second build of 101 sent after it
  build_next('0, 1'b0);
  schedule(0, 0, 8000);
  end_build();
  held = frame_now + 1;
  strobe(held);
  choose_list(held, SRC_BUILD);
  drain();
  frame_now = held - 1;
  strobe(frame_now);
  build_next('0, 1'b0);
  schedule(0, 0, 100);
  end_build();
  frame_now = held;
  strobe_passing(frame_now, held - 1);
  send_chosen_build_list(held, tags_of(0, 0, 1), 1);
  send_build_list(held, tags_of(0, 0, 1), 1);
  drain();
  send_outcome(held, 0, 0, 1'b1, 2004);
  drain();
  expect_counter("held list, second build sent", 0, D, 100);
  expect_counter("held list, second build sent", 0, FL, 8000);
  checkpoint("held list, second build sent");

  // second build of 102 passed by a resync and discarded while the list of
  // the first build is held
  build_next('0, 1'b0);
  schedule(0, 0, 3000);
  end_build();
  held = frame_now + 1;
  strobe(held);
  choose_list(held, SRC_BUILD);
  drain();
  frame_now = held - 1;
  strobe(frame_now);
  build_next('0, 1'b0);
  schedule(0, 0, 500);
  end_build();
  frame_now = held + 3;
  strobe_passing(frame_now, held - 1);
  emit(EK_DISCARD, held, '0, '0, 0);
  drain();
  send_chosen_build_list(held, tags_of(0, 0, 1), 1);
  send_empty_list(frame_now, 1'b0);
  drain();
  send_outcome(held, 0, 0, 1'b1, 1000);
  drain();
  expect_counter("held list, second build discarded", 0, D, 100 + 3000);
  build_next('0, 1'b0);
  expect_value("regrant of the discarded second build", regrant_bytes[31:0], 500);
  schedule(0, 0, 600);
  end_build();
  next_frame_with_list(tags_of(0, 0, 1));
  send_outcome(frame_now, 0, 0, 1'b1, 150);
  drain();
  checkpoint("held list, second build discarded");

  // repeated list of 107 held across a resync back, its missed build
  // discarded before the resync, then the list of the second build of 107
  build_next('0, 1'b0);
  schedule(0, 0, 700);
  while (sched_queue.size() > 0) cycle();
  held = frame_now + 1;
  strobe(held);
  choose_list(held, SRC_REPEAT);
  drain();
  end_build();
  emit(EK_DISCARD, held, '0, '0, 0);
  drain();
  frame_now = held - 1;
  strobe(frame_now);
  build_next('0, 1'b0);
  schedule(0, 0, 900);
  end_build();
  frame_now = held;
  strobe_passing(frame_now, held - 1);
  send_chosen_repeat_list(held);
  send_build_list(held, tags_of(0, 0, 1), 1);
  drain();
  send_outcome(held, 0, 0, 1'b1, 1000);
  drain();
  expect_counter("held repeated list", 0, D, 100 + 3000 + 600 + 900);
  expect_counter("held repeated list", 0, FL, 8000 + 700);
  checkpoint("held repeated list");

  // repeated list of 108 chosen in the cycle of the next strobe, sent while
  // its missed build still runs, so that the build's later bytes join it
  build_next('0, 1'b0);
  schedule(0, 0, 400);
  while (sched_queue.size() > 0) cycle();
  held = frame_now + 1;
  strobe(held);
  idle(8);
  emit_gap_percent = 0;
  choose_list(held, SRC_REPEAT);
  frame_now = held + 1;
  strobe(frame_now);
  emit_gap_percent = 30;
  if (last_choice_cycle != last_strobe_cycle) fail("repeated list not chosen in the cycle of a strobe");
  send_chosen_repeat_list(held);
  while (emit_queue.size() > 0) cycle();
  schedule(0, (MAX_SPLITS > 1) ? 1 : 0, 200);
  end_build();
  emit(EK_DISCARD, held, '0, '0, 0);
  send_empty_list(frame_now, 1'b1);
  drain();
  send_outcome(held, 0, 0, 1'b1, 1000);
  drain();
  expect_counter("repeated list chosen with a strobe", 0, D, 100 + 3000 + 600 + 900 + 600);
  checkpoint("repeated list chosen with a strobe");
endtask

// A frame closed by a strobe while its list, held by the framer, has sent no
// record yet. The frame closes at the list's end with a timeout for each
// entry, also when a strobe back before the frame follows the one that
// closed it, and a later outcome for the frame is stale.
task automatic case_timeout_of_held_list();
  int other;
  logic [31:0] held;
  begin_case("frame closed while its held list has sent no record");
  other = (FH_ALLOCS > 1) ? 1 : 0;
  model_report_queue(0, 2000);
  if (other != 0) model_report_queue(other, 1000);
  build_next('0, 1'b0);
  schedule(0, 0, 300);
  if (other != 0) schedule(other, 0, 200);
  end_build();
  held = frame_now + 1;
  strobe(held);
  choose_list(held, SRC_BUILD);
  drain();
  frame_now = held + 1;
  strobe(frame_now);
  idle(40);
  frame_now = held + OUTCOME_FRAMES + 1;
  strobe_passing(frame_now, held + 1);
  send_chosen_build_list(held, (other != 0) ? join_tags(tags_of(0, 0, 1), tags_of(other, 0, 1)
                         ) : tags_of(0, 0, 1), 1);
  send_empty_list(frame_now, 1'b0);
  drain();
  expect_value("timeouts at the end of the held list", seen_timeout, (other != 0) ? 2 : 1);
  expect_counter("held list closed, entry 0", 0, FL, 300);
  if (other != 0) expect_counter("held list closed, other entry", other, FL, 200);
  checkpoint("held list closed at its end");
  send_outcome(held, 0, 0, 1'b1, 25);
  drain();
  expect_value("stale after the closure of the held list", m_stale, 1);
  checkpoint("outcome after the closure of the held list");

  // the strobe that closes the frame is followed by a resync back before it
  build_next('0, 1'b0);
  schedule(0, 0, 400);
  end_build();
  held = frame_now + 1;
  strobe(held);
  choose_list(held, SRC_BUILD);
  drain();
  frame_now = held + OUTCOME_FRAMES + 1;
  strobe(frame_now);
  idle(40);
  frame_now = held - 2;
  strobe_passing(frame_now, held + OUTCOME_FRAMES + 1);
  send_chosen_build_list(held, tags_of(0, 0, 1), 1);
  send_empty_list(frame_now, 1'b0);
  drain();
  expect_value("timeouts after a resync back", seen_timeout, (other != 0) ? 3 : 2);
  expect_counter("held list closed after a resync back", 0, FL, 700);
  checkpoint("held list closed after a resync back");

  // the strobe that closes the frame comes in the cycle of the list's choice
  build_next('0, 1'b0);
  schedule(0, 0, 500);
  end_build();
  held = frame_now + 1;
  strobe(held);
  idle(8);
  emit_gap_percent = 0;
  choose_list(held, SRC_BUILD);
  frame_now = held + OUTCOME_FRAMES + 1;
  strobe(frame_now);
  emit_gap_percent = 30;
  if (last_choice_cycle != last_strobe_cycle) fail("list not chosen in the cycle of a strobe");
  send_chosen_build_list(held, tags_of(0, 0, 1), 1);
  send_empty_list(frame_now, 1'b0);
  drain();
  expect_value("timeouts after a strobe with the choice", seen_timeout, (other != 0) ? 4 : 3);
  expect_counter("held list closed by a strobe with its choice", 0, FL, 700 + 500);
  checkpoint("held list closed by a strobe with its choice");
endtask

// Every build context in use by ended builds whose lists have not come, each
// list then sent from a build still finding its own.
task automatic case_all_contexts_in_use();
  int fills;
  longint delivered;
  begin_case("every build context in use");
  model_report_queue(0, 6000);
  build_next('0, 1'b0);
  schedule(0, 0, 100);
  end_build();
  next_frame_with_list(tags_of(0, 0, 1));
  fills = seen_contexts_full;
  for (int n = 1; n <= CONTEXTS; n++) begin
    start_build(frame_now + n, '0, 1'b0);
    schedule(0, 0, 100 + n);
    end_build();
  end
  expect_value("times every context was in use", seen_contexts_full - fills, 1);
  delivered = 0;
  for (int n = 1; n <= CONTEXTS; n++) begin
    frame_now = frame_now + 1;
    strobe(frame_now);
    send_build_list(frame_now, tags_of(0, 0, 1), 1);
    drain();
    send_outcome(frame_now, 0, 0, 1'b1, 20 + n);
    delivered += 4 * (20 + n);
    drain();
  end
  expect_counter("every context in use", 0, D, delivered);
  checkpoint("every context in use");
endtask

// A repeated list right after every build context took a build: each
// repeated tag must still be capped at the bytes its record carried when it
// was built.
task automatic case_repeat_after_eviction();
  begin_case("repeated list after every context was in use");
  model_report_queue(0, 6000);
  build_next('0, 1'b0);
  schedule(0, 0, 100);
  end_build();
  next_frame_with_list(tags_of(0, 0, 1));
  for (int n = 1; n <= CONTEXTS; n++) begin
    start_build(frame_now + n, '0, 1'b0);
    schedule(0, 0, 200);
    end_build();
  end
  frame_now = frame_now + 1;
  strobe(frame_now);
  emit(EK_DISCARD, frame_now, '0, '0, 0);
  send_repeat_list(frame_now);
  drain();
  send_outcome(frame_now, 0, 0, 1'b1, 1000);
  drain();
  expect_counter("repeat after eviction", 0, D, 100);
  checkpoint("repeat after eviction");
endtask

// One build more than there are contexts, none of them with its list yet.
// The last build finds no context, and its list must still expose and
// credit its bytes.
task automatic case_no_context();
  longint delivered;
  begin_case("one build more than there are contexts");
  model_report_queue(0, 6000);
  for (int n = 1; n <= CONTEXTS + 1; n++) begin
    start_build(frame_now + n, '0, 1'b0);
    schedule(0, 0, 100 + n);
    end_build();
  end
  delivered = 0;
  for (int n = 1; n <= CONTEXTS + 1; n++) begin
    frame_now = frame_now + 1;
    strobe(frame_now);
    send_build_list(frame_now, tags_of(0, 0, 1), 1);
    drain();
    send_outcome(frame_now, 0, 0, 1'b1, 20);
    delivered += 80;
    drain();
  end
  expect_counter("no context", 0, D, delivered);
  checkpoint("no context");
endtask

// A list held by the framer across a resync back ends after the strobe of its
// own number. The build of that number discarded afterwards still waits for
// the list chosen for the newest strobe, a repeat that takes its bytes.
task automatic case_older_list_before_discard();
  logic [31:0] held;
  begin_case("older list of the current number ends before the discard");
  model_report_queue(0, 20000);
  build_next('0, 1'b0);
  schedule(0, 0, 2000);
  end_build();
  held = frame_now + 1;
  strobe(held);
  choose_list(held, SRC_BUILD);
  drain();
  frame_now = held - 1;
  strobe(frame_now);
  build_next('0, 1'b0);
  schedule(0, 0, 3000);
  while (sched_queue.size() > 0) cycle();
  frame_now = held;
  strobe_passing(frame_now, held - 1);
  send_chosen_build_list(held, tags_of(0, 0, 1), 0);
  drain();
  end_build();
  emit(EK_DISCARD, held, '0, '0, 0);
  drain();
  send_repeat_list(held);
  drain();
  build_next('0, 1'b0);
  expect_value("regrant after the repeat took the discarded build", regrant_bytes[31:0], 0);
  end_build();
  send_outcome(held, 0, 0, 1'b1, 100000);
  drain();
  expect_counter("repeat of the discarded build", 0, D, 2000);
  checkpoint("older list before the discard");
endtask

// An empty record of a resync to frame n, held by the framer over a resync
// back, ends after the build of the next strobe of n was discarded. It
// leaves that build to the repeat chosen for the newer strobe.
task automatic case_older_empty_after_discard();
  logic [31:0] held;
  begin_case("older empty record of the current number ends after the discard");
  model_report_queue(0, 20000);
  build_next('0, 1'b0);
  schedule(0, 0, 500);
  end_build();
  next_frame_with_list(tags_of(0, 0, 1));
  held = frame_now + 2;
  strobe(held);
  choose_list(held, SRC_EMPTY);
  drain();
  strobe(frame_now);
  build_next('0, 1'b0);
  schedule(0, 0, 400);
  end_build();
  frame_now = frame_now + 1;
  strobe_passing(frame_now, frame_now - 1);
  build_next('0, 1'b0);
  schedule(0, 0, 3000);
  while (sched_queue.size() > 0) cycle();
  frame_now = held;
  strobe_passing(frame_now, held - 1);
  emit(EK_DISCARD, held - 1, '0, '0, 0);
  end_build();
  emit(EK_DISCARD, held, '0, '0, 0);
  emit(EK_RECORD_DONE, held, 16'h0000, 8'(1 << F_EMPTY), SRC_EMPTY);
  drain();
  send_repeat_list(held);
  drain();
  build_next('0, 1'b0);
  expect_value("regrant with the discarded build kept for the repeat", regrant_bytes[31:0], 400);
  end_build();
  send_outcome(held, 0, 0, 1'b1, 100000);
  drain();
  checkpoint("older empty record after the discard");
endtask

// A strobe whose list never began while an older list of the same number is
// held. The build discarded for it goes to the backlog at the next strobe,
// in time for the regrant of the build after it.
task automatic case_no_list_beside_held_list();
  logic [31:0] held;
  begin_case("no list for a strobe while an older list of its number is open");
  model_report_queue(0, 20000);
  build_next('0, 1'b0);
  schedule(0, 0, 1000);
  end_build();
  held = frame_now + 1;
  strobe(held);
  choose_list(held, SRC_BUILD);
  emit(EK_RECORD, held, make_tag(0, 0), 8'(1 << F_PINNED), SRC_BUILD);
  drain();
  frame_now = held - 1;
  strobe(frame_now);
  build_next('0, 1'b0);
  schedule(0, 0, 3000);
  end_build();
  frame_now = held;
  strobe_passing(frame_now, held - 1);
  emit(EK_DISCARD, held, '0, '0, 0);
  drain();
  frame_now = held + 1;
  strobe_passing(frame_now, held);
  build_next('0, 1'b0);
  expect_value("regrant after a strobe with no list", regrant_bytes[31:0], 3000);
  end_build();
  emit(EK_DONE, held, 16'h0000, 8'h00, SRC_BUILD);
  send_empty_list(frame_now, 1'b1);
  drain();
  checkpoint("no list beside a held list");
endtask

// A resync to the same number passes its build, which waits for the empty
// record chosen for the resync. The framer holds that record over the next
// strobe, so the build after that strobe does not regrant those bytes.
task automatic case_empty_record_held_over_strobe();
  logic [31:0] held;
  begin_case("empty record of a repeated number held over the next strobe");
  model_report_queue(0, 20000);
  held = frame_now + 1;
  build_next('0, 1'b0);
  schedule(0, 0, 3000);
  while (sched_queue.size() > 0) cycle();
  strobe(held);
  strobe_passing(held, held);
  choose_list(held, SRC_EMPTY);
  end_build();
  emit(EK_DISCARD, held, '0, '0, 0);
  drain();
  frame_now = held + 1;
  strobe(frame_now);
  build_next('0, 1'b0);
  expect_value("regrant while the empty record is held", regrant_bytes[31:0], 0);
  end_build();
  emit(EK_RECORD_DONE, held, 16'h0000, 8'(1 << F_EMPTY), SRC_EMPTY);
  send_empty_list(frame_now, 1'b1);
  drain();
  frame_now = frame_now + 1;
  strobe(frame_now);
  emit(EK_DISCARD, frame_now, '0, '0, 0);
  send_empty_list(frame_now, 1'b1);
  drain();
  build_next('0, 1'b0);
  expect_value("regrant after the empty record ended", regrant_bytes[31:0], 3000);
  end_build();
  checkpoint("empty record held over a strobe");
endtask

// A build that starts after the strobe of its own frame, because the strobe
// came during its commit switch, belongs to that strobe. Its repeated list
// takes it whether the list was sent before the build started or chosen
// after it.
task automatic case_late_build_start();
  logic [31:0] late;
  begin_case("build of the latest strobe's frame started after the strobe");
  model_report_queue(0, 20000);
  build_next('0, 1'b0);
  schedule(0, 0, 500);
  end_build();
  next_frame_with_list(tags_of(0, 0, 1));
  send_outcome(frame_now, 0, 0, 1'b1, 125);
  drain();

  // the repeat is sent before the build starts
  late = frame_now + 1;
  frame_now = late;
  strobe(late);
  send_repeat_list(late);
  drain();
  start_build(late, '0, 1'b0);
  schedule(0, 0, 3000);
  end_build();
  frame_now = late + 1;
  strobe(frame_now);
  emit(EK_DISCARD, late, '0, '0, 0);
  send_empty_list(frame_now, 1'b1);
  drain();
  send_outcome(late, 0, 0, 1'b1, 100000);
  drain();
  expect_counter("repeat sent before its late build", 0, D, 500 + 500);
  checkpoint("repeat sent before its late build");

  // the repeat is chosen after the build starts
  late = frame_now + 1;
  frame_now = late;
  strobe(late);
  start_build(late, '0, 1'b0);
  schedule(0, 0, 2000);
  while (sched_queue.size() > 0) cycle();
  send_repeat_list(late);
  drain();
  end_build();
  emit(EK_DISCARD, late, '0, '0, 0);
  drain();
  send_outcome(late, 0, 0, 1'b1, 100000);
  drain();
  expect_counter("repeat chosen after its late build", 0, D, 500 + 500 + 500);
  checkpoint("repeat chosen after its late build");
endtask

// A repeated list chosen in the cycle of the next strobe, after the build of
// its frame was discarded. The build waits for that list, which the ledger
// sees only after the strobe.
task automatic case_late_repeat_after_discard();
  logic [31:0] missed;
  begin_case("repeat chosen with the next strobe after the discard");
  model_report_queue(0, 20000);
  build_next('0, 1'b0);
  schedule(0, 0, 500);
  end_build();
  next_frame_with_list(tags_of(0, 0, 1));
  send_outcome(frame_now, 0, 0, 1'b1, 125);
  drain();
  build_next('0, 1'b0);
  schedule(0, 0, 3000);
  end_build();
  missed = frame_now + 1;
  strobe(missed);
  emit(EK_DISCARD, missed, '0, '0, 0);
  while (emit_queue.size() > 0) cycle();
  idle(8);
  emit_gap_percent = 0;
  choose_list(missed, SRC_REPEAT);
  frame_now = missed + 1;
  strobe(frame_now);
  emit_gap_percent = 30;
  if (last_choice_cycle != last_strobe_cycle) fail("repeated list not chosen in the cycle of a strobe");
  send_chosen_repeat_list(missed);
  send_empty_list(frame_now, 1'b1);
  drain();
  build_next('0, 1'b0);
  expect_value("regrant with the discarded build in the repeat", regrant_bytes[31:0], 0);
  end_build();
  send_outcome(missed, 0, 0, 1'b1, 100000);
  drain();
  expect_counter("late repeat of the discarded build", 0, D, 500 + 500);
  checkpoint("late repeat after the discard");
endtask

// The build of a repeated list that the framer holds is discarded after the
// next strobe and goes. A build that starts later may reuse its context, and
// the entries that the repeat tags afterwards take nothing from it.
task automatic case_repeat_after_its_build_went();
  logic [31:0] held;
  if (FH_ALLOCS < 2) return;
  begin_case("repeat held while its build goes and its context is reused");
  model_report_queue(0, 20000);
  model_report_queue(1, 20000);
  build_next('0, 1'b0);
  schedule(0, 0, 500);
  schedule(1, 0, 600);
  end_build();
  next_frame_with_list(join_tags(tags_of(0, 0, 1), tags_of(1, 0, 1)));
  drain();
  build_next('0, 1'b0);
  schedule(0, 0, 1000);
  schedule(1, 0, 1100);
  while (sched_queue.size() > 0) cycle();
  held = frame_now + 1;
  strobe(held);
  choose_list(held, SRC_REPEAT);
  emit(EK_RECORD, held, make_tag(0, 0), 8'((1 << F_PINNED) | (1 << F_REPEAT) | (1 << F_MISS)),
       SRC_REPEAT);
  drain();
  end_build();
  frame_now = held + 1;
  strobe(frame_now);
  emit(EK_DISCARD, held, '0, '0, 0);
  drain();
  build_next('0, 1'b0);
  schedule(1, 0, 700);
  end_build();
  emit(EK_RECORD_DONE, held, make_tag(1, 0), 8'((1 << F_PINNED) | (1 << F_REPEAT) | (1 << F_MISS)),
       SRC_REPEAT);
  send_empty_list(frame_now, 1'b1);
  drain();
  frame_now = frame_now + 1;
  strobe(frame_now);
  send_build_list(frame_now, tags_of(1, 0, 1), 0);
  drain();
  send_outcome(frame_now, 1, 0, 1'b1, 100000);
  drain();
  expect_counter("list of the build in the reused context", 1, D, 700);
  checkpoint("repeat after its build went");
endtask

// The build of frame n ends with no buffer before strobe n, and its discard
// reaches the ledger after the strobe. The repeat of n takes none of its
// bytes, and the next build regrants them.
task automatic case_discard_passed_by_strobe();
  logic [31:0] missed;
  begin_case("discard passed by the strobe of its frame");
  model_report_queue(0, 20000);
  build_next('0, 1'b0);
  schedule(0, 0, 500);
  end_build();
  next_frame_with_list(tags_of(0, 0, 1));
  send_outcome(frame_now, 0, 0, 1'b1, 125);
  drain();
  build_next('0, 1'b0);
  schedule(0, 0, 3000);
  end_build();
  missed = frame_now + 1;
  strobe(missed);
  emit_passed_discard(missed);
  send_repeat_list(missed);
  drain();
  frame_now = missed;
  build_next('0, 1'b0);
  expect_value("regrant of the build discarded before its strobe", regrant_bytes[31:0], 3000);
  end_build();
  send_outcome(missed, 0, 0, 1'b1, 100000);
  drain();
  expect_counter("repeat without the discarded build", 0, D, 500);
  checkpoint("discard passed by the strobe of its frame");
endtask

// The repeat of frame n holds the build of n, which ends while the repeat is
// open. Its discard reaches the ledger after strobe n + 1, so it is kept for
// the repeat, which takes entry 1 after that strobe.
task automatic case_discard_passed_during_repeat();
  logic [31:0] missed;
  logic [ 7:0] repeat_flags;
  if (FH_ALLOCS < 2) return;
  begin_case("discard passed by the next strobe while the repeat is open");
  repeat_flags = 8'((1 << F_PINNED) | (1 << F_REPEAT) | (1 << F_MISS));
  model_report_queue(0, 20000);
  model_report_queue(1, 20000);
  build_next('0, 1'b0);
  schedule(0, 0, 500);
  schedule(1, 0, 600);
  end_build();
  next_frame_with_list(join_tags(tags_of(0, 0, 1), tags_of(1, 0, 1)));
  send_outcome(frame_now, 0, 0, 1'b1, 125);
  send_outcome(frame_now, 1, 0, 1'b1, 150);
  drain();
  build_next('0, 1'b0);
  schedule(0, 0, 1000);
  schedule(1, 0, 1100);
  while (sched_queue.size() > 0) cycle();
  missed = frame_now + 1;
  strobe(missed);
  choose_list(missed, SRC_REPEAT);
  emit(EK_RECORD, missed, make_tag(0, 0), repeat_flags, SRC_REPEAT);
  while (emit_queue.size() > 0) cycle();
  end_build();
  frame_now = missed + 1;
  strobe(frame_now);
  emit_passed_discard(missed);
  emit(EK_RECORD_DONE, missed, make_tag(1, 0), repeat_flags, SRC_REPEAT);
  send_empty_list(frame_now, 1'b1);
  drain();
  build_next('0, 1'b0);
  expect_value("regrant of entry 1 kept for the repeat", regrant_bytes[63:32], 0);
  end_build();
  send_outcome(missed, 0, 0, 1'b1, 100000);
  send_outcome(missed, 1, 0, 1'b1, 100000);
  drain();
  expect_counter("entry 1 of the repeat", 1, D, 600 + 600);
  checkpoint("discard passed during the repeat");
endtask

task automatic model_report_queue(int index, longint bytes);
  bytes_t item;
  while (bytes > 0) begin
    item.index = index;
    item.bytes = (bytes > 60000) ? 60000 : bytes;
    report_queue.push_back(item);
    bytes -= item.bytes;
  end
  while (report_queue.size() > 0) cycle();
endtask

task automatic run_directed();
`ifdef LEDGER_REPEAT_AFTER_EVICTION
  case_repeat_after_eviction();
  return;
`endif
`ifdef LEDGER_NO_CONTEXT
  case_no_context();
  return;
`endif
  case_readout();
  case_used_above_slot();
  case_rounding();
  case_repeat_without_entry();
  case_generation_change();
  case_dropped_outcomes();
  case_repeat_more_grants();
  case_timeout();
  case_regrant_bound();
  case_repeat_during_build();
  case_discard_before_repeat();
  case_disable();
  case_far_resync();
  case_frame_sent_again();
  case_close_at_list_end();
  case_held_list_resync_back();
  case_timeout_of_held_list();
  case_all_contexts_in_use();
  case_older_list_before_discard();
  case_older_empty_after_discard();
  case_no_list_beside_held_list();
  case_empty_record_held_over_strobe();
  case_late_build_start();
  case_late_repeat_after_discard();
  case_repeat_after_its_build_went();
  case_discard_passed_by_strobe();
  case_discard_passed_during_repeat();
endtask
