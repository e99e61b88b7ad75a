`include "dsc_widths.vh"

module dsc_timebase_checker #(
    parameter int LOOKAHEAD = 8,
    parameter int CONV_CLASS_W = 2,
    parameter int CYCLES_W = 16,
    parameter int RUN_COPIES = 5,
    parameter int START_COPIES = 5
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ctrl_enable,
    input logic [        RUN_COPIES-1:0] running_copy,
    input logic [      `DSC_FRAME_W-1:0] current_frame,
    input logic                          adv_hold,
    input logic                          sts_hold,
    input logic                          switch_request,
    input logic [      `DSC_FRAME_W-1:0] switch_frame,
    input logic                          switch_grant,
    input logic                          strobe_event,
    input logic [`DSC_STROBE_KIND_W-1:0] strobe_kind,
    input logic [      START_COPIES-1:0] build_start_copy,
    input logic                          build_done,
    input logic                          build_busy,
    input logic [          CYCLES_W-1:0] build_cycles_last,
    input logic [          CYCLES_W-1:0] build_cycles_max,
    input logic                          flush_request,
    input logic                          flush_done,
    input logic                          conv_in_valid,
    input logic                          conv_out_valid,
    input logic [      CONV_CLASS_W-1:0] conv_out_class,
    input logic [  `DSC_EVENT_COUNT-1:0] event_timebase,
    input logic                          engine_start,
    input logic                          engine_busy,
    input logic                          engine_time_busy
);

  `include "dsc_mult_latency.vh"

  localparam int SPAN_W = $clog2((LOOKAHEAD + 3) * 65536);
  localparam int LATENCY = 3 + dsc_mult_latency(
      32, 24
  ) + 2 + dsc_mult_latency(
      24 + SPAN_W, SPAN_W + 1
  ) + dsc_mult_latency(
      SPAN_W + 1, 24
  ) + 6;
  localparam int EV_RESYNC = 18;
  localparam int EV_STROBE_EARLY = 21;
  localparam int EV_TOD_ALARM = 19;
  localparam logic [22:0] OWN_EVENTS = (23'd1 << EV_RESYNC) | (23'd1 << EV_STROBE_EARLY) |
      (23'd1 << EV_TOD_ALARM);

  `include "dsc_checker_reset.svh"

  logic running;
  logic build_start;

  assign running = running_copy[0];
  assign build_start = build_start_copy[0];

  // Attempts that span the first edge after a reset are dropped as well, since
  // they compare values from before and after it.
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  default disable iff (!rst_n || reset_edge || !reset_done);

  // Reports between the conversion input and output
  int in_flight;
  bit walk_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 0;
      walk_open <= 1'b0;
    end else begin
      in_flight <= in_flight + int'(conv_in_valid) - int'(conv_out_valid);
      if (flush_request) walk_open <= 1'b1;
      else if (flush_done) walk_open <= 1'b0;
    end
  end

  assert_known :
  assert property (!$isunknown(
      {
        running_copy,
        adv_hold,
        sts_hold,
        switch_request,
        strobe_event,
        build_start_copy,
        build_busy,
        flush_request,
        conv_out_valid,
        event_timebase
      }
  ))
  else $error("time base control unknown");

  // COPIES
  assert_running_copies :
  assert property (running_copy == {RUN_COPIES{running}})
  else $error("copies of running disagree");

  assert_build_start_copies :
  assert property (build_start_copy == {START_COPIES{build_start}})
  else $error("copies of build_start disagree");

  // HOLDS
  assert_idle_no_hold :
  assert property (!running |-> !adv_hold && !sts_hold)
  else $error("input held while not running");

  assert_status_after_advance :
  assert property (adv_hold |-> sts_hold)
  else $error("status stream released before the advance stream");

  assert_strobe_holds :
  assert property (strobe_event |-> running && adv_hold && sts_hold)
  else $error("strobe announced without both holds");

  assert_hold_rise :
  assert property ($rose(adv_hold) |-> strobe_event || !$past(ctrl_enable))
  else $error("advance hold raised with no strobe and no disable");

  assert_frame_stable :
  assert property (!strobe_event |=> $stable(current_frame) || strobe_event)
  else $error("current frame changed without a strobe");

  // STROBE EVENTS
  assert_strobe_pulse :
  assert property (strobe_event |=> !strobe_event)
  else $error("strobe_event longer than one cycle");

  assert_resync_event :
  assert property (event_timebase[EV_RESYNC] |-> strobe_event && strobe_kind == 2'd2)
  else $error("RESYNC event without a resync strobe");

  assert_own_events :
  assert property ((event_timebase & ~OWN_EVENTS) == '0)
  else $error("time base drives another unit's event");

  // SWITCH HANDSHAKE AND BUILDS
  assert_request_held :
  assert property (switch_request && !switch_grant |=> switch_request && $stable(switch_frame))
  else $error("switch request dropped or changed before the grant");

  assert_grant_answers_request :
  assert property (switch_grant |-> switch_request)
  else $error("switch grant with no request");

  assert_request_idle_builder :
  assert property (switch_request |-> !build_busy)
  else $error("switch request while a build runs");

  assert_build_after_grant :
  assert property (build_start |-> $past(switch_request && switch_grant) && build_busy)
  else $error("build start not one cycle after a grant");

  // Every granted switch starts its build, a stop in the switch included
  assert_grant_starts_build :
  assert property (switch_request && switch_grant |=> build_start)
  else $error("granted switch with no build start");

  assert_build_start_pulse :
  assert property (build_start |=> !build_start)
  else $error("build_start longer than one cycle");

  assert_done_while_busy :
  assert property (build_done |-> build_busy)
  else $error("build_done with no build running");

  assert_busy_until_done :
  assert property (build_busy && !build_done |=> build_busy)
  else $error("build_busy fell without build_done");

  assert_cycles_order :
  assert property (build_cycles_max >= build_cycles_last)
  else $error("most build cycles below the last build's");

  // DISABLE WALK
  assert_flush_quiet :
  assert property (flush_request |-> running && adv_hold && !build_busy && !switch_request)
  else $error("flush request with a build or switch under way");

  assert_flush_done_answers :
  assert property (flush_done |-> walk_open)
  else $error("flush_done with no flush request");

  assert_no_build_in_walk :
  assert property (walk_open |-> !build_start && !switch_request)
  else $error("build or switch during the disable walk");

  // CONVERSION
  assert_conversion_latency :
  assert property (conv_in_valid |-> ##LATENCY conv_out_valid)
  else $error("conversion result not %0d cycles after its report", LATENCY);

  assert_conversion_source :
  assert property (conv_out_valid |-> $past(conv_in_valid, LATENCY))
  else $error("conversion result with no report %0d cycles before", LATENCY);

  assert_conversion_class :
  assert property (conv_out_valid |-> conv_out_class != 2'd3)
  else $error("conversion class not defined");

  // The context of the conversion changes only while no report is in flight
  assert_context_quiet :
  assert property (engine_time_busy |-> in_flight == 0 && !conv_in_valid)
  else $error("report converted while the frame time is recomputed");

  assert_engine_start_idle :
  assert property (engine_start |-> !engine_busy)
  else $error("frame time engine started while busy");

endmodule
