// Timeline packer: pinned placement, gap fill and the record list of one build.

`include "dsc_widths.vh"
`include "dsc_packer_widths.vh"

module dsc_packer #(
    parameter integer FH_ALLOCS    = 32,
    parameter integer MAX_RECORDS  = 1024,
    parameter integer MAX_SPLITS   = 16,
    parameter integer CACHE_DEPTH  = 4,
    parameter integer ONUS         = 128,
    parameter integer WAVELENGTHS  = 4,
    parameter integer SPILL_COPIES = 4
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done_packer,

    // Build chain
    input wire [WAVELENGTHS+SPILL_COPIES+4:0] build_start,  // copies: control, blackout, spill, sums
    input wire [`DSC_FRAME_W-1:0] build_frame,
    output wire build_done,
    output wire [WAVELENGTHS-1:0] stats_build_done,  // copies of build_done, one per wavelength

    // Active configuration
    input wire [`DSC_WORD_W-1:0] cfg_frame_length,
    input wire [`DSC_WORD_W-1:0] cfg_min_grant,
    input wire [FH_ALLOCS*`DSC_WORD_W-1:0] cfg_fh_fixed_words,
    input wire [FH_ALLOCS*`DSC_ALLOC_ID_W-1:0] cfg_fh_alloc_id,
    input wire [`DSC_PROFILES*`DSC_OVERHEAD_W-1:0] cfg_profile_overhead,
    input wire [`DSC_QUIET_WINDOWS-1:0] cfg_quiet_enable,
    input wire [`DSC_QUIET_WINDOWS*`DSC_WORD_W-1:0] cfg_quiet_start,
    input wire [`DSC_QUIET_WINDOWS*`DSC_WORD_W-1:0] cfg_quiet_length,
    input wire [`DSC_QUIET_WINDOWS*`DSC_ALLOC_ID_W-1:0] cfg_quiet_alloc_id,
    input wire [`DSC_QUIET_WINDOWS*`DSC_WAVELENGTH_W-1:0] cfg_quiet_wavelength,
    input wire [ONUS-1:0] cfg_onu_moving,
    input wire [ONUS*`DSC_WORD_W-1:0] cfg_onu_tune_need,

    // Pinned items in start-word order
    input  wire                         s_pin_valid,
    output wire                         s_pin_ready,
    input  wire                         s_pin_end,
    input  wire [  `DSC_FH_INDEX_W-1:0] s_pin_index,
    input  wire [      `DSC_SLOT_W-1:0] s_pin_slot,
    input  wire [      `DSC_WORD_W-1:0] s_pin_start,
    input  wire [      `DSC_WORD_W-1:0] s_pin_words,
    input  wire [      `DSC_WORD_W-1:0] s_pin_cap,
    input  wire [     `DSC_BYTES_W-1:0] s_pin_bytes,
    input  wire [       `DSC_ONU_W-1:0] s_pin_onu,
    input  wire [   `DSC_PROFILE_W-1:0] s_pin_profile,
    input  wire [`DSC_WAVELENGTH_W-1:0] s_pin_wavelength,

    // Spill of each entry for the next build
    output wire                       carry_valid,
    output wire [`DSC_FH_INDEX_W-1:0] carry_index,
    output wire [   `DSC_BYTES_W-1:0] carry_bytes,

    // Best-effort list
    output wire                                     dba_start,
    output wire [WAVELENGTHS*`DSC_FREE_WORDS_W-1:0] dba_capacity,
    input  wire                                     s_be_valid,
    output wire                                     s_be_ready,
    input  wire                                     s_be_end,
    input  wire [                 `DSC_INDEX_W-1:0] s_be_index,
    input  wire [              `DSC_ALLOC_ID_W-1:0] s_be_alloc_id,
    input  wire [                   `DSC_ONU_W-1:0] s_be_onu,
    input  wire [               `DSC_PROFILE_W-1:0] s_be_profile,
    input  wire [                  `DSC_WORD_W-1:0] s_be_words,
    input  wire                                     s_be_status_request,
    input  wire [            `DSC_WAVELENGTH_W-1:0] s_be_wavelength,
    output wire                                     unplaced_valid,
    output wire [                 `DSC_INDEX_W-1:0] unplaced_index,
    output wire [                  `DSC_WORD_W-1:0] unplaced_words,
    output wire                                     placed_valid,
    output wire [                 `DSC_INDEX_W-1:0] placed_index,
    output wire [                  `DSC_WORD_W-1:0] placed_words,

    // Placed pinned bytes per slot tag
    output wire                       scheduled_valid,
    output wire [`DSC_FH_INDEX_W-1:0] scheduled_index,
    output wire [    `DSC_SLOT_W-1:0] scheduled_slot,
    output wire [   `DSC_BYTES_W-1:0] scheduled_bytes,

    // Records into the emitter's build buffer
    output wire                     record_write_valid,
    output wire [`DSC_RECORD_W-1:0] record_write_data,
    output wire                     record_write_pinned,

    // List chosen for each strobe
    input wire                          list_choice_valid,
    input wire [      `DSC_FRAME_W-1:0] list_choice_frame,
    input wire [`DSC_LIST_SOURCE_W-1:0] list_choice_source,

    // Load of each wavelength
    output wire [WAVELENGTHS*`DSC_LOAD_W-1:0] load_pinned,
    output wire [WAVELENGTHS*`DSC_LOAD_W-1:0] load_be,
    output wire [WAVELENGTHS*`DSC_LOAD_W-1:0] load_idle,

    output wire [`DSC_EVENT_COUNT-1:0] event_packer
);

  `include "dsc_defs.vh"
  `include "dsc_packer_fields.vh"

  localparam integer SUMS_START = SPILL_COPIES + 5;  // first copy of build_start for the load sums
  localparam integer STACK_DEPTH = FH_ALLOCS * MAX_SPLITS + QUIET_WINDOWS;
  localparam integer ADDRESS_W = $clog2(STACK_DEPTH);
  localparam integer SIZE_W = $clog2(STACK_DEPTH + 1);
  localparam integer CAPACITY_W = `DSC_FREE_WORDS_W;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_PLACE = 2'd1;
  localparam [1:0] ST_FILL = 2'd2;

  reg  [1:0] state_reg;
  reg  [1:0] state_next;

  wire       placed;
  wire       placed_fill;
  wire       carry_done;
  wire       fill_done;
  wire       collision;
  wire       record_cap;
  wire       blackout_drop;
  wire       load_idle_now;

  // The stack list RAM needs no clearing: every entry is written before it is
  // read, so the packer is ready one cycle after reset.
  reg        init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
    end else begin
      init_done_reg <= 1'b1;
    end
  end

  assign init_done_packer = init_done_reg;

  // BUILD SEQUENCE
  reg build_done_reg;
  (* keep *) reg [WAVELENGTHS-1:0] stats_build_done_reg;
  wire idle = state_reg == ST_IDLE;
  wire place_start = idle & build_start[0];
  wire fill_finished = (state_reg == ST_FILL) & fill_done & carry_done & load_idle_now;

  always @* begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: begin
        if (build_start[0]) begin
          state_next = ST_PLACE;
        end
      end

      ST_PLACE: begin
        if (placed) begin
          state_next = ST_FILL;
        end
      end

      ST_FILL: begin
        if (fill_finished) begin
          state_next = ST_IDLE;
        end
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg            <= ST_IDLE;
      build_done_reg       <= 1'b0;
      stats_build_done_reg <= {WAVELENGTHS{1'b0}};
    end else begin
      state_reg            <= state_next;
      build_done_reg       <= fill_finished;
      stats_build_done_reg <= {WAVELENGTHS{fill_finished}};
    end
  end

  assign build_done       = build_done_reg;
  assign stats_build_done = stats_build_done_reg;

  // CAPACITY
  wire    [                SIZE_W-1:0] stack_size;
  wire    [    WAVELENGTHS*SIZE_W-1:0] section_base;
  wire    [    WAVELENGTHS*WORD_W-1:0] occupied_words;
  reg                                  dba_start_reg;
  reg     [WAVELENGTHS*CAPACITY_W-1:0] dba_capacity_reg;
  integer                              wavelength;

  always @(posedge clk) begin
    if (!rst_n) begin
      dba_start_reg <= 1'b0;
    end else begin
      dba_start_reg <= placed;
    end
  end

  always @(posedge clk) begin
    if (placed) begin
      for (wavelength = 0; wavelength < WAVELENGTHS; wavelength = wavelength + 1) begin
        dba_capacity_reg[wavelength*CAPACITY_W+:CAPACITY_W] <= {
          {(CAPACITY_W - WORD_W) {1'b0}},
          cfg_frame_length - occupied_words[wavelength*WORD_W+:WORD_W]
        };
      end
    end
  end

  assign dba_start    = dba_start_reg;
  assign dba_capacity = dba_capacity_reg;

  // BLACKOUT
  wire                   pin_hold;
  wire [ONUS*WORD_W-1:0] blackout_end;

  dsc_packer_blackout #(
      .ONUS(ONUS)
  ) blackout (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (place_start),
      .clear_start       (build_start[4:1] & {4{idle}}),
      .build_frame       (build_frame),
      .cfg_frame_length  (cfg_frame_length),
      .cfg_onu_moving    (cfg_onu_moving),
      .cfg_onu_tune_need (cfg_onu_tune_need),
      .list_choice_valid (list_choice_valid),
      .list_choice_frame (list_choice_frame),
      .list_choice_source(list_choice_source),
      .record_valid      (record_write_valid),
      .record_data       (record_write_data),
      .pin_hold          (pin_hold),
      .blackout_end      (blackout_end)
  );

  // LOAD REPORT
  // Sums per wavelength over the records as written: a first stage takes
  // each record's cost with its overhead, a second adds it to its wavelength.
  localparam integer FLAGS_W = 8;

  reg load1_valid_reg;
  reg load1_pinned_reg;
  reg load1_fill_reg;
  reg [WAVELENGTH_W-1:0] load1_wavelength_reg;
  reg [WORD_W-1:0] load1_size_reg;
  reg [WORD_W:0] load1_cost_reg;  // size + OH of a first record
  reg [WAVELENGTHS*LOAD_W-1:0] sum_pinned_reg;
  reg [WAVELENGTHS*LOAD_W-1:0] sum_be_reg;
  reg [WAVELENGTHS*LOAD_W-1:0] sum_idle_reg;
  reg [WAVELENGTHS*LOAD_W-1:0] load_pinned_reg;
  reg [WAVELENGTHS*LOAD_W-1:0] load_be_reg;
  reg [WAVELENGTHS*LOAD_W-1:0] load_idle_reg;

  wire [FLAGS_W-1:0] record_flags = record_write_data[REC_FLAGS_LSB+:FLAGS_W];
  wire [PROFILE_W-1:0] record_profile = record_write_data[REC_PROFILE_LSB+:PROFILE_W];
  wire [WORD_W-1:0] record_size = record_write_data[REC_SIZE_LSB+:WORD_W];
  wire [OVERHEAD_W-1:0] record_overhead = record_flags[FLAG_FIRST] ?
      cfg_profile_overhead[record_profile*OVERHEAD_W+:OVERHEAD_W] : {OVERHEAD_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      load1_valid_reg <= 1'b0;
    end else begin
      load1_valid_reg <= record_write_valid;
    end
  end

  always @(posedge clk) begin
    load1_pinned_reg <= record_flags[FLAG_PINNED];
    load1_fill_reg <= ~record_flags[FLAG_PINNED] & ~record_flags[FLAG_QUIET];
    load1_wavelength_reg <= record_write_data[REC_WAVELENGTH_LSB+:WAVELENGTH_W];
    load1_size_reg <= record_size;
    load1_cost_reg <= {1'b0, record_size} + {{(WORD_W + 1 - OVERHEAD_W) {1'b0}}, record_overhead};
  end

  // Each wavelength's sums clear on a copy of build_start of their own, which
  // keeps them off the copy that steers the build.
  always @(posedge clk) begin
    for (wavelength = 0; wavelength < WAVELENGTHS; wavelength = wavelength + 1) begin
      if (idle && build_start[SUMS_START+wavelength]) begin
        sum_pinned_reg[wavelength*LOAD_W+:LOAD_W] <= {LOAD_W{1'b0}};
        sum_be_reg[wavelength*LOAD_W+:LOAD_W] <= {LOAD_W{1'b0}};
        sum_idle_reg[wavelength*LOAD_W+:LOAD_W] <= {{(LOAD_W - WORD_W) {1'b0}}, cfg_frame_length};
      end else if (load1_valid_reg && load1_wavelength_reg == wavelength[WAVELENGTH_W-1:0]) begin
        if (load1_pinned_reg) begin
          sum_pinned_reg[wavelength*LOAD_W+:LOAD_W] <= sum_pinned_reg[wavelength*LOAD_W+:LOAD_W] +
              {{(LOAD_W - WORD_W) {1'b0}}, load1_size_reg};
        end
        if (load1_fill_reg) begin
          sum_be_reg[wavelength*LOAD_W+:LOAD_W] <= sum_be_reg[wavelength*LOAD_W+:LOAD_W] +
              {{(LOAD_W - WORD_W) {1'b0}}, load1_size_reg};
        end
        sum_idle_reg[wavelength*LOAD_W+:LOAD_W] <= sum_idle_reg[wavelength*LOAD_W+:LOAD_W] -
            {{(LOAD_W - WORD_W - 1) {1'b0}}, load1_cost_reg};
      end
    end
  end

  // The outputs change only with build_done, so the sums are held for the
  // statistics through the next build.
  always @(posedge clk) begin
    if (!rst_n) begin
      load_pinned_reg <= {(WAVELENGTHS * LOAD_W) {1'b0}};
      load_be_reg     <= {(WAVELENGTHS * LOAD_W) {1'b0}};
      load_idle_reg   <= {(WAVELENGTHS * LOAD_W) {1'b0}};
    end else if (fill_finished) begin
      load_pinned_reg <= sum_pinned_reg;
      load_be_reg     <= sum_be_reg;
      load_idle_reg   <= sum_idle_reg;
    end
  end

  assign load_idle_now = ~record_write_valid & ~load1_valid_reg;
  assign load_pinned   = load_pinned_reg;
  assign load_be       = load_be_reg;
  assign load_idle     = load_idle_reg;

  // STACK LIST RAM
  wire                 pinned_read_enable;
  wire [ADDRESS_W-1:0] pinned_read_address;
  wire                 fill_read_enable;
  wire [ADDRESS_W-1:0] fill_read_address;
  wire                 stack_write_enable;
  wire [ADDRESS_W-1:0] stack_write_address;
  wire [  STACK_W-1:0] stack_write_data;
  wire [  STACK_W-1:0] stack_read_data;
  wire                 fill_reads = state_reg == ST_FILL;

  dsc_ram_1r1w #(
      .WIDTH(STACK_W),
      .DEPTH(STACK_DEPTH)
  ) stack_ram (
      .clk          (clk),
      .read_enable  (fill_reads ? fill_read_enable : pinned_read_enable),
      .read_address (fill_reads ? fill_read_address : pinned_read_address),
      .read_data    (stack_read_data),
      .write_enable (stack_write_enable),
      .write_address(stack_write_address),
      .write_data   (stack_write_data)
  );

  // PINNED PLACEMENT
  dsc_packer_pinned #(
      .FH_ALLOCS   (FH_ALLOCS),
      .STACK_DEPTH (STACK_DEPTH),
      .CACHE_DEPTH (CACHE_DEPTH),
      .ONUS        (ONUS),
      .WAVELENGTHS (WAVELENGTHS),
      .SPILL_COPIES(SPILL_COPIES)
  ) pinned (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start               (place_start),
      .spill_start         (build_start[SPILL_COPIES+4:5] & {SPILL_COPIES{idle}}),
      .cfg_fh_fixed_words  (cfg_fh_fixed_words),
      .cfg_profile_overhead(cfg_profile_overhead),
      .cfg_quiet_enable    (cfg_quiet_enable),
      .cfg_quiet_start     (cfg_quiet_start),
      .cfg_quiet_length    (cfg_quiet_length),
      .cfg_quiet_wavelength(cfg_quiet_wavelength),
      .cfg_onu_moving      (cfg_onu_moving),
      .pin_hold            (pin_hold),
      .blackout_end        (blackout_end),
      .s_pin_valid         (s_pin_valid),
      .s_pin_ready         (s_pin_ready),
      .s_pin_end           (s_pin_end),
      .s_pin_index         (s_pin_index),
      .s_pin_slot          (s_pin_slot),
      .s_pin_start         (s_pin_start),
      .s_pin_words         (s_pin_words),
      .s_pin_cap           (s_pin_cap),
      .s_pin_bytes         (s_pin_bytes),
      .s_pin_onu           (s_pin_onu),
      .s_pin_profile       (s_pin_profile),
      .s_pin_wavelength    (s_pin_wavelength),
      .stack_read_enable   (pinned_read_enable),
      .stack_read_address  (pinned_read_address),
      .stack_read_data     (stack_read_data),
      .stack_write_enable  (stack_write_enable),
      .stack_write_address (stack_write_address),
      .stack_write_data    (stack_write_data),
      .placed              (placed),
      .placed_fill         (placed_fill),
      .stack_size          (stack_size),
      .section_base        (section_base),
      .occupied_words      (occupied_words),
      .carry_done          (carry_done),
      .collision           (collision),
      .blackout_drop       (blackout_drop),
      .carry_valid         (carry_valid),
      .carry_index         (carry_index),
      .carry_bytes         (carry_bytes)
  );

  // GAP FILL AND RECORDS
  dsc_packer_fill #(
      .FH_ALLOCS  (FH_ALLOCS),
      .MAX_RECORDS(MAX_RECORDS),
      .STACK_DEPTH(STACK_DEPTH),
      .WAVELENGTHS(WAVELENGTHS)
  ) fill (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start               (placed_fill),
      .stack_size          (stack_size),
      .section_base        (section_base),
      .build_frame         (build_frame),
      .done                (fill_done),
      .cfg_frame_length    (cfg_frame_length),
      .cfg_min_grant       (cfg_min_grant),
      .cfg_profile_overhead(cfg_profile_overhead),
      .cfg_fh_alloc_id     (cfg_fh_alloc_id),
      .cfg_quiet_alloc_id  (cfg_quiet_alloc_id),
      .stack_read_enable   (fill_read_enable),
      .stack_read_address  (fill_read_address),
      .stack_read_data     (stack_read_data),
      .s_be_valid          (s_be_valid),
      .s_be_ready          (s_be_ready),
      .s_be_end            (s_be_end),
      .s_be_index          (s_be_index),
      .s_be_alloc_id       (s_be_alloc_id),
      .s_be_onu            (s_be_onu),
      .s_be_profile        (s_be_profile),
      .s_be_words          (s_be_words),
      .s_be_status_request (s_be_status_request),
      .s_be_wavelength     (s_be_wavelength),
      .unplaced_valid      (unplaced_valid),
      .unplaced_index      (unplaced_index),
      .unplaced_words      (unplaced_words),
      .placed_valid        (placed_valid),
      .placed_index        (placed_index),
      .placed_words        (placed_words),
      .scheduled_valid     (scheduled_valid),
      .scheduled_index     (scheduled_index),
      .scheduled_slot      (scheduled_slot),
      .scheduled_bytes     (scheduled_bytes),
      .record_write_valid  (record_write_valid),
      .record_write_data   (record_write_data),
      .record_write_pinned (record_write_pinned),
      .record_cap          (record_cap)
  );

  // EVENTS
  reg [EVENT_COUNT-1:0] events;

  always @* begin
    events                   = {EVENT_COUNT{1'b0}};
    events[EV_COLLISION]     = collision;
    events[EV_RECORD_CAP]    = record_cap;
    events[EV_BLACKOUT_DROP] = blackout_drop;
  end

  assign event_packer = events;
endmodule
