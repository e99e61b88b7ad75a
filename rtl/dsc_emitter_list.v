// List engine of the emitter: the waiting strobe, its deadline, the list decision and the read issue.

`include "dsc_widths.vh"

module dsc_emitter_list #(
    parameter integer MAX_RECORDS  = 1024,
    parameter integer COPY_RECORDS = 512,
    parameter integer QUEUE_DEPTH  = 4
) (
    input wire clk,
    input wire rst_n,

    // Frame sequence and configuration
    input wire                          running,
    input wire [      `DSC_EPOCH_W-1:0] cfg_epoch,
    input wire                          strobe_accept,
    input wire                          active_port,
    input wire [`DSC_STROBE_KIND_W-1:0] strobe_kind,
    input wire [      `DSC_FRAME_W-1:0] strobe_frame,
    input wire [   `DSC_DEADLINE_W-1:0] strobe_deadline,

    // Strobe waiting for its list
    output wire                    request_valid,
    output wire                    request_normal,
    output wire [`DSC_FRAME_W-1:0] request_frame,
    output wire                    deadline_expired,
    output wire                    request_drop,      // replaced before its list began
    output wire                    choice_drop,       // gets no list

    // Build buffers
    input wire [                        1:0] ready_match,
    input wire [2*$clog2(MAX_RECORDS+1)-1:0] buffer_count,
    input wire [         2*`DSC_EPOCH_W-1:0] buffer_epoch,

    // List decision
    output wire begin_list,
    output wire begin_build,
    output wire begin_miss,
    output wire begin_buffer,

    // List in progress
    output wire [             1:0] list_source,
    output reg  [             1:0] list_source_next,
    output wire [             1:0] list_read,
    output reg  [             1:0] list_read_next,
    output wire                    list_buffer,
    output reg                     list_buffer_next,
    output wire [`DSC_FRAME_W-1:0] list_frame,
    output wire [`DSC_FLAGS_W-1:0] list_flags,
    output wire                    list_port,         // port of the strobe whose list it is
    input  wire                    list_end,

    // Reads into the record stream
    input  wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_count,
    input  wire                             pipe1_valid,
    input  wire                             pipe2_valid,
    output wire                             read_issue,
    output wire                             read_last,    // the list's last record is read
    output wire [  $clog2(MAX_RECORDS)-1:0] read_address,

    // Last pinned schedule
    input  wire                              copy_write_enable,
    output wire [$clog2(COPY_RECORDS+1)-1:0] copy_written
);

  `include "dsc_defs.vh"
  `include "dsc_emitter_fields.vh"

  // SIZES
  localparam integer ADDRESS_W = $clog2(MAX_RECORDS);
  localparam integer COUNT_W = $clog2(MAX_RECORDS + 1);
  localparam integer COPY_COUNT_W = $clog2(COPY_RECORDS + 1);
  localparam integer QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam integer FLAGS_W = `DSC_FLAGS_W;

  localparam [COUNT_W-1:0] ONE_RECORD = 1;
  localparam [DEADLINE_W-1:0] DEADLINE_ONE = 1;
  localparam [DEADLINE_W-1:0] DEADLINE_TWO = 2;
  localparam [QUEUE_COUNT_W+1:0] QUEUE_LIMIT = QUEUE_DEPTH[QUEUE_COUNT_W+1:0];

  localparam [FLAGS_W-1:0] FLAGS_EMPTY = 8'd1 << FLAG_EMPTY;
  localparam [FLAGS_W-1:0] FLAGS_MISS = 8'd1 << FLAG_MISS;
  localparam [FLAGS_W-1:0] FLAGS_REPEAT = 8'd1 << FLAG_REPEAT;

  // STATE
  reg request_valid_reg;
  reg [1:0] request_kind_reg;
  reg [FRAME_W-1:0] request_frame_reg;
  reg request_port_reg;
  reg [DEADLINE_W-1:0] deadline_count_reg;
  reg deadline_expired_reg;
  reg request_valid_next;
  reg [1:0] request_kind_next;
  reg [FRAME_W-1:0] request_frame_next;
  reg request_port_next;
  reg [DEADLINE_W-1:0] deadline_count_next;
  reg deadline_expired_next;

  reg list_active_reg;
  reg [1:0] list_source_reg;
  reg [1:0] list_read_reg;
  reg list_buffer_reg;
  reg [FRAME_W-1:0] list_frame_reg;
  reg list_port_reg;
  reg [FLAGS_W-1:0] list_flags_reg;
  reg [COUNT_W-1:0] reads_left_reg;
  reg [ADDRESS_W-1:0] read_address_reg;
  reg list_active_next;
  reg [FRAME_W-1:0] list_frame_next;
  reg list_port_next;
  reg [FLAGS_W-1:0] list_flags_next;
  reg [COUNT_W-1:0] reads_left_next;
  reg [ADDRESS_W-1:0] read_address_next;

  reg [COPY_COUNT_W-1:0] copy_count_reg;
  reg [EPOCH_W-1:0] copy_epoch_reg;
  reg [COPY_COUNT_W-1:0] copy_written_reg;
  reg [COPY_COUNT_W-1:0] copy_count_next;
  reg [EPOCH_W-1:0] copy_epoch_next;
  reg [COPY_COUNT_W-1:0] copy_written_next;

  // BUFFER FIELDS
  wire [COUNT_W-1:0] buffer_count_of[0:1];
  wire [EPOCH_W-1:0] buffer_epoch_of[0:1];

  assign buffer_count_of[0] = buffer_count[COUNT_W-1:0];
  assign buffer_count_of[1] = buffer_count[2*COUNT_W-1:COUNT_W];
  assign buffer_epoch_of[0] = buffer_epoch[EPOCH_W-1:0];
  assign buffer_epoch_of[1] = buffer_epoch[2*EPOCH_W-1:EPOCH_W];

  // REQUEST DECISION
  // A list begins only with the engine idle, from the strobe waiting in the
  // request register.
  assign request_normal = (request_kind_reg == STROBE_NORMAL);
  wire ready_match0 = ready_match[0];
  wire ready_match1 = ready_match[1];
  wire decide = ~list_active_reg & request_valid_reg & running;
  wire begin_marker = decide & ~request_normal;
  assign begin_build = decide & request_normal & (ready_match0 | ready_match1);
  assign begin_miss = decide & request_normal & ~(ready_match0 | ready_match1) &
      deadline_expired_reg;
  assign begin_list = begin_marker | begin_build | begin_miss;
  assign begin_buffer = ~ready_match0;
  wire copy_usable = (copy_count_reg != {COPY_COUNT_W{1'b0}}) && (copy_epoch_reg == cfg_epoch);

  // STROBE REPLACED OR DROPPED
  assign request_drop = strobe_accept & request_valid_reg & ~begin_list;
  assign choice_drop  = request_valid_reg & ~begin_list & (strobe_accept | ~running);

  // READ ISSUE
  wire [QUEUE_COUNT_W+1:0] queue_committed = {2'b00, queue_count} +
      {{(QUEUE_COUNT_W + 1) {1'b0}}, pipe1_valid} + {{(QUEUE_COUNT_W + 1) {1'b0}}, pipe2_valid};
  assign read_issue = list_active_reg & (reads_left_reg != {COUNT_W{1'b0}}) &
      (queue_committed < QUEUE_LIMIT);

  // STROBE REQUEST AND DEADLINE
  // strobe_event comes one cycle after frame_start, and a build is in time if
  // it ends at most strobe_deadline cycles after frame_start. The expired flag
  // is therefore set from strobe_deadline cycles after strobe_event on, and a
  // build ending with strobe_event itself is late only at deadline 0.
  always @* begin
    request_valid_next    = request_valid_reg;
    request_kind_next     = request_kind_reg;
    request_frame_next    = request_frame_reg;
    request_port_next     = request_port_reg;
    deadline_count_next   = deadline_count_reg;
    deadline_expired_next = deadline_expired_reg;

    if (request_valid_reg && !deadline_expired_reg) begin
      if (deadline_count_reg == {DEADLINE_W{1'b0}}) begin
        deadline_expired_next = 1'b1;
      end else begin
        deadline_count_next = deadline_count_reg - 1'b1;
      end
    end

    if (begin_list) begin
      request_valid_next = 1'b0;
    end

    if (strobe_accept) begin
      request_valid_next = 1'b1;
      request_kind_next = strobe_kind;
      request_frame_next = strobe_frame;
      request_port_next = active_port;
      deadline_expired_next = (strobe_deadline <= DEADLINE_ONE);
      deadline_count_next   = (strobe_deadline <= DEADLINE_ONE) ? {DEADLINE_W{1'b0}} :
          strobe_deadline - DEADLINE_TWO;
    end

    if (!running) begin
      request_valid_next = 1'b0;
    end
  end

  // LIST ENGINE
  always @* begin
    list_active_next  = list_active_reg;
    list_source_next  = list_source_reg;
    list_read_next    = list_read_reg;
    list_buffer_next  = list_buffer_reg;
    list_frame_next   = list_frame_reg;
    list_port_next    = list_port_reg;
    list_flags_next   = list_flags_reg;
    reads_left_next   = reads_left_reg;
    read_address_next = read_address_reg;
    copy_written_next = copy_written_reg;
    copy_count_next   = copy_count_reg;
    copy_epoch_next   = copy_epoch_reg;

    if (read_issue) begin
      reads_left_next   = reads_left_reg - ONE_RECORD;
      read_address_next = read_address_reg + 1'b1;
    end

    if (copy_write_enable) begin
      copy_written_next = copy_written_reg + 1'b1;
    end

    if (list_end) begin
      list_active_next = 1'b0;
      if (list_source_reg == SOURCE_BUILD) begin
        copy_count_next = copy_written_reg;
        copy_epoch_next = buffer_epoch_of[list_buffer_reg];
      end
    end

    if (begin_list) begin
      list_active_next  = 1'b1;
      list_buffer_next  = begin_buffer;
      list_frame_next   = request_frame_reg;
      list_port_next    = request_port_reg;
      read_address_next = {ADDRESS_W{1'b0}};
      copy_written_next = {COPY_COUNT_W{1'b0}};
      reads_left_next   = ONE_RECORD;
      list_read_next    = READ_NONE;
      if (begin_build) begin
        list_source_next = SOURCE_BUILD;
        if (buffer_count_of[begin_buffer] == {COUNT_W{1'b0}}) begin
          list_flags_next = FLAGS_EMPTY;
        end else begin
          list_read_next  = READ_BUFFER;
          list_flags_next = 8'd0;
          reads_left_next = buffer_count_of[begin_buffer];
        end
      end else if (begin_miss && copy_usable) begin
        list_source_next = SOURCE_REPEAT;
        list_read_next   = READ_COPY;
        list_flags_next  = FLAGS_REPEAT | FLAGS_MISS;
        reads_left_next  = {{(COUNT_W - COPY_COUNT_W) {1'b0}}, copy_count_reg};
      end else begin
        list_source_next = SOURCE_EMPTY;
        list_flags_next  = begin_miss ? (FLAGS_EMPTY | FLAGS_MISS) : FLAGS_EMPTY;
      end
    end

    if (!running) begin
      copy_count_next = {COPY_COUNT_W{1'b0}};
    end
  end

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      request_valid_reg    <= 1'b0;
      request_kind_reg     <= STROBE_START;
      request_frame_reg    <= {FRAME_W{1'b0}};
      request_port_reg     <= 1'b0;
      deadline_count_reg   <= {DEADLINE_W{1'b0}};
      deadline_expired_reg <= 1'b0;
      list_active_reg      <= 1'b0;
      list_source_reg      <= SOURCE_BUILD;
      list_read_reg        <= READ_NONE;
      list_buffer_reg      <= 1'b0;
      list_frame_reg       <= {FRAME_W{1'b0}};
      list_port_reg        <= 1'b0;
      list_flags_reg       <= 8'd0;
      reads_left_reg       <= {COUNT_W{1'b0}};
      read_address_reg     <= {ADDRESS_W{1'b0}};
      copy_count_reg       <= {COPY_COUNT_W{1'b0}};
      copy_epoch_reg       <= {EPOCH_W{1'b0}};
      copy_written_reg     <= {COPY_COUNT_W{1'b0}};
    end else begin
      request_valid_reg    <= request_valid_next;
      request_kind_reg     <= request_kind_next;
      request_frame_reg    <= request_frame_next;
      request_port_reg     <= request_port_next;
      deadline_count_reg   <= deadline_count_next;
      deadline_expired_reg <= deadline_expired_next;
      list_active_reg      <= list_active_next;
      list_source_reg      <= list_source_next;
      list_read_reg        <= list_read_next;
      list_buffer_reg      <= list_buffer_next;
      list_frame_reg       <= list_frame_next;
      list_port_reg        <= list_port_next;
      list_flags_reg       <= list_flags_next;
      reads_left_reg       <= reads_left_next;
      read_address_reg     <= read_address_next;
      copy_count_reg       <= copy_count_next;
      copy_epoch_reg       <= copy_epoch_next;
      copy_written_reg     <= copy_written_next;
    end
  end

  // OUTPUTS
  assign request_valid    = request_valid_reg;
  assign request_frame    = request_frame_reg;
  assign deadline_expired = deadline_expired_reg;

  assign list_source      = list_source_reg;
  assign list_read        = list_read_reg;
  assign list_buffer      = list_buffer_reg;
  assign list_frame       = list_frame_reg;
  assign list_flags       = list_flags_reg;
  assign list_port        = list_port_reg;

  assign read_last        = (reads_left_reg == ONE_RECORD);
  assign read_address     = read_address_reg;
  assign copy_written     = copy_written_reg;

endmodule
