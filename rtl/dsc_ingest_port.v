// Port of each recent strobe's frame, and the port check of the status message being received.

`include "dsc_widths.vh"

module dsc_ingest_port #(
    parameter integer OUTCOME_FRAMES = 4,
    parameter integer STROBE_COPIES  = 1
) (
    input wire clk,
    input wire rst_n,
    input wire running,

    // Accepted strobes
    input wire                     strobe_event,
    input wire [STROBE_COPIES-1:0] strobe_copies,  // register copies of strobe_event
    input wire [ `DSC_FRAME_W-1:0] strobe_frame,
    input wire                     active_port,

    // Message header
    input wire                    header_load,   // beat 0 accepted
    input wire [`DSC_FRAME_W-1:0] load_frame,    // its FRAME, with header_load
    input wire [`DSC_FRAME_W-1:0] header_frame,  // FRAME of the held header
    input wire                    header_port,   // PORT of the held header

    // The held header names a recorded frame of the other port
    output reg wrong_port
);

  `include "dsc_defs.vh"

  localparam integer RECORDS = OUTCOME_FRAMES + 1;

  // RECORDS
  // Entry 0 is the newest strobe. A strobe shifts every entry by one and
  // the oldest falls out.
  reg [RECORDS-1:0] valid_reg;
  reg [RECORDS*FRAME_W-1:0] frame_reg;
  reg [RECORDS-1:0] port_reg;

  // The frame of every record is compared with the header as beat 0 arrives,
  // and each later strobe adds one compare for its own frame, so the last
  // beat only picks the newest match.
  reg [RECORDS-1:0] match_reg;

  // HEADER MATCHES
  // Both frames are compared and header_load only picks a result. The load
  // comes from the input handshake and the reset, and where it selected the
  // frame ahead of one compare the path left 82 ps with ideal clocks.
  wire strobe_load_match = (strobe_frame == load_frame);
  wire strobe_header_match = (strobe_frame == header_frame);
  wire strobe_match = header_load ? strobe_load_match : strobe_header_match;

  reg [RECORDS-1:0] held_match;
  integer record;

  always @* begin
    for (record = 0; record < RECORDS; record = record + 1) begin
      held_match[record] = header_load ? (frame_reg[record*FRAME_W+:FRAME_W] == load_frame) :
          match_reg[record];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {RECORDS{1'b0}};
    end else if (strobe_event) begin
      valid_reg <= {valid_reg[RECORDS-2:0], 1'b1};
    end else if (!running) begin
      valid_reg <= {RECORDS{1'b0}};
    end
  end

  // The frames shift on the copies, spread over the records, so that the
  // 160 enables of the default build stay off the strobe's own net.
  genvar entry;
  generate
    for (entry = 0; entry < RECORDS; entry = entry + 1) begin : g_frame
      wire shift = strobe_copies[entry*STROBE_COPIES/RECORDS];
      wire [FRAME_W-1:0] shift_in;

      if (entry == 0) begin : g_newest
        assign shift_in = strobe_frame;
      end else begin : g_older
        assign shift_in = frame_reg[(entry-1)*FRAME_W+:FRAME_W];
      end

      always @(posedge clk) begin
        if (shift) begin
          frame_reg[entry*FRAME_W+:FRAME_W] <= shift_in;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (strobe_event) begin
      port_reg  <= {port_reg[RECORDS-2:0], active_port};
      match_reg <= {held_match[RECORDS-2:0], strobe_match};
    end else begin
      match_reg <= held_match;
    end
  end

  // PORT CHECK
  // A message that ends with strobe_event belongs after that strobe, so the
  // strobe's own frame and port are checked ahead of the records, and the
  // oldest record is already out of the window. The last beat of a two-beat
  // message never loads the header, so the check reads the held matches and
  // keeps header_load, and the input handshake behind it, off its path.
  wire [RECORDS:0] hit = {
    valid_reg & match_reg & {~strobe_event, {(RECORDS - 1) {1'b1}}},
    strobe_event & strobe_header_match
  };
  wire [RECORDS:0] hit_port = {port_reg, active_port};

  reg found;

  always @* begin
    found = 1'b0;
    wrong_port = 1'b0;
    for (record = 0; record <= RECORDS; record = record + 1) begin
      if (hit[record] && !found) begin
        found = 1'b1;
        wrong_port = (hit_port[record] != header_port);
      end
    end
  end

endmodule
