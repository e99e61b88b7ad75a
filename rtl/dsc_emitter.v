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
    input wire                          active_port,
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
    output wire                   m_axis_rec_tdest,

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
    output wire                          discard_passed,  // a strobe reached the ledger first
    input  wire                          sent_ready,
    output wire                          reports_idle,    // nothing owed to the ledger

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
  localparam integer COPY_COUNT_W = $clog2(COPY_RECORDS + 1);
  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam integer FLAGS_W = `DSC_FLAGS_W;

  // STROBE ARRIVAL
  wire strobe_accept = strobe_event & running;
  wire strobe_normal = (strobe_kind == STROBE_NORMAL);

  // WAITING STROBE
  wire request_valid;
  wire request_normal;
  wire [FRAME_W-1:0] request_frame;
  wire deadline_expired;
  wire request_drop;
  wire choice_drop;

  // BUILD BUFFERS
  wire [1:0] ready_match;
  wire [2*COUNT_W-1:0] buffer_count;
  wire [2*EPOCH_W-1:0] buffer_epoch;
  wire record_write;
  wire build_slot;
  wire [ADDRESS_W-1:0] write_address;
  wire [1:0] ready_dropped;
  wire [2*FRAME_W-1:0] ready_frame;
  wire build_dropped;
  wire [FRAME_W-1:0] dropped_frame;

  // LIST ENGINE
  wire begin_list;
  wire begin_build;
  wire begin_miss;
  wire begin_buffer;
  wire [1:0] current_list_source;
  wire [1:0] list_source_next;
  wire [1:0] list_read;
  wire [1:0] list_read_next;
  wire list_buffer;
  wire list_buffer_next;
  wire [FRAME_W-1:0] current_list_frame;
  wire [FLAGS_W-1:0] list_flags;
  wire read_issue;
  wire read_last;
  wire [ADDRESS_W-1:0] read_address;
  wire [COPY_COUNT_W-1:0] copy_written;
  wire copy_write_enable;

  // RECORD STREAM
  wire pipe1_valid;
  wire pipe2_valid;
  wire pipe2_last;
  wire [RECORD_W-1:0] pipe2_record;
  wire queue_push;
  wire [QUEUE_COUNT_W-1:0] queue_count;
  wire list_end;
  wire record_report;
  wire record_taken;
  wire second_allowed;
  wire deadline_miss;

  reg init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
    end else begin
      init_done_reg <= 1'b1;
    end
  end

  // BUILD BUFFERS
  dsc_emitter_buffers #(
      .MAX_RECORDS(MAX_RECORDS)
  ) u_buffers (
      .clk               (clk),
      .rst_n             (rst_n),
      .running           (running),
      .cfg_epoch         (cfg_epoch),
      .strobe_accept     (strobe_accept),
      .strobe_normal     (strobe_normal),
      .strobe_frame      (strobe_frame),
      .strobe_deadline   (strobe_deadline),
      .build_start       (build_start),
      .build_frame       (build_frame),
      .build_done        (build_done),
      .record_write_valid(record_write_valid),
      .request_valid     (request_valid),
      .request_normal    (request_normal),
      .request_frame     (request_frame),
      .deadline_expired  (deadline_expired),
      .ready_match       (ready_match),
      .begin_build       (begin_build),
      .begin_buffer      (begin_buffer),
      .begin_miss        (begin_miss),
      .list_end          (list_end),
      .list_source       (current_list_source),
      .list_buffer       (list_buffer),
      .buffer_count      (buffer_count),
      .buffer_epoch      (buffer_epoch),
      .record_write      (record_write),
      .build_slot        (build_slot),
      .write_address     (write_address),
      .ready_dropped     (ready_dropped),
      .ready_frame       (ready_frame),
      .build_dropped     (build_dropped),
      .dropped_frame     (dropped_frame)
  );

  // LIST ENGINE
  dsc_emitter_list #(
      .MAX_RECORDS (MAX_RECORDS),
      .COPY_RECORDS(COPY_RECORDS),
      .QUEUE_DEPTH (QUEUE_DEPTH)
  ) u_list (
      .clk              (clk),
      .rst_n            (rst_n),
      .running          (running),
      .cfg_epoch        (cfg_epoch),
      .strobe_accept    (strobe_accept),
      .active_port      (active_port),
      .strobe_kind      (strobe_kind),
      .strobe_frame     (strobe_frame),
      .strobe_deadline  (strobe_deadline),
      .request_valid    (request_valid),
      .request_normal   (request_normal),
      .request_frame    (request_frame),
      .deadline_expired (deadline_expired),
      .request_drop     (request_drop),
      .choice_drop      (choice_drop),
      .ready_match      (ready_match),
      .buffer_count     (buffer_count),
      .buffer_epoch     (buffer_epoch),
      .begin_list       (begin_list),
      .begin_build      (begin_build),
      .begin_miss       (begin_miss),
      .begin_buffer     (begin_buffer),
      .list_source      (current_list_source),
      .list_source_next (list_source_next),
      .list_read        (list_read),
      .list_read_next   (list_read_next),
      .list_buffer      (list_buffer),
      .list_buffer_next (list_buffer_next),
      .list_frame       (current_list_frame),
      .list_flags       (list_flags),
      .list_port        (m_axis_rec_tdest),
      .list_end         (list_end),
      .queue_count      (queue_count),
      .pipe1_valid      (pipe1_valid),
      .pipe2_valid      (pipe2_valid),
      .read_issue       (read_issue),
      .read_last        (read_last),
      .read_address     (read_address),
      .copy_write_enable(copy_write_enable),
      .copy_written     (copy_written)
  );

  // RECORD STORE
  dsc_emitter_records #(
      .MAX_RECORDS (MAX_RECORDS),
      .COPY_RECORDS(COPY_RECORDS)
  ) u_records (
      .clk                (clk),
      .rst_n              (rst_n),
      .record_write_data  (record_write_data),
      .record_write_pinned(record_write_pinned),
      .record_write       (record_write),
      .build_slot         (build_slot),
      .write_address      (write_address),
      .read_issue         (read_issue),
      .read_last          (read_last),
      .read_address       (read_address),
      .list_read          (list_read),
      .list_read_next     (list_read_next),
      .list_buffer        (list_buffer),
      .list_buffer_next   (list_buffer_next),
      .list_frame         (current_list_frame),
      .list_flags         (list_flags),
      .copy_written       (copy_written),
      .copy_write_enable  (copy_write_enable),
      .pipe1_valid        (pipe1_valid),
      .pipe2_valid        (pipe2_valid),
      .pipe2_last         (pipe2_last),
      .pipe2_record       (pipe2_record)
  );

  // RECORD STREAM
  assign queue_push = pipe2_valid;

  dsc_emitter_stream #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) stream (
      .clk              (clk),
      .rst_n            (rst_n),
      .record_valid     (queue_push),
      .record_last      (pipe2_last),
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

  // REPORTS
  dsc_emitter_reports u_reports (
      .clk               (clk),
      .rst_n             (rst_n),
      .strobe_event      (strobe_event),
      .list_end          (list_end),
      .ending_frame      (current_list_frame),
      .ending_source     (current_list_source),
      .begin_list        (begin_list),
      .begin_miss        (begin_miss),
      .list_source_next  (list_source_next),
      .request_drop      (request_drop),
      .choice_drop       (choice_drop),
      .request_frame     (request_frame),
      .ready_dropped     (ready_dropped),
      .ready_frame       (ready_frame),
      .build_dropped     (build_dropped),
      .dropped_frame     (dropped_frame),
      .record_report     (record_report),
      .record_taken      (record_taken),
      .second_allowed    (second_allowed),
      .sent_valid        (sent_valid),
      .list_done         (list_done),
      .list_frame        (list_frame),
      .list_source       (list_source),
      .build_discard     (build_discard),
      .discard_passed    (discard_passed),
      .sent_ready        (sent_ready),
      .reports_idle      (reports_idle),
      .list_choice_valid (list_choice_valid),
      .list_choice_frame (list_choice_frame),
      .list_choice_source(list_choice_source),
      .deadline_miss     (deadline_miss)
  );

  // OUTPUTS
  assign init_done_emitter = init_done_reg;
  assign event_emitter     = {{(EVENT_COUNT - 1) {1'b0}}, deadline_miss} << EV_DEADLINE_MISS;

endmodule
