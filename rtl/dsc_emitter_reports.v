// Reports of the emitter: list ends and discards for the ledger, list choices and deadline misses.

`include "dsc_widths.vh"

module dsc_emitter_reports (
    input wire clk,
    input wire rst_n,
    input wire strobe_event,

    // List engine
    input wire                          list_end,
    input wire [      `DSC_FRAME_W-1:0] ending_frame,      // of the list that ends
    input wire [`DSC_LIST_SOURCE_W-1:0] ending_source,
    input wire                          begin_list,
    input wire                          begin_miss,
    input wire [`DSC_LIST_SOURCE_W-1:0] list_source_next,
    input wire                          request_drop,
    input wire                          choice_drop,
    input wire [      `DSC_FRAME_W-1:0] request_frame,

    // Lists and builds dropped unsent
    input wire [               1:0] ready_dropped,
    input wire [2*`DSC_FRAME_W-1:0] ready_frame,
    input wire                      build_dropped,
    input wire [  `DSC_FRAME_W-1:0] dropped_frame,

    // Records sent
    input  wire record_report,  // a record's report waits
    output wire record_taken,
    output wire second_allowed, // a second beat may be loaded

    // Lists sent and builds discarded
    output wire                          sent_valid,
    output wire                          list_done,
    output wire [      `DSC_FRAME_W-1:0] list_frame,
    output wire [`DSC_LIST_SOURCE_W-1:0] list_source,
    output wire                          build_discard,
    output wire                          discard_passed,  // a strobe reached the ledger first
    input  wire                          sent_ready,
    output wire                          reports_idle,    // nothing owed to the ledger

    // List chosen for each strobe
    output wire                          list_choice_valid,
    output wire [      `DSC_FRAME_W-1:0] list_choice_frame,
    output wire [`DSC_LIST_SOURCE_W-1:0] list_choice_source,

    output wire deadline_miss
);

  `include "dsc_defs.vh"
  `include "dsc_emitter_fields.vh"

  // DISCARD SLOTS
  localparam integer DISCARD_BUFFER0 = 0;
  localparam integer DISCARD_BUFFER1 = 1;
  localparam integer DISCARD_END = 2;
  localparam integer DISCARD_SLOTS = 3;

  // STATE
  reg list_done_reg;
  reg [FRAME_W-1:0] list_frame_out_reg;
  reg [FRAME_W-1:0] discard_frame_out_reg;
  reg choice_valid_reg;
  reg [FRAME_W-1:0] choice_frame_reg;
  reg [1:0] choice_source_reg;
  reg [1:0] list_source_out_reg;
  reg build_discard_reg;
  reg discard_passed_out_reg;
  reg deadline_miss_reg;

  reg [DISCARD_SLOTS-1:0] discard_pending_reg;
  reg [FRAME_W-1:0] discard_frame_reg[0:DISCARD_SLOTS-1];
  reg [DISCARD_SLOTS-1:0] discard_pending_next;
  reg [FRAME_W-1:0] discard_frame_next[0:DISCARD_SLOTS-1];
  reg [DISCARD_SLOTS-1:0] discard_grant;
  reg [DISCARD_SLOTS-1:0] discard_passed_reg;
  reg [DISCARD_SLOTS-1:0] discard_passed_next;
  reg discard_passed_granted;

  integer index;

  // REPORTS TO THE LEDGER
  // A record's report and a discard each wait in a register for sent_ready.
  // A second beat is loaded only when the record's register will be free, so
  // the report always finds it empty when the beat moves. A list end and a
  // discard share list_frame, so the list end waits while a discard is shown,
  // and no discard is granted while a list end is shown and not taken.
  wire report_blocked = list_done_reg & build_discard_reg;
  assign record_taken   = record_report & sent_ready & ~report_blocked;
  assign second_allowed = ~record_report | record_taken;
  wire list_end_held = list_done_reg & ~build_discard_reg & ~sent_ready;
  wire discard_open = (~build_discard_reg | sent_ready) & ~list_end_held;

  // DISCARDS
  // Discards wait in three slots and leave one per cycle, never with
  // list_done, because both carry their frame on list_frame.
  always @* begin
    discard_grant = 3'b000;
    if (!list_end) begin
      if (discard_pending_reg[DISCARD_END]) begin
        discard_grant[DISCARD_END] = 1'b1;
      end else if (discard_pending_reg[DISCARD_BUFFER0]) begin
        discard_grant[DISCARD_BUFFER0] = 1'b1;
      end else if (discard_pending_reg[DISCARD_BUFFER1]) begin
        discard_grant[DISCARD_BUFFER1] = 1'b1;
      end
    end
    discard_grant = discard_grant & {DISCARD_SLOTS{discard_open}};

    discard_pending_next = discard_pending_reg & ~discard_grant;
    for (index = 0; index < 3; index = index + 1) begin
      discard_frame_next[index] = discard_frame_reg[index];
    end

    for (index = 0; index < 2; index = index + 1) begin
      if (ready_dropped[index]) begin
        discard_pending_next[index] = 1'b1;
        discard_frame_next[index]   = ready_frame[index*FRAME_W+:FRAME_W];
      end
    end

    if (build_dropped) begin
      discard_pending_next[DISCARD_END] = 1'b1;
      discard_frame_next[DISCARD_END]   = dropped_frame;
    end
  end

  // DISCARDS PASSED BY A STROBE
  // The ledger queues strobe_event at once, so a strobe while a discard
  // waits in a slot or on build_discard reaches the ledger first. The
  // discard carries a mark, and the ledger then treats it as one decided
  // before that strobe. A strobe in the cycle that the ledger takes the
  // discard shares its queue entry and comes after it, so it sets no mark.
  always @* begin
    discard_passed_next = discard_passed_reg | (discard_pending_reg & {DISCARD_SLOTS{strobe_event}});
    discard_passed_next[DISCARD_BUFFER0] = discard_passed_next[DISCARD_BUFFER0] & ~ready_dropped[0];
    discard_passed_next[DISCARD_BUFFER1] = discard_passed_next[DISCARD_BUFFER1] & ~ready_dropped[1];
    discard_passed_next[DISCARD_END] = discard_passed_next[DISCARD_END] & ~build_dropped;

    discard_passed_granted = |(discard_grant & discard_passed_reg) | strobe_event;
  end

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      list_done_reg          <= 1'b0;
      list_frame_out_reg     <= {FRAME_W{1'b0}};
      discard_frame_out_reg  <= {FRAME_W{1'b0}};
      choice_valid_reg       <= 1'b0;
      choice_frame_reg       <= {FRAME_W{1'b0}};
      choice_source_reg      <= SOURCE_BUILD;
      list_source_out_reg    <= SOURCE_BUILD;
      build_discard_reg      <= 1'b0;
      discard_passed_out_reg <= 1'b0;
      deadline_miss_reg      <= 1'b0;
      discard_pending_reg    <= 3'b000;
      discard_passed_reg     <= 3'b000;
      for (index = 0; index < 3; index = index + 1) begin
        discard_frame_reg[index] <= {FRAME_W{1'b0}};
      end
    end else begin
      // list ends and discards, held for sent_ready
      if (list_end) begin
        list_done_reg <= 1'b1;
      end else if (record_taken) begin
        list_done_reg <= 1'b0;
      end
      if (|discard_grant) begin
        build_discard_reg <= 1'b1;
      end else if (sent_ready) begin
        build_discard_reg <= 1'b0;
      end
      if (|discard_grant) begin
        discard_passed_out_reg <= discard_passed_granted;
      end else if (strobe_event) begin
        discard_passed_out_reg <= 1'b1;
      end
      if (list_end) begin
        list_frame_out_reg  <= ending_frame;
        list_source_out_reg <= ending_source;
      end
      if (discard_grant[DISCARD_END]) begin
        discard_frame_out_reg <= discard_frame_reg[DISCARD_END];
      end else if (discard_grant[DISCARD_BUFFER0]) begin
        discard_frame_out_reg <= discard_frame_reg[DISCARD_BUFFER0];
      end else if (discard_grant[DISCARD_BUFFER1]) begin
        discard_frame_out_reg <= discard_frame_reg[DISCARD_BUFFER1];
      end

      // list choices
      // The frame and source load in every cycle and are read only with
      // choice_valid_reg, which keeps the list decision off their enables.
      choice_valid_reg <= begin_list | choice_drop;
      choice_frame_reg <= request_frame;
      choice_source_reg <= begin_list ? list_source_next : SOURCE_NONE;

      deadline_miss_reg <= begin_miss | request_drop;
      discard_pending_reg <= discard_pending_next;
      discard_passed_reg <= discard_passed_next;
      for (index = 0; index < 3; index = index + 1) begin
        discard_frame_reg[index] <= discard_frame_next[index];
      end
    end
  end

  // IDLE FLAG
  // Loaded from the next state of the discard slots and the two report
  // registers, so it falls in the cycle after a list end or a discard is
  // raised. A record's own report moves no bytes and is left out.
  reg  reports_idle_reg;
  wire discard_shown_next = |discard_grant | (build_discard_reg & ~sent_ready);
  wire list_end_next = list_end | (list_done_reg & ~record_taken);
  wire reports_idle_next = ~|discard_pending_next & ~discard_shown_next & ~list_end_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      reports_idle_reg <= 1'b1;
    end else begin
      reports_idle_reg <= reports_idle_next;
    end
  end

  // OUTPUTS
  assign sent_valid         = record_report & ~report_blocked;
  assign list_done          = list_done_reg & ~build_discard_reg;
  assign list_frame         = build_discard_reg ? discard_frame_out_reg : list_frame_out_reg;
  assign list_source        = list_source_out_reg;
  assign build_discard      = build_discard_reg;
  assign discard_passed     = discard_passed_out_reg;
  assign reports_idle       = reports_idle_reg;

  assign list_choice_valid  = choice_valid_reg;
  assign list_choice_frame  = choice_frame_reg;
  assign list_choice_source = choice_source_reg;

  assign deadline_miss      = deadline_miss_reg;

endmodule
