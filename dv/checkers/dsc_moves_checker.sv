`include "dsc_widths.vh"

module dsc_moves_checker #(
    parameter int MOVES_BOUND = 256,
    parameter int CONTEXTS = 6
) (
    input logic       clk,
    input logic       rst_n,
    input logic       strobe_event,
    input logic       request_ready,
    input logic       request_go,
    input logic       ledger_settled,
    input logic       reports_idle,
    input logic [1:0] ready_dropped,
    input logic       build_dropped,
    input logic       list_end,
    input logic [2:0] discard_pending,
    input logic [2:0] discard_passed,   // a strobe came while the slot waited
    input logic       discard_shown,
    input logic       shown_passed,
    input logic       list_end_held,
    input logic       queue_push,
    input logic       queue_stored,
    input logic       queue_head,

    // List choices and the lists that follow them
    input logic                          running,
    input logic [      `DSC_FRAME_W-1:0] strobe_frame,
    input logic                          list_choice_valid,
    input logic [      `DSC_FRAME_W-1:0] list_choice_frame,
    input logic [`DSC_LIST_SOURCE_W-1:0] list_choice_source,
    input logic                          begin_list,
    input logic                          sent_valid,
    input logic [      `DSC_FRAME_W-1:0] sent_frame,
    input logic [      `DSC_FLAGS_W-1:0] sent_flags,
    input logic                          list_done,
    input logic [      `DSC_FRAME_W-1:0] list_frame,
    input logic [`DSC_LIST_SOURCE_W-1:0] list_source,
    input logic                          sent_ready,

    // Builds in the emitter's buffers and the ledger's contexts
    input logic                             build_start,
    input logic                             buffer_taken,     // the build gets a buffer
    input logic                             buffer_started,   // and this one
    input logic                             context_taken,    // the build gets a context
    input logic [     $clog2(CONTEXTS)-1:0] context_started,  // and this one
    input logic                             begin_build,
    input logic                             begin_buffer,
    input logic [           CONTEXTS*2-1:0] context_state,
    input logic [CONTEXTS*`DSC_FRAME_W-1:0] context_frame,
    input logic [     $clog2(CONTEXTS)-1:0] choice_context    // the intake's pick
);

  `include "dsc_checker_reset.svh"

  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  default disable iff (!rst_n || reset_edge || !reset_done);

  logic emitter_owes;
  logic ledger_owes;

  assign emitter_owes = discard_pending != '0 || discard_shown || list_end_held;
  assign ledger_owes  = queue_stored || queue_head;

  // FLAGS
  assert_idle_flag :
  assert property (reports_idle == !emitter_owes)
  else $error("reports_idle disagrees with the emitter's discard slots and report registers");

  assert_settled_flag :
  assert property (ledger_settled == !ledger_owes)
  else $error("ledger_settled disagrees with the ledger's event queue");

  // Every event that the emitter raises, and every event that the ledger
  // takes, clears its flag from the next cycle on.
  assert_idle_falls :
  assert property (ready_dropped != '0 || build_dropped || list_end |=> !reports_idle)
  else $error("a discard or list end raised with reports_idle high in the next cycle");

  assert_settled_falls :
  assert property (queue_push |=> !ledger_settled)
  else $error("a ledger event taken with ledger_settled high in the next cycle");

  // ORDER AT THE REQUEST
  // The request comes neither in the cycle of a strobe's own events nor
  // while any event raised in an earlier cycle is still on its way to the
  // accounts, so the regrant of the build holds every byte move owed before it.
  assert_request_after_strobe :
  assert property (strobe_event |-> !request_go)
  else $error("build requested in the cycle of the strobe's own events");

  assert_request_after_moves :
  assert property (request_go |-> !emitter_owes && !ledger_owes && ready_dropped == '0 &&
                   !build_dropped)
  else $error("build requested while the emitter or the ledger still owed byte moves");

  // DISCARDS PASSED BY A STROBE
  // The ledger judges a passed discard by the strobe before the latest, so
  // no second strobe may pass a discard that still waits in the emitter.
  assert_one_strobe_passes :
  assert property (strobe_event |-> (discard_pending & discard_passed) == '0 &&
                   !(discard_shown && shown_passed && !sent_ready))
  else $error("a second strobe passed a discard waiting in the emitter");

  cover property (discard_shown && shown_passed && sent_ready);

  // WAIT BOUND
  int wait_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || !request_ready || request_go) wait_cycles <= 0;
    else wait_cycles <= wait_cycles + 1;
  end

  assert_wait_bound :
  assert property (wait_cycles <= MOVES_BOUND)
  else $error("build waited more than %0d cycles for owed byte moves", MOVES_BOUND);

  // LIST CHOICES
  // The ledger queues every choice in the cycle after its report, and counts
  // it late when a strobe came in the report cycle or the one before. A late
  // choice answers the strobe before the newest, so the choice must be
  // reported two cycles or more after its own strobe, and no other strobe
  // may come between them before the two cycles ahead of the report.
  localparam logic [1:0] SOURCE_BUILD = 2'd0;
  localparam logic [1:0] SOURCE_REPEAT = 2'd1;
  localparam logic [1:0] SOURCE_EMPTY = 2'd2;
  localparam logic [1:0] CONTEXT_ENDED = 2'd2;
  localparam int FLAG_PINNED = 0;
  localparam int FLAG_REPEAT = 4;

  typedef struct packed {
    logic [`DSC_FRAME_W-1:0] frame;
    logic [63:0]             cycle;
    logic [63:0]             number;  // strobes before it since reset
  } strobe_t;

  typedef struct packed {
    logic [`DSC_FRAME_W-1:0] frame;
    logic [1:0]              source;
    logic [63:0]             cycle;
  } chosen_t;

  logic [63:0] cycle_count;
  logic [63:0] strobes_seen;
  logic strobe_last;
  logic begin_unreported;  // a list began and its choice is not yet reported
  strobe_t strobes_unchosen[$];
  chosen_t lists_begun[$];  // lists whose end is not yet taken, oldest first

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count <= '0;
      strobes_seen <= '0;
      strobe_last <= 1'b0;
      begin_unreported <= 1'b0;
      strobes_unchosen.delete();
      lists_begun.delete();
    end else begin
      cycle_count <= cycle_count + 1;
      strobe_last <= strobe_event;
      if (begin_list) begin_unreported <= 1'b1;
      else if (list_choice_valid) begin_unreported <= 1'b0;
      if (strobe_event) strobes_seen <= strobes_seen + 1;

      if (list_choice_valid && strobes_unchosen.size() != 0) void'(strobes_unchosen.pop_front());
      if (strobe_event && running) begin
        strobes_unchosen.push_back('{frame: strobe_frame, cycle: cycle_count,
                                   number: strobes_seen});
      end

      if (list_done && sent_ready && lists_begun.size() != 0) void'(lists_begun.pop_front());
      if (list_choice_valid && begin_unreported) begin
        lists_begun.push_back('{frame: list_choice_frame, source: list_choice_source,
                              cycle: cycle_count});
      end
    end
  end

  logic           choice_strobe_found;
  strobe_t        choice_strobe;
  logic    [63:0] strobes_between;  // after the choice's own strobe, up to the report
  logic           choice_late;
  logic           choice_begins;  // a list from a build or a repeat
  logic           list_found;
  chosen_t        list_chosen;

  always_comb begin
    choice_strobe_found = strobes_unchosen.size() != 0;
    choice_strobe       = choice_strobe_found ? strobes_unchosen[0] : '0;
    strobes_between     = strobes_seen - choice_strobe.number - 1 + 64'(strobe_event);
    choice_late         = strobe_event || strobe_last;
    choice_begins       = list_choice_source == SOURCE_BUILD || list_choice_source == SOURCE_REPEAT;
    list_found          = lists_begun.size() != 0;
    list_chosen         = list_found ? lists_begun[0] : '0;
  end

  assert_choice_after_strobe :
  assert property (list_choice_valid |-> choice_strobe_found &&
                   list_choice_frame == choice_strobe.frame &&
                   cycle_count >= choice_strobe.cycle + 2)
  else
    $error(
        "list choice for frame %0d in cycle %0d, its strobe (frame %0d) in cycle %0d",
        $sampled(list_choice_frame),
        $sampled(cycle_count),
        $sampled(choice_strobe.frame),
        $sampled(choice_strobe.cycle)
    );

  assert_choice_late_right :
  assert property (list_choice_valid && choice_strobe_found |-> strobes_between == 64'(choice_late))
  else
    $error(
        "list choice for frame %0d classed late %0b with %0d later strobes",
        $sampled(list_choice_frame),
        $sampled(choice_late),
        $sampled(strobes_between)
    );

  longint unsigned cp_list_choice_late_hits = 0;

  cp_list_choice_late :
  cover property (list_choice_valid && choice_begins && choice_late)
    cp_list_choice_late_hits++;

  cover property (list_choice_valid && choice_begins &&
                  cycle_count == choice_strobe.cycle + 2);

  // LISTS AFTER THEIR CHOICES
  // A record or list end taken in the cycle after the choice shares its
  // queue entry and goes ahead of it, so both must come two cycles or more
  // after the choice. They carry its frame, and the REPEAT flag of a record
  // tells the ledger a repeat from a build.
  assert_record_after_choice :
  assert property (sent_valid && sent_ready |-> list_found &&
                   cycle_count >= list_chosen.cycle + 2 && sent_frame == list_chosen.frame &&
                   sent_flags[FLAG_REPEAT] == (list_chosen.source == SOURCE_REPEAT) &&
                   (!sent_flags[FLAG_PINNED] || list_chosen.source != SOURCE_EMPTY))
  else
    $error(
        "record of frame %0d flags %h in cycle %0d, list chosen for %0d source %0d in cycle %0d",
        $sampled(sent_frame),
        $sampled(sent_flags),
        $sampled(cycle_count),
        $sampled(list_chosen.frame),
        $sampled(list_chosen.source),
        $sampled(list_chosen.cycle)
    );

  assert_end_after_choice :
  assert property (list_done && sent_ready |-> list_found &&
                   cycle_count >= list_chosen.cycle + 2 && list_frame == list_chosen.frame &&
                   list_source == list_chosen.source)
  else
    $error(
        "list end of frame %0d source %0d in cycle %0d, list chosen for %0d source %0d in cycle %0d",
        $sampled(list_frame),
        $sampled(list_source),
        $sampled(cycle_count),
        $sampled(list_chosen.frame),
        $sampled(list_chosen.source),
        $sampled(list_chosen.cycle)
    );

  cover property (list_done && sent_ready && lists_begun.size() > 1);

  cover property (sent_valid && sent_ready && sent_flags[FLAG_PINNED] &&
                  list_chosen.source == SOURCE_REPEAT);

  // BUILD OF A CHOSEN LIST
  // A list from a build takes the newest ended build of its frame, looked up
  // in the cycle after the choice. Builds are numbered as they start and the
  // numbers followed into the emitter's buffers and the ledger's contexts, so
  // that the pick can be compared with the build the latest list from a build
  // was begun from.
  logic [            63:0] builds_started;
  logic [            63:0] buffer_build   [       2];
  logic [            63:0] context_build  [CONTEXTS];
  logic [            63:0] begun_build;
  logic                    looked_valid;
  logic [`DSC_FRAME_W-1:0] looked_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      builds_started <= '0;
      begun_build    <= '0;
      looked_valid   <= 1'b0;
    end else begin
      if (build_start) begin
        builds_started <= builds_started + 1;
        if (buffer_taken) buffer_build[buffer_started] <= builds_started + 1;
        if (context_taken) context_build[context_started] <= builds_started + 1;
      end
      if (begin_build) begun_build <= buffer_build[begin_buffer];
      looked_valid <= list_choice_valid && list_choice_source == SOURCE_BUILD;
      looked_frame <= list_choice_frame;
    end
  end

  logic [CONTEXTS-1:0] contexts_ended;
  logic [CONTEXTS-1:0] ended_of_frame;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      contexts_ended[c] = context_state[c*2+:2] == CONTEXT_ENDED;
      ended_of_frame[c] = contexts_ended[c] &&
          context_frame[c*`DSC_FRAME_W+:`DSC_FRAME_W] == looked_frame;
    end
  end

  assert_choice_build_ended :
  assert property (looked_valid |-> ended_of_frame != '0)
  else
    $error(
        "list of frame %0d chosen from a build finds no ended build of its frame",
        $sampled(looked_frame)
    );

  assert_choice_build_own :
  assert property (looked_valid && ended_of_frame != '0 |->
                   ended_of_frame[choice_context] && context_build[choice_context] == begun_build)
  else
    $error(
        "list of frame %0d begun from build %0d takes context %0d, which holds build %0d",
        $sampled(looked_frame),
        $sampled(begun_build),
        $sampled(choice_context),
        $sampled(context_build[choice_context])
    );

  cover property (looked_valid && !$onehot0(contexts_ended));

  // COVER LOG
  `include "dsc_cover_log.svh"

  final cover_log("cp_list_choice_late", cp_list_choice_late_hits);

endmodule
