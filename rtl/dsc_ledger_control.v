// Ledger list sequencing: the phases of each queued event, in arrival order.

`include "dsc_widths.vh"
`include "dsc_ledger_widths.vh"

module dsc_ledger_control #(
    parameter integer FH_ALLOCS = 32,
    parameter integer OUTCOME_FRAMES = 4,
    parameter integer CONTEXTS = 6
) (
    input wire clk,
    input wire rst_n,

    // Head event of the intake queue
    input  wire                          head_valid,
    output wire                          head_pop,
    input  wire                          head_sent,
    input  wire                          head_repeat,
    input  wire [   `DSC_FH_INDEX_W-1:0] head_index,
    input  wire [         FH_ALLOCS-1:0] head_entry,
    input  wire [       `DSC_SLOT_W-1:0] head_tag,
    input  wire [      `DSC_FRAME_W-1:0] head_sent_frame,
    input  wire                          head_done,
    input  wire                          head_discard,
    input  wire                          head_discard_passed,
    input  wire [`DSC_LIST_SOURCE_W-1:0] head_source,
    input  wire [      `DSC_FRAME_W-1:0] head_list_frame,
    input  wire                          head_strobe,
    input  wire [      `DSC_FRAME_W-1:0] head_strobe_frame,
    input  wire                          head_stop,
    input  wire                          head_choice,
    input  wire [`DSC_LIST_SOURCE_W-1:0] head_choice_source,
    input  wire                          head_choice_late,
    input  wire                          head_choice_found,
    input  wire [  $clog2(CONTEXTS)-1:0] head_choice_build,
    input  wire                          head_late,
    input  wire [  $clog2(CONTEXTS)-1:0] head_late_build,

    // High in a cycle where the accounts take a generation flush or a regrant
    input wire accounts_busy,

    // Every backlog byte to the flushed count, at the end of a stop
    output wire backlog_flush,

    // Build contexts
    input  wire [       CONTEXTS*`DSC_LEDGER_STATE_W-1:0] context_state,
    input  wire [              CONTEXTS*`DSC_FRAME_W-1:0] context_frame,
    input  wire [  CONTEXTS*$clog2(OUTCOME_FRAMES+1)-1:0] context_exposure,
    input  wire [                  CONTEXTS*CONTEXTS-1:0] context_older,
    input  wire                                           last_valid,
    output wire                                           take_valid,
    output wire [                   $clog2(CONTEXTS)-1:0] take_context,
    output wire [                          FH_ALLOCS-1:0] take_select,
    output wire                                           take_link,
    output wire [           $clog2(OUTCOME_FRAMES+1)-1:0] take_exposure,
    input  wire [          `DSC_LEDGER_FRAME_BYTES_W-1:0] take_bytes,
    input  wire                                           take_stale,
    output wire                                           release_valid,
    output wire [                   $clog2(CONTEXTS)-1:0] release_context,
    output wire [                   $clog2(CONTEXTS)-1:0] release_pick,
    input  wire                                           release_wait,
    input  wire [FH_ALLOCS*`DSC_LEDGER_FRAME_BYTES_W-1:0] release_bytes,
    input  wire [                          FH_ALLOCS-1:0] release_stale,
    input  wire [                          FH_ALLOCS-1:0] release_linked,
    input  wire [           $clog2(OUTCOME_FRAMES+1)-1:0] release_exposure,
    input  wire [       (OUTCOME_FRAMES+1)*FH_ALLOCS-1:0] release_exposure_select,
    output wire                                           defer_valid,
    output wire [                   $clog2(CONTEXTS)-1:0] defer_context,
    output wire                                           link_valid,
    output wire [                   $clog2(CONTEXTS)-1:0] link_context,
    output wire [                          FH_ALLOCS-1:0] link_select,
    output wire [           $clog2(OUTCOME_FRAMES+1)-1:0] link_exposure,
    output wire                                           read_enable,
    output wire                                           read_last,
    output wire [                   $clog2(CONTEXTS)-1:0] read_context,
    output wire [                    `DSC_FH_INDEX_W-1:0] read_index,
    output wire [                        `DSC_SLOT_W-1:0] read_slot,
    output wire                                           keep_enable,
    output wire                                           last_clear,

    // Exposure
    input  wire [                       OUTCOME_FRAMES:0] slot_valid,
    input  wire [    (OUTCOME_FRAMES+1)*`DSC_FRAME_W-1:0] slot_frame,
    input  wire [                       OUTCOME_FRAMES:0] slot_closing,
    input  wire                                           outcome_busy,
    input  wire [                       OUTCOME_FRAMES:0] outcome_slot_busy,
    input  wire                                           commit_valid,
    input  wire [           $clog2(OUTCOME_FRAMES+1)-1:0] commit_slot,
    input  wire [                          FH_ALLOCS-1:0] commit_select,
    output wire                                           list_open,
    output wire [           $clog2(OUTCOME_FRAMES+1)-1:0] list_slot,
    output wire                                           allocate_valid,
    output wire [           $clog2(OUTCOME_FRAMES+1)-1:0] allocate_slot,
    output wire [                       `DSC_FRAME_W-1:0] allocate_frame,
    output wire                                           closing_valid,
    output wire [           $clog2(OUTCOME_FRAMES+1)-1:0] closing_slot,
    output wire                                           first_valid,
    output wire [           $clog2(OUTCOME_FRAMES+1)-1:0] first_slot,
    output wire [                          FH_ALLOCS-1:0] first_select,
    output wire [          `DSC_LEDGER_FRAME_BYTES_W-1:0] first_bytes,
    output wire                                           first_stale,
    output wire                                           add_valid,
    output wire [       (OUTCOME_FRAMES+1)*FH_ALLOCS-1:0] add_select,
    output wire                                           add_live,
    output wire [                          FH_ALLOCS-1:0] add_mask,
    output wire [FH_ALLOCS*`DSC_LEDGER_FRAME_BYTES_W-1:0] add_bytes,
    output wire [                          FH_ALLOCS-1:0] add_stale,
    output wire                                           check_valid,
    output wire [           $clog2(OUTCOME_FRAMES+1)-1:0] check_slot,
    output wire                                           close_valid,
    output wire [           $clog2(OUTCOME_FRAMES+1)-1:0] close_slot,
    output wire                                           close_quiet,

    // Record copies into the exposure, for a record of a list with a slot
    output wire copy_record,
    output wire copy_source_valid,
    input  wire copy_busy,

    // Released bytes that no exposure takes
    output reg [FH_ALLOCS*`DSC_LEDGER_FRAME_BYTES_W-1:0] move_backlog,
    output reg [FH_ALLOCS*`DSC_LEDGER_FRAME_BYTES_W-1:0] move_flush
);

  `include "dsc_defs.vh"

  // SIZES
  localparam integer SLOTS = OUTCOME_FRAMES + 1;
  localparam integer SLOT_INDEX_W = $clog2(SLOTS);
  localparam integer CONTEXT_W = $clog2(CONTEXTS);
  localparam integer STATE_W = `DSC_LEDGER_STATE_W;
  localparam integer FRAME_BYTES_W = `DSC_LEDGER_FRAME_BYTES_W;
  localparam integer HALF_W = FRAME_W / 2;
  localparam integer SOURCE_W = 2;
  localparam [FRAME_W-1:0] AGE_LIMIT = OUTCOME_FRAMES;

  // CONTEXT STATES, AS IN THE BUILD CONTEXTS
  localparam [STATE_W-1:0] CONTEXT_ENDED = 2'd2;
  localparam [STATE_W-1:0] CONTEXT_DEFERRED = 2'd3;

  // LIST SOURCES
  localparam [SOURCE_W-1:0] SOURCE_BUILD = 2'd0;
  localparam [SOURCE_W-1:0] SOURCE_REPEAT = 2'd1;
  localparam [SOURCE_W-1:0] SOURCE_EMPTY = 2'd2;
  localparam [SOURCE_W-1:0] SOURCE_NONE = 2'd3;

  // OWNERS OF A DEFERRED BUILD, THE LIST WHOSE END RELEASES IT
  localparam [1:0] OWNER_CHOSEN0 = 2'd0;  // the oldest chosen list
  localparam [1:0] OWNER_CHOSEN1 = 2'd1;
  localparam [1:0] OWNER_LATEST = 2'd2;  // the latest strobe, not chosen yet
  localparam [1:0] OWNER_PREVIOUS = 2'd3;  // the strobe before it, not chosen yet

  // PHASES OF A QUEUE ENTRY, AS BIT POSITIONS
  localparam integer PHASES = 12;
  localparam integer P_OPEN = 0;
  localparam integer P_RECORD = 1;
  localparam integer P_CHECK = 2;
  localparam integer P_CONTEXT = 3;
  localparam integer P_DISCARD = 4;
  localparam integer P_CHOICE = 5;
  localparam integer P_LATE = 6;
  localparam integer P_AGE = 7;
  localparam integer P_STROBE = 8;
  localparam integer P_RELEASE = 9;
  localparam integer P_CLOSE = 10;
  localparam integer P_STOP = 11;

  // STOP STEPS: every slot, then every context, then the backlog
  localparam integer STOP_STEPS = SLOTS + CONTEXTS + 1;
  localparam integer STOP_W = $clog2(STOP_STEPS);

  integer                     s;
  integer                     c;
  integer                     i;

  // LIST STATE
  reg                         list_open_reg;
  reg                         list_repeat_reg;
  reg                         list_latest_reg;  // the list answers the latest strobe
  reg                         list_slot_valid_reg;
  reg     [ SLOT_INDEX_W-1:0] list_slot_reg;
  reg                         list_context_valid_reg;
  reg     [    CONTEXT_W-1:0] list_context_reg;
  reg     [    FH_ALLOCS-1:0] seen_reg;

  reg     [      FRAME_W-1:0] current_reg;
  reg                         strobed_reg;  // a strobe since the last stop
  reg                         pending_reg;  // the list chosen for the latest strobe has not ended
  reg                         pending_previous_reg;  // and that of the strobe before
  reg     [        SLOTS-1:0] close_flags_reg;
  reg     [       PHASES-1:0] phase_done_reg;  // every phase up to the last one taken

  // build of the frame of each of the last two strobes, which a repeated list
  // of that frame takes even after a resync has started a newer build of it
  reg     [              1:0] bind_valid_reg;
  reg     [      FRAME_W-1:0] bind_frame_reg                                              [0:1];
  reg     [    CONTEXT_W-1:0] bind_context_reg                                            [0:1];

  // the newest strobe closes the frame of the one before
  reg                         bind_aged_reg;

  // every list from its choice to its end, the oldest in entry 0, with the
  // build it takes, whether it answers the latest strobe and whether a strobe
  // since the choice closed its frame
  reg     [              1:0] chosen_valid_reg;
  reg     [              1:0] chosen_repeat_reg;
  reg     [              1:0] chosen_found_reg;
  reg     [              1:0] chosen_latest_reg;
  reg     [              1:0] chosen_previous_reg;  // answers the strobe before the latest
  reg     [              1:0] chosen_aged_reg;
  reg     [    CONTEXT_W-1:0] chosen_context_reg                                          [0:1];
  reg     [      FRAME_W-1:0] chosen_frame_reg                                            [0:1];

  // the list whose end releases each deferred build
  reg     [   2*CONTEXTS-1:0] owner_reg;

  reg     [       STOP_W-1:0] stop_step_reg;

  // frames after the current one, given up when a new frame needs a slot
  reg                         evict_aged_reg;
  reg                         evict_looked_reg;
  reg     [        SLOTS-1:0] evict_flags_reg;

  // result of the lookup cycle of a context phase
  reg                         looked_reg;
  reg                         found_reg;
  reg     [    CONTEXT_W-1:0] target_reg;
  reg                         defer_reg;
  reg                         live_reg;

  // SLOT FRAME AGES
  // The strobe age of every slot frame and its lead over the current frame
  // are formed in halves: the low halves and their borrows are registered,
  // and the high halves follow in the next cycle. A strobe spends its age
  // phase and a give-up its first cycle on the low halves, and neither the
  // slots nor the frames change in that cycle.
  wire    [SLOTS*FRAME_W-1:0] strobe_age_flat;
  wire    [SLOTS*FRAME_W-1:0] ahead_flat;

  genvar gs;
  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : slot_age
      wire [FRAME_W-1:0] frame = slot_frame[gs*FRAME_W+:FRAME_W];

      reg [HALF_W:0] strobe_low_reg;  // borrow on top
      reg [HALF_W:0] ahead_low_reg;

      always @(posedge clk) begin
        strobe_low_reg <= {1'b0, head_strobe_frame[HALF_W-1:0]} - {1'b0, frame[HALF_W-1:0]};
        ahead_low_reg  <= {1'b0, frame[HALF_W-1:0]} - {1'b0, current_reg[HALF_W-1:0]};
      end

      wire [HALF_W-1:0] strobe_high = head_strobe_frame[FRAME_W-1:HALF_W] - frame[FRAME_W-1:HALF_W] -
          {{(HALF_W - 1) {1'b0}}, strobe_low_reg[HALF_W]};
      wire [HALF_W-1:0] ahead_high = frame[FRAME_W-1:HALF_W] - current_reg[FRAME_W-1:HALF_W] -
          {{(HALF_W - 1) {1'b0}}, ahead_low_reg[HALF_W]};

      assign strobe_age_flat[gs*FRAME_W+:FRAME_W] = {strobe_high, strobe_low_reg[HALF_W-1:0]};
      assign ahead_flat[gs*FRAME_W+:FRAME_W]      = {ahead_high, ahead_low_reg[HALF_W-1:0]};
    end
  endgenerate

  // AGES OF CHOSEN LISTS
  // The frames of the two chosen lists and of the previous strobe take their
  // strobe ages the same way, for a strobe that closes a frame whose list
  // has not sent a record yet.
  localparam integer HELD_FRAMES = 3;  // chosen lists 0 and 1, then the previous strobe

  wire [HELD_FRAMES*FRAME_W-1:0] held_frame_flat = {
    bind_frame_reg[0], chosen_frame_reg[1], chosen_frame_reg[0]
  };
  wire [HELD_FRAMES-1:0] held_closed;  // the strobe at the head closes the frame

  genvar gh;
  generate
    for (gh = 0; gh < HELD_FRAMES; gh = gh + 1) begin : held_age
      wire [FRAME_W-1:0] frame = held_frame_flat[gh*FRAME_W+:FRAME_W];

      reg [HALF_W:0] low_reg;  // borrow on top

      always @(posedge clk) begin
        low_reg <= {1'b0, head_strobe_frame[HALF_W-1:0]} - {1'b0, frame[HALF_W-1:0]};
      end

      wire [ HALF_W-1:0] high = head_strobe_frame[FRAME_W-1:HALF_W] - frame[FRAME_W-1:HALF_W] -
          {{(HALF_W - 1) {1'b0}}, low_reg[HALF_W]};
      wire [FRAME_W-1:0] age = {high, low_reg[HALF_W-1:0]};

      assign held_closed[gh] = !age[FRAME_W-1] && (age > AGE_LIMIT);
    end
  endgenerate

  // BUILDS HELD BY CHOSEN LISTS
  // A discard never takes the build of a chosen list from a build.
  reg [CONTEXTS-1:0] held_build;

  always @* begin
    held_build = {CONTEXTS{1'b0}};
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      for (i = 0; i < 2; i = i + 1) begin
        if (chosen_valid_reg[i] && chosen_found_reg[i] && !chosen_repeat_reg[i] &&
            chosen_context_reg[i] == c[CONTEXT_W-1:0]) begin
          held_build[c] = 1'b1;
        end
      end
    end
  end

  // DEFERRED BUILDS BY OWNER
  // A list end releases the deferred builds of the oldest chosen list, and a
  // strobe that gets no list those of its own strobe.
  wire [1:0] choice_owner = head_choice_late ? OWNER_PREVIOUS : OWNER_LATEST;
  reg [CONTEXTS-1:0] end_owned;
  reg [CONTEXTS-1:0] drop_owned;

  always @* begin
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      end_owned[c]  = owner_reg[c*2+:2] == OWNER_CHOSEN0;
      drop_owned[c] = owner_reg[c*2+:2] == choice_owner;
    end
  end

  // LOOKUPS
  wire                    chosen_ended;
  wire                    chosen_deferred;
  wire                    ended_found;
  wire [   CONTEXT_W-1:0] discard_pick;
  wire                    end_found;
  wire [   CONTEXT_W-1:0] end_context;
  wire                    drop_found;
  wire [   CONTEXT_W-1:0] drop_context;
  wire                    strobe_context_found;
  wire [   CONTEXT_W-1:0] strobe_context;
  wire                    slot_match_found;
  wire [SLOT_INDEX_W-1:0] slot_match;
  wire                    slot_free_found;
  wire [SLOT_INDEX_W-1:0] slot_free;
  wire                    close_found;
  wire [SLOT_INDEX_W-1:0] close_target;
  wire [       SLOTS-1:0] close_flags_next;
  wire [       SLOTS-1:0] future;
  wire                    evict_found;
  wire [SLOT_INDEX_W-1:0] evict_target;

  dsc_ledger_lookup #(
      .CONTEXTS      (CONTEXTS),
      .OUTCOME_FRAMES(OUTCOME_FRAMES)
  ) u_lookup (
      .context_state   (context_state),
      .context_frame   (context_frame),
      .context_older   (context_older),
      .slot_valid      (slot_valid),
      .slot_frame      (slot_frame),
      .slot_closing    (slot_closing),
      .sent_frame      (head_sent_frame),
      .list_frame      (head_list_frame),
      .strobe_frame    (head_strobe_frame),
      .strobe_age      (strobe_age_flat),
      .ahead           (ahead_flat),
      .chosen_context  (chosen_context_reg[0]),
      .held_build      (held_build),
      .end_owned       (end_owned),
      .drop_owned      (drop_owned),
      .close_flags     (close_flags_reg),
      .evict_flags     (evict_flags_reg),
      .chosen_ended    (chosen_ended),
      .chosen_deferred (chosen_deferred),
      .ended_found     (ended_found),
      .discard_context (discard_pick),
      .end_found       (end_found),
      .end_context     (end_context),
      .drop_found      (drop_found),
      .drop_context    (drop_context),
      .strobe_found    (strobe_context_found),
      .strobe_context  (strobe_context),
      .slot_match_found(slot_match_found),
      .slot_match      (slot_match),
      .slot_free_found (slot_free_found),
      .slot_free       (slot_free),
      .close_found     (close_found),
      .close_target    (close_target),
      .close_flags_next(close_flags_next),
      .future          (future),
      .evict_found     (evict_found),
      .evict_target    (evict_target)
  );

  // PHASE SELECTION
  wire              choice_drop = head_choice_source == SOURCE_NONE;
  wire              first_tag = ~|(seen_reg & head_entry);
  wire              list_live = list_open_reg & list_slot_valid_reg;

  wire [PHASES-1:0] fixed_phases;
  assign fixed_phases[P_OPEN]    = head_sent & ~list_open_reg;
  assign fixed_phases[P_RECORD]  = head_sent;
  assign fixed_phases[P_CHECK]   = head_done;
  assign fixed_phases[P_CONTEXT] = head_done;
  assign fixed_phases[P_DISCARD] = head_discard;
  assign fixed_phases[P_CHOICE]  = head_choice & ~choice_drop;
  assign fixed_phases[P_LATE]    = head_late;
  assign fixed_phases[P_AGE]     = head_strobe;
  assign fixed_phases[P_STROBE]  = head_strobe;
  assign fixed_phases[P_RELEASE] = head_choice & choice_drop;
  assign fixed_phases[P_CLOSE]   = head_strobe & close_found;
  assign fixed_phases[P_STOP]    = head_stop;

  wire [PHASES-1:0] phases_left = fixed_phases & ~phase_done_reg;
  wire [PHASES-1:0] phase = phases_left & (~phases_left + 1'b1);
  wire phase_found = |phases_left;

  wire in_open = phase[P_OPEN];
  wire in_record = phase[P_RECORD];
  wire in_check = phase[P_CHECK];
  wire in_context = phase[P_CONTEXT];
  wire in_discard = phase[P_DISCARD];
  wire in_choice = phase[P_CHOICE];
  wire in_late = phase[P_LATE];
  wire in_strobe = phase[P_STROBE];
  wire in_release = phase[P_RELEASE];
  wire in_close = phase[P_CLOSE];
  wire in_stop = phase[P_STOP];

  // A new frame with no free slot first gives up every frame after the
  // current one: a cycle registers the slot frames' lead over the current
  // frame, a lookup cycle marks them, then they close one a cycle.
  wire evict_wanted = in_open & ~slot_match_found & ~slot_free_found & ~evict_looked_reg;
  wire evict_age = evict_wanted & ~evict_aged_reg;
  wire evict_lookup = evict_wanted & evict_aged_reg;
  wire evict_act = in_open & evict_looked_reg & evict_found;

  // stop steps
  wire [STOP_W-1:0] stop_step = stop_step_reg;
  wire stop_in_slots = (stop_step < SLOTS[STOP_W-1:0]);
  wire stop_in_contexts = ~stop_in_slots & (stop_step < STOP_STEPS[STOP_W-1:0] - 1'b1);
  wire stop_at_end = ~stop_in_slots & ~stop_in_contexts;
  wire [SLOT_INDEX_W-1:0] stop_slot = stop_step[SLOT_INDEX_W-1:0];
  wire [CONTEXT_W-1:0] stop_context = stop_step[CONTEXT_W-1:0] - SLOTS[CONTEXT_W-1:0];
  reg stop_slot_valid;
  reg stop_context_held;

  always @* begin
    stop_slot_valid   = 1'b0;
    stop_context_held = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (stop_slot == s[SLOT_INDEX_W-1:0]) stop_slot_valid = slot_valid[s];
    end
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      if (stop_context == c[CONTEXT_W-1:0]) begin
        stop_context_held = context_state[c*STATE_W+:STATE_W] == CONTEXT_ENDED ||
            context_state[c*STATE_W+:STATE_W] == CONTEXT_DEFERRED;
      end
    end
  end

  // CONTEXT PHASES
  // A list end, a discard and the release for a strobe that gets no list
  // first look their context up and register it, then act on it in a later
  // cycle, so the frame compares stay off the paths into the accounts. Only
  // the ledger's own steps move a context out of the states looked for. A
  // list from a build ends with the build of its choice, and a repeated list
  // with the deferred build of its choice, or else with the deferred build
  // that its list owns, as an empty record does.
  wire in_lookup_phase = in_context | in_discard | in_release;
  wire lookup = in_lookup_phase & ~looked_reg;
  wire act = in_lookup_phase & looked_reg;
  wire context_build = head_source == SOURCE_BUILD;
  wire chosen_head = chosen_valid_reg[0] & chosen_found_reg[0];
  wire repeat_deferred = head_source == SOURCE_REPEAT && chosen_head && chosen_deferred;

  reg lookup_found;
  reg [CONTEXT_W-1:0] lookup_target;

  always @* begin
    lookup_found  = drop_found;
    lookup_target = drop_context;
    if (in_context && context_build) begin
      lookup_found  = chosen_head & chosen_ended;
      lookup_target = chosen_context_reg[0];
    end else if (in_context && repeat_deferred) begin
      lookup_found  = 1'b1;
      lookup_target = chosen_context_reg[0];
    end else if (in_context) begin
      lookup_found  = end_found;
      lookup_target = end_context;
    end else if (in_discard) begin
      lookup_found  = ended_found;
      lookup_target = discard_pick;
    end
  end

  // The repeated exposure that the target context linked still holds its
  // frame. This is registered in every cycle from target_reg rather than at
  // the lookup, to keep the lookup off the frame compare. A release comes a
  // cycle after its lookup at the earliest, and a cycle later still when the
  // target moved, and neither the slots nor the contexts change in between,
  // so live_reg always belongs to the context released.
  reg [SLOT_INDEX_W-1:0] target_exposure;
  reg [     FRAME_W-1:0] target_frame;
  reg                    target_live;

  always @* begin
    target_exposure = {SLOT_INDEX_W{1'b0}};
    target_frame    = 32'd0;
    target_live     = 1'b0;
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      if (target_reg == c[CONTEXT_W-1:0]) begin
        target_exposure = context_exposure[c*SLOT_INDEX_W+:SLOT_INDEX_W];
        target_frame    = context_frame[c*FRAME_W+:FRAME_W];
      end
    end
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (target_exposure == s[SLOT_INDEX_W-1:0]) begin
        target_live = slot_valid[s] && slot_frame[s*FRAME_W+:FRAME_W] == target_frame;
      end
    end
  end

  // A discard of the current frame's build waits for the list chosen for the
  // latest strobe, which may repeat the last list and take the discarded
  // bytes as its exposure. A discard that the latest strobe passed in the
  // emitter was decided before that strobe, so the frame and list of the
  // strobe before decide instead.
  wire stop_release = in_stop & stop_in_contexts & stop_context_held;
  wire release_want = (act & found_reg & ~defer_reg) | stop_release;
  wire accounts_free = ~accounts_busy;

  // slot flags at a slot index, with the indexes past the last slot reading 0
  function slot_flag;
    input [SLOTS-1:0] flags;
    input [SLOT_INDEX_W-1:0] index;
    integer a;
    begin
      slot_flag = 1'b0;
      for (a = 0; a < SLOTS; a = a + 1) begin
        if (index == a[SLOT_INDEX_W-1:0]) slot_flag = flags[a];
      end
    end
  endfunction

  wire list_slot_busy = slot_flag(outcome_slot_busy, list_slot_reg);
  wire list_slot_closing = slot_flag(slot_closing, list_slot_reg);
  wire release_go = accounts_free & ~release_wait & ~(|release_linked & slot_flag(
      outcome_slot_busy, release_exposure
  ));

  // BLOCKING
  wire record_entry_busy = commit_valid && commit_slot == list_slot_reg && |(commit_select & head_entry);
  wire record_go = ~(list_slot_valid_reg & first_tag) | (~record_entry_busy & accounts_free);
  wire check_go = ~list_live | (~copy_busy & ~list_slot_busy & accounts_free);
  wire close_here = list_live && list_slot_reg == close_target;
  wire close_go = close_here | (~outcome_busy & ~copy_busy & ~accounts_busy);
  wire evict_go = ~outcome_busy & ~copy_busy & ~accounts_busy;
  wire stop_go = ~outcome_busy & ~copy_busy & ~accounts_busy;

  reg phase_go;

  always @* begin
    phase_go = 1'b1;
    if (in_record) begin
      phase_go = record_go;
    end else if (in_check) begin
      phase_go = check_go;
    end else if (evict_act) begin
      phase_go = evict_go;
    end else if (in_stop) begin
      phase_go = stop_go & ~(stop_release & release_wait);
    end else if (release_want) begin
      phase_go = release_go;
    end else if (in_close) begin
      phase_go = close_go;
    end
  end

  // A step ends a phase. A lookup that found something to act on, the act of
  // a release, a close or a give-up, which repeat until nothing is left, and
  // every stop step but the last do not.
  wire go = phase_found & phase_go;
  wire step = go & ~(lookup & (lookup_found | ~in_release)) & ~(act & in_release) & ~in_close &
      ~evict_age & ~evict_lookup & ~evict_act & ~(in_stop & ~stop_at_end);
  wire close_step = go & in_close;

  // The entry leaves with its last fixed phase. A strobe entry leaves in the
  // cycle after its close loop ends, when no phase is left.
  wire [PHASES-1:0] fixed_after = fixed_phases & ~(phase | (phase - 1'b1));
  wire leave_with_step = step && !head_strobe && !(|fixed_after);
  wire stop_step_go = go & in_stop;
  assign head_pop = head_valid & (~phase_found | leave_with_step);

  // COMMANDS
  wire record_step = go & in_record;
  wire record_first = record_step & first_tag & list_slot_valid_reg;
  assign copy_source_valid = list_repeat_reg ? last_valid : list_context_valid_reg;

  assign take_valid = record_first & list_context_valid_reg;
  assign take_context = list_context_reg;
  assign take_select = head_entry;
  assign take_link = list_repeat_reg;
  assign take_exposure = list_slot_reg;

  assign first_valid = record_first;
  assign first_slot = list_slot_reg;
  assign first_select = head_entry;
  assign first_bytes = list_context_valid_reg ? take_bytes : {FRAME_BYTES_W{1'b0}};
  assign first_stale = list_context_valid_reg & take_stale;

  // A record of a list from a build is read even with no exposure slot, so
  // that its bytes still cap the tag in a later repeated list.
  assign read_enable = record_step & copy_source_valid;
  assign read_last = list_repeat_reg;
  assign read_context = list_context_reg;
  assign read_index = head_index;
  assign read_slot = head_tag;

  assign allocate_valid = step & in_open & ~slot_match_found & slot_free_found;
  assign allocate_slot = slot_free;
  assign allocate_frame = head_sent_frame;

  assign check_valid = go & in_check & list_live & ~list_slot_closing;
  assign check_slot = list_slot_reg;

  // A list whose frame a strobe closed before its first record opens with its
  // slot closing, so the frame closes at the list's end.
  wire open_slot_found = slot_match_found | slot_free_found;
  wire [SLOT_INDEX_W-1:0] open_slot = slot_match_found ? slot_match : slot_free;
  wire open_closing = step & in_open & open_slot_found & chosen_valid_reg[0] & chosen_aged_reg[0];

  assign closing_valid = (close_step & close_here) | open_closing;
  assign closing_slot  = in_open ? open_slot : close_target;

  // a slot whose closure waited for its list closes at the list end
  wire close_at_end = go & in_check & list_live & list_slot_closing;
  wire close_at_strobe = close_step & ~close_here;
  wire close_evicted = go & evict_act;
  wire close_stopped = stop_step_go & stop_in_slots & stop_slot_valid;
  assign close_valid = close_at_end | close_at_strobe | close_evicted | close_stopped;
  assign close_quiet = close_evicted | close_stopped;  // no timeout is counted
  assign close_slot = close_at_end ? list_slot_reg :
      (close_evicted ? evict_target : (close_stopped ? stop_slot : close_target));
  assign backlog_flush = stop_step_go & stop_at_end;
  assign keep_enable = record_step & ~list_repeat_reg;
  assign last_clear = backlog_flush;

  // The context to release is always target_reg. A stop steps it through
  // the contexts one step ahead, so the build contexts pick their totals a
  // cycle early.
  wire [CONTEXT_W-1:0] stop_next_step = stop_step[CONTEXT_W-1:0] + 1'b1;
  reg  [CONTEXT_W-1:0] target_next;

  always @* begin
    target_next = target_reg;
    if (go && lookup && (lookup_found || !in_release)) begin
      target_next = lookup_target;
    end else if (stop_step_go && !stop_at_end) begin
      target_next = stop_next_step - SLOTS[CONTEXT_W-1:0];
    end
  end

  // CHOSEN LISTS
  // A choice binds a repeated list to the build of its strobe, which the
  // strobe phase registered, and brings the build of a list from a build
  // from the intake. A list end lets its choice go, and a released build
  // leaves every choice and binding that took it. A choice queued behind a
  // stop belongs to the stopped run, and its build may already be flushed,
  // so it is left out.
  wire                 choice_repeat = head_choice_source == SOURCE_REPEAT;
  wire                 choice_empty = head_choice_source == SOURCE_EMPTY;
  wire                 choice_bound = head_choice_late ? bind_valid_reg[1] : bind_valid_reg[0];
  wire [CONTEXT_W-1:0] choice_bind = head_choice_late ? bind_context_reg[1] : bind_context_reg[0];
  wire [  FRAME_W-1:0] choice_frame = head_choice_late ? bind_frame_reg[1] : bind_frame_reg[0];
  wire                 chosen_push = go & in_choice & strobed_reg;
  wire                 chosen_pop = go & act & in_context;
  wire                 chosen_slot = chosen_valid_reg[0];  // entry that a push fills
  wire                 late_step = go & in_late;

  wire                 release_step = go & release_want;
  assign release_valid = release_step;
  assign release_context = target_reg;
  assign release_pick = target_next;
  assign defer_valid = go & act & found_reg & defer_reg;
  assign defer_context = target_reg;

  // A passed discard that is deferred leaves the latest strobe's binding and
  // its repeated list, as a release does.
  wire passed_defer = defer_valid & head_discard_passed;

  reg [1:0] chosen_lost;  // the release takes the build of the choice
  reg [1:0] chosen_late;  // a repeated list of the latest strobe takes the late build

  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      chosen_lost[i] = (release_step || (passed_defer && chosen_latest_reg[i])) &&
          chosen_context_reg[i] == target_reg;
      chosen_late[i] = late_step && chosen_valid_reg[i] && chosen_latest_reg[i] &&
          chosen_repeat_reg[i];
    end
  end

  wire [1:0] chosen_found_kept = (chosen_found_reg & ~chosen_lost) | chosen_late;

  // OWNER OF A DEFERRED BUILD
  // A deferred build that a chosen repeated list takes waits for that list.
  // Any other waits for the list chosen for the latest strobe, which may not
  // be chosen yet, or for a passed discard that of the strobe before.
  reg [1:0] defer_owner;
  reg [1:0] repeat_holds;

  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      repeat_holds[i] = chosen_valid_reg[i] && chosen_found_reg[i] && chosen_repeat_reg[i] &&
          chosen_context_reg[i] == target_reg && !(head_discard_passed && chosen_latest_reg[i]);
    end
    if (repeat_holds[0]) begin
      defer_owner = OWNER_CHOSEN0;
    end else if (repeat_holds[1]) begin
      defer_owner = OWNER_CHOSEN1;
    end else if (head_discard_passed) begin
      if (chosen_valid_reg[1] && chosen_previous_reg[1]) begin
        defer_owner = OWNER_CHOSEN1;
      end else if (chosen_valid_reg[0] && chosen_previous_reg[0]) begin
        defer_owner = OWNER_CHOSEN0;
      end else begin
        defer_owner = OWNER_PREVIOUS;
      end
    end else if (chosen_valid_reg[1] && chosen_latest_reg[1]) begin
      defer_owner = OWNER_CHOSEN1;
    end else if (chosen_valid_reg[0] && chosen_latest_reg[0]) begin
      defer_owner = OWNER_CHOSEN0;
    end else begin
      defer_owner = OWNER_LATEST;
    end
  end

  // LATE BUILDS
  // A build of the latest strobe's frame that started after the strobe phase
  // becomes that strobe's binding and the build of a repeated list chosen for
  // it. The entries that the list has tagged already are linked to the
  // build, so that its bytes join their exposure when it is released.
  wire late_list = list_latest_reg & list_repeat_reg;

  assign link_valid = late_step & late_list & list_slot_valid_reg;
  assign link_context = head_late_build;
  assign link_select = seen_reg;
  assign link_exposure = list_slot_reg;

  assign add_valid = release_step & |release_linked;
  assign add_select = release_exposure_select;
  assign add_live = live_reg;
  assign add_mask = release_linked;
  assign add_bytes = release_bytes;
  assign add_stale = release_stale;

  assign copy_record = record_step & list_slot_valid_reg;

  assign list_open = list_live;
  assign list_slot = list_slot_reg;

  // RELEASED BYTES OUTSIDE ANY EXPOSURE
  always @* begin
    move_backlog = {(FH_ALLOCS * FRAME_BYTES_W) {1'b0}};
    move_flush   = {(FH_ALLOCS * FRAME_BYTES_W) {1'b0}};
    for (i = 0; i < FH_ALLOCS; i = i + 1) begin
      if (release_step && !release_linked[i]) begin
        if (release_stale[i]) begin
          move_flush[i*FRAME_BYTES_W+:FRAME_BYTES_W] = release_bytes[i*FRAME_BYTES_W+:FRAME_BYTES_W];
        end else begin
          move_backlog[i*FRAME_BYTES_W+:FRAME_BYTES_W] = release_bytes[i*FRAME_BYTES_W+:FRAME_BYTES_W];
        end
      end
    end
  end

  // STATE UPDATE
  always @(posedge clk) begin
    if (!rst_n) begin
      list_open_reg          <= 1'b0;
      list_repeat_reg        <= 1'b0;
      list_latest_reg        <= 1'b0;
      list_slot_valid_reg    <= 1'b0;
      list_slot_reg          <= {SLOT_INDEX_W{1'b0}};
      list_context_valid_reg <= 1'b0;
      list_context_reg       <= {CONTEXT_W{1'b0}};
      seen_reg               <= {FH_ALLOCS{1'b0}};
      current_reg            <= 32'd0;
      strobed_reg            <= 1'b0;
      pending_reg            <= 1'b0;
      pending_previous_reg   <= 1'b0;
      close_flags_reg        <= {SLOTS{1'b0}};
      phase_done_reg         <= {PHASES{1'b0}};
      looked_reg             <= 1'b0;
      found_reg              <= 1'b0;
      target_reg             <= {CONTEXT_W{1'b0}};
      defer_reg              <= 1'b0;
      live_reg               <= 1'b0;
      bind_valid_reg         <= 2'b00;
      chosen_valid_reg       <= 2'b00;
      chosen_repeat_reg      <= 2'b00;
      chosen_found_reg       <= 2'b00;
      chosen_latest_reg      <= 2'b00;
      chosen_previous_reg    <= 2'b00;
      chosen_aged_reg        <= 2'b00;
      chosen_context_reg[0]  <= {CONTEXT_W{1'b0}};
      chosen_context_reg[1]  <= {CONTEXT_W{1'b0}};
      chosen_frame_reg[0]    <= 32'd0;
      chosen_frame_reg[1]    <= 32'd0;
      bind_aged_reg          <= 1'b0;
      stop_step_reg          <= {STOP_W{1'b0}};
      evict_aged_reg         <= 1'b0;
      evict_looked_reg       <= 1'b0;
      evict_flags_reg        <= {SLOTS{1'b0}};
      bind_frame_reg[0]      <= 32'd0;
      bind_frame_reg[1]      <= 32'd0;
      bind_context_reg[0]    <= {CONTEXT_W{1'b0}};
      bind_context_reg[1]    <= {CONTEXT_W{1'b0}};
      owner_reg              <= {CONTEXTS{OWNER_CHOSEN0}};
    end else begin
      if (head_pop) begin
        phase_done_reg <= {PHASES{1'b0}};
      end else if (step) begin
        phase_done_reg <= phase_done_reg | phase | (phase - 1'b1);
      end

      if (go && evict_age) begin
        evict_aged_reg <= 1'b1;
      end else if (go && evict_lookup) begin
        evict_looked_reg <= 1'b1;
        evict_flags_reg  <= future;
      end else if (go && evict_act) begin
        evict_flags_reg[evict_target] <= 1'b0;
      end else if (step && in_open) begin
        evict_aged_reg   <= 1'b0;
        evict_looked_reg <= 1'b0;
      end

      if (stop_step_go) begin
        stop_step_reg <= stop_at_end ? {STOP_W{1'b0}} : stop_step_reg + 1'b1;
      end

      target_reg <= target_next;
      live_reg   <= target_live;

      if (go && lookup && (lookup_found || !in_release)) begin
        looked_reg <= 1'b1;
        found_reg  <= lookup_found;
        defer_reg  <= in_discard && (head_discard_passed ?
            (head_list_frame == bind_frame_reg[1] && pending_previous_reg) :
            (head_list_frame == current_reg && pending_reg));
      end else if (go && act) begin
        looked_reg <= 1'b0;
      end

      if (step && in_open) begin
        list_open_reg          <= 1'b1;
        list_repeat_reg        <= head_repeat;
        list_latest_reg        <= chosen_valid_reg[0] & chosen_latest_reg[0];
        list_slot_valid_reg    <= open_slot_found;
        list_slot_reg          <= open_slot;
        list_context_valid_reg <= chosen_head;
        list_context_reg       <= chosen_context_reg[0];
        seen_reg               <= {FH_ALLOCS{1'b0}};
      end

      if ((release_step || (passed_defer && list_latest_reg)) && list_context_reg == target_reg) begin
        list_context_valid_reg <= 1'b0;
      end

      if (late_step && late_list) begin
        list_context_valid_reg <= 1'b1;
        list_context_reg       <= head_late_build;
      end

      if (record_step) begin
        seen_reg <= seen_reg | head_entry;
      end

      if (go && in_check) begin
        list_open_reg <= 1'b0;
      end

      // chosen lists
      if (chosen_push) begin
        chosen_valid_reg[chosen_slot]    <= 1'b1;
        chosen_repeat_reg[chosen_slot]   <= choice_repeat;
        chosen_found_reg[chosen_slot]    <= choice_repeat ? choice_bound :
            (head_choice_found & ~choice_empty);
        chosen_context_reg[chosen_slot]  <= choice_repeat ? choice_bind : head_choice_build;
        chosen_latest_reg[chosen_slot]   <= ~head_choice_late;
        chosen_previous_reg[chosen_slot] <= head_choice_late;
        chosen_frame_reg[chosen_slot]    <= choice_frame;
        chosen_aged_reg[chosen_slot]     <= head_choice_late & bind_aged_reg;
      end else if (chosen_pop) begin
        chosen_valid_reg      <= {1'b0, chosen_valid_reg[1]};
        chosen_repeat_reg     <= {1'b0, chosen_repeat_reg[1]};
        chosen_found_reg      <= {1'b0, chosen_found_kept[1]};
        chosen_latest_reg     <= {1'b0, chosen_latest_reg[1]};
        chosen_previous_reg   <= {1'b0, chosen_previous_reg[1]};
        chosen_aged_reg       <= {1'b0, chosen_aged_reg[1]};
        chosen_context_reg[0] <= chosen_context_reg[1];
        chosen_frame_reg[0]   <= chosen_frame_reg[1];
      end else begin
        chosen_found_reg <= chosen_found_kept;
        for (i = 0; i < 2; i = i + 1) begin
          if (chosen_late[i]) begin
            chosen_context_reg[i] <= head_late_build;
          end
        end
      end

      if (go && act && in_context && chosen_valid_reg[0] && chosen_latest_reg[0]) begin
        pending_reg <= 1'b0;
      end

      // A strobe that gets no list is chosen after the strobe that passes it.
      if ((go && act && in_context && chosen_valid_reg[0] && chosen_previous_reg[0]) ||
          (go && in_release && head_choice_late)) begin
        pending_previous_reg <= 1'b0;
      end

      // owners of deferred builds
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        if (defer_valid && defer_context == c[CONTEXT_W-1:0]) begin
          owner_reg[c*2+:2] <= defer_owner;
        end else if (go && in_strobe && owner_reg[c*2+:2] == OWNER_LATEST) begin
          owner_reg[c*2+:2] <= OWNER_PREVIOUS;
        end else if (chosen_push && owner_reg[c*2+:2] == choice_owner) begin
          owner_reg[c*2+:2] <= chosen_slot ? OWNER_CHOSEN1 : OWNER_CHOSEN0;
        end else if (chosen_pop && owner_reg[c*2+:2] == OWNER_CHOSEN1) begin
          owner_reg[c*2+:2] <= OWNER_CHOSEN0;
        end
      end

      // bindings
      for (i = 0; i < 2; i = i + 1) begin
        if (release_step && bind_context_reg[i] == target_reg) begin
          bind_valid_reg[i] <= 1'b0;
        end
      end

      if (passed_defer && bind_context_reg[0] == target_reg) begin
        bind_valid_reg[0] <= 1'b0;
      end

      if (late_step) begin
        bind_valid_reg[0]   <= 1'b1;
        bind_context_reg[0] <= head_late_build;
      end

      if (go && in_strobe) begin
        current_reg          <= head_strobe_frame;
        strobed_reg          <= 1'b1;
        pending_reg          <= 1'b1;
        pending_previous_reg <= pending_reg;
        close_flags_reg      <= close_flags_next;
        bind_valid_reg       <= {bind_valid_reg[0], strobe_context_found};
        bind_frame_reg[0]    <= head_strobe_frame;
        bind_frame_reg[1]    <= bind_frame_reg[0];
        bind_context_reg[0]  <= strobe_context;
        bind_context_reg[1]  <= bind_context_reg[0];
        bind_aged_reg        <= held_closed[2];
        list_latest_reg      <= 1'b0;
        chosen_latest_reg    <= 2'b00;
        chosen_previous_reg  <= chosen_latest_reg;
        chosen_aged_reg      <= chosen_aged_reg | (chosen_valid_reg & held_closed[1:0]);
      end

      if (close_step) begin
        close_flags_reg[close_target] <= 1'b0;
      end

      // a stop leaves no list, strobe or binding behind
      if (stop_step_go && stop_at_end) begin
        list_open_reg        <= 1'b0;
        list_latest_reg      <= 1'b0;
        strobed_reg          <= 1'b0;
        pending_reg          <= 1'b0;
        pending_previous_reg <= 1'b0;
        close_flags_reg      <= {SLOTS{1'b0}};
        bind_valid_reg       <= 2'b00;
        chosen_valid_reg     <= 2'b00;
      end
    end
  end

endmodule
