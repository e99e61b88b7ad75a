// Ledger event intake: sent records, list ends, discards, strobes and stops queued in arrival order.

`include "dsc_widths.vh"
`include "dsc_ledger_widths.vh"

module dsc_ledger_intake #(
    parameter integer FH_ALLOCS   = 32,
    parameter integer MAX_SPLITS  = 16,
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
    output wire                          sent_ready,
    input  wire                          strobe_event,
    input  wire [      `DSC_FRAME_W-1:0] strobe_frame,
    input  wire                          running,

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
    output wire [`DSC_LIST_SOURCE_W-1:0] head_source,
    output wire [      `DSC_FRAME_W-1:0] head_list_frame,
    output wire                          head_strobe,
    output wire [      `DSC_FRAME_W-1:0] head_strobe_frame,
    output wire                          head_stop,

    output wire queue_empty,
    output wire queue_overflow
);

  `include "dsc_defs.vh"

  // SIZES
  localparam [INDEX_W-1:0] ENTRY_LIMIT = FH_ALLOCS[INDEX_W-1:0];
  localparam [TAG_SUB_W-1:0] TAG_LIMIT = MAX_SPLITS[TAG_SUB_W-1:0];
  localparam [FH_ALLOCS-1:0] ONE_ENTRY = 1;
  localparam integer QUEUE_RESERVE = 2;  // a strobe and a stop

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
  localparam integer ENTRY_BITS = E_ENTRY_LSB + FH_ALLOCS;

  // EVENT QUEUE
  // The emitter's reports wait for room, while strobes and stops cannot wait
  // and take the entries kept back for them. Strobes are at least
  // MIN_STROBE_SPACING cycles apart and a stop comes once per run, so two
  // entries cover them. A list still ending after a stop has had its bytes
  // flushed, so its records are left out.
  reg running_reg;
  wire stop = running_reg & ~running;
  wire queue_room;
  wire list_taken = list_done & queue_room;
  wire discard_taken = build_discard & queue_room;
  wire sent_relevant = sent_valid && queue_room && running && sent_flags[FLAG_PINNED] &&
      (sent_tag[TAG_W-1:TAG_SUB_W] < ENTRY_LIMIT) && (sent_tag[TAG_SUB_W-1:0] < TAG_LIMIT);
  wire queue_push = sent_relevant | list_taken | discard_taken | strobe_event | stop;

  // The entry index is decoded here and rides along, so that no decode of
  // the head follows the head register.
  wire [FH_ALLOCS-1:0] sent_entry = sent_relevant ?
      (ONE_ENTRY << sent_tag[TAG_SUB_W+FH_INDEX_W-1:TAG_SUB_W]) : {FH_ALLOCS{1'b0}};

  wire [ENTRY_BITS-1:0] queue_in = {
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
  assign head_source = head_reg[E_SOURCE_LSB+:LIST_SOURCE_W];
  assign head_list_frame = head_reg[E_LIST_FRAME_LSB+:FRAME_W];
  assign head_strobe = head_valid & head_reg[E_STROBE];
  assign head_strobe_frame = head_reg[E_STROBE_FRAME_LSB+:FRAME_W];
  assign head_stop = head_valid & head_reg[E_STOP];
  assign queue_overflow = overflow_reg;

endmodule
