// Ledger event intake: sent records, list ends, discards, strobes, list choices and stops queued in arrival order.

`include "dsc_widths.vh"
`include "dsc_ledger_widths.vh"

module dsc_ledger_intake #(
    parameter integer FH_ALLOCS   = 32,
    parameter integer MAX_SPLITS  = 16,
    parameter integer CONTEXTS    = 6,
    parameter integer QUEUE_DEPTH = 16   // a power of two
) (
    input wire clk,
    input wire rst_n,

    // Lists sent, discards and strobes
    input  wire                          sent_valid,
    input  wire [      `DSC_FRAME_W-1:0] sent_frame,
    input  wire [        `DSC_TAG_W-1:0] sent_tag,
    input  wire [      `DSC_FLAGS_W-1:0] sent_flags,
    input  wire                          list_done,
    input  wire [      `DSC_FRAME_W-1:0] list_frame,
    input  wire [`DSC_LIST_SOURCE_W-1:0] list_source,
    input  wire                          build_discard,
    input  wire                          discard_passed,
    output wire                          sent_ready,
    input  wire                          strobe_event,
    input  wire [      `DSC_FRAME_W-1:0] strobe_frame,
    input  wire                          running,

    // List chosen for each strobe
    input wire                          choice_valid,
    input wire [      `DSC_FRAME_W-1:0] choice_frame,
    input wire [`DSC_LIST_SOURCE_W-1:0] choice_source,

    // Build starts
    input wire                        build_start,
    input wire [    `DSC_FRAME_W-1:0] build_frame,
    input wire                        building_valid,
    input wire [$clog2(CONTEXTS)-1:0] building_context,

    // Build contexts
    input wire [CONTEXTS*`DSC_LEDGER_STATE_W-1:0] context_state,
    input wire [       CONTEXTS*`DSC_FRAME_W-1:0] context_frame,
    input wire [           CONTEXTS*CONTEXTS-1:0] context_older,

    // Head event, its flags low while the queue is empty
    output wire                          head_valid,
    input  wire                          head_pop,
    output wire                          head_sent,
    output wire                          head_repeat,
    output wire [   `DSC_FH_INDEX_W-1:0] head_index,
    output wire [         FH_ALLOCS-1:0] head_entry,         // the index again, one-hot
    output wire [       `DSC_SLOT_W-1:0] head_tag,
    output wire [      `DSC_FRAME_W-1:0] head_sent_frame,
    output wire                          head_done,
    output wire                          head_discard,
    output wire                          head_discard_passed,  // after a strobe it came before
    output wire [`DSC_LIST_SOURCE_W-1:0] head_source,
    output wire [      `DSC_FRAME_W-1:0] head_list_frame,
    output wire                          head_strobe,
    output wire [      `DSC_FRAME_W-1:0] head_strobe_frame,
    output wire                          head_stop,
    output wire                          head_choice,
    output wire [`DSC_LIST_SOURCE_W-1:0] head_choice_source,
    output wire                          head_choice_late,    // of the strobe before the newest
    output wire                          head_choice_found,
    output wire [  $clog2(CONTEXTS)-1:0] head_choice_build,   // of a list from a build
    output wire                          head_late,           // a build of the latest strobe's frame
    output wire [  $clog2(CONTEXTS)-1:0] head_late_build,

    output wire queue_empty,
    output wire queue_overflow
);

  `include "dsc_defs.vh"

  // SIZES
  localparam [INDEX_W-1:0] ENTRY_LIMIT = FH_ALLOCS[INDEX_W-1:0];
  localparam [TAG_SUB_W-1:0] TAG_LIMIT = MAX_SPLITS[TAG_SUB_W-1:0];
  localparam [FH_ALLOCS-1:0] ONE_ENTRY = 1;
  localparam integer QUEUE_RESERVE = 5;
  localparam integer CONTEXT_W = $clog2(CONTEXTS);
  localparam integer STATE_W = `DSC_LEDGER_STATE_W;

  // CONTEXT STATES
  localparam [STATE_W-1:0] CONTEXT_ENDED = 2'd2;

  // QUEUE ENTRY
  localparam integer E_SENT = 0;
  localparam integer E_REPEAT = 1;
  localparam integer E_INDEX_LSB = 2;  // 5 bits
  localparam integer E_TAG_LSB = 7;  // 4 bits
  localparam integer E_SENT_FRAME_LSB = 11;
  localparam integer E_DONE = 43;
  localparam integer E_DISCARD = 44;
  localparam integer E_SOURCE_LSB = 45;  // 2 bits
  localparam integer E_LIST_FRAME_LSB = 47;
  localparam integer E_STROBE = 79;
  localparam integer E_STROBE_FRAME_LSB = 80;
  localparam integer E_STOP = 112;
  localparam integer E_ENTRY_LSB = 113;
  localparam integer E_CHOICE = E_ENTRY_LSB + FH_ALLOCS;
  localparam integer E_CHOICE_SOURCE_LSB = E_CHOICE + 1;  // 2 bits
  localparam integer E_CHOICE_LATE = E_CHOICE + 3;
  localparam integer E_CHOICE_FOUND = E_CHOICE + 4;
  localparam integer E_CHOICE_CONTEXT_LSB = E_CHOICE + 5;
  localparam integer E_LATE = E_CHOICE_CONTEXT_LSB + CONTEXT_W;
  localparam integer E_LATE_CONTEXT_LSB = E_LATE + 1;
  localparam integer E_DISCARD_PASSED = E_LATE_CONTEXT_LSB + CONTEXT_W;
  localparam integer ENTRY_BITS = E_DISCARD_PASSED + 1;

  integer               a;
  integer               b;

  // LIST CHOICES
  // Every choice, a strobe that gets no list included, is queued in the cycle
  // after the emitter reports it. The newest ended build of its frame, looked
  // up in that cycle, is the build that a list from a build was chosen from.
  // A choice belongs to the latest strobe at least two cycles before its
  // report, so one queued after a strobe of the two cycles before it is late
  // and belongs to the strobe before that one.
  reg                         choice_valid_reg;
  reg     [LIST_SOURCE_W-1:0] choice_source_reg;
  reg     [      FRAME_W-1:0] choice_frame_reg;
  reg     [              1:0] strobe_recent_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      choice_valid_reg  <= 1'b0;
      strobe_recent_reg <= 2'b00;
    end else begin
      choice_valid_reg  <= choice_valid;
      strobe_recent_reg <= {strobe_recent_reg[0], strobe_event};
    end
  end

  always @(posedge clk) begin
    choice_source_reg <= choice_source;
    choice_frame_reg  <= choice_frame;
  end

  reg [ CONTEXTS-1:0] choice_ended;
  reg [ CONTEXTS-1:0] choice_newest;
  reg [CONTEXT_W-1:0] choice_context;

  always @* begin
    for (a = 0; a < CONTEXTS; a = a + 1) begin
      choice_ended[a] = context_state[a*STATE_W+:STATE_W] == CONTEXT_ENDED &&
          context_frame[a*FRAME_W+:FRAME_W] == choice_frame_reg;
    end
    choice_newest = choice_ended;
    for (a = 0; a < CONTEXTS; a = a + 1) begin
      for (b = 0; b < CONTEXTS; b = b + 1) begin
        if (choice_ended[b] && context_older[a*CONTEXTS+b]) choice_newest[a] = 1'b0;
      end
    end
    choice_context = {CONTEXT_W{1'b0}};
    for (a = CONTEXTS - 1; a >= 0; a = a - 1) begin
      if (choice_newest[a]) choice_context = a[CONTEXT_W-1:0];
    end
  end

  wire choice_found = |choice_ended;
  wire choice_late = |strobe_recent_reg;

  // LATE BUILD STARTS
  // A build whose frame is that of the latest strobe started after it,
  // because the strobe came during the build's commit switch. The build
  // belongs to that strobe, and an event of its own binds it in order with
  // the strobe and the strobe's list. The frame compare has a cycle of its
  // own behind the build_start register.
  reg                 running_reg;
  reg                 arrived_valid_reg;  // a strobe since the last stop
  reg [  FRAME_W-1:0] arrived_frame_reg;
  reg                 start_reg;
  reg [  FRAME_W-1:0] start_frame_reg;
  reg                 late_reg;
  reg [CONTEXT_W-1:0] late_context_reg;

  wire                stop = running_reg & ~running;

  always @(posedge clk) begin
    if (!rst_n) begin
      arrived_valid_reg <= 1'b0;
      start_reg         <= 1'b0;
      late_reg          <= 1'b0;
    end else begin
      if (strobe_event) begin
        arrived_valid_reg <= 1'b1;
      end else if (stop) begin
        arrived_valid_reg <= 1'b0;
      end
      start_reg <= build_start;
      late_reg  <= start_reg && building_valid && arrived_valid_reg && running &&
          start_frame_reg == arrived_frame_reg;
    end
  end

  always @(posedge clk) begin
    if (strobe_event) begin
      arrived_frame_reg <= strobe_frame;
    end
    start_frame_reg  <= build_frame;
    late_context_reg <= building_context;
  end

  // EVENT QUEUE
  // The emitter's reports wait for room, while strobes, list choices, late
  // build starts and stops cannot wait and take the entries kept back for
  // them. Strobes are at least MIN_STROBE_SPACING cycles apart. Around one
  // strobe come the choice of the strobe it passes, the choice of one list
  // begun and one late build start, and a stop comes once per run, so five
  // entries cover them. A list still ending after a stop has had its bytes
  // flushed, so its records are left out.
  wire queue_room;
  wire list_taken = list_done & queue_room;
  wire discard_taken = build_discard & queue_room;
  wire sent_relevant = sent_valid && queue_room && running && sent_flags[FLAG_PINNED] &&
      (sent_tag[TAG_W-1:TAG_SUB_W] < ENTRY_LIMIT) && (sent_tag[TAG_SUB_W-1:0] < TAG_LIMIT);
  wire queue_push = sent_relevant | list_taken | discard_taken | strobe_event | stop |
      choice_valid_reg | late_reg;

  // The entry index is decoded here and rides along, so that no decode of
  // the head follows the head register.
  wire [FH_ALLOCS-1:0] sent_entry = sent_relevant ?
      (ONE_ENTRY << sent_tag[TAG_SUB_W+FH_INDEX_W-1:TAG_SUB_W]) : {FH_ALLOCS{1'b0}};

  wire [ENTRY_BITS-1:0] queue_in = {
    discard_taken & discard_passed,
    late_context_reg,
    late_reg,
    choice_context,
    choice_found,
    choice_late,
    choice_source_reg,
    choice_valid_reg,
    sent_entry,
    stop,
    strobe_frame,
    strobe_event,
    list_frame,
    list_source,
    discard_taken,
    list_taken,
    sent_frame,
    sent_tag[SLOT_W-1:0],
    sent_tag[TAG_SUB_W+FH_INDEX_W-1:TAG_SUB_W],
    sent_flags[FLAG_REPEAT],
    sent_relevant
  };

  wire [ENTRY_BITS-1:0] head_reg;
  wire queue_lost;

  dsc_ledger_queue #(
      .WIDTH  (ENTRY_BITS),
      .DEPTH  (QUEUE_DEPTH),
      .RESERVE(QUEUE_RESERVE)
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (queue_push),
      .s_data  (queue_in),
      .s_room  (queue_room),
      .m_valid (head_valid),
      .m_ready (head_pop),
      .m_data  (head_reg),
      .empty   (queue_empty),
      .overflow(queue_lost)
  );

  // RUN AND OVERFLOW
  reg overflow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg  <= 1'b0;
      overflow_reg <= 1'b0;
    end else begin
      running_reg <= running;
      if (queue_lost) begin
        overflow_reg <= 1'b1;
      end
    end
  end

  // OUTPUTS
  assign sent_ready = queue_room;
  assign head_sent = head_valid & head_reg[E_SENT];
  assign head_repeat = head_reg[E_REPEAT];
  assign head_index = head_reg[E_INDEX_LSB+:FH_INDEX_W];
  assign head_entry = head_reg[E_ENTRY_LSB+:FH_ALLOCS];
  assign head_tag = head_reg[E_TAG_LSB+:SLOT_W];
  assign head_sent_frame = head_reg[E_SENT_FRAME_LSB+:FRAME_W];
  assign head_done = head_valid & head_reg[E_DONE];
  assign head_discard = head_valid & head_reg[E_DISCARD];
  assign head_discard_passed = head_reg[E_DISCARD_PASSED];
  assign head_source = head_reg[E_SOURCE_LSB+:LIST_SOURCE_W];
  assign head_list_frame = head_reg[E_LIST_FRAME_LSB+:FRAME_W];
  assign head_strobe = head_valid & head_reg[E_STROBE];
  assign head_strobe_frame = head_reg[E_STROBE_FRAME_LSB+:FRAME_W];
  assign head_stop = head_valid & head_reg[E_STOP];
  assign head_choice = head_valid & head_reg[E_CHOICE];
  assign head_choice_source = head_reg[E_CHOICE_SOURCE_LSB+:LIST_SOURCE_W];
  assign head_choice_late = head_reg[E_CHOICE_LATE];
  assign head_choice_found = head_reg[E_CHOICE_FOUND];
  assign head_choice_build = head_reg[E_CHOICE_CONTEXT_LSB+:CONTEXT_W];
  assign head_late = head_valid & head_reg[E_LATE];
  assign head_late_build = head_reg[E_LATE_CONTEXT_LSB+:CONTEXT_W];
  assign queue_overflow = overflow_reg;

endmodule
