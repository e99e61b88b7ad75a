// Byte conservation, hand-off timing and readout checks for dsc_ledger.
`include "dsc_widths.vh"

module dsc_ledger_checker #(
    parameter int FH_ALLOCS = 32,
    parameter int OUTCOME_FRAMES = 4,
    parameter int CONTEXTS = 6,
    parameter int FRAME_BYTES_W = 18,
    parameter int RUN_COPIES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic init_done_ledger,

    // Ports of the ledger
    input logic                                ledger_report_valid,
    input logic [         `DSC_FH_INDEX_W-1:0] ledger_report_index,
    input logic [     `DSC_REPORT_BYTES_W-1:0] ledger_report_bytes,
    input logic                                ledger_flush_valid,
    input logic [         `DSC_FH_INDEX_W-1:0] ledger_flush_index,
    input logic [            `DSC_BYTES_W-1:0] ledger_flush_bytes,
    input logic                                scheduled_valid,
    input logic [         `DSC_FH_INDEX_W-1:0] scheduled_index,
    input logic [            `DSC_BYTES_W-1:0] scheduled_bytes,
    input logic [                    CONTEXTS:0] build_start_copy,
    input logic                                build_done,
    input logic [               FH_ALLOCS-1:0] cfg_fh_flush,
    input logic [FH_ALLOCS*`DSC_REGRANT_W-1:0] cfg_fh_regrant_bound,
    input logic [  FH_ALLOCS*`DSC_BYTES_W-1:0] regrant_bytes,
    input logic                                outcome_valid,
    input logic [            `DSC_INDEX_W-1:0] outcome_index,
    input logic [          `DSC_TAG_SUB_W-1:0] outcome_slot,
    input logic [            `DSC_FRAME_W-1:0] outcome_frame,
    input logic                                sent_valid,
    input logic [            `DSC_FRAME_W-1:0] sent_frame,
    input logic [              `DSC_TAG_W-1:0] sent_tag,
    input logic [            `DSC_FLAGS_W-1:0] sent_flags,
    input logic                                list_done,
    input logic [            `DSC_FRAME_W-1:0] list_frame,
    input logic [      `DSC_LIST_SOURCE_W-1:0] list_source,
    input logic                                build_discard,
    input logic                                sent_ready,
    input logic                                strobe_event,
    input logic [                  RUN_COPIES-1:0] running_copy,
    input logic                                readout_request,
    input logic [         `DSC_APB_ADDR_W-1:0] readout_address,
    input logic                                readout_ack,
    input logic [        `DSC_EVENT_COUNT-1:0] event_ledger,

    // Accounts and places inside the ledger
    input logic [                    FH_ALLOCS*`DSC_BYTES_W-1:0] reported,
    input logic [                    FH_ALLOCS*`DSC_BYTES_W-1:0] delivered,
    input logic [                    FH_ALLOCS*`DSC_BYTES_W-1:0] flushed_bank,
    input logic [                    FH_ALLOCS*`DSC_BYTES_W-1:0] flushed_own,
    input logic [                    FH_ALLOCS*`DSC_BYTES_W-1:0] backlog,
    input logic [          CONTEXTS*FH_ALLOCS*FRAME_BYTES_W-1:0] scheduled_totals,
    input logic [(OUTCOME_FRAMES+1)*FH_ALLOCS*FRAME_BYTES_W-1:0] exposure_remaining,
    input logic [              (OUTCOME_FRAMES+1)*FH_ALLOCS-1:0] exposure_open,
    input logic                                                  delivered_valid,
    input logic [                           `DSC_FH_INDEX_W-1:0] delivered_index,
    input logic [                             FRAME_BYTES_W-1:0] delivered_bytes,
    input logic                                                  closed_valid,
    input logic [                           `DSC_FH_INDEX_W-1:0] closed_index,
    input logic [                             FRAME_BYTES_W-1:0] closed_bytes,
    input logic [                 FH_ALLOCS*2*FRAME_BYTES_W-1:0] moving,
    input logic [                 FH_ALLOCS*2*FRAME_BYTES_W-1:0] closing,
    input logic                                                  building_valid,
    input logic                                                  queue_overflow,
    input logic                                                  read_enable,
    input logic                                                  read_last,
    input logic                                                  keep_enable,

    // Exposure slots and list state, for the copy guarantee
    input logic                                     allocate_valid,
    input logic [         $clog2(OUTCOME_FRAMES+1)-1:0] allocate_slot,
    input logic [                 OUTCOME_FRAMES:0] slot_valid,
    input logic [                 OUTCOME_FRAMES:0] slot_closing,
    input logic                                     first_valid,
    input logic [         $clog2(OUTCOME_FRAMES+1)-1:0] first_slot,
    input logic [                        FH_ALLOCS-1:0] first_select,
    input logic                                     copy_valid,
    input logic [         $clog2(OUTCOME_FRAMES+1)-1:0] copy_slot,
    input logic [                  `DSC_FH_INDEX_W-1:0] copy_index,
    input logic                                     copy_early_valid,
    input logic [         $clog2(OUTCOME_FRAMES+1)-1:0] copy_early_slot,
    input logic [                  `DSC_FH_INDEX_W-1:0] copy_early_index,
    input logic                                     list_open,
    input logic                                     list_slot_valid,
    input logic [         $clog2(OUTCOME_FRAMES+1)-1:0] list_slot,
    input logic [                        FH_ALLOCS-1:0] list_seen,
    input logic                                     head_valid,
    input logic                                     head_sent,
    input logic                                     head_stop,
    input logic                                     head_repeat,
    input logic [                  `DSC_FRAME_W-1:0] head_sent_frame,
    input logic [            `DSC_LIST_SOURCE_W-1:0] head_source,
    input logic [                  `DSC_FH_INDEX_W-1:0] head_index,
    input logic [                        FH_ALLOCS-1:0] head_entry,
    input logic [                                 11:0] phase_done,
    input logic                                     in_stop,
    input logic                                     stopping,

    // Lists chosen and not yet ended, and the steps that open and end them
    input logic [                                  1:0] chosen_valid,
    input logic [                                  1:0] chosen_repeat,
    input logic [                                  1:0] chosen_found,
    input logic [                                  1:0] chosen_aged,
    input logic [               2*$clog2(CONTEXTS)-1:0] chosen_context,  // oldest in the low half
    input logic [                  `DSC_FRAME_W-1:0] chosen_frame,     // of the oldest
    input logic                                     chosen_push,
    input logic [            `DSC_LIST_SOURCE_W-1:0] choice_source,
    input logic                                     chosen_pop,
    input logic [                  `DSC_FRAME_W-1:0] head_list_frame,
    input logic                                     open_step,
    input logic                                     strobe_step,
    input logic                                     late_step,
    input logic [                 $clog2(CONTEXTS)-1:0] late_build,
    input logic [                  `DSC_FRAME_W-1:0] bind_frame,       // of the latest strobe
    input logic [                       CONTEXTS*2-1:0] owner,
    input logic                                     release_valid,
    input logic [                 $clog2(CONTEXTS)-1:0] release_context,

    // Build contexts
    input logic [                       CONTEXTS*2-1:0] context_state,
    input logic [              CONTEXTS*`DSC_FRAME_W-1:0] context_frame,
    input logic [                         CONTEXTS-1:0] building_select,
    input logic [                 $clog2(CONTEXTS)-1:0] building_context,
    input logic                                     looked_found,
    input logic [                 $clog2(CONTEXTS)-1:0] looked_target
);

  localparam int SLOTS = OUTCOME_FRAMES + 1;
  localparam int READOUT_LIMIT = 64;
  localparam int OUTCOME_TO_START = 6;
  localparam int OUTCOME_TO_FLUSH = 5;
  localparam logic [22:0] LEDGER_EVENTS = 23'h003C00;  // OUT_DUPLICATE to OUT_TIMEOUT

  `include "dsc_checker_reset.svh"

  default disable iff (!rst_n || reset_edge);

  logic running;
  logic build_start;

  assign running = running_copy[0];
  assign build_start = build_start_copy[0];

  // COPIES
  assert_running_copies :
  assert property (running_copy == {RUN_COPIES{running}})
  else $error("copies of running disagree");

  assert_build_start_copies :
  assert property (build_start_copy == {(CONTEXTS + 1){build_start}})
  else $error("copies of build_start disagree");

  // BYTES OUTSIDE THE LEDGER
  // Banks, carries and spills live in other units. Their content per entry is
  // counted here from the pulses, taken one cycle later as the ledger does.
  logic        report_seen;
  logic [ 4:0] report_entry;
  logic [31:0] report_amount;
  logic        flush_seen;
  logic [ 4:0] flush_entry;
  logic [31:0] flush_amount;
  logic        schedule_seen;
  logic [ 4:0] schedule_entry;
  logic [31:0] schedule_amount;
  logic        start_seen;
  logic [1:0]  start_stage;  // the regrant is written two cycles after build_start
  logic [31:0] outside         [FH_ALLOCS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_seen   <= 1'b0;
      flush_seen    <= 1'b0;
      schedule_seen <= 1'b0;
      start_seen    <= 1'b0;
      start_stage   <= 2'b00;
      for (int i = 0; i < FH_ALLOCS; i++) outside[i] <= '0;
    end else begin
      report_seen     <= ledger_report_valid;
      report_entry    <= ledger_report_index;
      report_amount   <= 32'(ledger_report_bytes);
      flush_seen      <= ledger_flush_valid;
      flush_entry     <= ledger_flush_index;
      flush_amount    <= ledger_flush_bytes;
      schedule_seen   <= scheduled_valid;
      schedule_entry  <= scheduled_index;
      schedule_amount <= scheduled_bytes;
      start_stage     <= {start_stage[0], build_start};
      start_seen      <= start_stage[1];
      for (int i = 0; i < FH_ALLOCS; i++) begin
        outside[i] <= outside[i] +
            ((report_seen && report_entry == i) ? report_amount : 32'd0) -
            ((flush_seen && flush_entry == i) ? flush_amount : 32'd0) -
            ((schedule_seen && schedule_entry == i) ? schedule_amount : 32'd0) +
            (start_seen ? regrant_bytes[i*32+:32] : 32'd0);
      end
    end
  end

  // CONSERVATION
  // REPORTED = DELIVERED + FLUSHED + OUTSTANDING for every entry, where
  // OUTSTANDING is the ledger's own places (backlog, scheduled totals,
  // exposure, the credit or closure on its way to the accounts and the list
  // and closure bytes registered ahead of them) plus the bytes counted outside.
  logic [31:0] own        [FH_ALLOCS];
  logic [31:0] outstanding[FH_ALLOCS];
  logic [31:0] right_side [FH_ALLOCS];

  always_comb begin
    for (int i = 0; i < FH_ALLOCS; i++) begin
      own[i] = backlog[i*32+:32];
      for (int c = 0; c < CONTEXTS; c++) own[i] += 32'(scheduled_totals[(c*FH_ALLOCS+i)*18+:18]);
      for (int s = 0; s < SLOTS; s++) own[i] += 32'(exposure_remaining[(s*FH_ALLOCS+i)*18+:18]);
      if (delivered_valid && delivered_index == i) own[i] += 32'(delivered_bytes);
      if (closed_valid && closed_index == i) own[i] += 32'(closed_bytes);
      for (int k = 0; k < 2; k++) begin
        own[i] += 32'(moving[(2*i+k)*18+:18]) + 32'(closing[(2*i+k)*18+:18]);
      end
      outstanding[i] = own[i] + outside[i] + (start_seen ? regrant_bytes[i*32+:32] : 32'd0);
      right_side[i] = delivered[i*32+:32] + flushed_bank[i*32+:32] + flushed_own[i*32+:32] +
          outstanding[i];
    end
  end

  for (genvar gi = 0; gi < FH_ALLOCS; gi++) begin : entry
    assert_conservation :
    assert property (reported[gi*32+:32] == right_side[gi])
    else
      $error(
          "entry %0d: REPORTED %0d but DELIVERED %0d + FLUSHED %0d + OUTSTANDING %0d",
          gi,
          reported[gi*32+:32],
          delivered[gi*32+:32],
          flushed_bank[gi*32+:32] + flushed_own[gi*32+:32],
          outstanding[gi]
      );

    // the bytes counted outside never go below zero
    assert_outside_bytes :
    assert property (!outside[gi][31])
    else $error("entry %0d: more bytes scheduled or flushed than reported", gi);

    assert_regrant_bound :
    assert property (start_seen |-> regrant_bytes[gi*32+:32] <= 32'(cfg_fh_regrant_bound[gi*24+:24]))
    else $error("entry %0d: regrant above its bound", gi);

    for (genvar gs = 0; gs < SLOTS; gs++) begin : slot
      assert_closed_exposure_empty :
      assert property (!exposure_open[gs*FH_ALLOCS+gi] |->
                       exposure_remaining[(gs*FH_ALLOCS+gi)*18+:18] == '0)
      else $error("entry %0d: bytes left in closed exposure slot %0d", gi, gs);
    end
  end

  // ONE CREDIT PER OUTCOME
  // Outcomes pass an in-order pipeline of fixed latency, one per cycle at
  // most. Its drop events come MATCH_LATENCY cycles after the outcome, and
  // its credit reaches DELIVERED one cycle later. Once an outcome with no drop
  // event has been matched, a later outcome with the same frame and tag must
  // credit nothing, unless the tag was sent again in between, which opens a
  // new exposure. Each outcome carries the count of sendings of its tag seen
  // at its arrival, and only one of the same count as a matched one repeats.
  localparam int MATCH_LATENCY = 4;
  localparam logic [22:0] DROP_EVENTS = 23'h001C00;  // OUT_DUPLICATE, OUT_STALE, OUT_UNKNOWN

  typedef logic [`DSC_FRAME_W+`DSC_TAG_W-1:0] outcome_key_t;

  int unsigned sendings[outcome_key_t];
  int unsigned matched_sending[outcome_key_t];
  logic [MATCH_LATENCY-1:0] outcome_pipe;
  outcome_key_t outcome_keys[MATCH_LATENCY];
  int unsigned outcome_sendings[MATCH_LATENCY];
  logic repeat_reg;
  logic [`DSC_FH_INDEX_W-1:0] repeat_entry_reg;
  logic [FH_ALLOCS*32-1:0] delivered_last;

  wire outcome_key_t outcome_key = {outcome_frame, outcome_index, outcome_slot};
  wire outcome_key_t sent_key = {sent_frame, sent_tag};
  wire outcome_key_t judged_key = outcome_keys[MATCH_LATENCY-1];
  wire judged = outcome_pipe[MATCH_LATENCY-1];
  wire judged_dropped = |(event_ledger & DROP_EVENTS);

  always_ff @(posedge clk) begin
    delivered_last <= delivered;
    if (!rst_n) begin
      sendings.delete();
      matched_sending.delete();
      outcome_pipe <= '0;
      repeat_reg   <= 1'b0;
    end else begin
      if (sent_valid && sent_ready)
        sendings[sent_key] = sendings.exists(sent_key) ? sendings[sent_key] + 1 : 1;
      outcome_pipe <= {outcome_pipe[MATCH_LATENCY-2:0], outcome_valid && outcome_index < FH_ALLOCS};
      outcome_keys[0] <= outcome_key;
      outcome_sendings[0] <= sendings.exists(outcome_key) ? sendings[outcome_key] : 0;
      for (int k = 1; k < MATCH_LATENCY; k++) begin
        outcome_keys[k]     <= outcome_keys[k-1];
        outcome_sendings[k] <= outcome_sendings[k-1];
      end
      repeat_reg <= judged && matched_sending.exists(
          judged_key
      ) && matched_sending[judged_key] == outcome_sendings[MATCH_LATENCY-1];
      repeat_entry_reg <= judged_key[`DSC_TAG_SUB_W+:`DSC_FH_INDEX_W];
      if (judged && !judged_dropped) begin
        matched_sending[judged_key] = outcome_sendings[MATCH_LATENCY-1];
      end
    end
  end

  assert_credit_once :
  assert property (repeat_reg |->
      delivered[repeat_entry_reg*32+:32] == delivered_last[repeat_entry_reg*32+:32])
  else $error("entry %0d: an outcome for a tag already matched was credited", repeat_entry_reg);

  // HAND-OFF TIMING
  logic build_active;
  int   since_outcome;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build_active  <= 1'b0;
      since_outcome <= OUTCOME_TO_START;
    end else begin
      if (build_start) build_active <= 1'b1;
      else if (build_done) build_active <= 1'b0;
      if (outcome_valid) since_outcome <= 1;
      else if (since_outcome < OUTCOME_TO_START) since_outcome <= since_outcome + 1;
    end
  end

  assert_scheduled_in_build :
  assert property (scheduled_valid |-> build_active)
  else $error("scheduled bytes outside a build");

  assert_scheduled_width :
  assert property (scheduled_valid |-> scheduled_bytes < 32'h4_0000)
  else $error("scheduled bytes of one record above 4 * 65535");

  assert_outcome_outside_build :
  assert property (outcome_valid |-> !build_active && !build_start)
  else $error("outcome during a build");

  assert_outcome_before_start :
  assert property (build_start |-> since_outcome >= OUTCOME_TO_START)
  else $error("build start within %0d cycles of an outcome", OUTCOME_TO_START);

  assert_outcome_before_flush :
  assert property (|cfg_fh_flush |-> since_outcome >= OUTCOME_TO_FLUSH)
  else $error("generation flush within %0d cycles of an outcome", OUTCOME_TO_FLUSH);

  assert_closure_not_at_switch :
  assert property ((build_start || |cfg_fh_flush) |-> !closed_valid)
  else $error("outcome closure in a regrant or flush cycle");

  // A flush acts on the backlog one cycle after its pulse, and a regrant in
  // the build_start cycle, so no closure may still be on its way then.
  logic flush_seen_last;

  always_ff @(posedge clk) begin
    if (!rst_n) flush_seen_last <= 1'b0;
    else flush_seen_last <= |cfg_fh_flush;
  end

  assert_closure_landed :
  assert property ((build_start || flush_seen_last) |-> closing == '0)
  else $error("outcome closure not yet in the accounts at a regrant or flush");

  assert_context_for_build :
  assert property (build_start |=> building_valid)
  else $error("no build context free at build start");

  // The caps of a list from a build are written three cycles after their
  // record, so a repeated list may read them from the fourth cycle on.
  logic [2:0] keep_recent;

  always_ff @(posedge clk) begin
    if (!rst_n) keep_recent <= '0;
    else keep_recent <= {keep_recent[1:0], keep_enable};
  end

  assert_caps_before_repeat :
  assert property (read_enable && read_last |-> keep_recent == '0)
  else $error("repeated tag read while the caps of the last list are still on their way");

  // LIST EVENTS
  // The emitter's reports wait for sent_ready, and strobes and stops, which
  // cannot wait, always find room.
  wire report_shown = sent_valid || list_done || build_discard;

  assert_sent_held :
  assert property (sent_valid && !sent_ready |=> sent_valid && $stable(
      {sent_frame, sent_tag, sent_flags}
  ))
  else $error("sent record withdrawn or changed while sent_ready was low");

  assert_list_done_held :
  assert property (list_done && !sent_ready |=> list_done && $stable(
      {list_frame, list_source}
  ))
  else $error("list end withdrawn or changed while sent_ready was low");

  assert_discard_held :
  assert property (build_discard && !sent_ready |=> build_discard && $stable(list_frame))
  else $error("discard withdrawn or changed while sent_ready was low");

  assert_no_event_lost :
  assert property (!queue_overflow)
  else $error("a strobe or stop found the list event queue full");

  cover_report_waits :
  cover property (report_shown && !sent_ready);

  cover_event_in_reserve :
  cover property (!sent_ready && (strobe_event || $fell(running)));

  // READOUT
  logic waiting;
  int   wait_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting     <= 1'b0;
      wait_cycles <= 0;
    end else if (readout_request && readout_address[15:9] == 7'h06) begin
      waiting     <= 1'b1;
      wait_cycles <= 0;
    end else if (readout_ack) begin
      waiting <= 1'b0;
    end else if (waiting) begin
      wait_cycles <= wait_cycles + 1;
    end
  end

  assert_readout_answered :
  assert property (waiting |-> wait_cycles < READOUT_LIMIT)
  else $error("ledger readout not answered within %0d cycles", READOUT_LIMIT);

  assert_ack_for_request :
  assert property (readout_ack |-> waiting)
  else $error("readout_ack without a ledger request");

  // EVENTS AND RESET
  assert_ledger_events_only :
  assert property ((event_ledger & ~LEDGER_EVENTS) == '0)
  else $error("ledger pulsed an event it does not own");

  assert_known_outputs :
  assert property (!$isunknown({event_ledger, readout_ack, regrant_bytes, init_done_ledger}))
  else $error("ledger output unknown");

  assert_init_done_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |=> !init_done_ledger)
  else $error("init_done_ledger high after a reset cycle");

  // BUILD CONTEXTS
  // A free context holds nothing, and the context being filled holds no more
  // of an entry than the bytes scheduled for it since build_start, so its 18
  // bits never wrap.
  localparam logic [1:0] CONTEXT_FREE = 2'd0;
  localparam logic [1:0] CONTEXT_BUILDING = 2'd1;

  logic [31:0] build_scheduled[FH_ALLOCS];

  always_ff @(posedge clk) begin
    if (!rst_n || build_start) begin
      for (int i = 0; i < FH_ALLOCS; i++) build_scheduled[i] <= '0;
    end else if (scheduled_valid && scheduled_index < FH_ALLOCS) begin
      build_scheduled[scheduled_index] <= build_scheduled[scheduled_index] + scheduled_bytes;
    end
  end

  for (genvar gc = 0; gc < CONTEXTS; gc++) begin : build_context
    for (genvar gi = 0; gi < FH_ALLOCS; gi++) begin : entry
      wire [FRAME_BYTES_W-1:0] total = scheduled_totals[(gc*FH_ALLOCS+gi)*FRAME_BYTES_W+:FRAME_BYTES_W];

      assert_free_context_empty :
      assert property (context_state[gc*2+:2] == CONTEXT_FREE |-> total == '0)
      else $error("free build context %0d holds %0d bytes of entry %0d", gc, total, gi);

      assert_filling_bounded :
      assert property (building_select[gc] |-> 32'(total) <= build_scheduled[gi])
      else $error("build context %0d holds %0d bytes of entry %0d, more than scheduled", gc, total, gi);
    end

    assert_filling_context_building :
    assert property (building_select[gc] == (context_state[gc*2+:2] == CONTEXT_BUILDING) &&
        building_select[gc] == (building_valid && building_context == gc))
    else $error("build context %0d selected %0b in state %0d", gc, building_select[gc],
                context_state[gc*2+:2]);
  end

  assert_building_with_build :
  assert property (building_valid == build_active)
  else $error("build context held %0b with a build running %0b", building_valid, build_active);

  // A context looked up for a list end, a discard or a release is still
  // ended or deferred when the step acts on it.
  assert_looked_context_held :
  assert property (looked_found |-> context_state[looked_target*2+:2] != CONTEXT_FREE &&
      context_state[looked_target*2+:2] != CONTEXT_BUILDING)
  else $error("looked-up build context %0d is in state %0d", looked_target,
              context_state[looked_target*2+:2]);

  // FLUSH AND BUILD START
  // The flush pulse comes with switch_grant, a cycle ahead of its
  // build_start. The regrant reads the bound in the two cycles after
  // build_start, from a copy one cycle late.
  assert_flush_apart_from_start :
  assert property (!(build_start && |cfg_fh_flush))
  else $error("generation flush in a build_start cycle");

  assert_bound_steady_after_start :
  assert property (build_start |=> $stable(cfg_fh_regrant_bound))
  else $error("regrant bound changed in the cycle after build_start");

  // COPY AFTER FIRST RECORD
  // Every entry of a slot waits for its first record from the slot's
  // allocation on. Its tag bytes are copied only after that record, because
  // the exposure takes the record's received bits as cleared then. The
  // invariants below carry this through the copy pipe and the open list.
  localparam int PLACES = SLOTS * FH_ALLOCS;

  logic [PLACES-1:0] unrecorded;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PLACES; p++) begin
      if (!rst_n) begin
        unrecorded[p] <= 1'b0;
      end else if (first_valid && first_slot == p / FH_ALLOCS && first_select[p%FH_ALLOCS]) begin
        unrecorded[p] <= 1'b0;
      end else if (allocate_valid && allocate_slot == p / FH_ALLOCS) begin
        unrecorded[p] <= 1'b1;
      end
    end
  end

  wire [PLACES-1:0] first_places = first_valid ?
      PLACES'({first_select} << (first_slot * FH_ALLOCS)) : '0;
  wire copy_waiting = unrecorded[(copy_slot*FH_ALLOCS+copy_index)%PLACES] &&
      !first_places[(copy_slot*FH_ALLOCS+copy_index)%PLACES];
  wire early_waiting = unrecorded[(copy_early_slot*FH_ALLOCS+copy_early_index)%PLACES];
  wire [PLACES-1:0] list_places = PLACES'({list_seen} << (list_slot * FH_ALLOCS));

  assert_copy_after_first :
  assert property (copy_valid |-> copy_slot < SLOTS && copy_index < FH_ALLOCS && slot_valid[copy_slot] &&
      !copy_waiting && !(allocate_valid && allocate_slot == copy_slot))
  else $error("tag copy to entry %0d of slot %0d before its first record", copy_index, copy_slot);

  assert_copy_pipe_recorded :
  assert property (copy_early_valid |-> copy_early_slot < SLOTS && slot_valid[copy_early_slot] &&
      !early_waiting)
  else $error("copy pipe holds entry %0d of slot %0d before its first record", copy_early_index,
              copy_early_slot);

  assert_list_recorded :
  assert property (list_open && list_slot_valid && !stopping |-> list_slot < SLOTS &&
      slot_valid[list_slot] && (list_places & unrecorded) == '0)
  else $error("open list in slot %0d marks an entry seen before its first record", list_slot);

  assert_head_entry :
  assert property (head_valid && head_sent |-> head_index < FH_ALLOCS && !head_stop &&
      head_entry == FH_ALLOCS'(1) << head_index)
  else $error("queued record of entry %0d with entry select %0h", head_index, head_entry);

  assert_phases_cleared :
  assert property (!head_valid |-> phase_done == '0)
  else $error("list event phases left over with no queue head");

  assert_record_in_open_list :
  assert property (head_valid && head_sent && phase_done[0] && !phase_done[1] |-> list_open)
  else $error("record phase of a list that is not open");

  assert_stop_at_head :
  assert property (stopping |-> head_valid && head_stop && in_stop)
  else $error("stop steps without a stop at the queue head");

  // CHOSEN LISTS
  // Every list is chosen ahead of its first queued record and its end, and
  // the ledger holds at most two chosen lists: the one being sent and the one
  // chosen after it, because the emitter begins a list only after the list
  // before it has ended, and its choice is queued after that end. The build
  // of a chosen list from a build stays ended, with the list's frame, until
  // the list's end releases it. A stop lets every choice go, while a list
  // begun before it still ends, so list ends are checked only while running.
  localparam logic [1:0] CONTEXT_ENDED = 2'd2;
  localparam logic [1:0] CONTEXT_DEFERRED = 2'd3;
  localparam logic [1:0] SOURCE_REPEAT = 2'd1;
  localparam logic [1:0] OWNER_CHOSEN0 = 2'd0;
  localparam logic [1:0] OWNER_PREVIOUS = 2'd3;
  localparam int CONTEXT_W = $clog2(CONTEXTS);

  // the kind of each chosen list, oldest first
  logic [1:0] chosen_source[2];

  always_ff @(posedge clk) begin
    if (chosen_push) chosen_source[chosen_valid[0]] <= choice_source;
    else if (chosen_pop) chosen_source[0] <= chosen_source[1];
  end

  assert_chosen_room :
  assert property (chosen_push |-> !chosen_valid[1])
  else $error("a third list chosen before the oldest one ended");

  assert_open_after_choice :
  assert property (open_step |-> chosen_valid[0] && chosen_repeat[0] == head_repeat)
  else $error("list opened with no choice of its kind");

  assert_end_after_choice :
  assert property (running && chosen_pop |->
      chosen_valid[0] && chosen_repeat[0] == (head_source == SOURCE_REPEAT) &&
      chosen_source[0] == head_source && chosen_frame == head_list_frame)
  else $error("list end of frame %0d source %0d with no choice of its kind", head_list_frame,
              head_source);

  // DEFERRED BUILDS
  // A deferred build waits for one list: the list chosen for the latest
  // strobe at its discard, or the chosen repeated list that takes it. At most
  // one build is deferred for one list, so the single release of a list end
  // leaves none behind. The strobe before the latest gets its choice within
  // two cycles of the latest, long before the next strobe.
  logic [CONTEXTS-1:0] left_at_end;
  logic [CONTEXTS-1:0] previous_deferred;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      left_at_end[c] = context_state[c*2+:2] == CONTEXT_DEFERRED &&
          owner[c*2+:2] == OWNER_CHOSEN0 && !(release_valid && release_context == c);
      previous_deferred[c] = context_state[c*2+:2] == CONTEXT_DEFERRED &&
          owner[c*2+:2] == OWNER_PREVIOUS;
    end
  end

  assert_list_end_releases_its_builds :
  assert property (chosen_pop |-> left_at_end == '0)
  else $error("list end left deferred builds %b of its own", left_at_end);

  assert_previous_strobe_chosen :
  assert property (strobe_step |-> previous_deferred == '0)
  else $error("strobe with builds %b deferred for the strobe two before it", previous_deferred);

  // LATE BUILD STARTS
  // A build started after the strobe of its frame is bound while that strobe
  // is still the latest, which the strobe spacing leaves no doubt about.
  assert_late_build_of_latest :
  assert property (late_step |-> context_frame[late_build*`DSC_FRAME_W+:`DSC_FRAME_W] == bind_frame &&
      (context_state[late_build*2+:2] == CONTEXT_BUILDING ||
       context_state[late_build*2+:2] == CONTEXT_ENDED))
  else $error("late build in context %0d is not a live build of the latest strobe's frame",
              late_build);

  cover_late_build :
  cover property (late_step);

  assert_chosen_build_of_list :
  assert property (open_step && chosen_valid[0] && chosen_found[0] && !chosen_repeat[0] |->
      context_frame[chosen_context[CONTEXT_W-1:0]*`DSC_FRAME_W+:`DSC_FRAME_W] == head_sent_frame)
  else $error("list of frame %0d opened with the build of another frame", head_sent_frame);

  for (genvar gk = 0; gk < 2; gk++) begin : chosen
    wire [CONTEXT_W-1:0] build = chosen_context[gk*CONTEXT_W+:CONTEXT_W];

    assert_chosen_build_held :
    assert property (running && chosen_valid[gk] && chosen_found[gk] && !chosen_repeat[gk] |->
        context_state[build*2+:2] == CONTEXT_ENDED)
    else $error("build context %0d of a chosen list left its ended state", build);
  end

  cover_two_lists_chosen :
  cover property (chosen_valid == 2'b11);

  // A list whose frame a strobe closed before its first record opens with its
  // slot closing, so the frame closes at the list's end.
  assert_closed_before_open :
  assert property (open_step && chosen_valid[0] && chosen_aged[0] |=>
      !list_slot_valid || slot_closing[list_slot])
  else $error("list opened in slot %0d after a strobe closed its frame, slot not closing", list_slot);

  cover_closed_before_open :
  cover property (open_step && chosen_valid[0] && chosen_aged[0]);

endmodule
