// Ledger lookups of build contexts and exposure slots by frame for the list sequencing.

`include "dsc_widths.vh"
`include "dsc_ledger_widths.vh"

module dsc_ledger_lookup #(
    parameter integer CONTEXTS = 6,
    parameter integer OUTCOME_FRAMES = 4
) (
    // Build contexts
    input wire [CONTEXTS*`DSC_LEDGER_STATE_W-1:0] context_state,
    input wire [CONTEXTS*`DSC_FRAME_W-1:0] context_frame,
    input wire [CONTEXTS*CONTEXTS-1:0] context_older,

    // Exposure slots
    input wire [                   OUTCOME_FRAMES:0] slot_valid,
    input wire [(OUTCOME_FRAMES+1)*`DSC_FRAME_W-1:0] slot_frame,
    input wire [                   OUTCOME_FRAMES:0] slot_closing,

    // Frames of the queue head and the sequencing state
    input wire [    `DSC_FRAME_W-1:0] sent_frame,
    input wire [    `DSC_FRAME_W-1:0] list_frame,
    input wire [    `DSC_FRAME_W-1:0] strobe_frame,
    input wire [$clog2(CONTEXTS)-1:0] chosen_context,  // of the oldest list chosen and not ended
    input wire [        CONTEXTS-1:0] held_build,      // builds that chosen lists are sent from
    input wire [        CONTEXTS-1:0] end_owned,       // deferred for the oldest chosen list
    input wire [        CONTEXTS-1:0] drop_owned,      // deferred for a strobe that gets no list
    input wire [    OUTCOME_FRAMES:0] close_flags,
    input wire [    OUTCOME_FRAMES:0] evict_flags,

    // Slot frame ages: strobe frame less slot frame, and slot frame less
    // current frame
    input wire [(OUTCOME_FRAMES+1)*`DSC_FRAME_W-1:0] strobe_age,
    input wire [(OUTCOME_FRAMES+1)*`DSC_FRAME_W-1:0] ahead,

    // Contexts
    output reg                         chosen_ended,      // chosen build ended for a list end
    output reg                         chosen_deferred,   // chosen build deferred for a list end
    output wire                        ended_found,       // ended build of a discard
    output wire [$clog2(CONTEXTS)-1:0] discard_context,
    output wire                        end_found,         // deferred build of a list end
    output wire [$clog2(CONTEXTS)-1:0] end_context,
    output wire                        drop_found,        // deferred build of a strobe with no list
    output wire [$clog2(CONTEXTS)-1:0] drop_context,
    output wire                        strobe_found,      // build of a strobe's frame
    output wire [$clog2(CONTEXTS)-1:0] strobe_context,

    // Slots
    output reg                                slot_match_found,
    output reg [$clog2(OUTCOME_FRAMES+1)-1:0] slot_match,
    output reg                                slot_free_found,
    output reg [$clog2(OUTCOME_FRAMES+1)-1:0] slot_free,
    output reg                                close_found,
    output reg [$clog2(OUTCOME_FRAMES+1)-1:0] close_target,
    output reg [            OUTCOME_FRAMES:0] close_flags_next,
    output reg [            OUTCOME_FRAMES:0] future,
    output reg                                evict_found,
    output reg [$clog2(OUTCOME_FRAMES+1)-1:0] evict_target
);

  `include "dsc_defs.vh"

  localparam integer SLOTS = OUTCOME_FRAMES + 1;
  localparam integer SLOT_INDEX_W = $clog2(SLOTS);
  localparam integer CONTEXT_W = $clog2(CONTEXTS);
  localparam integer STATE_W = `DSC_LEDGER_STATE_W;
  localparam [FRAME_W-1:0] AGE_LIMIT = OUTCOME_FRAMES;

  // CONTEXT STATES, AS IN THE BUILD CONTEXTS
  localparam [STATE_W-1:0] CONTEXT_BUILDING = 2'd1;
  localparam [STATE_W-1:0] CONTEXT_ENDED = 2'd2;
  localparam [STATE_W-1:0] CONTEXT_DEFERRED = 2'd3;

  integer c;
  integer s;

  // CONTEXT CANDIDATES
  // A deferred build was discarded before the strobe, so a strobe binds
  // only a build in progress or ended.
  reg [CONTEXTS-1:0] list_ended;
  reg [CONTEXTS-1:0] end_deferred;
  reg [CONTEXTS-1:0] drop_deferred;
  reg [CONTEXTS-1:0] strobe_live;

  always @* begin
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      list_ended[c] = context_frame[c*FRAME_W+:FRAME_W] == list_frame &&
          context_state[c*STATE_W+:STATE_W] == CONTEXT_ENDED && !held_build[c];
      end_deferred[c] = context_state[c*STATE_W+:STATE_W] == CONTEXT_DEFERRED && end_owned[c];
      drop_deferred[c] = context_state[c*STATE_W+:STATE_W] == CONTEXT_DEFERRED && drop_owned[c];
      strobe_live[c] = context_frame[c*FRAME_W+:FRAME_W] == strobe_frame &&
          (context_state[c*STATE_W+:STATE_W] == CONTEXT_BUILDING ||
           context_state[c*STATE_W+:STATE_W] == CONTEXT_ENDED);
    end
  end

  // After a resync to an earlier number two ended builds can share a frame.
  // A discard takes the older one that no chosen list is sent from, and a
  // strobe binds the newer one.
  function [CONTEXTS-1:0] newest;
    input [CONTEXTS-1:0] candidates;
    input [CONTEXTS*CONTEXTS-1:0] older;
    integer a;
    integer b;
    begin
      newest = candidates;
      for (a = 0; a < CONTEXTS; a = a + 1) begin
        for (b = 0; b < CONTEXTS; b = b + 1) begin
          if (candidates[b] && older[a*CONTEXTS+b]) newest[a] = 1'b0;
        end
      end
    end
  endfunction

  function [CONTEXTS-1:0] oldest;
    input [CONTEXTS-1:0] candidates;
    input [CONTEXTS*CONTEXTS-1:0] older;
    integer a;
    integer b;
    begin
      oldest = candidates;
      for (a = 0; a < CONTEXTS; a = a + 1) begin
        for (b = 0; b < CONTEXTS; b = b + 1) begin
          if (candidates[b] && older[b*CONTEXTS+a]) oldest[a] = 1'b0;
        end
      end
    end
  endfunction

  function [CONTEXT_W-1:0] index_of;
    input [CONTEXTS-1:0] bits;
    integer a;
    begin
      index_of = {CONTEXT_W{1'b0}};
      for (a = CONTEXTS - 1; a >= 0; a = a - 1) begin
        if (bits[a]) index_of = a[CONTEXT_W-1:0];
      end
    end
  endfunction

  assign ended_found      = |list_ended;
  assign discard_context  = index_of(oldest(list_ended, context_older));
  assign end_found        = |end_deferred;
  assign end_context      = index_of(end_deferred);
  assign drop_found       = |drop_deferred;
  assign drop_context     = index_of(drop_deferred);
  assign strobe_found     = |strobe_live;
  assign strobe_context   = index_of(newest(strobe_live, context_older));

  // BUILD OF THE OLDEST CHOSEN LIST
  // A release takes the build from every choice that holds it, so the
  // context of a choice still holds that build and its state says the rest.
  reg [STATE_W-1:0] chosen_state;

  always @* begin
    chosen_state = {STATE_W{1'b0}};
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      if (chosen_context == c[CONTEXT_W-1:0]) begin
        chosen_state = context_state[c*STATE_W+:STATE_W];
      end
    end
    chosen_ended = chosen_state == CONTEXT_ENDED;
    chosen_deferred = chosen_state == CONTEXT_DEFERRED;
  end

  // SLOTS
  always @* begin
    slot_match_found = 1'b0;
    slot_match       = {SLOT_INDEX_W{1'b0}};
    slot_free_found  = 1'b0;
    slot_free        = {SLOT_INDEX_W{1'b0}};
    close_found      = 1'b0;
    close_target     = {SLOT_INDEX_W{1'b0}};
    evict_found      = 1'b0;
    evict_target     = {SLOT_INDEX_W{1'b0}};
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (slot_valid[s] && !slot_closing[s] && slot_frame[s*FRAME_W+:FRAME_W] == sent_frame) begin
        slot_match_found = 1'b1;
        slot_match       = s[SLOT_INDEX_W-1:0];
      end
      if (!slot_valid[s]) begin
        slot_free_found = 1'b1;
        slot_free       = s[SLOT_INDEX_W-1:0];
      end
      if (close_flags[s]) begin
        close_found  = 1'b1;
        close_target = s[SLOT_INDEX_W-1:0];
      end
      if (evict_flags[s]) begin
        evict_found  = 1'b1;
        evict_target = s[SLOT_INDEX_W-1:0];
      end
      // the signed n - f, so the frames after n stay open
      close_flags_next[s] = slot_valid[s] && !strobe_age[s*FRAME_W+FRAME_W-1] &&
          (strobe_age[s*FRAME_W+:FRAME_W] > AGE_LIMIT);
      future[s] = slot_valid[s] && !slot_closing[s] && !ahead[s*FRAME_W+FRAME_W-1] &&
          (ahead[s*FRAME_W+:FRAME_W] != 32'd0);
    end
  end

endmodule
