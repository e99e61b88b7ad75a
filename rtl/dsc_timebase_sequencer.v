// Frame sequencer: strobe acceptance, input holds, build starts and the disable walk.

`include "dsc_widths.vh"

module dsc_timebase_sequencer #(
    parameter integer MIN_STROBE_SPACING = 2048,
    parameter integer SETTLE_CYCLES = 4,
    parameter integer RUN_COPIES = 5,
    parameter integer START_COPIES = 5,
    parameter integer EVENT_COPIES = 5
) (
    input wire clk,
    input wire rst_n,

    // Framer
    input wire                       frame_start,
    input wire [   `DSC_FRAME_W-1:0] frame_number,
    input wire [`DSC_DEADLINE_W-1:0] record_deadline,
    input wire [    `DSC_TIME_W-1:0] tod,

    // Control
    input wire init_done,
    input wire ctrl_enable,

    // Frame state and holds
    output wire [  RUN_COPIES-1:0] running,
    output wire [`DSC_FRAME_W-1:0] current_frame,
    output wire                    adv_hold,
    output wire                    sts_hold,
    input  wire                    ingest_drained,
    input  wire                    store_ready,
    input  wire                    ledger_settled,
    input  wire                    reports_idle,

    // Commit switch
    output wire                    switch_request,
    output wire [`DSC_FRAME_W-1:0] switch_frame,
    input  wire                    switch_grant,

    // Strobe announcement
    output wire                          strobe_event,
    output wire [      EVENT_COPIES-1:0] ingest_strobe,    // copies for the ingest port records
    output wire [`DSC_STROBE_KIND_W-1:0] strobe_kind,
    output wire [   `DSC_DEADLINE_W-1:0] strobe_deadline,
    output wire                          resync_event,
    output wire                          early_event,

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

    // Frame time engine
    output wire [`DSC_TIME_W-1:0] tod_sample,
    output wire                   engine_start,
    output wire                   engine_fresh,
    input  wire                   engine_busy,
    input  wire                   time_done
);

  `include "dsc_defs.vh"

  localparam integer SPACING_W = $clog2(MIN_STROBE_SPACING + 1);
  localparam integer SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam [SPACING_W-1:0] SPACING_FULL = MIN_STROBE_SPACING[SPACING_W-1:0];
  localparam [SPACING_W-1:0] SPACING_ONE = 1;
  localparam [SETTLE_W-1:0] SETTLE_FULL = SETTLE_CYCLES[SETTLE_W-1:0];
  localparam [SETTLE_W-1:0] SETTLE_ONE = 1;
  localparam integer CYCLES_W = 16;
  localparam [CYCLES_W-1:0] CYCLES_FULL = 16'hFFFF;

  // STATE
  reg                     running_reg;
  reg                     disabling_reg;  // ENABLE cleared, walk not finished
  reg                     flush_sent_reg;
  reg  [     FRAME_W-1:0] current_frame_reg;
  reg  [     FRAME_W-1:0] next_frame_reg;  // current frame plus one
  reg  [   SPACING_W-1:0] spacing_reg;
  reg  [    SETTLE_W-1:0] settle_reg;
  reg                     strobe_event_reg;
  reg  [             1:0] strobe_kind_reg;
  reg  [  DEADLINE_W-1:0] strobe_deadline_reg;
  reg  [      TIME_W-1:0] tod_sample_reg;
  reg                     resync_event_reg;
  reg                     early_event_reg;
  reg                     await_build_reg;  // no build requested since the latest strobe
  reg                     run_fresh_reg;  // the running build was requested after the latest strobe
  reg                     time_ok_reg;
  reg                     build_ok_reg;
  reg                     adv_hold_reg;
  reg                     sts_hold_reg;
  reg                     switch_request_reg;
  reg  [     FRAME_W-1:0] switch_frame_reg;
  reg                     build_start_reg;
  reg  [     FRAME_W-1:0] build_frame_reg;
  reg                     build_busy_reg;
  reg  [    CYCLES_W-1:0] build_count_reg;
  reg  [    CYCLES_W-1:0] build_cycles_last_reg;
  reg  [    CYCLES_W-1:0] build_cycles_max_reg;
  reg                     flush_request_reg;

  // One copy of each per consuming unit, so that no single register drives
  // the enables of the whole block
  (* keep *)reg  [  RUN_COPIES-1:0] running_copy_reg;
  (* keep *)reg  [START_COPIES-1:0] build_start_copy_reg;
  (* keep *)reg  [EVENT_COPIES-1:0] ingest_strobe_reg;

  // STROBE ACCEPTANCE
  wire                    spacing_met = (spacing_reg == SPACING_FULL);
  wire                    strobe_open = frame_start & init_done & ctrl_enable;
  wire                    strobe_first = strobe_open & ~running_reg;
  wire                    strobe_running = strobe_open & running_reg & ~disabling_reg;
  wire                    strobe_accept = strobe_first | (strobe_running & spacing_met);
  wire                    strobe_early = strobe_running & ~spacing_met;
  wire                    strobe_next = (frame_number == next_frame_reg);

  reg  [             1:0] kind;
  always @* begin
    if (strobe_first) begin
      kind = STROBE_START;
    end else if (strobe_next) begin
      kind = STROBE_NORMAL;
    end else begin
      kind = STROBE_RESYNC;
    end
  end

  // DISABLE WALK
  wire disable_begin = running_reg & ~disabling_reg & ~ctrl_enable;
  wire settled = (settle_reg == SETTLE_FULL);
  wire inputs_quiet = settled & ingest_drained & store_ready;
  wire flush_go = disabling_reg & ~flush_sent_reg & ~build_busy_reg & ~switch_request_reg &
      inputs_quiet;
  wire walk_end = disabling_reg & flush_sent_reg & flush_done;

  // BUILD REQUEST AND SWITCH
  // A request commits the build: a strobe that comes while the switch is in
  // progress leaves the build running, and the next build follows it. A stop
  // in the switch lets the build run too, and the disable walk follows it.
  // The request also waits until the emitter holds no list end or discard for
  // the ledger and the ledger has applied every event it took, so that the
  // regrant of the build holds every byte moved before the request. Both
  // flags fall in the cycle after the event that clears them.
  wire moves_applied = ledger_settled & reports_idle;
  wire request_ready = running_reg & ~disabling_reg & ctrl_enable & await_build_reg &
      ~strobe_accept & ~build_busy_reg & ~switch_request_reg & ~engine_busy & inputs_quiet;
  wire request_go = request_ready & moves_applied;
  wire launch = switch_request_reg & switch_grant;
  wire finish = build_busy_reg & build_done;
  wire stop_fresh = strobe_accept | disable_begin;
  wire fresh_now = run_fresh_reg & ~stop_fresh & ~disabling_reg;

  // NEXT STATE
  reg running_next;
  reg disabling_next;
  reg await_build_next;
  reg run_fresh_next;
  reg time_ok_next;
  reg build_ok_next;

  always @* begin
    running_next = running_reg;
    disabling_next = disabling_reg;
    await_build_next = await_build_reg;
    run_fresh_next = run_fresh_reg;
    time_ok_next = time_ok_reg;
    build_ok_next = build_ok_reg;

    if (request_go) begin
      await_build_next = 1'b0;
    end
    if (launch) begin
      run_fresh_next = ~await_build_reg & ~disabling_reg;
    end
    if (time_done & fresh_now) begin
      time_ok_next = 1'b1;
    end
    if (finish & fresh_now) begin
      build_ok_next = 1'b1;
    end

    if (strobe_accept) begin
      running_next = 1'b1;
      await_build_next = 1'b1;
      run_fresh_next = 1'b0;
      time_ok_next = 1'b0;
      build_ok_next = 1'b0;
    end

    if (disable_begin) begin
      disabling_next = 1'b1;
      await_build_next = 1'b0;
      run_fresh_next = 1'b0;
      time_ok_next = 1'b0;
      build_ok_next = 1'b0;
    end

    if (walk_end) begin
      running_next   = 1'b0;
      disabling_next = 1'b0;
    end
  end

  wire adv_hold_next = running_next & (disabling_next | ~time_ok_next);
  wire sts_hold_next = running_next & (disabling_next | ~time_ok_next | ~build_ok_next);

  // CONTROL REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      disabling_reg <= 1'b0;
      flush_sent_reg <= 1'b0;
      await_build_reg <= 1'b0;
      run_fresh_reg <= 1'b0;
      time_ok_reg <= 1'b0;
      build_ok_reg <= 1'b0;
      adv_hold_reg <= 1'b0;
      sts_hold_reg <= 1'b0;
      strobe_event_reg <= 1'b0;
      ingest_strobe_reg <= {EVENT_COPIES{1'b0}};
      resync_event_reg <= 1'b0;
      early_event_reg <= 1'b0;
      switch_request_reg <= 1'b0;
      build_start_reg <= 1'b0;
      running_copy_reg <= {RUN_COPIES{1'b0}};
      build_start_copy_reg <= {START_COPIES{1'b0}};
      build_busy_reg <= 1'b0;
      flush_request_reg <= 1'b0;
    end else begin
      running_reg <= running_next;
      disabling_reg <= disabling_next;
      await_build_reg <= await_build_next;
      run_fresh_reg <= run_fresh_next;
      time_ok_reg <= time_ok_next;
      build_ok_reg <= build_ok_next;
      adv_hold_reg <= adv_hold_next;
      sts_hold_reg <= sts_hold_next;
      strobe_event_reg <= strobe_accept;
      ingest_strobe_reg <= {EVENT_COPIES{strobe_accept}};
      resync_event_reg <= strobe_accept & (kind == STROBE_RESYNC);
      early_event_reg <= strobe_early;
      build_start_reg <= launch;
      running_copy_reg <= {RUN_COPIES{running_next}};
      build_start_copy_reg <= {START_COPIES{launch}};
      flush_request_reg <= flush_go;

      if (flush_go) begin
        flush_sent_reg <= 1'b1;
      end else if (walk_end) begin
        flush_sent_reg <= 1'b0;
      end

      if (request_go) begin
        switch_request_reg <= 1'b1;
      end else if (launch) begin
        switch_request_reg <= 1'b0;
      end

      if (launch) begin
        build_busy_reg <= 1'b1;
      end else if (finish) begin
        build_busy_reg <= 1'b0;
      end
    end
  end

  // STROBE RECORD
  always @(posedge clk) begin
    if (!rst_n) begin
      current_frame_reg <= 32'd0;
      next_frame_reg <= 32'd1;
      strobe_kind_reg <= STROBE_START;
      strobe_deadline_reg <= 16'd0;
      tod_sample_reg <= 64'd0;
    end else if (strobe_accept) begin
      current_frame_reg <= frame_number;
      next_frame_reg <= frame_number + 32'd1;
      strobe_kind_reg <= kind;
      strobe_deadline_reg <= record_deadline;
      tod_sample_reg <= tod;
    end
  end

  // STROBE SPACING AND SETTLING
  // The predictor and the ingest answer a strobe or a hold a few cycles late,
  // so their ready levels are only trusted SETTLE_CYCLES after a hold rises.
  always @(posedge clk) begin
    if (!rst_n) begin
      spacing_reg <= SPACING_FULL;
      settle_reg  <= SETTLE_FULL;
    end else begin
      if (strobe_accept) begin
        spacing_reg <= SPACING_ONE;
      end else if (!spacing_met) begin
        spacing_reg <= spacing_reg + SPACING_ONE;
      end

      if (strobe_accept || disable_begin) begin
        settle_reg <= {SETTLE_W{1'b0}};
      end else if (!settled) begin
        settle_reg <= settle_reg + SETTLE_ONE;
      end
    end
  end

  // SWITCH AND BUILD RECORD
  always @(posedge clk) begin
    if (!rst_n) begin
      switch_frame_reg <= 32'd0;
      build_frame_reg <= 32'd0;
      build_count_reg <= 16'd0;
      build_cycles_last_reg <= 16'd0;
      build_cycles_max_reg <= 16'd0;
    end else begin
      if (request_go) begin
        switch_frame_reg <= next_frame_reg;
      end

      if (launch) begin
        build_frame_reg <= switch_frame_reg;
        build_count_reg <= 16'd0;
      end else if (build_busy_reg && build_count_reg != CYCLES_FULL) begin
        build_count_reg <= build_count_reg + 16'd1;
      end

      if (finish) begin
        build_cycles_last_reg <= build_count_reg;
        if (build_count_reg > build_cycles_max_reg) begin
          build_cycles_max_reg <= build_count_reg;
        end
      end
    end
  end

  // OUTPUTS
  assign running           = running_copy_reg;
  assign current_frame     = current_frame_reg;
  assign adv_hold          = adv_hold_reg;
  assign sts_hold          = sts_hold_reg;
  assign switch_request    = switch_request_reg;
  assign switch_frame      = switch_frame_reg;
  assign strobe_event      = strobe_event_reg;
  assign ingest_strobe     = ingest_strobe_reg;
  assign strobe_kind       = strobe_kind_reg;
  assign strobe_deadline   = strobe_deadline_reg;
  assign resync_event      = resync_event_reg;
  assign early_event       = early_event_reg;
  assign build_start       = build_start_copy_reg;
  assign build_frame       = build_frame_reg;
  assign build_busy        = build_busy_reg;
  assign build_cycles_last = build_cycles_last_reg;
  assign build_cycles_max  = build_cycles_max_reg;
  assign flush_request     = flush_request_reg;
  assign tod_sample        = tod_sample_reg;
  assign engine_start      = build_start_reg;
  assign engine_fresh      = fresh_now;

endmodule
