// Status and outcome path: framing, checks and hand-off to the DBA, ledger and statistics.

`include "dsc_widths.vh"

module dsc_ingest_sts #(
    parameter integer OUTCOME_FRAMES = 4,
    parameter integer STROBE_COPIES  = 1
) (
    input wire clk,
    input wire rst_n,

    // Status and outcome stream
    input  wire                   s_axis_tvalid,
    output wire                   s_axis_tready,
    input  wire [`DSC_AXIS_W-1:0] s_axis_tdata,
    input  wire                   s_axis_tlast,

    // Frame state
    input wire init_done,
    input wire running,
    input wire sts_hold,

    // Accepted strobes and the port of each
    input wire                     strobe_event,
    input wire [STROBE_COPIES-1:0] strobe_copies,
    input wire [ `DSC_FRAME_W-1:0] strobe_frame,
    input wire                     active_port,

    // Status reports to the DBA
    output wire                        status_valid,
    output wire [    `DSC_INDEX_W-1:0] status_index,
    output wire [    `DSC_FRAME_W-1:0] status_frame,
    output wire [`DSC_OCCUPANCY_W-1:0] status_occupancy,

    // Outcomes to the ledger and statistics
    output wire                      outcome_valid,
    output wire [  `DSC_INDEX_W-1:0] outcome_index,
    output wire [`DSC_TAG_SUB_W-1:0] outcome_slot,
    output wire [  `DSC_FRAME_W-1:0] outcome_frame,
    output wire                      outcome_received,
    output wire [   `DSC_WORD_W-1:0] outcome_granted,
    output wire [   `DSC_WORD_W-1:0] outcome_used,

    // Drop pulses
    output wire idle_drop,
    output wire malformed_drop,
    output wire wrong_port_drop
);

  `include "dsc_defs.vh"

  localparam integer BEAT_W = 64;
  localparam integer TYPE_W = 4;

  // BEAT 0 FIELDS
  localparam integer TYPE_LSB = 60;
  localparam integer TAG_LSB = 32;
  localparam integer FRAME_LSB = 0;
  localparam [BEAT_W-1:0] HEADER_RESERVED_MASK = 64'h0FFE_0000_0000_0000;

  // BEAT 1 FIELDS
  localparam integer OCCUPANCY_LSB = 0;
  localparam integer RECEIVED_BIT = 32;
  localparam integer GRANTED_LSB = 16;
  localparam integer USED_LSB = 0;
  localparam [BEAT_W-1:0] STATUS_RESERVED_MASK = 64'hFFFF_FFFF_FF00_0000;
  localparam [BEAT_W-1:0] OUTCOME_RESERVED_MASK = 64'hFFFF_FFFE_0000_0000;

  localparam [1:0] BEATS_NONE = 2'd0;
  localparam [1:0] BEATS_ONE = 2'd1;
  localparam [1:0] BEATS_MANY = 2'd2;

  // FRAMING
  reg  [       1:0] beats_reg;
  reg  [       1:0] beats_next;
  reg  [BEAT_W-1:0] header_reg;

  wire              accept = s_axis_tvalid & s_axis_tready;
  wire              message_end = accept & s_axis_tlast;

  assign s_axis_tready = rst_n & init_done & ~sts_hold;

  always @* begin
    beats_next = beats_reg;
    if (message_end) begin
      beats_next = BEATS_NONE;
    end else if (accept && beats_reg != BEATS_MANY) begin
      beats_next = beats_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_reg <= BEATS_NONE;
    end else begin
      beats_reg <= beats_next;
    end
  end

  wire header_load = accept & (beats_reg == BEATS_NONE);

  always @(posedge clk) begin
    if (header_load) begin
      header_reg <= s_axis_tdata;
    end
  end

  // PORT RECORDS
  wire wrong_port;

  dsc_ingest_port #(
      .OUTCOME_FRAMES(OUTCOME_FRAMES),
      .STROBE_COPIES (STROBE_COPIES)
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .strobe_event(strobe_event),
      .strobe_copies(strobe_copies),
      .strobe_frame(strobe_frame),
      .active_port(active_port),
      .header_load(header_load),
      .load_frame(s_axis_tdata[FRAME_LSB+:FRAME_W]),
      .header_frame(header_reg[FRAME_LSB+:FRAME_W]),
      .header_port(header_reg[STS_PORT_BIT]),
      .wrong_port(wrong_port)
  );

  // CHECKS
  // The message is checked in the cycle its last beat is accepted, so that an
  // outcome accepted in a strobe's cycle reaches the ledger with the strobe event.
  wire [TYPE_W-1:0] message_type = header_reg[TYPE_LSB+:TYPE_W];
  wire is_status = (message_type == TYPE_STATUS);
  wire is_outcome = (message_type == TYPE_OUTCOME);
  wire header_reserved = |(header_reg & HEADER_RESERVED_MASK);
  wire [WORD_W-1:0] granted = s_axis_tdata[GRANTED_LSB+:WORD_W];
  wire [WORD_W-1:0] used = s_axis_tdata[USED_LSB+:WORD_W];
  wire received = s_axis_tdata[RECEIVED_BIT];

  wire status_bad = |(s_axis_tdata & STATUS_RESERVED_MASK);
  wire outcome_bad = (|(s_axis_tdata & OUTCOME_RESERVED_MASK)) | (used > granted) |
      (~received & (used != {WORD_W{1'b0}}));

  wire well_formed = (beats_reg == BEATS_ONE) & ~header_reserved &
      ((is_status & ~status_bad) | (is_outcome & ~outcome_bad));

  wire message_idle = message_end & ~running;
  wire message_malformed = message_end & running & ~well_formed;
  wire message_wrong_port = message_end & running & well_formed & wrong_port;
  wire message_status = message_end & running & well_formed & ~wrong_port & is_status;
  wire message_outcome = message_end & running & well_formed & ~wrong_port & is_outcome;

  // OUTPUT REGISTERS
  reg status_valid_reg;
  reg outcome_valid_reg;
  reg idle_drop_reg;
  reg malformed_drop_reg;
  reg wrong_port_drop_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [FRAME_W-1:0] frame_reg;
  reg [OCCUPANCY_W-1:0] occupancy_reg;
  reg received_reg;
  reg [WORD_W-1:0] granted_reg;
  reg [WORD_W-1:0] used_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      status_valid_reg    <= 1'b0;
      outcome_valid_reg   <= 1'b0;
      idle_drop_reg       <= 1'b0;
      malformed_drop_reg  <= 1'b0;
      wrong_port_drop_reg <= 1'b0;
    end else begin
      status_valid_reg    <= message_status;
      outcome_valid_reg   <= message_outcome;
      idle_drop_reg       <= message_idle;
      malformed_drop_reg  <= message_malformed;
      wrong_port_drop_reg <= message_wrong_port;
    end
  end

  // The fields load at every message end, whatever the checks decide, so their
  // enable does not wait for the checks. They are read only with a valid pulse.
  always @(posedge clk) begin
    if (message_end) begin
      tag_reg       <= header_reg[TAG_LSB+:TAG_W];
      frame_reg     <= header_reg[FRAME_LSB+:FRAME_W];
      occupancy_reg <= s_axis_tdata[OCCUPANCY_LSB+:OCCUPANCY_W];
      received_reg  <= received;
      granted_reg   <= granted;
      used_reg      <= used;
    end
  end

  assign status_valid     = status_valid_reg;
  assign status_index     = tag_reg[TAG_W-1:TAG_SUB_W];
  assign status_frame     = frame_reg;
  assign status_occupancy = occupancy_reg;

  assign outcome_valid    = outcome_valid_reg;
  assign outcome_index    = tag_reg[TAG_W-1:TAG_SUB_W];
  assign outcome_slot     = tag_reg[TAG_SUB_W-1:0];
  assign outcome_frame    = frame_reg;
  assign outcome_received = received_reg;
  assign outcome_granted  = granted_reg;
  assign outcome_used     = used_reg;

  assign idle_drop        = idle_drop_reg;
  assign malformed_drop   = malformed_drop_reg;
  assign wrong_port_drop  = wrong_port_drop_reg;

endmodule
