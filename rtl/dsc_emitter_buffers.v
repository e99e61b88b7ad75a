// Build buffers of the emitter: the state of each buffer and the build being written.

`include "dsc_widths.vh"

module dsc_emitter_buffers #(
    parameter integer MAX_RECORDS = 1024
) (
    input wire clk,
    input wire rst_n,

    // Frame sequence and configuration
    input wire                       running,
    input wire [   `DSC_EPOCH_W-1:0] cfg_epoch,
    input wire                       strobe_accept,
    input wire                       strobe_normal,
    input wire [   `DSC_FRAME_W-1:0] strobe_frame,
    input wire [`DSC_DEADLINE_W-1:0] strobe_deadline,
    input wire                       build_start,
    input wire [   `DSC_FRAME_W-1:0] build_frame,
    input wire                       build_done,
    input wire                       record_write_valid,

    // Strobe waiting for its list
    input  wire                    request_valid,
    input  wire                    request_normal,
    input  wire [`DSC_FRAME_W-1:0] request_frame,
    input  wire                    deadline_expired,
    output wire [             1:0] ready_match,       // buffer holds the waiting frame's list

    // List engine
    input  wire                               begin_build,
    input  wire                               begin_buffer,
    input  wire                               begin_miss,
    input  wire                               list_end,
    input  wire [                        1:0] list_source,
    input  wire                               list_buffer,
    output wire [2*$clog2(MAX_RECORDS+1)-1:0] buffer_count,
    output wire [         2*`DSC_EPOCH_W-1:0] buffer_epoch,

    // Buffer writes
    output wire                           record_write,
    output wire                           build_slot,
    output wire [$clog2(MAX_RECORDS)-1:0] write_address,

    // Lists and builds dropped unsent
    output wire [               1:0] ready_dropped,
    output wire [2*`DSC_FRAME_W-1:0] ready_frame,
    output wire                      build_dropped,
    output wire [  `DSC_FRAME_W-1:0] dropped_frame
);

  `include "dsc_defs.vh"
  `include "dsc_emitter_fields.vh"

  // SIZES
  localparam integer ADDRESS_W = $clog2(MAX_RECORDS);
  localparam integer COUNT_W = $clog2(MAX_RECORDS + 1);

  localparam [COUNT_W-1:0] FULL_COUNT = MAX_RECORDS[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ONE_RECORD = 1;

  // STATE
  reg [1:0] buffer_state_reg[0:1];
  reg [FRAME_W-1:0] buffer_frame_reg[0:1];
  reg [COUNT_W-1:0] buffer_count_reg[0:1];
  reg [EPOCH_W-1:0] buffer_epoch_reg[0:1];
  reg [1:0] buffer_state_next[0:1];
  reg [FRAME_W-1:0] buffer_frame_next[0:1];
  reg [COUNT_W-1:0] buffer_count_next[0:1];
  reg [EPOCH_W-1:0] buffer_epoch_next[0:1];

  reg building_reg;
  reg build_slot_valid_reg;
  reg build_slot_reg;
  reg build_doomed_reg;
  reg [FRAME_W-1:0] build_frame_reg;
  reg [COUNT_W-1:0] write_count_reg;
  reg building_next;
  reg build_slot_valid_next;
  reg build_slot_next;
  reg build_doomed_next;
  reg [FRAME_W-1:0] build_frame_next;
  reg [COUNT_W-1:0] write_count_next;

  integer index;

  // BUILD END
  // A build is dropped at its end when it has no buffer, was doomed by an
  // earlier strobe or miss, is passed by a strobe in this cycle, or its frame
  // has reached its deadline unserved.
  wire build_end = build_done & building_reg;
  wire end_late = request_valid & request_normal & deadline_expired &
      (request_frame == build_frame_reg);
  wire end_passed = strobe_accept & (~strobe_normal | (strobe_frame != build_frame_reg));
  wire end_at_zero = strobe_accept & strobe_normal & (strobe_frame == build_frame_reg) &
      (strobe_deadline == {DEADLINE_W{1'b0}});
  wire end_discard = ~build_slot_valid_reg | build_doomed_reg | end_passed | end_late | end_at_zero |
      ~running;
  assign record_write = record_write_valid & building_reg & build_slot_valid_reg &
      (write_count_reg != FULL_COUNT);
  wire [COUNT_W-1:0] end_count = write_count_reg + {{(COUNT_W - 1) {1'b0}}, record_write};

  // BUILD START
  // A build that finds both buffers taken, one sending and one holding an
  // unsent list, has nowhere to go and is discarded when it ends.
  wire start_slot_valid = (buffer_state_reg[0] == BUFFER_FREE) ||
      (buffer_state_reg[1] == BUFFER_FREE);
  wire start_slot = (buffer_state_reg[0] != BUFFER_FREE);

  // BUFFERS
  always @* begin
    for (index = 0; index < 2; index = index + 1) begin
      buffer_state_next[index] = buffer_state_reg[index];
      buffer_frame_next[index] = buffer_frame_reg[index];
      buffer_count_next[index] = buffer_count_reg[index];
      buffer_epoch_next[index] = buffer_epoch_reg[index];

      // ready list passed by a strobe or by disable
      if ((buffer_state_reg[index] == BUFFER_READY) &&
          ((strobe_accept && (!strobe_normal || (strobe_frame != buffer_frame_reg[index]))) ||
           !running) && !(begin_build && (begin_buffer == index[0]))) begin
        buffer_state_next[index] = BUFFER_FREE;
      end

      // list begins
      if (begin_build && (begin_buffer == index[0])) begin
        buffer_state_next[index] = BUFFER_SENDING;
      end

      // list ends
      if (list_end && (list_source == SOURCE_BUILD) && (list_buffer == index[0])) begin
        buffer_state_next[index] = BUFFER_FREE;
      end

      // build ends
      if (build_end && build_slot_valid_reg && (build_slot_reg == index[0])) begin
        if (end_discard) begin
          buffer_state_next[index] = BUFFER_FREE;
        end else begin
          buffer_state_next[index] = BUFFER_READY;
          buffer_count_next[index] = end_count;
        end
      end

      // build starts
      if (build_start && start_slot_valid && (start_slot == index[0])) begin
        buffer_state_next[index] = BUFFER_FILLING;
        buffer_frame_next[index] = build_frame;
        buffer_epoch_next[index] = cfg_epoch;
        buffer_count_next[index] = {COUNT_W{1'b0}};
      end
    end
  end

  // BUILD IN PROGRESS
  always @* begin
    building_next         = building_reg;
    build_slot_valid_next = build_slot_valid_reg;
    build_slot_next       = build_slot_reg;
    build_doomed_next     = build_doomed_reg;
    build_frame_next      = build_frame_reg;
    write_count_next      = write_count_reg;

    if (record_write) begin
      write_count_next = write_count_reg + ONE_RECORD;
    end

    // passed by a strobe, by a miss of its frame, or by disable
    if (building_reg && (end_passed || !running ||
                         (begin_miss && request_frame == build_frame_reg))) begin
      build_doomed_next = 1'b1;
    end

    if (build_end) begin
      building_next = 1'b0;
      build_slot_valid_next = 1'b0;
    end

    if (build_start) begin
      building_next = 1'b1;
      build_slot_valid_next = start_slot_valid;
      build_slot_next = start_slot;
      build_frame_next = build_frame;
      build_doomed_next = (strobe_accept && (!strobe_normal || strobe_frame != build_frame)) ||
          !running;
      write_count_next = {COUNT_W{1'b0}};
    end
  end

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < 2; index = index + 1) begin
        buffer_state_reg[index] <= BUFFER_FREE;
        buffer_frame_reg[index] <= {FRAME_W{1'b0}};
        buffer_count_reg[index] <= {COUNT_W{1'b0}};
        buffer_epoch_reg[index] <= {EPOCH_W{1'b0}};
      end
      building_reg         <= 1'b0;
      build_slot_valid_reg <= 1'b0;
      build_slot_reg       <= 1'b0;
      build_doomed_reg     <= 1'b0;
      build_frame_reg      <= {FRAME_W{1'b0}};
      write_count_reg      <= {COUNT_W{1'b0}};
    end else begin
      for (index = 0; index < 2; index = index + 1) begin
        buffer_state_reg[index] <= buffer_state_next[index];
        buffer_frame_reg[index] <= buffer_frame_next[index];
        buffer_count_reg[index] <= buffer_count_next[index];
        buffer_epoch_reg[index] <= buffer_epoch_next[index];
      end
      building_reg         <= building_next;
      build_slot_valid_reg <= build_slot_valid_next;
      build_slot_reg       <= build_slot_next;
      build_doomed_reg     <= build_doomed_next;
      build_frame_reg      <= build_frame_next;
      write_count_reg      <= write_count_next;
    end
  end

  // OUTPUTS
  genvar buffer;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : buffer_outputs
      assign ready_match[buffer] = (buffer_state_reg[buffer] == BUFFER_READY) &&
          (buffer_frame_reg[buffer] == request_frame);
      assign ready_dropped[buffer] = (buffer_state_reg[buffer] == BUFFER_READY) &&
          (buffer_state_next[buffer] == BUFFER_FREE);
      assign ready_frame[buffer*FRAME_W+:FRAME_W] = buffer_frame_reg[buffer];
      assign buffer_count[buffer*COUNT_W+:COUNT_W] = buffer_count_reg[buffer];
      assign buffer_epoch[buffer*EPOCH_W+:EPOCH_W] = buffer_epoch_reg[buffer];
    end
  endgenerate

  assign build_slot    = build_slot_reg;
  assign write_address = write_count_reg[ADDRESS_W-1:0];
  assign build_dropped = build_end & end_discard;
  assign dropped_frame = build_frame_reg;

endmodule
