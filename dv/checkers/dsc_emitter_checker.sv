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
    input logic                        sent_valid,
    input logic                        list_done,
    input logic                        build_discard,
    input logic [`DSC_EVENT_COUNT-1:0] event_emitter,
    input logic                        list_active,
    input logic                        queue_push,
    input logic                        queue_ready,
    // Lists and strobes
    input logic                        strobe_event,
    input logic [    `DSC_FRAME_W-1:0] strobe_frame,
    input logic [    `DSC_FRAME_W-1:0] sent_frame,
    input logic [    `DSC_FRAME_W-1:0] list_frame
);

  localparam int DEADLINE_MISS_BIT = 15;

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

  // LIST ORDER AND PROGRESS
  // A list runs from its first valid beat to its last beat. Its records leave
  // in increasing start word, and once begun it never leaves TVALID low for
  // more than STALL_LIMIT cycles in a row.
  localparam int STALL_LIMIT = 8;

  logic                   list_open;
  logic                   list_record;
  logic [`DSC_WORD_W-1:0] list_start;
  int                     stall_cycles;

  wire [`DSC_WORD_W-1:0] beat_start = m_axis_rec_tdata[16+:`DSC_WORD_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_open    <= 1'b0;
      list_record  <= 1'b0;
      stall_cycles <= 0;
    end else begin
      if (beat_move && m_axis_rec_tlast) begin
        list_open   <= 1'b0;
        list_record <= 1'b0;
      end else if (m_axis_rec_tvalid) begin
        list_open <= 1'b1;
      end
      if (beat_move && !second_beat) begin
        list_record <= !m_axis_rec_tlast;
        list_start  <= beat_start;
      end
      stall_cycles <= (list_open && !m_axis_rec_tvalid) ? stall_cycles + 1 : 0;
    end
  end

  assert_start_order :
  assert property (m_axis_rec_tvalid && !second_beat && list_record |-> beat_start > list_start)
  else $error("record at word %0d after one at %0d in the same list", beat_start, list_start);

  assert_list_progress :
  assert property (stall_cycles < STALL_LIMIT)
  else $error("begun list without a beat for %0d cycles", stall_cycles);

  // LIST EVENTS
  assert_sent_after_record :
  assert property (sent_valid |-> $past(beat_move && second_beat))
  else $error("sent_valid without a record");

  assert_sent_for_record :
  assert property (beat_move && second_beat |=> sent_valid)
  else $error("record sent without sent_valid");

  assert_list_done_after_last :
  assert property (list_done == $past(beat_move && m_axis_rec_tlast))
  else $error("list_done not one cycle after the last beat");

  assert_discard_alone :
  assert property (!(list_done && build_discard))
  else $error("list_done and build_discard in one cycle");

  assert_events :
  assert property ((event_emitter & ~(23'd1 << DEADLINE_MISS_BIT)) == 23'd0)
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

  // LISTS AND STROBES
  // Every list answers one accepted strobe, in strobe order, and carries that
  // strobe's frame on each sent record and on list_done. A strobe replaced
  // before its list begins gets none. The ledger opens one exposure per list,
  // so a second list for one strobe would let an outcome be credited twice.
  localparam int STROBES_HELD = 4;

  logic [`DSC_FRAME_W-1:0] strobes_open[$];
  logic                    list_strobe_found;
  logic                    list_sent_any;
  logic                    list_sent_mixed;
  logic [`DSC_FRAME_W-1:0] list_sent_frame;

  always_comb begin
    list_strobe_found = 1'b0;
    foreach (strobes_open[k]) if (strobes_open[k] == list_frame) list_strobe_found = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobes_open.delete();
      list_sent_any   <= 1'b0;
      list_sent_mixed <= 1'b0;
    end else begin
      if (list_done) begin
        while (strobes_open.size() > 0 && strobes_open[0] != list_frame) begin
          void'(strobes_open.pop_front());
        end
        if (strobes_open.size() > 0) void'(strobes_open.pop_front());
      end
      if (strobe_event && running) begin
        strobes_open.push_back(strobe_frame);
        if (strobes_open.size() > STROBES_HELD) void'(strobes_open.pop_front());
      end

      if (list_done) begin
        list_sent_any   <= 1'b0;
        list_sent_mixed <= 1'b0;
      end else if (sent_valid) begin
        list_sent_any   <= 1'b1;
        list_sent_frame <= sent_frame;
        list_sent_mixed <= list_sent_mixed || (list_sent_any && sent_frame != list_sent_frame);
      end
    end
  end

  assert_list_for_strobe :
  assert property (list_done |-> list_strobe_found)
  else $error("list of frame %0d answers no open strobe", list_frame);

  assert_list_one_frame :
  assert property (list_done |-> !list_sent_mixed && sent_frame == list_frame &&
      (!list_sent_any || list_sent_frame == list_frame))
  else $error("records of one list carry different frames (list frame %0d)", list_frame);

  assert_list_done_with_record :
  assert property (list_done |-> sent_valid)
  else $error("list_done without its last record");

  assert_sent_apart :
  assert property (sent_valid |=> !sent_valid)
  else $error("sent_valid in two cycles in a row");

endmodule
