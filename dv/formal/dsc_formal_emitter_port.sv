module dsc_formal_emitter_port #(
    parameter int MAX_RECORDS  = 4,
    parameter int COPY_RECORDS = 2
) (
    input logic         clk,
    input logic         rst_n,
    input logic         running,
    input logic [ 15:0] cfg_epoch,
    input logic         strobe_event,
    input logic [  1:0] strobe_kind,
    input logic [ 31:0] strobe_frame,
    input logic [ 15:0] strobe_deadline,
    input logic         build_start,
    input logic [ 31:0] build_frame,
    input logic         build_done,
    input logic         record_write_valid,
    input logic [127:0] record_write_data,
    input logic         record_write_pinned,
    input logic         m_axis_rec_tready,
    input logic         sent_ready,
    input logic         active_port
);

  localparam logic [1:0] SOURCE_BUILD = 2'd0;
  localparam logic [1:0] SOURCE_REPEAT = 2'd1;
  localparam logic [1:0] SOURCE_EMPTY = 2'd2;

  logic        init_done_emitter;
  logic        m_axis_rec_tvalid;
  logic [63:0] m_axis_rec_tdata;
  logic        m_axis_rec_tlast;
  logic        m_axis_rec_tdest;
  logic        sent_valid;
  logic [31:0] sent_frame;
  logic [15:0] sent_tag;
  logic [15:0] sent_words;
  logic [ 7:0] sent_flags;
  logic        list_done;
  logic [31:0] list_frame;
  logic [ 1:0] list_source;
  logic        build_discard;
  logic        discard_passed;
  logic        list_choice_valid;
  logic [31:0] list_choice_frame;
  logic [ 1:0] list_choice_source;
  logic [25:0] event_emitter;

  dsc_emitter #(
      .MAX_RECORDS (MAX_RECORDS),
      .COPY_RECORDS(COPY_RECORDS)
  ) emitter (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done_emitter  (init_done_emitter),
      .running            (running),
      .cfg_epoch          (cfg_epoch),
      .active_port        (active_port),
      .strobe_event       (strobe_event),
      .strobe_kind        (strobe_kind),
      .strobe_frame       (strobe_frame),
      .strobe_deadline    (strobe_deadline),
      .build_start        (build_start),
      .build_frame        (build_frame),
      .build_done         (build_done),
      .record_write_valid (record_write_valid),
      .record_write_data  (record_write_data),
      .record_write_pinned(record_write_pinned),
      .m_axis_rec_tvalid  (m_axis_rec_tvalid),
      .m_axis_rec_tready  (m_axis_rec_tready),
      .m_axis_rec_tdata   (m_axis_rec_tdata),
      .m_axis_rec_tlast   (m_axis_rec_tlast),
      .m_axis_rec_tdest   (m_axis_rec_tdest),
      .sent_valid         (sent_valid),
      .sent_frame         (sent_frame),
      .sent_tag           (sent_tag),
      .sent_words         (sent_words),
      .sent_flags         (sent_flags),
      .list_done          (list_done),
      .list_frame         (list_frame),
      .list_source        (list_source),
      .build_discard      (build_discard),
      .discard_passed      (discard_passed),
      .sent_ready         (sent_ready),
      .list_choice_valid  (list_choice_valid),
      .list_choice_frame  (list_choice_frame),
      .list_choice_source (list_choice_source),
      .event_emitter      (event_emitter)
  );

  // START
  // The harness starts from any state, so nothing is checked before the first
  // reset.
  logic reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  wire active = reset_seen_reg && rst_n;

  // PORT OF THE STROBE
  // A list carries active_port as it was at the latest strobe accepted before
  // the list began. Its first beat is valid FIRST_BEAT_LATENCY cycles after
  // that begin, so the strobe port is delayed by as many cycles and compared
  // at the first beat.
  localparam int FIRST_BEAT_LATENCY = 5;

  logic                          strobe_port_reg;
  logic [FIRST_BEAT_LATENCY-1:0] strobe_port_delay_reg;

  wire                           strobe_accept = strobe_event && running;
  wire                           list_port_expected = strobe_port_delay_reg[FIRST_BEAT_LATENCY-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      strobe_port_reg       <= 1'b0;
      strobe_port_delay_reg <= '0;
    end else begin
      if (strobe_accept) strobe_port_reg <= active_port;
      strobe_port_delay_reg <= {strobe_port_delay_reg[FIRST_BEAT_LATENCY-2:0], strobe_port_reg};
    end
  end

  // OPEN LIST
  // A list is open from the cycle after its first valid beat up to the cycle
  // in which its TLAST beat moves, and keeps the TDEST of that first beat.
  logic list_open_reg;
  logic list_tdest_reg;
  logic list_stalled_reg;
  logic list_port_moved_reg;
  logic list_long_reg;  // more than one record
  logic list_beat_reg;

  wire  beat_move = m_axis_rec_tvalid && m_axis_rec_tready;
  wire  list_first = m_axis_rec_tvalid && !list_open_reg;
  wire  list_tdest_now = list_open_reg ? list_tdest_reg : m_axis_rec_tdest;

  always @(posedge clk) begin
    if (!rst_n) begin
      list_open_reg <= 1'b0;
    end else begin
      if (beat_move && m_axis_rec_tlast) begin
        list_open_reg <= 1'b0;
      end else if (list_first) begin
        list_open_reg <= 1'b1;
      end
      if (list_first) begin
        list_tdest_reg      <= m_axis_rec_tdest;
        list_stalled_reg    <= 1'b0;
        list_port_moved_reg <= 1'b0;
        list_long_reg       <= 1'b0;
        list_beat_reg       <= beat_move;
      end else if (beat_move) begin
        list_beat_reg <= !list_beat_reg;
        if (list_beat_reg && !m_axis_rec_tlast) list_long_reg <= 1'b1;
      end
      if (m_axis_rec_tvalid && !m_axis_rec_tready) list_stalled_reg <= 1'b1;
      if (active_port != list_tdest_now) list_port_moved_reg <= 1'b1;
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (active && list_first) assert (m_axis_rec_tdest == list_port_expected);
    if (active && list_open_reg) assert (m_axis_rec_tdest == list_tdest_reg);
  end

  // REACH
  // Each kind of list ends on its port after a stall and a change of
  // active_port inside it, a built one with more than one record. Each kind
  // also ends on the other port than the list before it, and a list on port 1
  // follows one on port 0. The kind is read from list_source in the cycle
  // after the TLAST beat.
  logic ended_reg;
  logic ended_tdest_reg;
  logic tested_end_reg;
  logic tested_long_reg;
  logic switched_end_reg;  // on the other port than the list before

  wire  list_end = active && beat_move && m_axis_rec_tlast;

  always @(posedge clk) begin
    if (!rst_n) begin
      ended_reg        <= 1'b0;
      tested_end_reg   <= 1'b0;
      switched_end_reg <= 1'b0;
    end else begin
      tested_end_reg   <= list_end && list_stalled_reg && list_port_moved_reg;
      switched_end_reg <= list_end && ended_reg && m_axis_rec_tdest != ended_tdest_reg;
      tested_long_reg  <= list_long_reg;
      if (list_end) begin
        ended_reg       <= 1'b1;
        ended_tdest_reg <= m_axis_rec_tdest;
      end
    end
  end

  always @(posedge clk) begin
    if (active) begin
      cover (tested_end_reg && tested_long_reg && list_source == SOURCE_BUILD);
      cover (tested_end_reg && list_source == SOURCE_REPEAT);
      cover (tested_end_reg && list_source == SOURCE_EMPTY);
      cover (switched_end_reg && list_source == SOURCE_BUILD);
      cover (switched_end_reg && list_source == SOURCE_REPEAT);
      cover (switched_end_reg && list_source == SOURCE_EMPTY);
      cover (list_end && m_axis_rec_tdest && ended_reg && !ended_tdest_reg);
    end
  end

endmodule
