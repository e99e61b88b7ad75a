// Record emitter with two build buffers, the last pinned schedule and the record stream.

`include "dsc_widths.vh"

module dsc_emitter #(
    parameter integer MAX_RECORDS  = 1024,
    parameter integer COPY_RECORDS = 512
) (
    input wire clk,
    input wire rst_n,

    output wire init_done_emitter,

    // Frame sequence and configuration
    input wire                          running,
    input wire [      `DSC_EPOCH_W-1:0] cfg_epoch,
    input wire                          strobe_event,
    input wire [`DSC_STROBE_KIND_W-1:0] strobe_kind,
    input wire [      `DSC_FRAME_W-1:0] strobe_frame,
    input wire [   `DSC_DEADLINE_W-1:0] strobe_deadline,
    input wire                          build_start,
    input wire [      `DSC_FRAME_W-1:0] build_frame,
    input wire                          build_done,

    // Records of the build
    input wire                     record_write_valid,
    input wire [`DSC_RECORD_W-1:0] record_write_data,
    input wire                     record_write_pinned,

    // Record stream
    output wire                   m_axis_rec_tvalid,
    input  wire                   m_axis_rec_tready,
    output wire [`DSC_AXIS_W-1:0] m_axis_rec_tdata,
    output wire                   m_axis_rec_tlast,

    // Lists sent and builds discarded
    output wire                          sent_valid,
    output wire [      `DSC_FRAME_W-1:0] sent_frame,
    output wire [        `DSC_TAG_W-1:0] sent_tag,
    output wire [       `DSC_WORD_W-1:0] sent_words,
    output wire [      `DSC_FLAGS_W-1:0] sent_flags,
    output wire                          list_done,
    output wire [      `DSC_FRAME_W-1:0] list_frame,
    output wire [`DSC_LIST_SOURCE_W-1:0] list_source,
    output wire                          build_discard,
    input  wire                          sent_ready,

    // List chosen for each strobe
    output wire                          list_choice_valid,
    output wire [      `DSC_FRAME_W-1:0] list_choice_frame,
    output wire [`DSC_LIST_SOURCE_W-1:0] list_choice_source,

    output wire [`DSC_EVENT_COUNT-1:0] event_emitter
);

  `include "dsc_defs.vh"

  // SIZES
  localparam integer ADDRESS_W = $clog2(MAX_RECORDS);
  localparam integer COUNT_W = $clog2(MAX_RECORDS + 1);
  localparam integer COPY_ADDRESS_W = $clog2(COPY_RECORDS);
  localparam integer COPY_COUNT_W = $clog2(COPY_RECORDS + 1);
  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam integer FLAGS_W = `DSC_FLAGS_W;

  localparam [COUNT_W-1:0] FULL_COUNT = MAX_RECORDS[COUNT_W-1:0];
  localparam [COPY_COUNT_W-1:0] COPY_FULL_COUNT = COPY_RECORDS[COPY_COUNT_W-1:0];
  localparam [COUNT_W-1:0] ONE_RECORD = 1;
  localparam [DEADLINE_W-1:0] DEADLINE_ONE = 1;
  localparam [DEADLINE_W-1:0] DEADLINE_TWO = 2;
  localparam [QUEUE_COUNT_W+1:0] QUEUE_LIMIT = QUEUE_DEPTH[QUEUE_COUNT_W+1:0];

  // BUFFER STATES
  localparam [1:0] BUFFER_FREE = 2'd0;
  localparam [1:0] BUFFER_FILLING = 2'd1;
  localparam [1:0] BUFFER_READY = 2'd2;
  localparam [1:0] BUFFER_SENDING = 2'd3;

  // LIST SOURCES, AS ON list_source
  localparam [1:0] SOURCE_BUILD = 2'd0;
  localparam [1:0] SOURCE_REPEAT = 2'd1;
  localparam [1:0] SOURCE_EMPTY = 2'd2;

  // WHERE A LIST IS READ FROM
  localparam [1:0] READ_BUFFER = 2'd0;
  localparam [1:0] READ_COPY = 2'd1;
  localparam [1:0] READ_NONE = 2'd2;

  // The pinned mark of a record rides in the low bit of the reserved field,
  // above WAVELENGTH, while the record sits in a build buffer. The field is
  // cleared on the way out.
  localparam integer RESERVED_LSB = REC_WAVELENGTH_LSB + WAVELENGTH_W;
  localparam integer RESERVED_W = 32 - RESERVED_LSB;
  localparam integer MARK_BIT = RESERVED_LSB;

  // DISCARD SLOTS
  localparam integer DISCARD_BUFFER0 = 0;
  localparam integer DISCARD_BUFFER1 = 1;
  localparam integer DISCARD_END = 2;
  localparam integer DISCARD_SLOTS = 3;

  localparam [FLAGS_W-1:0] FLAGS_EMPTY = 8'd1 << FLAG_EMPTY;
  localparam [FLAGS_W-1:0] FLAGS_MISS = 8'd1 << FLAG_MISS;
  localparam [FLAGS_W-1:0] FLAGS_REPEAT = 8'd1 << FLAG_REPEAT;

  // STATE
  reg init_done_reg;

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

  reg request_valid_reg;
  reg [1:0] request_kind_reg;
  reg [FRAME_W-1:0] request_frame_reg;
  reg [DEADLINE_W-1:0] deadline_count_reg;
  reg deadline_expired_reg;
  reg request_valid_next;
  reg [1:0] request_kind_next;
  reg [FRAME_W-1:0] request_frame_next;
  reg [DEADLINE_W-1:0] deadline_count_next;
  reg deadline_expired_next;

  reg list_active_reg;
  reg [1:0] list_source_reg;
  reg [1:0] list_read_reg;
  reg list_buffer_reg;
  reg [FRAME_W-1:0] list_frame_reg;
  reg [FLAGS_W-1:0] list_flags_reg;
  reg [COUNT_W-1:0] reads_left_reg;
  reg [ADDRESS_W-1:0] read_address_reg;
  reg list_active_next;
  reg [1:0] list_source_next;
  reg [1:0] list_read_next;
  reg list_buffer_next;
  reg [FRAME_W-1:0] list_frame_next;
  reg [FLAGS_W-1:0] list_flags_next;
  reg [COUNT_W-1:0] reads_left_next;
  reg [ADDRESS_W-1:0] read_address_next;

  reg [COPY_COUNT_W-1:0] copy_count_reg;
  reg [EPOCH_W-1:0] copy_epoch_reg;
  reg [COPY_COUNT_W-1:0] copy_written_reg;
  reg [COPY_COUNT_W-1:0] copy_count_next;
  reg [EPOCH_W-1:0] copy_epoch_next;
  reg [COPY_COUNT_W-1:0] copy_written_next;

  reg pipe1_valid_reg;
  reg pipe1_last_reg;
  reg pipe2_valid_reg;
  reg pipe2_last_reg;

  reg list_done_reg;
  reg [FRAME_W-1:0] list_frame_out_reg;
  reg [FRAME_W-1:0] discard_frame_out_reg;
  reg choice_valid_reg;
  reg [FRAME_W-1:0] choice_frame_reg;
  reg [1:0] choice_source_reg;
  reg [1:0] list_source_out_reg;
  reg build_discard_reg;
  reg deadline_miss_reg;

  reg [DISCARD_SLOTS-1:0] discard_pending_reg;
  reg [FRAME_W-1:0] discard_frame_reg[0:DISCARD_SLOTS-1];
  reg [DISCARD_SLOTS-1:0] discard_pending_next;
  reg [FRAME_W-1:0] discard_frame_next[0:DISCARD_SLOTS-1];
  reg [DISCARD_SLOTS-1:0] discard_grant;

  // RAM PORTS
  wire [RECORD_W-1:0] buffer0_read_data;
  wire [RECORD_W-1:0] buffer1_read_data;
  wire [RECORD_W-1:0] copy_read_data;
  reg [1:0] buffer_enable;
  reg [1:0] buffer_write_enable;
  reg [ADDRESS_W-1:0] buffer_address[0:1];
  wire [RECORD_W-1:0] buffer_write_data;
  wire copy_enable;
  wire copy_write_enable;
  wire [COPY_ADDRESS_W-1:0] copy_address;

  // RECORD STREAM
  wire queue_push;
  wire [QUEUE_COUNT_W-1:0] queue_count;
  wire list_end;
  wire record_report;

  // REPORTS TO THE LEDGER
  // A record's report and a discard each wait in a register for sent_ready.
  // A second beat is loaded only when the record's register will be free, so
  // the report always finds it empty when the beat moves. A list end and a
  // discard share list_frame, so the list end waits while a discard is shown,
  // and no discard is granted while a list end is shown and not taken.
  wire report_blocked = list_done_reg & build_discard_reg;
  wire record_taken = record_report & sent_ready & ~report_blocked;
  wire second_allowed = ~record_report | record_taken;
  wire list_end_held = list_done_reg & ~build_discard_reg & ~sent_ready;
  wire discard_open = (~build_discard_reg | sent_ready) & ~list_end_held;

  integer index;

  // REQUEST DECISION
  // A list begins only with the engine idle, from the strobe waiting in the
  // request register.
  wire request_normal = (request_kind_reg == STROBE_NORMAL);
  wire ready_match0 = (buffer_state_reg[0] == BUFFER_READY) &&
      (buffer_frame_reg[0] == request_frame_reg);
  wire ready_match1 = (buffer_state_reg[1] == BUFFER_READY) &&
      (buffer_frame_reg[1] == request_frame_reg);
  wire decide = ~list_active_reg & request_valid_reg & running;
  wire begin_marker = decide & ~request_normal;
  wire begin_build = decide & request_normal & (ready_match0 | ready_match1);
  wire begin_miss = decide & request_normal & ~(ready_match0 | ready_match1) & deadline_expired_reg;
  wire begin_list = begin_marker | begin_build | begin_miss;
  wire begin_buffer = ~ready_match0;
  wire copy_usable = (copy_count_reg != {COPY_COUNT_W{1'b0}}) && (copy_epoch_reg == cfg_epoch);

  // STROBE ARRIVAL
  wire strobe_accept = strobe_event & running;
  wire strobe_normal = (strobe_kind == STROBE_NORMAL);
  wire request_drop = strobe_accept & request_valid_reg & ~begin_list;
  wire choice_drop = request_valid_reg & ~begin_list & (strobe_accept | ~running);

  // BUILD END
  // A build is dropped at its end when it has no buffer, was doomed by an
  // earlier strobe or miss, is passed by a strobe in this cycle, or its frame
  // has reached its deadline unserved.
  wire build_end = build_done & building_reg;
  wire end_late = request_valid_reg & request_normal & deadline_expired_reg &
      (request_frame_reg == build_frame_reg);
  wire end_passed = strobe_accept & (~strobe_normal | (strobe_frame != build_frame_reg));
  wire end_at_zero = strobe_accept & strobe_normal & (strobe_frame == build_frame_reg) &
      (strobe_deadline == {DEADLINE_W{1'b0}});
  wire end_discard = ~build_slot_valid_reg | build_doomed_reg | end_passed | end_late | end_at_zero |
      ~running;
  wire record_write = record_write_valid & building_reg & build_slot_valid_reg &
      (write_count_reg != FULL_COUNT);
  wire [COUNT_W-1:0] end_count = write_count_reg + {{(COUNT_W - 1) {1'b0}}, record_write};

  // BUILD START
  // A build that finds both buffers taken, one sending and one holding an
  // unsent list, has nowhere to go and is discarded when it ends.
  wire start_slot_valid = (buffer_state_reg[0] == BUFFER_FREE) ||
      (buffer_state_reg[1] == BUFFER_FREE);
  wire start_slot = (buffer_state_reg[0] != BUFFER_FREE);

  // READ ISSUE
  wire [QUEUE_COUNT_W+1:0] queue_committed = {2'b00, queue_count} +
      {{(QUEUE_COUNT_W + 1) {1'b0}}, pipe1_valid_reg} + {{(QUEUE_COUNT_W + 1) {1'b0}}, pipe2_valid_reg};
  wire read_issue = list_active_reg & (reads_left_reg != {COUNT_W{1'b0}}) &
      (queue_committed < QUEUE_LIMIT);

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
      if (list_end && (list_source_reg == SOURCE_BUILD) && (list_buffer_reg == index[0])) begin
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
                         (begin_miss && request_frame_reg == build_frame_reg))) begin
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

  // STROBE REQUEST AND DEADLINE
  // strobe_event comes one cycle after frame_start, and a build is in time if
  // it ends at most strobe_deadline cycles after frame_start. The expired flag
  // is therefore set from strobe_deadline cycles after strobe_event on, and a
  // build ending with strobe_event itself is late only at deadline 0.
  always @* begin
    request_valid_next    = request_valid_reg;
    request_kind_next     = request_kind_reg;
    request_frame_next    = request_frame_reg;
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
        copy_epoch_next = buffer_epoch_reg[list_buffer_reg];
      end
    end

    if (begin_list) begin
      list_active_next  = 1'b1;
      list_buffer_next  = begin_buffer;
      list_frame_next   = request_frame_reg;
      read_address_next = {ADDRESS_W{1'b0}};
      copy_written_next = {COPY_COUNT_W{1'b0}};
      reads_left_next   = ONE_RECORD;
      list_read_next    = READ_NONE;
      if (begin_build) begin
        list_source_next = SOURCE_BUILD;
        if (buffer_count_reg[begin_buffer] == {COUNT_W{1'b0}}) begin
          list_flags_next = FLAGS_EMPTY;
        end else begin
          list_read_next  = READ_BUFFER;
          list_flags_next = 8'd0;
          reads_left_next = buffer_count_reg[begin_buffer];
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
      if ((buffer_state_reg[index] == BUFFER_READY) && (buffer_state_next[index] == BUFFER_FREE)) begin
        discard_pending_next[index] = 1'b1;
        discard_frame_next[index]   = buffer_frame_reg[index];
      end
    end

    if (build_end && end_discard) begin
      discard_pending_next[DISCARD_END] = 1'b1;
      discard_frame_next[DISCARD_END]   = build_frame_reg;
    end
  end

  // BUFFER RAMS
  wire unused_reserved_bit = record_write_data[MARK_BIT];  // written as 0
  assign buffer_write_data = {
    record_write_data[RECORD_W-1:MARK_BIT+1], record_write_pinned, record_write_data[MARK_BIT-1:0]
  };

  // The RAMs have no reset, so their enables are held low in reset, where
  // the control flops may still be unknown.
  always @* begin
    for (index = 0; index < 2; index = index + 1) begin
      buffer_write_enable[index] = rst_n && record_write && (build_slot_reg == index[0]);
      buffer_enable[index] = buffer_write_enable[index] || (rst_n && read_issue &&
          list_read_reg == READ_BUFFER && list_buffer_reg == index[0]);
      buffer_address[index] = buffer_write_enable[index] ? write_count_reg[ADDRESS_W-1:0] :
          read_address_reg;
    end
  end

  dsc_ram_1p #(
      .WIDTH(RECORD_W),
      .DEPTH(MAX_RECORDS)
  ) u_buffer0 (
      .clk         (clk),
      .enable      (buffer_enable[0]),
      .write_enable(buffer_write_enable[0]),
      .address     (buffer_address[0]),
      .write_data  (buffer_write_data),
      .read_data   (buffer0_read_data)
  );

  dsc_ram_1p #(
      .WIDTH(RECORD_W),
      .DEPTH(MAX_RECORDS)
  ) u_buffer1 (
      .clk         (clk),
      .enable      (buffer_enable[1]),
      .write_enable(buffer_write_enable[1]),
      .address     (buffer_address[1]),
      .write_data  (buffer_write_data),
      .read_data   (buffer1_read_data)
  );

  // RECORD AT THE RAM OUTPUT
  // The list's buffer and source are copied for every 32 record bits, so
  // that each select drives a short net. The copies are equal, and are kept
  // so that synthesis does not join them again.
  localparam integer SLICE_W = 32;
  localparam integer SLICES = RECORD_W / SLICE_W;

  (* keep *)reg [  SLICES-1:0] select_buffer_reg;
  (* keep *)reg [2*SLICES-1:0] select_read_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      select_buffer_reg <= {SLICES{1'b0}};
      select_read_reg   <= {SLICES{READ_NONE}};
    end else begin
      select_buffer_reg <= {SLICES{list_buffer_next}};
      select_read_reg   <= {SLICES{list_read_next}};
    end
  end

  wire [RECORD_W-1:0] buffer_record;
  reg  [RECORD_W-1:0] buffer_output;
  reg  [RECORD_W-1:0] copy_output;
  reg  [RECORD_W-1:0] marker_output;
  wire [RECORD_W-1:0] pipe2_record;

  always @* begin
    buffer_output = buffer_record;
    buffer_output[RESERVED_LSB+:RESERVED_W] = {RESERVED_W{1'b0}};

    copy_output = copy_read_data;
    copy_output[REC_FRAME_LSB+:FRAME_W] = list_frame_reg;
    copy_output[REC_FLAGS_LSB+:FLAGS_W] = copy_read_data[REC_FLAGS_LSB+:FLAGS_W] | list_flags_reg;

    marker_output = {RECORD_W{1'b0}};
    marker_output[REC_FRAME_LSB+:FRAME_W] = list_frame_reg;
    marker_output[REC_FLAGS_LSB+:FLAGS_W] = list_flags_reg;
  end

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : record_slice
      localparam integer LOW = slice * SLICE_W;
      wire [1:0] read_kind = select_read_reg[2*slice+:2];

      assign buffer_record[LOW+:SLICE_W] = select_buffer_reg[slice] ?
          buffer1_read_data[LOW+:SLICE_W] : buffer0_read_data[LOW+:SLICE_W];
      assign pipe2_record[LOW+:SLICE_W] = (read_kind == READ_BUFFER) ?
          buffer_output[LOW+:SLICE_W] : (read_kind == READ_COPY) ? copy_output[LOW+:SLICE_W] :
          marker_output[LOW+:SLICE_W];
    end
  endgenerate

  // LAST PINNED SCHEDULE
  assign copy_write_enable = rst_n && pipe2_valid_reg && (list_read_reg == READ_BUFFER) &&
      buffer_record[MARK_BIT] && (copy_written_reg != COPY_FULL_COUNT);
  assign copy_enable = copy_write_enable || (rst_n && read_issue && list_read_reg == READ_COPY);
  assign copy_address = copy_write_enable ? copy_written_reg[COPY_ADDRESS_W-1:0] :
      read_address_reg[COPY_ADDRESS_W-1:0];

  dsc_ram_1p #(
      .WIDTH(RECORD_W),
      .DEPTH(COPY_RECORDS)
  ) u_copy (
      .clk         (clk),
      .enable      (copy_enable),
      .write_enable(copy_write_enable),
      .address     (copy_address),
      .write_data  (pipe2_record),
      .read_data   (copy_read_data)
  );

  // RECORD STREAM
  assign queue_push = pipe2_valid_reg;

  dsc_emitter_stream #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) stream (
      .clk              (clk),
      .rst_n            (rst_n),
      .record_valid     (queue_push),
      .record_last      (pipe2_last_reg),
      .record_data      (pipe2_record),
      .queue_count      (queue_count),
      .list_end         (list_end),
      .second_allowed   (second_allowed),
      .m_axis_rec_tvalid(m_axis_rec_tvalid),
      .m_axis_rec_tready(m_axis_rec_tready),
      .m_axis_rec_tdata (m_axis_rec_tdata),
      .m_axis_rec_tlast (m_axis_rec_tlast),
      .sent_valid       (record_report),
      .sent_taken       (record_taken),
      .sent_frame       (sent_frame),
      .sent_tag         (sent_tag),
      .sent_words       (sent_words),
      .sent_flags       (sent_flags)
  );

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
      for (index = 0; index < 2; index = index + 1) begin
        buffer_state_reg[index] <= BUFFER_FREE;
        buffer_frame_reg[index] <= {FRAME_W{1'b0}};
        buffer_count_reg[index] <= {COUNT_W{1'b0}};
        buffer_epoch_reg[index] <= {EPOCH_W{1'b0}};
      end
      building_reg          <= 1'b0;
      build_slot_valid_reg  <= 1'b0;
      build_slot_reg        <= 1'b0;
      build_doomed_reg      <= 1'b0;
      build_frame_reg       <= {FRAME_W{1'b0}};
      write_count_reg       <= {COUNT_W{1'b0}};
      request_valid_reg     <= 1'b0;
      request_kind_reg      <= STROBE_START;
      request_frame_reg     <= {FRAME_W{1'b0}};
      deadline_count_reg    <= {DEADLINE_W{1'b0}};
      deadline_expired_reg  <= 1'b0;
      list_active_reg       <= 1'b0;
      list_source_reg       <= SOURCE_BUILD;
      list_read_reg         <= READ_NONE;
      list_buffer_reg       <= 1'b0;
      list_frame_reg        <= {FRAME_W{1'b0}};
      list_flags_reg        <= 8'd0;
      reads_left_reg        <= {COUNT_W{1'b0}};
      read_address_reg      <= {ADDRESS_W{1'b0}};
      copy_count_reg        <= {COPY_COUNT_W{1'b0}};
      copy_epoch_reg        <= {EPOCH_W{1'b0}};
      copy_written_reg      <= {COPY_COUNT_W{1'b0}};
      pipe1_valid_reg       <= 1'b0;
      pipe1_last_reg        <= 1'b0;
      pipe2_valid_reg       <= 1'b0;
      pipe2_last_reg        <= 1'b0;
      list_done_reg         <= 1'b0;
      list_frame_out_reg    <= {FRAME_W{1'b0}};
      discard_frame_out_reg <= {FRAME_W{1'b0}};
      choice_valid_reg      <= 1'b0;
      choice_frame_reg      <= {FRAME_W{1'b0}};
      choice_source_reg     <= SOURCE_BUILD;
      list_source_out_reg   <= SOURCE_BUILD;
      build_discard_reg     <= 1'b0;
      deadline_miss_reg     <= 1'b0;
      discard_pending_reg   <= 3'b000;
      for (index = 0; index < 3; index = index + 1) begin
        discard_frame_reg[index] <= {FRAME_W{1'b0}};
      end
    end else begin
      init_done_reg <= 1'b1;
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
      request_valid_reg    <= request_valid_next;
      request_kind_reg     <= request_kind_next;
      request_frame_reg    <= request_frame_next;
      deadline_count_reg   <= deadline_count_next;
      deadline_expired_reg <= deadline_expired_next;
      list_active_reg      <= list_active_next;
      list_source_reg      <= list_source_next;
      list_read_reg        <= list_read_next;
      list_buffer_reg      <= list_buffer_next;
      list_frame_reg       <= list_frame_next;
      list_flags_reg       <= list_flags_next;
      reads_left_reg       <= reads_left_next;
      read_address_reg     <= read_address_next;
      copy_count_reg       <= copy_count_next;
      copy_epoch_reg       <= copy_epoch_next;
      copy_written_reg     <= copy_written_next;

      // read pipeline, matching the RAM latency
      pipe1_valid_reg      <= read_issue;
      pipe1_last_reg       <= (reads_left_reg == ONE_RECORD);
      pipe2_valid_reg      <= pipe1_valid_reg;
      pipe2_last_reg       <= pipe1_last_reg;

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
      if (list_end) begin
        list_frame_out_reg  <= list_frame_reg;
        list_source_out_reg <= list_source_reg;
      end
      if (discard_grant[DISCARD_END]) begin
        discard_frame_out_reg <= discard_frame_reg[DISCARD_END];
      end else if (discard_grant[DISCARD_BUFFER0]) begin
        discard_frame_out_reg <= discard_frame_reg[DISCARD_BUFFER0];
      end else if (discard_grant[DISCARD_BUFFER1]) begin
        discard_frame_out_reg <= discard_frame_reg[DISCARD_BUFFER1];
      end

      // list choices
      choice_valid_reg <= begin_list | choice_drop;
      if (begin_list | choice_drop) begin
        choice_frame_reg  <= request_frame_reg;
        choice_source_reg <= begin_list ? list_source_next : SOURCE_EMPTY;
      end

      deadline_miss_reg   <= begin_miss | request_drop;
      discard_pending_reg <= discard_pending_next;
      for (index = 0; index < 3; index = index + 1) begin
        discard_frame_reg[index] <= discard_frame_next[index];
      end
    end
  end

  // OUTPUTS
  assign init_done_emitter  = init_done_reg;
  assign sent_valid         = record_report & ~report_blocked;
  assign list_done          = list_done_reg & ~build_discard_reg;
  assign list_frame         = build_discard_reg ? discard_frame_out_reg : list_frame_out_reg;
  assign list_source        = list_source_out_reg;
  assign build_discard      = build_discard_reg;

  assign list_choice_valid  = choice_valid_reg;
  assign list_choice_frame  = choice_frame_reg;
  assign list_choice_source = choice_source_reg;

  assign event_emitter      = {{(EVENT_COUNT - 1) {1'b0}}, deadline_miss_reg} << EV_DEADLINE_MISS;

endmodule
