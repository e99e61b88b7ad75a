// Time base: frame sequencing, exact frame time, report conversion and TOD monitor.

`include "dsc_widths.vh"

module dsc_timebase #(
    parameter integer ONUS = 128,
    parameter integer LOOKAHEAD = 8,
    parameter integer MIN_STROBE_SPACING = 2048,
    parameter integer SETTLE_CYCLES = 4,
    parameter integer RUN_COPIES = 5,  // copies of running, a share of its loads each
    parameter integer START_COPIES = 5,  // copies of build_start
    parameter integer EVENT_COPIES = 5  // copies of strobe_event for the ingest
) (
    input wire clk,
    input wire rst_n,

    // Framer and timing
    input wire                       frame_start,
    input wire [   `DSC_FRAME_W-1:0] frame_number,
    input wire [`DSC_DEADLINE_W-1:0] record_deadline,
    input wire [    `DSC_TIME_W-1:0] tod,

    // Control and active configuration
    input wire                         init_done,
    input wire                         ctrl_enable,
    input wire [      `DSC_WORD_W-1:0] cfg_frame_length,
    input wire [     `DSC_RATIO_W-1:0] cfg_ratio_num,
    input wire [     `DSC_RATIO_W-1:0] cfg_ratio_den,
    input wire [      `DSC_TIME_W-1:0] cfg_anchor_tick,
    input wire [     `DSC_FRAME_W-1:0] cfg_anchor_frame,
    input wire [ ONUS*`DSC_WORD_W-1:0] cfg_onu_eqd,
    input wire [`DSC_TOD_OFFSET_W-1:0] cfg_tod_threshold,

    // Frame state and holds
    output wire [  RUN_COPIES-1:0] running,
    output wire [`DSC_FRAME_W-1:0] current_frame,
    output wire                    adv_hold,
    output wire                    sts_hold,
    input  wire                    ingest_drained,
    input  wire                    store_ready,
    input  wire                    ledger_settled,  // every list event taken is applied
    input  wire                    reports_idle,    // the emitter owes the ledger nothing

    // Commit switch
    output wire                    switch_request,
    output wire [`DSC_FRAME_W-1:0] switch_frame,
    input  wire                    switch_grant,

    // Strobe announcement
    output wire                          strobe_event,
    output wire [      EVENT_COPIES-1:0] ingest_strobe,
    output wire [`DSC_STROBE_KIND_W-1:0] strobe_kind,
    output wire [      `DSC_FRAME_W-1:0] strobe_frame,
    output wire [   `DSC_DEADLINE_W-1:0] strobe_deadline,

    // Builds
    output wire [ START_COPIES-1:0] build_start,
    output wire [ `DSC_FRAME_W-1:0] build_frame,
    input  wire                     build_done,
    output wire                     build_busy,
    output wire [`DSC_CYCLES_W-1:0] build_cycles_last,
    output wire [`DSC_CYCLES_W-1:0] build_cycles_max,

    // Disable walk
    output wire flush_request,
    input  wire flush_done,

    // TOD monitor
    output wire [`DSC_TOD_OFFSET_W-1:0] tod_offset,

    // Report conversion
    input  wire                         conv_in_valid,
    input  wire [      `DSC_TIME_W-1:0] conv_in_arrival,
    input  wire [       `DSC_ONU_W-1:0] conv_in_onu,
    input  wire [ `DSC_CONV_META_W-1:0] conv_in_meta,
    output wire                         conv_out_valid,
    output wire [`DSC_CONV_CLASS_W-1:0] conv_out_class,
    output wire [     `DSC_FRAME_W-1:0] conv_out_frame,
    output wire [      `DSC_WORD_W-1:0] conv_out_word,
    output wire [ `DSC_CONV_META_W-1:0] conv_out_meta,

    // Events
    output wire [`DSC_EVENT_COUNT-1:0] event_timebase
);

  `include "dsc_defs.vh"

  // WIDTHS
  // Words within 2^SPAN_W of the frame start cover the window plus the
  // largest equalization delay. Quotients and reciprocals get one bit more,
  // and signed word positions two more.
  localparam integer SPAN_W = $clog2((LOOKAHEAD + 3) * 65536);
  localparam integer QUOTIENT_W = SPAN_W + 1;
  localparam integer VALUE_W = SPAN_W + 3;
  localparam integer REM_W = RATIO_W + 2;
  localparam integer DEN_BITS_W = 5;
  localparam integer SAT_MASK_W = 56;

  // SEQUENCER
  wire [TIME_W-1:0] tod_sample;
  wire              engine_start;
  wire              engine_fresh;
  wire              engine_busy;
  wire              engine_time_busy;
  wire              time_done;
  wire              resync_event;
  wire              early_event;
  wire              tod_alarm;

  dsc_timebase_sequencer #(
      .MIN_STROBE_SPACING(MIN_STROBE_SPACING),
      .SETTLE_CYCLES(SETTLE_CYCLES),
      .RUN_COPIES(RUN_COPIES),
      .START_COPIES(START_COPIES),
      .EVENT_COPIES(EVENT_COPIES)
  ) u_sequencer (
      .clk(clk),
      .rst_n(rst_n),
      .frame_start(frame_start),
      .frame_number(frame_number),
      .record_deadline(record_deadline),
      .tod(tod),
      .init_done(init_done),
      .ctrl_enable(ctrl_enable),
      .running(running),
      .current_frame(current_frame),
      .adv_hold(adv_hold),
      .sts_hold(sts_hold),
      .ingest_drained(ingest_drained),
      .store_ready(store_ready),
      .ledger_settled(ledger_settled),
      .reports_idle(reports_idle),
      .switch_request(switch_request),
      .switch_frame(switch_frame),
      .switch_grant(switch_grant),
      .strobe_event(strobe_event),
      .ingest_strobe(ingest_strobe),
      .strobe_kind(strobe_kind),
      .strobe_deadline(strobe_deadline),
      .resync_event(resync_event),
      .early_event(early_event),
      .build_start(build_start),
      .build_frame(build_frame),
      .build_done(build_done),
      .build_busy(build_busy),
      .build_cycles_last(build_cycles_last),
      .build_cycles_max(build_cycles_max),
      .flush_request(flush_request),
      .flush_done(flush_done),
      .tod_sample(tod_sample),
      .engine_start(engine_start),
      .engine_fresh(engine_fresh),
      .engine_busy(engine_busy),
      .time_done(time_done)
  );

  assign strobe_frame = current_frame;

  // FRAME TIME ENGINE
  wire [               TIME_W-1:0] ctx_rint;
  wire [              RATIO_W-1:0] ctx_rrem;
  wire [              RATIO_W-1:0] ctx_num;
  wire [              RATIO_W-1:0] ctx_den;
  wire [                REM_W-1:0] ctx_den_minus_one;
  wire [                REM_W-1:0] ctx_den_twice_minus_one;
  wire [           QUOTIENT_W-1:0] ctx_recip;
  wire [           DEN_BITS_W-1:0] ctx_shift;
  wire [           SAT_MASK_W-1:0] ctx_sat_mask;
  wire [              VALUE_W-1:0] ctx_multiple_low;
  wire [(LOOKAHEAD+1)*VALUE_W-1:0] ctx_multiples;
  wire [    LOOKAHEAD*FRAME_W-1:0] ctx_frames;

  dsc_timebase_frame #(
      .LOOKAHEAD (LOOKAHEAD),
      .SPAN_W    (SPAN_W),
      .QUOTIENT_W(QUOTIENT_W),
      .VALUE_W   (VALUE_W)
  ) u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .start(engine_start),
      .tod_enable(engine_fresh),
      .frame(current_frame),
      .tod_sample(tod_sample),
      .busy(engine_busy),
      .time_busy(engine_time_busy),
      .time_done(time_done),
      .cfg_frame_length(cfg_frame_length),
      .cfg_ratio_num(cfg_ratio_num),
      .cfg_ratio_den(cfg_ratio_den),
      .cfg_anchor_tick(cfg_anchor_tick),
      .cfg_anchor_frame(cfg_anchor_frame),
      .cfg_tod_threshold(cfg_tod_threshold),
      .ctx_rint(ctx_rint),
      .ctx_rrem(ctx_rrem),
      .ctx_num(ctx_num),
      .ctx_den(ctx_den),
      .ctx_den_minus_one(ctx_den_minus_one),
      .ctx_den_twice_minus_one(ctx_den_twice_minus_one),
      .ctx_recip(ctx_recip),
      .ctx_shift(ctx_shift),
      .ctx_sat_mask(ctx_sat_mask),
      .ctx_multiple_low(ctx_multiple_low),
      .ctx_multiples(ctx_multiples),
      .ctx_frames(ctx_frames),
      .tod_offset(tod_offset),
      .tod_alarm(tod_alarm)
  );

  // CONVERSION PIPELINE
  dsc_timebase_convert #(
      .ONUS      (ONUS),
      .LOOKAHEAD (LOOKAHEAD),
      .SPAN_W    (SPAN_W),
      .QUOTIENT_W(QUOTIENT_W),
      .VALUE_W   (VALUE_W)
  ) u_convert (
      .clk(clk),
      .rst_n(rst_n),
      .conv_in_valid(conv_in_valid),
      .conv_in_arrival(conv_in_arrival),
      .conv_in_onu(conv_in_onu),
      .conv_in_meta(conv_in_meta),
      .conv_out_valid(conv_out_valid),
      .conv_out_class(conv_out_class),
      .conv_out_frame(conv_out_frame),
      .conv_out_word(conv_out_word),
      .conv_out_meta(conv_out_meta),
      .cfg_onu_eqd(cfg_onu_eqd),
      .ctx_rint(ctx_rint),
      .ctx_rrem(ctx_rrem),
      .ctx_num(ctx_num),
      .ctx_den(ctx_den),
      .ctx_den_minus_one(ctx_den_minus_one),
      .ctx_den_twice_minus_one(ctx_den_twice_minus_one),
      .ctx_recip(ctx_recip),
      .ctx_shift(ctx_shift),
      .ctx_sat_mask(ctx_sat_mask),
      .ctx_multiple_low(ctx_multiple_low),
      .ctx_multiples(ctx_multiples),
      .ctx_frames(ctx_frames)
  );

  // EVENTS
  reg [EVENT_COUNT-1:0] events;
  always @* begin
    events = {EVENT_COUNT{1'b0}};
    events[EV_RESYNC] = resync_event;
    events[EV_STROBE_EARLY] = early_event;
    events[EV_TOD_ALARM] = tod_alarm;
  end

  assign event_timebase = events;

  wire unused_timebase = engine_time_busy;

endmodule
