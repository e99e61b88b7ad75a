module dsc_formal_emitter #(
    parameter int MAX_RECORDS  = 4,
    parameter int COPY_RECORDS = 2,
    parameter int READY_GAP    = 2,
    parameter int LIST_BOUND   = 40,
    parameter int STALL_LIMIT  = 8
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
    input logic         active_port
);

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
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done_emitter (init_done_emitter),
      .running           (running),
      .cfg_epoch         (cfg_epoch),
      .active_port       (active_port),
      .strobe_event      (strobe_event),
      .strobe_kind       (strobe_kind),
      .strobe_frame      (strobe_frame),
      .strobe_deadline   (strobe_deadline),
      .build_start       (build_start),
      .build_frame       (build_frame),
      .build_done        (build_done),
      .record_write_valid(record_write_valid),
      .record_write_data (record_write_data),
      .record_write_pinned(record_write_pinned),
      .m_axis_rec_tvalid (m_axis_rec_tvalid),
      .m_axis_rec_tready (m_axis_rec_tready),
      .m_axis_rec_tdata  (m_axis_rec_tdata),
      .m_axis_rec_tlast  (m_axis_rec_tlast),
      .m_axis_rec_tdest  (m_axis_rec_tdest),
      .sent_valid        (sent_valid),
      .sent_frame        (sent_frame),
      .sent_tag          (sent_tag),
      .sent_words        (sent_words),
      .sent_flags        (sent_flags),
      .list_done         (list_done),
      .list_frame        (list_frame),
      .list_source       (list_source),
      .build_discard     (build_discard),
      .discard_passed     (discard_passed),
      .sent_ready        (1'b1),
      .list_choice_valid (list_choice_valid),
      .list_choice_frame (list_choice_frame),
      .list_choice_source(list_choice_source),
      .event_emitter     (event_emitter)
  );

  // START
  logic reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  wire active = reset_seen_reg && rst_n;

  // BUILD HISTORY
  logic        building_reg;
  logic        written_reg;
  logic [15:0] written_start_reg;
  logic [ 3:0] written_count_reg;
  logic        strobe_seen_reg;
  logic [ 1:0] ready_low_reg;

  wire [15:0] write_start = record_write_data[95:80];

  always @(posedge clk) begin
    if (!rst_n) begin
      building_reg    <= 1'b0;
      strobe_seen_reg <= 1'b0;
      ready_low_reg   <= '0;
    end else begin
      if (build_start) begin
        building_reg      <= 1'b1;
        written_reg       <= 1'b0;
        written_count_reg <= '0;
      end else if (build_done) begin
        building_reg <= 1'b0;
      end
      if (record_write_valid) begin
        written_reg       <= 1'b1;
        written_start_reg <= write_start;
        written_count_reg <= written_count_reg + 4'd1;
      end
      if (strobe_event) strobe_seen_reg <= 1'b1;
      ready_low_reg <= (m_axis_rec_tvalid && !m_axis_rec_tready) ? ready_low_reg + 2'd1 : 2'd0;
    end
  end

  // INPUT CONTRACT
  always @* begin
    if (reset_seen_reg) begin
      // builds run one at a time and write their records in start-word order
      assume (!(build_start && (building_reg || build_done)));
      assume (!build_done || building_reg);
      if (record_write_valid) begin
        assume (building_reg && !build_start && !build_done);
        assume (!written_reg || write_start > written_start_reg);
        assume (written_count_reg < MAX_RECORDS);
        assume (record_write_pinned == (record_write_data[56] | record_write_data[59]));
      end

      // strobes come at least the minimum strobe spacing apart, so at most
      // one falls inside the depth of the proof
      assume (!(strobe_event && strobe_seen_reg));
      assume (strobe_kind != 2'd3);

      // fairness: TREADY is low for at most READY_GAP cycles in a row
      if (ready_low_reg >= READY_GAP) assume (m_axis_rec_tready);
    end
  end

  // RECORD STREAM
  logic        second_beat_reg;
  logic        list_open_reg;
  logic        list_record_reg;
  logic [15:0] list_start_reg;
  logic [ 7:0] list_age_reg;
  logic [ 7:0] stall_reg;
  logic        list_tdest_reg;

  wire beat_move = m_axis_rec_tvalid && m_axis_rec_tready;
  wire [15:0] beat_start = m_axis_rec_tdata[31:16];

  always @(posedge clk) begin
    if (!rst_n) begin
      second_beat_reg <= 1'b0;
      list_open_reg   <= 1'b0;
      stall_reg       <= '0;
    end else begin
      if (beat_move) second_beat_reg <= !second_beat_reg;
      stall_reg <= (list_open_reg && !m_axis_rec_tvalid) ? stall_reg + 8'd1 : 8'd0;
      if (beat_move && m_axis_rec_tlast) begin
        list_open_reg <= 1'b0;
      end else if (m_axis_rec_tvalid && !list_open_reg) begin
        list_open_reg   <= 1'b1;
        list_record_reg <= 1'b0;
        list_age_reg    <= '0;
        list_tdest_reg  <= m_axis_rec_tdest;
      end else if (list_open_reg) begin
        list_age_reg <= list_age_reg + 8'd1;
      end
      if (beat_move && !second_beat_reg) begin
        list_record_reg <= 1'b1;
        list_start_reg  <= beat_start;
      end
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (active) begin
      // records leave in start-word order
      if (beat_move && !second_beat_reg && list_open_reg && list_record_reg)
        assert (beat_start > list_start_reg);

      // a begun list never waits STALL_LIMIT cycles for a beat, and under
      // fair backpressure it ends within LIST_BOUND cycles
      assert (stall_reg < STALL_LIMIT);
      if (list_open_reg) assert (list_age_reg < LIST_BOUND);

      // a begun list keeps its TDEST to its last beat, whatever active_port does
      if (list_open_reg) assert (m_axis_rec_tdest == list_tdest_reg);
    end
  end

  // REACH
  always @(posedge clk) begin
    if (active) begin
      cover (beat_move && m_axis_rec_tlast);
      cover (beat_move && !second_beat_reg && list_record_reg);
      cover (beat_move && m_axis_rec_tlast && m_axis_rec_tdest);
    end
  end

endmodule
