// Stream, list and build protocol checks for dsc_emitter.
`include "dsc_widths.vh"

module dsc_emitter_checker (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        init_done_emitter,
    input logic                        running,
    input logic                        build_start,
    input logic                        build_done,
    input logic                        building,
    input logic                        record_write_valid,
    input logic                        m_axis_rec_tvalid,
    input logic                        m_axis_rec_tready,
    input logic [     `DSC_AXIS_W-1:0] m_axis_rec_tdata,
    input logic                        m_axis_rec_tlast,
    input logic                        m_axis_rec_tdest,
    input logic                        active_port,
    input logic                        sent_valid,
    input logic [    `DSC_FRAME_W-1:0] sent_frame,
    input logic [      `DSC_TAG_W-1:0] sent_tag,
    input logic [     `DSC_WORD_W-1:0] sent_words,
    input logic [    `DSC_FLAGS_W-1:0] sent_flags,
    input logic                        list_done,
    input logic [    `DSC_FRAME_W-1:0] list_frame,
    input logic [                 1:0] list_source,
    input logic                        build_discard,
    input logic                        sent_ready,
    input logic                        strobe_event,
    input logic [    `DSC_FRAME_W-1:0] strobe_frame,
    input logic                        list_choice_valid,
    input logic [    `DSC_FRAME_W-1:0] list_choice_frame,
    input logic [                 1:0] list_choice_source,
    input logic [`DSC_EVENT_COUNT-1:0] event_emitter,
    input logic                        list_active,
    input logic                        queue_push,
    input logic                        queue_ready
);

  localparam int DEADLINE_MISS_BIT = 15;
  localparam logic [1:0] SOURCE_NONE = 2'd3;  // list_choice_source of a strobe that gets no list

  `include "dsc_checker_reset.svh"

  default disable iff (!rst_n || reset_edge);

  logic second_beat;
  wire  beat_move = m_axis_rec_tvalid && m_axis_rec_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_beat <= 1'b0;
    end else if (beat_move) begin
      second_beat <= !second_beat;
    end
  end

  // RESET
  assert_quiet_after_reset :
  assert property (disable iff (1'b0) !rst_n |=> !m_axis_rec_tvalid && !sent_valid && !list_done)
  else $error("emitter output active after a reset cycle");

  assert_valid_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !m_axis_rec_tvalid)
  else $error("record TVALID high in reset");

  assert_init_done_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |=> !init_done_emitter)
  else $error("init_done_emitter high after a reset cycle");

  // STREAM
  assert_valid_held :
  assert property (m_axis_rec_tvalid && !m_axis_rec_tready |=> m_axis_rec_tvalid && $stable(
      m_axis_rec_tdata
  ) && $stable(
      m_axis_rec_tlast
  ))
  else $error("record beat changed before it was taken");

  assert_last_on_second_beat :
  assert property (m_axis_rec_tvalid && m_axis_rec_tlast |-> second_beat)
  else $error("TLAST on the first beat of a record");

  assert_valid_inside_list :
  assert property (m_axis_rec_tvalid |-> list_active)
  else $error("record beat outside a list");

  assert_known_stream :
  assert property (!$isunknown({m_axis_rec_tvalid, sent_valid, list_done, build_discard}))
  else $error("emitter control output unknown");

  assert_known_tdest :
  assert property (m_axis_rec_tvalid |-> !$isunknown(m_axis_rec_tdest))
  else $error("record TDEST unknown with TVALID");

  // LIST ORDER AND PROGRESS
  // A list runs from its first valid beat to its last beat. Its records come
  // in wavelength groups, each wavelength in one group and each group in
  // increasing start word, and once begun a list never leaves TVALID low for
  // more than STALL_LIMIT cycles in a row while the ledger takes its reports.
  localparam int STALL_LIMIT = 8;

  logic                   list_open;
  logic                   list_record;
  logic [            3:0] list_groups;
  logic [            1:0] list_wavelength;
  logic [`DSC_WORD_W-1:0] list_start;
  logic [`DSC_WORD_W-1:0] beat_start_reg;
  int                     stall_cycles;

  wire  [`DSC_WORD_W-1:0] beat_start = m_axis_rec_tdata[16+:`DSC_WORD_W];
  wire  [            1:0] beat_wavelength = m_axis_rec_tdata[17:16];
  wire                    same_group = list_record && beat_wavelength == list_wavelength;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_open    <= 1'b0;
      list_record  <= 1'b0;
      list_groups  <= '0;
      stall_cycles <= 0;
    end else begin
      if (m_axis_rec_tvalid) begin
        list_open <= 1'b1;
      end
      if (beat_move && !second_beat) begin
        beat_start_reg <= beat_start;
      end
      if (beat_move && second_beat) begin
        list_record     <= !m_axis_rec_tlast;
        list_wavelength <= beat_wavelength;
        list_start      <= beat_start_reg;
        list_groups     <= m_axis_rec_tlast ? 4'b0000 : list_groups | (4'b0001 << beat_wavelength);
        if (m_axis_rec_tlast) list_open <= 1'b0;
      end
      // a list may also wait for the ledger to take its reports
      stall_cycles <= (list_open && !m_axis_rec_tvalid && sent_ready) ? stall_cycles + 1 : 0;
    end
  end

  assert_start_order :
  assert property (m_axis_rec_tvalid && second_beat && same_group |-> beat_start_reg > list_start)
  else $error("record at word %0d after one at %0d in the same wavelength group", beat_start_reg,
              list_start);

  assert_group_once :
  assert property (m_axis_rec_tvalid && second_beat && list_record && !same_group |->
                   !list_groups[beat_wavelength])
  else $error("wavelength %0d in two groups of one list", beat_wavelength);

  assert_list_progress :
  assert property (stall_cycles < STALL_LIMIT)
  else $error("begun list without a beat for %0d cycles", stall_cycles);

  // PORT OF A LIST
  // From the first beat of a list to the beat with TLAST, TVALID low
  // included, TDEST keeps the port of the list's strobe.
  assert_tdest_held :
  assert property ((list_open || m_axis_rec_tvalid) && !(beat_move && m_axis_rec_tlast) |=>
                   $stable(m_axis_rec_tdest))
  else $error("record TDEST changed inside a list");

  // The port is active_port at the latest strobe accepted before the list
  // began, for a built, repeated or empty list alike. The begin is not seen
  // here, but the first beat is valid exactly FIRST_BEAT_LATENCY cycles after
  // it.
  localparam int FIRST_BEAT_LATENCY = 5;

  logic strobe_port;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe_port <= 1'b0;
    end else if (strobe_event && running) begin
      strobe_port <= active_port;
    end
  end

  assert_tdest_of_strobe :
  assert property (m_axis_rec_tvalid && !list_open |->
                   m_axis_rec_tdest == $past(strobe_port, FIRST_BEAT_LATENCY))
  else $error("list begins on port %0d, its strobe was on port %0d", m_axis_rec_tdest,
              $past(strobe_port, FIRST_BEAT_LATENCY));

  logic list_port_moved;
  logic ended_any;
  logic ended_tdest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_port_moved <= 1'b0;
      ended_any       <= 1'b0;
    end else begin
      if (beat_move && m_axis_rec_tlast) begin
        list_port_moved <= 1'b0;
        ended_any       <= 1'b1;
        ended_tdest     <= m_axis_rec_tdest;
      end else if ((list_open || m_axis_rec_tvalid) && active_port != m_axis_rec_tdest) begin
        list_port_moved <= 1'b1;
      end
    end
  end

  cover_list_across_switch :
  cover property (beat_move && m_axis_rec_tlast && list_port_moved);

  cover_port1_after_port0 :
  cover property (beat_move && m_axis_rec_tlast && m_axis_rec_tdest && ended_any && !ended_tdest);

  // LIST EVENTS
  // Every record sent owes one report and every list end one list_done, each
  // taken with sent_ready. At most one of each waits, and it waits in view
  // unless a discard is shown ahead of a list end.
  int reports_owed;
  int ends_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reports_owed <= 0;
      ends_owed    <= 0;
    end else begin
      reports_owed <= reports_owed + int'(beat_move && second_beat) -
          int'(sent_valid && sent_ready);
      ends_owed <= ends_owed + int'(beat_move && m_axis_rec_tlast) - int'(list_done && sent_ready);
    end
  end

  assert_sent_after_record :
  assert property (sent_valid |-> reports_owed == 1)
  else $error("sent_valid without a record");

  assert_one_report_owed :
  assert property (reports_owed <= 1 && ends_owed <= 1)
  else $error("a record sent while the report of the one before still waits");

  assert_sent_for_record :
  assert property (beat_move && second_beat |=> sent_valid || build_discard)
  else $error("record sent without sent_valid");

  assert_report_shown :
  assert property (reports_owed == 1 |-> sent_valid || build_discard)
  else $error("a record's report is owed but not shown");

  assert_list_done_after_last :
  assert property (list_done |-> ends_owed == 1 && sent_valid)
  else $error("list_done without a last record");

  assert_list_done_shown :
  assert property (ends_owed == 1 |-> list_done || build_discard)
  else $error("a list end is owed but not shown");

  // HANDSHAKE WITH THE LEDGER
  assert_sent_held :
  assert property (sent_valid && !sent_ready |=> sent_valid && $stable(
      {sent_frame, sent_tag, sent_words, sent_flags}
  ))
  else $error("sent record withdrawn or changed while sent_ready was low");

  assert_list_done_held :
  assert property (list_done && !sent_ready |=> list_done && $stable(
      {list_frame, list_source}
  ))
  else $error("list end withdrawn or changed while sent_ready was low");

  assert_discard_held :
  assert property (build_discard && !sent_ready |=> build_discard && $stable(list_frame))
  else $error("discard withdrawn or changed while sent_ready was low");

  // LIST CHOICES
  // One choice per accepted strobe, in strobe order, with the strobe's frame.
  logic [`DSC_FRAME_W-1:0] strobes_unchosen[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobes_unchosen.delete();
    end else begin
      if (list_choice_valid && strobes_unchosen.size() != 0) void'(strobes_unchosen.pop_front());
      if (strobe_event && running) strobes_unchosen.push_back(strobe_frame);
    end
  end

  assert_choice_for_strobe :
  assert property (list_choice_valid |-> strobes_unchosen.size() != 0 &&
                   list_choice_frame == strobes_unchosen[0])
  else $error("list choice for frame %0d source %0d not for the oldest unchosen strobe",
              list_choice_frame, list_choice_source);

  assert_choices_keep_up :
  assert property (strobes_unchosen.size() <= 2)
  else $error("%0d strobes without a list choice", strobes_unchosen.size());

  // RECORD FIELDS
  assert_reserved_zero :
  assert property (m_axis_rec_tvalid && second_beat |-> m_axis_rec_tdata[31:18] == '0)
  else $error("reserved record bits set");

  assert_empty_wavelength :
  assert property (m_axis_rec_tvalid && second_beat && m_axis_rec_tdata[56+6] |->
                   m_axis_rec_tdata[17:16] == '0)
  else $error("empty record with a wavelength");

  assert_discard_alone :
  assert property (!(list_done && build_discard))
  else $error("list_done and build_discard in one cycle");

  localparam logic [`DSC_EVENT_COUNT-1:0] OWN_EVENTS = `DSC_EVENT_COUNT'(1) << DEADLINE_MISS_BIT;

  assert_events :
  assert property ((event_emitter & ~OWN_EVENTS) == '0)
  else $error("emitter event outside DEADLINE_MISS");

  // QUEUE
  assert_queue_room :
  assert property (queue_push |-> queue_ready)
  else $error("prefetch queue pushed while full");

  // BUILD PROTOCOL
  assert_build_start_idle :
  assert property (build_start |-> !building && !build_done)
  else $error("build_start during a build");

  assert_build_done_busy :
  assert property (build_done |-> building)
  else $error("build_done without a build");

  assert_record_in_build :
  assert property (record_write_valid |-> building)
  else $error("record written outside a build");

  // COVERAGE
  cover_backpressure :
  cover property (m_axis_rec_tvalid && !m_axis_rec_tready);

  cover_discard :
  cover property (build_discard);

  cover_miss :
  cover property (event_emitter[DEADLINE_MISS_BIT]);

  cover_report_waits :
  cover property (sent_valid && !sent_ready);

  cover_discard_ahead_of_end :
  cover property (build_discard && ends_owed == 1);

  cover_choice_drop :
  cover property (list_choice_valid && list_choice_source == SOURCE_NONE);

  cover_choice_drop_behind_list :
  cover property (list_choice_valid && list_choice_source == SOURCE_NONE && list_active);

  cover_list_on_port1 :
  cover property (beat_move && m_axis_rec_tlast && m_axis_rec_tdest);

  // LISTS AND STROBES
  // Every list the ledger takes answers one accepted strobe, in strobe order.
  // A strobe is chosen when its list begins or when a later strobe or the
  // fall of running passes it, and a list end answers the oldest open strobe
  // whose list began. The strobes ahead of it were chosen for no list and
  // leave with it. The list carries its strobe's frame on each record and on
  // list_done, its source on list_source and its port on TDEST. A strobe
  // stays open until a list end reaches it, because the framer may hold a
  // list over any number of later strobes. The ledger opens one exposure per
  // list, so a second list for one strobe would let an outcome be credited
  // twice.
  typedef struct packed {
    logic [`DSC_FRAME_W-1:0] frame;
    logic                    port;
    logic                    chosen;
    logic [1:0]              source;
  } open_strobe_t;

  open_strobe_t            strobes_open[$];
  int                      list_strobe_index;
  logic                    list_strobe_found;
  open_strobe_t            list_strobe;
  logic                    list_passes_own_frame;
  logic                    list_sent_any;
  logic                    list_sent_mixed;
  logic [`DSC_FRAME_W-1:0] list_sent_frame;

  // Oldest open strobe not chosen for no list, -1 if none
  function automatic int answered_strobe();
    foreach (strobes_open[k])
      if (!strobes_open[k].chosen || strobes_open[k].source != SOURCE_NONE) return k;
    return -1;
  endfunction

  always_comb begin
    list_strobe_index     = answered_strobe();
    list_strobe_found     = list_strobe_index >= 0 && strobes_open[list_strobe_index].chosen;
    list_strobe           = list_strobe_found ? strobes_open[list_strobe_index] : '0;
    list_passes_own_frame = 1'b0;
    foreach (strobes_open[k])
      if (k < list_strobe_index && strobes_open[k].frame == list_frame)
        list_passes_own_frame = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobes_open.delete();
      list_sent_any   <= 1'b0;
      list_sent_mixed <= 1'b0;
    end else begin
      if (list_done && sent_ready && list_strobe_found) begin
        repeat (list_strobe_index + 1) void'(strobes_open.pop_front());
      end
      if (list_choice_valid) begin
        int           unchosen;
        open_strobe_t entry;
        unchosen = -1;
        foreach (strobes_open[k]) if (unchosen < 0 && !strobes_open[k].chosen) unchosen = k;
        if (unchosen >= 0) begin
          entry = strobes_open[unchosen];
          entry.chosen = 1'b1;
          entry.source = list_choice_source;
          strobes_open[unchosen] = entry;
        end
      end
      if (strobe_event && running) begin
        strobes_open.push_back('{frame: strobe_frame, port: active_port, chosen: 1'b0, source: '0});
      end

      if (list_done && sent_ready) begin
        list_sent_any   <= 1'b0;
        list_sent_mixed <= 1'b0;
      end else if (sent_valid && sent_ready) begin
        list_sent_any   <= 1'b1;
        list_sent_frame <= sent_frame;
        list_sent_mixed <= list_sent_mixed || (list_sent_any && sent_frame != list_sent_frame);
      end
    end
  end

  assert_list_for_strobe :
  assert property (list_done && sent_ready |-> list_strobe_found)
  else $error("list of frame %0d answers no open strobe whose list began", list_frame);

  // A list that ends ahead of the list begun for an earlier strobe is paired
  // with that strobe, so its source, frame or port differs from the strobe's
  // unless both lists are of one kind and one frame number. The source check
  // catches a held list and the empty record of a resync back to its number
  // that end in the wrong order.
  assert_list_in_strobe_order :
  assert property (list_done && sent_ready && list_strobe_found |->
                   list_source == list_strobe.source)
  else
    $error(
        "list of frame %0d source %0d ends ahead of the list begun for an earlier strobe (frame %0d source %0d)",
        list_frame,
        list_source,
        $sampled(list_strobe.frame),
        $sampled(list_strobe.source)
    );

  assert_list_frame_of_strobe :
  assert property (list_done && sent_ready && list_strobe_found |-> list_frame == list_strobe.frame)
  else $error("list of frame %0d answers the strobe of frame %0d", list_frame,
              $sampled(list_strobe.frame));

  assert_list_port_of_strobe :
  assert property (list_done && sent_ready && list_strobe_found |-> ended_tdest == list_strobe.port)
  else $error("list of frame %0d sent on port %0d, its strobe was on port %0d", list_frame,
              $sampled(ended_tdest), $sampled(list_strobe.port));

  cover_list_passes_drop :
  cover property (list_done && sent_ready && list_strobe_found && list_strobe_index > 0);

  cover_list_passes_drop_of_its_frame :
  cover property (list_done && sent_ready && list_strobe_found && list_passes_own_frame);

  assert_list_one_frame :
  assert property (list_done && sent_ready |-> !list_sent_mixed && sent_frame == list_frame &&
      (!list_sent_any || list_sent_frame == list_frame))
  else $error("records of one list carry different frames (list frame %0d)", list_frame);

  assert_sent_apart :
  assert property (sent_valid && sent_ready |=> !(sent_valid && sent_ready))
  else $error("records taken by the ledger in two cycles in a row");

endmodule
