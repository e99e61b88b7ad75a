// Advance report path: framing, validation, conversion hand-off and store writes.

`include "dsc_widths.vh"

module dsc_ingest_adv #(
    parameter integer ONUS = 128,
    parameter integer FH_ALLOCS = 32,
    parameter integer IN_FLIGHT_W = 8
) (
    input wire clk,
    input wire rst_n,

    // Advance report stream
    input  wire                   s_axis_tvalid,
    output wire                   s_axis_tready,
    input  wire [`DSC_AXIS_W-1:0] s_axis_tdata,
    input  wire                   s_axis_tlast,

    // Frame state
    input  wire init_done,
    input  wire running,
    input  wire adv_hold,
    output wire drained,

    // Active fronthaul and ONU tables
    input wire [                  FH_ALLOCS-1:0] cfg_fh_enable,
    input wire [  FH_ALLOCS*`DSC_ALLOC_ID_W-1:0] cfg_fh_alloc_id,
    input wire [       FH_ALLOCS*`DSC_ONU_W-1:0] cfg_fh_onu,
    input wire [FH_ALLOCS*`DSC_GENERATION_W-1:0] cfg_fh_generation,
    input wire [                       ONUS-1:0] cfg_onu_active,

    // Exact time conversion
    output wire                         conv_in_valid,
    output wire [      `DSC_TIME_W-1:0] conv_in_arrival,
    output wire [       `DSC_ONU_W-1:0] conv_in_onu,
    output wire [ `DSC_CONV_META_W-1:0] conv_in_meta,
    input  wire                         conv_out_valid,
    input  wire [`DSC_CONV_CLASS_W-1:0] conv_out_class,
    input  wire [     `DSC_FRAME_W-1:0] conv_out_frame,
    input  wire [      `DSC_WORD_W-1:0] conv_out_word,
    input  wire [ `DSC_CONV_META_W-1:0] conv_out_meta,

    // Report store writes
    output wire                           store_write_valid,
    output wire [       `DSC_FRAME_W-1:0] store_write_frame,
    output wire [    `DSC_FH_INDEX_W-1:0] store_write_index,
    output wire [        `DSC_WORD_W-1:0] store_write_word,
    output wire [`DSC_REPORT_BYTES_W-1:0] store_write_bytes,
    output wire                           store_write_late,
    output wire [  `DSC_GENERATION_W-1:0] store_write_generation,

    // Drop and late pulses
    output wire idle_drop,
    output wire malformed_drop,
    output wire unknown_drop,
    output wire mismatch_drop,
    output wire inactive_drop,
    output wire window_drop,
    output wire late_count
);

  `include "dsc_defs.vh"

  // SIZES
  localparam integer GROUP = 8;  // fronthaul entries reduced per group in the first stage
  localparam integer GROUPS = (FH_ALLOCS + GROUP - 1) / GROUP;
  localparam integer PADDED = GROUPS * GROUP;
  localparam integer POSITION_W = 3;
  localparam integer BEAT_W = 64;
  localparam integer TYPE_W = 4;
  localparam integer META_W = 32;
  localparam integer ONU_LIMIT = (ONUS < 256) ? ONUS : 256;
  localparam [ONU_W:0] ONU_LIMIT_VALUE = ONU_LIMIT[ONU_W:0];

  // BEAT 1 FIELDS
  localparam integer TYPE_LSB = 60;
  localparam integer ONU_LSB = 48;
  localparam integer ALLOC_ID_LSB = 32;
  localparam integer BYTES_LSB = 0;
  localparam [BEAT_W-1:0] RESERVED_MASK = 64'h0F00_C000_FFFF_0000;

  // CONVERSION META
  localparam integer META_BYTES_LSB = 0;
  localparam integer META_INDEX_LSB = 16;
  localparam integer META_GENERATION_LSB = 21;
  localparam integer META_USED_W = META_GENERATION_LSB + GENERATION_W;

  localparam [1:0] BEATS_NONE = 2'd0;
  localparam [1:0] BEATS_ONE = 2'd1;
  localparam [1:0] BEATS_MANY = 2'd2;
  localparam [IN_FLIGHT_W-1:0] IN_FLIGHT_ONE = 1;

  // FRAMING
  reg  [       1:0] beats_reg;
  reg  [       1:0] beats_next;
  reg  [BEAT_W-1:0] first_beat_reg;

  wire              accept = s_axis_tvalid & s_axis_tready;
  wire              message_end = accept & s_axis_tlast;

  assign s_axis_tready = rst_n & init_done & ~adv_hold;

  always @* begin
    beats_next = beats_reg;
    if (message_end) begin
      beats_next = BEATS_NONE;
    end else if (accept && beats_reg != BEATS_MANY) begin
      beats_next = beats_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_reg <= BEATS_NONE;
    end else begin
      beats_reg <= beats_next;
    end
  end

  always @(posedge clk) begin
    if (accept && beats_reg == BEATS_NONE) begin
      first_beat_reg <= s_axis_tdata;
    end
  end

  // PARSE STAGE
  reg              parse_valid_reg;
  reg              parse_idle_reg;
  reg              parse_framed_reg;  // exactly two beats
  reg [TIME_W-1:0] parse_arrival_reg;
  reg [BEAT_W-1:0] parse_beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      parse_valid_reg <= 1'b0;
    end else begin
      parse_valid_reg <= message_end;
    end
  end

  always @(posedge clk) begin
    if (message_end) begin
      parse_idle_reg    <= ~running;
      parse_framed_reg  <= (beats_reg == BEATS_ONE);
      parse_arrival_reg <= first_beat_reg;
      parse_beat_reg    <= s_axis_tdata;
    end
  end

  // CHECK STAGE
  wire [TYPE_W-1:0] report_type = parse_beat_reg[TYPE_LSB+:TYPE_W];
  wire [ONU_W-1:0] report_onu = parse_beat_reg[ONU_LSB+:ONU_W];
  wire [ALLOC_ID_W-1:0] report_alloc_id = parse_beat_reg[ALLOC_ID_LSB+:ALLOC_ID_W];
  wire [REPORT_BYTES_W-1:0] report_bytes = parse_beat_reg[BYTES_LSB+:REPORT_BYTES_W];
  wire onu_in_range = ({1'b0, report_onu} < ONU_LIMIT_VALUE);

  wire                   malformed = ~parse_framed_reg | (report_type != TYPE_ADVANCE) |
      (|(parse_beat_reg & RESERVED_MASK)) | ~onu_in_range | (report_bytes == {REPORT_BYTES_W{1'b0}});

  reg [PADDED-1:0] alloc_hit;
  reg [PADDED-1:0] onu_hit;
  reg onu_active;
  integer entry;
  integer onu_entry;

  always @* begin
    alloc_hit = {PADDED{1'b0}};
    onu_hit   = {PADDED{1'b0}};
    for (entry = 0; entry < FH_ALLOCS; entry = entry + 1) begin
      alloc_hit[entry] = cfg_fh_enable[entry] &
          (cfg_fh_alloc_id[entry*ALLOC_ID_W+:ALLOC_ID_W] == report_alloc_id);
      onu_hit[entry] = (cfg_fh_onu[entry*ONU_W+:ONU_W] == report_onu);
    end
  end

  always @* begin
    onu_active = 1'b0;
    for (onu_entry = 0; onu_entry < ONU_LIMIT; onu_entry = onu_entry + 1) begin
      if (report_onu == onu_entry[ONU_W-1:0]) begin
        onu_active = cfg_onu_active[onu_entry];
      end
    end
  end

  reg                      check_valid_reg;
  reg                      check_idle_reg;
  reg                      check_malformed_reg;
  reg [        PADDED-1:0] check_alloc_hit_reg;
  reg [        PADDED-1:0] check_owned_reg;  // Alloc-ID and ONU both match
  reg                      check_onu_active_reg;
  reg [        TIME_W-1:0] check_arrival_reg;
  reg [         ONU_W-1:0] check_onu_reg;
  reg [REPORT_BYTES_W-1:0] check_bytes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_valid_reg <= 1'b0;
    end else begin
      check_valid_reg <= parse_valid_reg;
    end
  end

  // The check and reduce stages load in every cycle and only their valid
  // flops qualify them, so that a valid flop does not drive the enable of
  // every data flop in the next stage.
  always @(posedge clk) begin
    check_idle_reg       <= parse_idle_reg;
    check_malformed_reg  <= malformed;
    check_alloc_hit_reg  <= alloc_hit;
    check_owned_reg      <= alloc_hit & onu_hit;
    check_onu_active_reg <= onu_active;
    check_arrival_reg    <= parse_arrival_reg;
    check_onu_reg        <= report_onu;
    check_bytes_reg      <= report_bytes;
  end

  // REDUCE STAGE
  // Groups of eight entries are reduced here and the groups in the next stage.
  // The commit checks keep enabled Alloc-IDs unique, so at most one entry hits
  // and an OR of the hit positions encodes it.
  reg     [             GROUPS-1:0] group_hit;
  reg     [             GROUPS-1:0] group_owned;
  reg     [  GROUPS*POSITION_W-1:0] group_position;
  reg     [GROUPS*GENERATION_W-1:0] group_generation;
  integer                           group;
  integer                           position;

  always @* begin
    group_hit        = {GROUPS{1'b0}};
    group_owned      = {GROUPS{1'b0}};
    group_position   = {(GROUPS * POSITION_W) {1'b0}};
    group_generation = {(GROUPS * GENERATION_W) {1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (position = 0; position < GROUP; position = position + 1) begin
        if (check_alloc_hit_reg[group*GROUP+position]) begin
          group_hit[group] = 1'b1;
          group_position[group*POSITION_W+:POSITION_W] =
              group_position[group*POSITION_W+:POSITION_W] | position[POSITION_W-1:0];
          if (group * GROUP + position < FH_ALLOCS) begin
            group_generation[group*GENERATION_W+:GENERATION_W] =
                group_generation[group*GENERATION_W+:GENERATION_W] |
                cfg_fh_generation[(group*GROUP+position)*GENERATION_W+:GENERATION_W];
          end
        end
        if (check_owned_reg[group*GROUP+position]) begin
          group_owned[group] = 1'b1;
        end
      end
    end
  end

  reg                           reduce_valid_reg;
  reg                           reduce_idle_reg;
  reg                           reduce_malformed_reg;
  reg [             GROUPS-1:0] reduce_group_hit_reg;
  reg [             GROUPS-1:0] reduce_group_owned_reg;
  reg [  GROUPS*POSITION_W-1:0] reduce_position_reg;
  reg [GROUPS*GENERATION_W-1:0] reduce_generation_reg;
  reg                           reduce_onu_active_reg;
  reg [             TIME_W-1:0] reduce_arrival_reg;
  reg [              ONU_W-1:0] reduce_onu_reg;
  reg [     REPORT_BYTES_W-1:0] reduce_bytes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reduce_valid_reg <= 1'b0;
    end else begin
      reduce_valid_reg <= check_valid_reg;
    end
  end

  always @(posedge clk) begin
    reduce_idle_reg        <= check_idle_reg;
    reduce_malformed_reg   <= check_malformed_reg;
    reduce_group_hit_reg   <= group_hit;
    reduce_group_owned_reg <= group_owned;
    reduce_position_reg    <= group_position;
    reduce_generation_reg  <= group_generation;
    reduce_onu_active_reg  <= check_onu_active_reg;
    reduce_arrival_reg     <= check_arrival_reg;
    reduce_onu_reg         <= check_onu_reg;
    reduce_bytes_reg       <= check_bytes_reg;
  end

  // DECIDE STAGE
  reg     [  FH_INDEX_W-1:0] entry_index;
  reg     [GENERATION_W-1:0] entry_generation;
  integer                    reduce_group;

  always @* begin
    entry_index      = {FH_INDEX_W{1'b0}};
    entry_generation = {GENERATION_W{1'b0}};
    for (reduce_group = 0; reduce_group < GROUPS; reduce_group = reduce_group + 1) begin
      if (reduce_group_hit_reg[reduce_group]) begin
        entry_index = entry_index | (reduce_group[FH_INDEX_W-1:0] << POSITION_W) |
            {{(FH_INDEX_W - POSITION_W) {1'b0}},
             reduce_position_reg[reduce_group*POSITION_W+:POSITION_W]};
      end
      entry_generation = entry_generation |
          reduce_generation_reg[reduce_group*GENERATION_W+:GENERATION_W];
    end
  end

  wire entry_hit = |reduce_group_hit_reg;
  wire entry_owned = |reduce_group_owned_reg;

  wire decide_idle = reduce_valid_reg & reduce_idle_reg;
  wire decide_malformed = reduce_valid_reg & ~reduce_idle_reg & reduce_malformed_reg;
  wire decide_checked = reduce_valid_reg & ~reduce_idle_reg & ~reduce_malformed_reg;
  wire decide_unknown = decide_checked & ~entry_hit;
  wire decide_mismatch = decide_checked & entry_hit & ~entry_owned;
  wire decide_inactive = decide_checked & entry_owned & ~reduce_onu_active_reg;
  wire decide_convert = decide_checked & entry_owned & reduce_onu_active_reg;

  reg  drop_idle_reg;
  reg  drop_malformed_reg;
  reg  drop_unknown_reg;
  reg  drop_mismatch_reg;
  reg  drop_inactive_reg;
  reg  convert_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_idle_reg      <= 1'b0;
      drop_malformed_reg <= 1'b0;
      drop_unknown_reg   <= 1'b0;
      drop_mismatch_reg  <= 1'b0;
      drop_inactive_reg  <= 1'b0;
      convert_valid_reg  <= 1'b0;
    end else begin
      drop_idle_reg      <= decide_idle;
      drop_malformed_reg <= decide_malformed;
      drop_unknown_reg   <= decide_unknown;
      drop_mismatch_reg  <= decide_mismatch;
      drop_inactive_reg  <= decide_inactive;
      convert_valid_reg  <= decide_convert;
    end
  end

  // CONVERSION HAND-OFF
  reg [TIME_W-1:0] convert_arrival_reg;
  reg [ ONU_W-1:0] convert_onu_reg;
  reg [META_W-1:0] convert_meta_reg;

  always @(posedge clk) begin
    if (decide_convert) begin
      convert_arrival_reg <= reduce_arrival_reg;
      convert_onu_reg <= reduce_onu_reg;
      convert_meta_reg <= {
        {(META_W - META_USED_W) {1'b0}}, entry_generation, entry_index, reduce_bytes_reg
      };
    end
  end

  assign conv_in_valid   = convert_valid_reg;
  assign conv_in_arrival = convert_arrival_reg;
  assign conv_in_onu     = convert_onu_reg;
  assign conv_in_meta    = convert_meta_reg;

  // Reports inside the time base
  reg [IN_FLIGHT_W-1:0] in_flight_reg;
  reg [IN_FLIGHT_W-1:0] in_flight_next;

  always @* begin
    in_flight_next = in_flight_reg;
    if (convert_valid_reg && !conv_out_valid) begin
      in_flight_next = in_flight_reg + IN_FLIGHT_ONE;
    end else if (!convert_valid_reg && conv_out_valid) begin
      in_flight_next = in_flight_reg - IN_FLIGHT_ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= {IN_FLIGHT_W{1'b0}};
    end else begin
      in_flight_reg <= in_flight_next;
    end
  end

  // WINDOW AND STORE WRITE
  wire window_in = conv_out_valid & (conv_out_class == CONV_IN_WINDOW);
  wire window_late = conv_out_valid & (conv_out_class == CONV_LATE);
  wire window_out = conv_out_valid & ~window_in & ~window_late;

  reg store_valid_reg;
  reg window_drop_reg;
  reg late_reg;
  reg [FRAME_W-1:0] store_frame_reg;
  reg [FH_INDEX_W-1:0] store_index_reg;
  reg [WORD_W-1:0] store_word_reg;
  reg [REPORT_BYTES_W-1:0] store_bytes_reg;
  reg store_late_reg;
  reg [GENERATION_W-1:0] store_generation_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      store_valid_reg <= 1'b0;
      window_drop_reg <= 1'b0;
      late_reg        <= 1'b0;
    end else begin
      store_valid_reg <= window_in | window_late;
      window_drop_reg <= window_out;
      late_reg        <= window_late;
    end
  end

  always @(posedge clk) begin
    if (window_in || window_late) begin
      store_frame_reg      <= conv_out_frame;
      store_index_reg      <= conv_out_meta[META_INDEX_LSB+:FH_INDEX_W];
      store_word_reg       <= window_late ? {WORD_W{1'b0}} : conv_out_word;
      store_bytes_reg      <= conv_out_meta[META_BYTES_LSB+:REPORT_BYTES_W];
      store_late_reg       <= window_late;
      store_generation_reg <= conv_out_meta[META_GENERATION_LSB+:GENERATION_W];
    end
  end

  wire unused_meta = &{1'b0, conv_out_meta[META_W-1:META_USED_W]};

  assign store_write_valid = store_valid_reg;
  assign store_write_frame = store_frame_reg;
  assign store_write_index = store_index_reg;
  assign store_write_word = store_word_reg;
  assign store_write_bytes = store_bytes_reg;
  assign store_write_late = store_late_reg;
  assign store_write_generation = store_generation_reg;

  assign idle_drop = drop_idle_reg;
  assign malformed_drop = drop_malformed_reg;
  assign unknown_drop = drop_unknown_reg;
  assign mismatch_drop = drop_mismatch_reg;
  assign inactive_drop = drop_inactive_reg;
  assign window_drop = window_drop_reg;
  assign late_count = late_reg;

  // DRAIN STATE
  assign drained = ~parse_valid_reg & ~check_valid_reg & ~reduce_valid_reg & ~convert_valid_reg &
      (in_flight_reg == {IN_FLIGHT_W{1'b0}}) & ~store_valid_reg;

endmodule
