// DBA walk pipeline: one Alloc-ID entry per cycle, each grant charged against the capacity of its wavelength.

`include "dsc_widths.vh"
`include "dsc_dba_widths.vh"

module dsc_dba_walk #(
    parameter integer ONUS         = 128,
    parameter integer ALLOCS       = 512,
    parameter integer FH_ALLOCS    = 32,
    parameter integer WEIGHT_SUM_W = 17,
    parameter integer WAVELENGTHS  = 4
) (
    input wire clk,
    input wire rst_n,

    // Control
    input  wire                                       list_begin,
    input  wire [WAVELENGTHS*`DSC_DBA_CAPACITY_W-1:0] list_capacity,
    input  wire                                       walk_start,
    input  wire [           `DSC_DBA_WALK_KIND_W-1:0] walk_kind,
    input  wire [                   `DSC_CLASS_W-1:0] walk_class,
    input  wire [   WAVELENGTHS*`DSC_DBA_SHARE_W-1:0] walk_share,
    input  wire [                    WAVELENGTHS-1:0] walk_share_valid,
    input  wire [                    WAVELENGTHS-1:0] list_used,
    input  wire [                   `DSC_INDEX_W-1:0] walk_first,
    output wire                                       walk_issuing,
    output wire                                       walk_empty,
    output wire [WAVELENGTHS*`DSC_DBA_CAPACITY_W-1:0] capacity_left,
    output wire [     4*WAVELENGTHS*WEIGHT_SUM_W-1:0] weight_sums,

    // Configuration
    input wire [ONUS-1:0] cfg_onu_active,
    input wire [`DSC_WORD_W-1:0] cfg_poll_words,
    input wire [`DSC_WORD_W-1:0] cfg_poll_interval,
    input wire [`DSC_PROFILES*`DSC_OVERHEAD_W-1:0] cfg_profile_overhead,

    // Alloc-ID table
    output wire                          alloc_rd_enable,
    output wire [      `DSC_INDEX_W-1:0] alloc_rd_index,
    input  wire [`DSC_ALLOC_ENTRY_W-1:0] alloc_rd_data,

    // Demand and state RAMs
    output wire                              demand_read_enable,
    output wire [          `DSC_INDEX_W-1:0] demand_read_index,
    input  wire [`DSC_DBA_DEMAND_WORD_W-1:0] demand_read_data,
    output wire                              demand_write_enable,
    output wire [          `DSC_INDEX_W-1:0] demand_write_index,
    output wire [`DSC_DBA_DEMAND_WORD_W-1:0] demand_write_data,
    output wire                              state_read_enable,
    output wire [          `DSC_INDEX_W-1:0] state_read_index,
    input  wire [      `DSC_DBA_STATE_W-1:0] state_read_data,
    output wire                              state_write_enable,
    output wire [          `DSC_INDEX_W-1:0] state_write_index,
    output wire [      `DSC_DBA_STATE_W-1:0] state_write_data,

    // Copy of TAKEN for the unplaced results
    output wire                                     taken_write_enable,
    output wire [                 `DSC_INDEX_W-1:0] taken_write_index,
    output wire [`DSC_WORD_W+`DSC_WAVELENGTH_W-1:0] taken_write_data,

    // Words taken from demand, per grant
    output wire [WAVELENGTHS*`DSC_WORD_W-1:0] taken_words,  // zero on every other wavelength

    // List regions and item writes
    input  wire [WAVELENGTHS*$clog2(ALLOCS-FH_ALLOCS+1)-1:0] region_base,
    output wire [WAVELENGTHS*$clog2(ALLOCS-FH_ALLOCS+1)-1:0] region_end,
    output wire                                              item_write,
    output wire [              $clog2(ALLOCS-FH_ALLOCS)-1:0] item_address,
    output wire [                       `DSC_DBA_ITEM_W-2:0] item_fields
);

  `include "dsc_defs.vh"
  `include "dsc_dba_fields.vh"

  // SIZES
  localparam integer CAPACITY_W = `DSC_DBA_CAPACITY_W;
  localparam integer SHARE_W = `DSC_DBA_SHARE_W;
  localparam integer WRITE_STAGE = 9;  // stage of the RAM writes and the item place
  localparam integer ONU_SPACE = 1 << ONU_W;
  localparam integer ENTRIES = ALLOCS - FH_ALLOCS;
  localparam integer FLIGHT_W = $clog2(WRITE_STAGE + 1);
  localparam integer REGION_W = $clog2(ENTRIES + 1);
  localparam integer ADDRESS_W = $clog2(ENTRIES);

  localparam integer FIRST_VALUE = FH_ALLOCS;
  localparam integer LAST_VALUE = ALLOCS - 1;
  localparam integer LEFT_VALUE = ENTRIES - 1;
  localparam [INDEX_W-1:0] FIRST_INDEX = FIRST_VALUE[INDEX_W-1:0];
  localparam [INDEX_W-1:0] LAST_INDEX = LAST_VALUE[INDEX_W-1:0];
  localparam [INDEX_W-1:0] LEFT_ALL = LEFT_VALUE[INDEX_W-1:0];
  localparam [FLIGHT_W-1:0] FLIGHT_ONE = 1;
  localparam integer WAVELENGTH_SPACE = 1 << WAVELENGTH_W;

  integer stage;
  integer wavelength;

  wire [ONU_SPACE-1:0] onu_active_all;
  generate
    if (ONUS < ONU_SPACE) begin : onu_pad
      assign onu_active_all = {{(ONU_SPACE - ONUS) {1'b0}}, cfg_onu_active};
    end else begin : onu_full
      assign onu_active_all = cfg_onu_active[ONU_SPACE-1:0];
    end
  endgenerate

  // CAPACITY AND LIST STATE
  // One capacity and the ONU of the last item per wavelength, padded to every
  // wavelength value so that a select never passes the end.
  reg [CAPACITY_W-1:0] capacity_reg[0:WAVELENGTH_SPACE-1];
  reg [ONU_W-1:0] last_onu_reg[0:WAVELENGTH_SPACE-1];
  reg [WAVELENGTH_SPACE-1:0] last_valid_reg;  // an item is listed already
  reg [WAVELENGTH_SPACE-1:0] used_reg;  // some entry walks on the wavelength

  reg [WAVELENGTH_SPACE-1:0] capacity_zero;
  always @* begin
    for (wavelength = 0; wavelength < WAVELENGTH_SPACE; wavelength = wavelength + 1) begin
      capacity_zero[wavelength] = capacity_reg[wavelength] == {CAPACITY_W{1'b0}};
    end
  end

  // ISSUE
  reg issue_active_reg;
  reg [INDEX_W-1:0] issue_index_reg;
  reg [INDEX_W-1:0] issue_left_reg;  // entries after this one
  reg [1:0] issue_kind_reg;
  reg [CLASS_W-1:0] issue_class_reg;
  reg [SHARE_W-1:0] share_reg[0:WAVELENGTH_SPACE-1];
  reg [WAVELENGTH_SPACE-1:0] share_valid_reg;  // the wavelength has an r
  reg [FLIGHT_W-1:0] flight_reg;  // entries issued and not yet past the write stage

  // Flow through the stages; entry k of each array is stage k
  reg [WRITE_STAGE:1] flow_valid_reg;
  reg [INDEX_W-1:0] flow_index_reg[1:WRITE_STAGE];
  reg [1:0] flow_kind_reg[1:WRITE_STAGE];
  reg [CLASS_W-1:0] flow_class_reg[1:2];

  // A walk reads an entry only when no write to it is still in flight, so a
  // walk that starts while the previous one drains sees its result. With more
  // entries than stages this never holds a read back.
  reg [WRITE_STAGE:1] hazard;
  always @* begin
    for (stage = 1; stage <= WRITE_STAGE; stage = stage + 1) begin
      hazard[stage] = flow_valid_reg[stage] & (flow_index_reg[stage] == issue_index_reg);
    end
  end

  // A walk that can grant nothing more stops early. Capacity on a wavelength
  // with no entry does not count, so a frame with every ONU on one wavelength
  // walks as long as with one wavelength.
  wire capacity_spent = &(capacity_zero | ~used_reg);
  wire stop_early = (issue_kind_reg != WALK_SHARE) & capacity_spent;
  wire issue = issue_active_reg & ~stop_early & ~(|hazard);
  wire issue_last = issue_left_reg == {INDEX_W{1'b0}};
  wire leave = flow_valid_reg[WRITE_STAGE];

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_active_reg <= 1'b0;
      flight_reg       <= {FLIGHT_W{1'b0}};
    end else begin
      if (walk_start) begin
        issue_active_reg <= 1'b1;
      end else if (issue_active_reg && (stop_early || (issue && issue_last))) begin
        issue_active_reg <= 1'b0;
      end
      if (issue && !leave) begin
        flight_reg <= flight_reg + FLIGHT_ONE;
      end else if (!issue && leave) begin
        flight_reg <= flight_reg - FLIGHT_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (walk_start) begin
      issue_kind_reg <= walk_kind;
      issue_class_reg <= walk_class;
      issue_left_reg <= LEFT_ALL;
      issue_index_reg <= (walk_kind == WALK_SHARE || walk_kind == WALK_REST) ? walk_first : FIRST_INDEX;
    end else if (issue) begin
      issue_left_reg  <= issue_left_reg - 1'b1;
      issue_index_reg <= (issue_index_reg == LAST_INDEX) ? FIRST_INDEX : issue_index_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (walk_start) begin
      for (wavelength = 0; wavelength < WAVELENGTH_SPACE; wavelength = wavelength + 1) begin
        if (wavelength < WAVELENGTHS) begin
          share_reg[wavelength] <= walk_share[wavelength*SHARE_W+:SHARE_W];
          share_valid_reg[wavelength] <= walk_share_valid[wavelength];
        end else begin
          share_reg[wavelength] <= {SHARE_W{1'b0}};
          share_valid_reg[wavelength] <= 1'b0;
        end
      end
    end
  end

  // STAGE FLOW
  always @(posedge clk) begin
    if (!rst_n) begin
      flow_valid_reg <= {WRITE_STAGE{1'b0}};
    end else begin
      flow_valid_reg <= {flow_valid_reg[WRITE_STAGE-1:1], issue};
    end
  end

  always @(posedge clk) begin
    flow_index_reg[1] <= issue_index_reg;
    flow_kind_reg[1]  <= issue_kind_reg;
    flow_class_reg[1] <= issue_class_reg;
    flow_class_reg[2] <= flow_class_reg[1];
    for (stage = 2; stage <= WRITE_STAGE; stage = stage + 1) begin
      flow_index_reg[stage] <= flow_index_reg[stage-1];
      flow_kind_reg[stage]  <= flow_kind_reg[stage-1];
    end
  end

  // STAGE 2: ENTRY DECODE
  wire [ALLOC_ID_W-1:0] entry_alloc_id = alloc_rd_data[ENTRY_ALLOC_ID_LSB+:ALLOC_ID_W];
  wire [ONU_W-1:0] entry_onu = alloc_rd_data[ENTRY_ONU_LSB+:ONU_W];
  wire [CLASS_W-1:0] entry_class = alloc_rd_data[ENTRY_CLASS_LSB+:CLASS_W];
  wire [PROFILE_W-1:0] entry_profile = alloc_rd_data[ENTRY_PROFILE_LSB+:PROFILE_W];
  wire entry_enable = alloc_rd_data[ENTRY_ENABLE_BIT];
  wire [WORD_W-1:0] entry_assured = alloc_rd_data[ENTRY_ASSURED_LSB+:WORD_W];
  wire [WORD_W-1:0] entry_maximum = alloc_rd_data[ENTRY_MAXIMUM_LSB+:WORD_W];
  wire [WEIGHT_W-1:0] entry_weight = alloc_rd_data[ENTRY_WEIGHT_LSB+:WEIGHT_W];

  wire [DEMAND_W-1:0] read_demand = demand_read_data[DEMAND_W-1:0];
  wire [WORD_W-1:0] read_listed = state_read_data[STATE_LISTED_LSB+:WORD_W];
  wire read_has_item = read_listed != {WORD_W{1'b0}};
  wire [WORD_W-1:0] read_since = state_read_data[STATE_SINCE_LSB+:WORD_W];
  wire [WAVELENGTH_W-1:0] read_wavelength = state_read_data[STATE_WAVELENGTH_LSB+:WAVELENGTH_W];
  wire read_moving = state_read_data[STATE_MOVING_BIT];

  wire [1:0] decode_kind = flow_kind_reg[2];
  // An entry of a moving ONU takes part in no walk.
  wire best_effort = entry_enable & onu_active_all[entry_onu];
  wire walking = best_effort & ~read_moving;
  wire has_share = share_valid_reg[read_wavelength];
  wire has_demand = read_demand != {DEMAND_W{1'b0}};
  wire in_class = entry_class == flow_class_reg[2];
  wire poll_due = (cfg_poll_interval != {WORD_W{1'b0}}) & (read_since >= cfg_poll_interval) &
      ~read_has_item;

  reg decode_eligible;
  reg [DEMAND_W-1:0] decode_base;
  always @* begin
    case (decode_kind)
      WALK_ASSURED: begin
        decode_eligible = walking & has_demand;
        decode_base = (read_demand > {{(DEMAND_W - WORD_W) {1'b0}}, entry_assured}) ?
            {{(DEMAND_W - WORD_W) {1'b0}}, entry_assured} : read_demand;
      end
      WALK_POLL: begin
        decode_eligible = walking & poll_due;
        decode_base = {{(DEMAND_W - WORD_W) {1'b0}}, cfg_poll_words};
      end
      default: begin
        decode_eligible = walking & in_class & has_demand & has_share;
        decode_base = read_demand;
      end
    endcase
  end

  // Room under the maximum; LISTED never exceeds it within one build
  wire [WORD_W:0] room_difference = {1'b0, entry_maximum} - {1'b0, read_listed};
  wire [WORD_W-1:0] decode_room = room_difference[WORD_W] ? {WORD_W{1'b0}} :
      room_difference[WORD_W-1:0];
  wire [OVERHEAD_W-1:0] decode_overhead = cfg_profile_overhead[entry_profile*OVERHEAD_W+:OVERHEAD_W];

  wire share_entry = flow_valid_reg[2] & (decode_kind == WALK_SHARE);

  // RIDING FIELDS
  // The entry fields and the demand and state words ride from stage 3 to the
  // write stage in one bundle. Only the deficit in it changes on the way.
  localparam integer RIDE_STATE_LSB = 0;
  localparam integer RIDE_DEMAND_LSB = RIDE_STATE_LSB + STATE_WORD_W;
  localparam integer RIDE_MAXIMUM_LSB = RIDE_DEMAND_LSB + DEMAND_WORD_W;
  localparam integer RIDE_WEIGHT_LSB = RIDE_MAXIMUM_LSB + WORD_W;
  localparam integer RIDE_CLASS_LSB = RIDE_WEIGHT_LSB + WEIGHT_W;
  localparam integer RIDE_PROFILE_LSB = RIDE_CLASS_LSB + CLASS_W;
  localparam integer RIDE_ONU_LSB = RIDE_PROFILE_LSB + PROFILE_W;
  localparam integer RIDE_ALLOC_ID_LSB = RIDE_ONU_LSB + ONU_W;
  localparam integer RIDE_ELIGIBLE_BIT = RIDE_ALLOC_ID_LSB + ALLOC_ID_W;
  localparam integer RIDE_LISTED_BIT = RIDE_ELIGIBLE_BIT + 1;  // the entry has its item
  localparam integer RIDE_W = RIDE_LISTED_BIT + 1;

  reg [RIDE_W-1:0] ride_reg[3:WRITE_STAGE];

  // Stage 6 saturates the deficit for the first class walk.
  wire [WORD_W-1:0] deficit_full;

  always @(posedge clk) begin
    ride_reg[3] <= {
      read_has_item,
      decode_eligible,
      entry_alloc_id,
      entry_onu,
      entry_profile,
      entry_class,
      entry_weight,
      entry_maximum,
      demand_read_data,
      state_read_data
    };
    for (stage = 4; stage <= WRITE_STAGE; stage = stage + 1) begin
      ride_reg[stage] <= ride_reg[stage-1];
    end
    if (flow_kind_reg[6] == WALK_SHARE) begin
      ride_reg[7][RIDE_STATE_LSB+STATE_DEFICIT_LSB+:WORD_W] <= deficit_full;
    end
  end

  // STAGE 3: WANT OF THE WALKS WITHOUT A DEFICIT
  reg [DEMAND_W-1:0] s3_base_reg;
  reg [WORD_W-1:0] s3_room_reg;
  reg [OVERHEAD_W-1:0] s3_overhead_reg;

  always @(posedge clk) begin
    s3_base_reg     <= decode_base;
    s3_room_reg     <= decode_room;
    s3_overhead_reg <= decode_overhead;
  end

  wire base_above_room = (s3_base_reg[DEMAND_W-1:WORD_W] != {(DEMAND_W - WORD_W) {1'b0}}) |
      (s3_base_reg[WORD_W-1:0] > s3_room_reg);
  wire [WORD_W-1:0] plain_want = base_above_room ? s3_room_reg : s3_base_reg[WORD_W-1:0];

  // Want, room and overhead wait here for the deficit share
  reg [WORD_W-1:0] plain_want_reg[4:6];
  reg [WORD_W-1:0] room_reg[4:6];
  reg [OVERHEAD_W-1:0] overhead_reg[4:7];

  always @(posedge clk) begin
    plain_want_reg[4] <= plain_want;
    room_reg[4] <= s3_room_reg;
    overhead_reg[4] <= s3_overhead_reg;
    for (stage = 5; stage <= 6; stage = stage + 1) begin
      plain_want_reg[stage] <= plain_want_reg[stage-1];
      room_reg[stage] <= room_reg[stage-1];
    end
    for (stage = 5; stage <= 7; stage = stage + 1) begin
      overhead_reg[stage] <= overhead_reg[stage-1];
    end
  end

  // STAGES 5 AND 6: DEFICIT SHARE
  wire [WORD_W-1:0] share_want;

  dsc_dba_share share (
      .clk         (clk),
      .rst_n       (rst_n),
      .share_entry (share_entry),
      .per_weight  (share_reg[read_wavelength]),
      .weight      (entry_weight),
      .share_sum   (flow_kind_reg[5] == WALK_SHARE),
      .deficit     (ride_reg[5][RIDE_STATE_LSB+STATE_DEFICIT_LSB+:WORD_W]),
      .demand      (ride_reg[6][RIDE_DEMAND_LSB+:DEMAND_W]),
      .maximum     (ride_reg[6][RIDE_MAXIMUM_LSB+:WORD_W]),
      .room        (room_reg[6]),
      .deficit_full(deficit_full),
      .share_want  (share_want)
  );

  reg [WORD_W-1:0] s7_want_reg;
  always @(posedge clk) begin
    s7_want_reg <= (flow_kind_reg[6] == WALK_SHARE) ? share_want : plain_want_reg[6];
  end

  // STAGE 7: COST OF OPENING A BURST, AND THE ONU COMPARES FOR THE LOOP
  // A grant joins the burst before it, paying no overhead, when its entry has
  // its item already, or when its ONU is that of the last item of its
  // wavelength. That ONU is the one of the entry ahead if that one appends an
  // item on the same wavelength, else the one of the last item now.
  wire s7_listed = ride_reg[7][RIDE_LISTED_BIT];
  wire [ONU_W-1:0] s7_onu = ride_reg[7][RIDE_ONU_LSB+:ONU_W];
  wire [ONU_W-1:0] s8_onu = ride_reg[8][RIDE_ONU_LSB+:ONU_W];
  wire [WAVELENGTH_W-1:0] s7_wavelength =
      ride_reg[7][RIDE_STATE_LSB+STATE_WAVELENGTH_LSB+:WAVELENGTH_W];
  wire [WAVELENGTH_W-1:0] s8_wavelength =
      ride_reg[8][RIDE_STATE_LSB+STATE_WAVELENGTH_LSB+:WAVELENGTH_W];
  wire [WORD_W:0] first_cost = {1'b0, s7_want_reg} +
      {{(WORD_W + 1 - OVERHEAD_W) {1'b0}}, overhead_reg[7]};
  wire [OVERHEAD_W:0] overhead_plus_one = {1'b0, overhead_reg[7]} + 1'b1;
  wire onu_as_ahead = s7_onu == s8_onu;
  wire wavelength_as_ahead = s7_wavelength == s8_wavelength;
  wire onu_as_last = last_valid_reg[s7_wavelength] & (s7_onu == last_onu_reg[s7_wavelength]);
  wire candidate = flow_valid_reg[7] & ride_reg[7][RIDE_ELIGIBLE_BIT] &
      (s7_want_reg != {WORD_W{1'b0}});

  reg s8_candidate_reg;
  reg s8_listed_reg;
  reg s8_join_ahead_reg;
  reg s8_join_last_reg;
  reg s8_ahead_same_wavelength_reg;
  reg [WAVELENGTH_SPACE-1:0] s8_select_reg;  // one-hot wavelength
  (* keep *) reg [WAVELENGTH_SPACE-1:0] s8_update_reg;  // copy for the lane write enables
  reg [WORD_W-1:0] s8_want_reg;
  reg [WORD_W:0] s8_first_cost_reg;
  reg [OVERHEAD_W-1:0] s8_overhead_reg;
  reg [OVERHEAD_W:0] s8_overhead1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s8_candidate_reg <= 1'b0;
    end else begin
      s8_candidate_reg <= candidate;
    end
  end

  always @(posedge clk) begin
    s8_listed_reg                <= s7_listed;
    s8_join_ahead_reg            <= s7_listed | onu_as_ahead;
    s8_join_last_reg             <= s7_listed | onu_as_last;
    s8_ahead_same_wavelength_reg <= wavelength_as_ahead;
    for (wavelength = 0; wavelength < WAVELENGTH_SPACE; wavelength = wavelength + 1) begin
      s8_select_reg[wavelength] <= s7_wavelength == wavelength[WAVELENGTH_W-1:0];
      s8_update_reg[wavelength] <= s7_wavelength == wavelength[WAVELENGTH_W-1:0];
    end
    s8_want_reg       <= s7_want_reg;
    s8_first_cost_reg <= first_cost;
    s8_overhead_reg   <= overhead_reg[7];
    s8_overhead1_reg  <= overhead_plus_one;
  end

  // STAGE 8: GRANT AGAINST THE CAPACITY
  // The capacity of the entry's wavelength is the only state carried from one
  // entry to the next. Every difference is formed in parallel, so the loop
  // holds the wavelength select, one 18-bit subtraction and the selects
  // around it. The entry ahead decides the ONU of the last item only when it
  // appended its item on the same wavelength.
  localparam integer DIFF_W = CAPACITY_W + 1;

  reg s9_appended_reg;
  reg [WORD_W-1:0] s9_grant_reg;
  wire joins = (s9_appended_reg & s8_ahead_same_wavelength_reg) ? s8_join_ahead_reg :
      s8_join_last_reg;
  reg [CAPACITY_W-1:0] capacity_now;
  always @* begin
    capacity_now = {CAPACITY_W{1'b0}};
    for (wavelength = 0; wavelength < WAVELENGTH_SPACE; wavelength = wavelength + 1) begin
      if (s8_select_reg[wavelength]) begin
        capacity_now = capacity_now | capacity_reg[wavelength];
      end
    end
  end

  wire capacity_now_spent = |(capacity_zero & s8_select_reg);
  wire [DIFF_W-1:0] capacity_wide = {1'b0, capacity_now};
  // Both differences are kept apart, so that synthesis does not share one
  // subtractor behind the late join select of the loop.
  (* keep *)
  wire [DIFF_W-1:0] after_join = capacity_wide - {{(DIFF_W - WORD_W) {1'b0}}, s8_want_reg};
  (* keep *)
  wire [DIFF_W-1:0] after_open = capacity_wide - {{(DIFF_W - WORD_W - 1) {1'b0}}, s8_first_cost_reg};
  wire [WORD_W-1:0] open_left = capacity_now[WORD_W-1:0] -
      {{(WORD_W - OVERHEAD_W) {1'b0}}, s8_overhead_reg};
  wire [DIFF_W-1:0] open_check = capacity_wide - {{(DIFF_W - OVERHEAD_W - 1) {1'b0}}, s8_overhead1_reg};

  wire fits = joins ? ~after_join[CAPACITY_W] : ~after_open[CAPACITY_W];
  wire above_overhead = joins ? ~capacity_now_spent : ~open_check[CAPACITY_W];
  // A partial grant is below the want, so 16 bits hold it.
  wire [WORD_W-1:0] partial_grant = joins ? capacity_now[WORD_W-1:0] : open_left;
  wire [CAPACITY_W-1:0] fit_left = joins ? after_join[CAPACITY_W-1:0] : after_open[CAPACITY_W-1:0];
  wire granted = s8_candidate_reg & (fits | above_overhead);
  wire [WORD_W-1:0] grant = fits ? s8_want_reg : partial_grant;

  // Only the first grant of an entry appends an item and moves the last ONU.
  always @(posedge clk) begin
    for (wavelength = 0; wavelength < WAVELENGTH_SPACE; wavelength = wavelength + 1) begin
      if (!rst_n) begin
        used_reg[wavelength]       <= 1'b0;
        capacity_reg[wavelength]   <= {CAPACITY_W{1'b0}};
        last_onu_reg[wavelength]   <= {ONU_W{1'b0}};
        last_valid_reg[wavelength] <= 1'b0;
      end else if (list_begin) begin
        capacity_reg[wavelength] <= (wavelength < WAVELENGTHS) ?
            list_capacity[wavelength*CAPACITY_W+:CAPACITY_W] : {CAPACITY_W{1'b0}};
        last_valid_reg[wavelength] <= 1'b0;
        used_reg[wavelength] <= (wavelength < WAVELENGTHS) ? list_used[wavelength] : 1'b0;
      end else if (granted && s8_update_reg[wavelength]) begin
        capacity_reg[wavelength] <= fits ? fit_left : {CAPACITY_W{1'b0}};
        if (!s8_listed_reg) begin
          last_onu_reg[wavelength]   <= s8_onu;
          last_valid_reg[wavelength] <= 1'b1;
        end
      end
    end
  end

  reg s9_granted_reg;
  reg [WAVELENGTH_SPACE-1:0] s9_select_reg;

  always @(posedge clk) begin
    s9_granted_reg  <= granted;
    s9_appended_reg <= granted & ~s8_listed_reg;
    s9_grant_reg    <= granted ? grant : {WORD_W{1'b0}};
    s9_select_reg   <= s8_select_reg;
  end

  // STAGE 9: WRITE BACK AND ITEM WRITE
  // A poll may take more words than the demand holds; it takes the demand to
  // 0 and counts only what it took as taken from demand.
  wire [RIDE_W-1:0] s9_ride = ride_reg[WRITE_STAGE];
  wire [DEMAND_WORD_W-1:0] s9_demand_word = s9_ride[RIDE_DEMAND_LSB+:DEMAND_WORD_W];
  wire [STATE_WORD_W-1:0] s9_state = s9_ride[RIDE_STATE_LSB+:STATE_WORD_W];
  wire [WORD_W-1:0] s9_maximum = s9_ride[RIDE_MAXIMUM_LSB+:WORD_W];
  wire [1:0] write_kind = flow_kind_reg[WRITE_STAGE];
  wire write_valid = flow_valid_reg[WRITE_STAGE] & s9_ride[RIDE_ELIGIBLE_BIT];
  wire [DEMAND_W-1:0] s9_demand = s9_demand_word[DEMAND_W-1:0];
  wire [DEMAND_W:0] demand_difference = {1'b0, s9_demand} -
      {{(DEMAND_W + 1 - WORD_W) {1'b0}}, s9_grant_reg};
  wire demand_short = demand_difference[DEMAND_W];
  wire [DEMAND_W-1:0] demand_after = demand_short ? {DEMAND_W{1'b0}} :
      demand_difference[DEMAND_W-1:0];

  wire [WORD_W-1:0] s9_listed = s9_state[STATE_LISTED_LSB+:WORD_W];
  wire [WORD_W-1:0] s9_taken = s9_state[STATE_TAKEN_LSB+:WORD_W];
  wire [WORD_W-1:0] s9_shared = s9_state[STATE_SHARED_LSB+:WORD_W];
  wire [WORD_W-1:0] s9_rest = s9_state[STATE_REST_LSB+:WORD_W];
  wire [WORD_W-1:0] s9_since = s9_state[STATE_SINCE_LSB+:WORD_W];
  wire [INDEX_W-1:0] s9_item = s9_state[STATE_ITEM_LSB+:INDEX_W];
  wire s9_polled = s9_state[STATE_POLLED_BIT];

  wire [WORD_W-1:0] taken_after = (write_kind != WALK_POLL) ? s9_taken + s9_grant_reg :
      demand_short ? s9_demand[WORD_W-1:0] : s9_grant_reg;
  // Every listed grant leaves the deficit at most the maximum, which matters
  // only when a commit has lowered the maximum below it.
  wire [WORD_W-1:0] s9_deficit = s9_state[STATE_DEFICIT_LSB+:WORD_W];
  wire [WORD_W-1:0] deficit_kept = (s9_granted_reg && s9_deficit > s9_maximum) ? s9_maximum :
      s9_deficit;
  wire [WORD_W-1:0] deficit_after = (write_kind == WALK_SHARE) ? s9_deficit - s9_grant_reg :
      deficit_kept;
  wire [WORD_W-1:0] listed_after = s9_listed + s9_grant_reg;
  wire [WORD_W-1:0] shared_after = (write_kind == WALK_SHARE) ? s9_grant_reg : s9_shared;
  wire [WORD_W-1:0] rest_after = (write_kind == WALK_REST) ? s9_grant_reg : s9_rest;

  // ITEM PLACE
  // Each region fills from its base in the order of the first grants. A later
  // grant writes the whole item again at the address kept in the state word,
  // with its words summed, so the list RAM is never read during the walks.
  reg [REGION_W-1:0] next_reg[0:WAVELENGTH_SPACE-1];  // next free address per region
  reg [REGION_W-1:0] append_address;
  always @* begin
    append_address = {REGION_W{1'b0}};
    for (wavelength = 0; wavelength < WAVELENGTH_SPACE; wavelength = wavelength + 1) begin
      if (s9_select_reg[wavelength]) begin
        append_address = append_address | next_reg[wavelength];
      end
    end
  end

  wire [INDEX_W-1:0] append_item;
  generate
    if (ADDRESS_W < INDEX_W) begin : item_pad
      assign append_item = {{(INDEX_W - ADDRESS_W) {1'b0}}, append_address[ADDRESS_W-1:0]};
    end else begin : item_full
      assign append_item = append_address[INDEX_W-1:0];
    end
  endgenerate

  wire append = flow_valid_reg[WRITE_STAGE] & s9_appended_reg;
  wire [INDEX_W-1:0] item_after = append ? append_item : s9_item;
  wire polled_after = append ? (write_kind == WALK_POLL) : s9_polled;

  always @(posedge clk) begin
    for (wavelength = 0; wavelength < WAVELENGTH_SPACE; wavelength = wavelength + 1) begin
      if (!rst_n) begin
        next_reg[wavelength] <= {REGION_W{1'b0}};
      end else if (list_begin) begin
        next_reg[wavelength] <= (wavelength < WAVELENGTHS) ?
            region_base[wavelength*REGION_W+:REGION_W] : {REGION_W{1'b0}};
      end else if (append && s9_select_reg[wavelength]) begin
        next_reg[wavelength] <= next_reg[wavelength] + 1'b1;
      end
    end
  end

  assign demand_write_enable = write_valid;
  assign demand_write_index  = flow_index_reg[WRITE_STAGE];
  assign demand_write_data   = {s9_demand_word[DEMAND_FRESH_BIT], demand_after};
  assign state_write_enable  = write_valid;
  assign state_write_index   = flow_index_reg[WRITE_STAGE];
  wire [STATE_ITEM_LSB-STATE_WAVELENGTH_LSB-1:0] s9_placement =
      s9_state[STATE_ITEM_LSB-1:STATE_WAVELENGTH_LSB];
  wire [WAVELENGTH_W-1:0] s9_wavelength = s9_state[STATE_WAVELENGTH_LSB+:WAVELENGTH_W];

  assign state_write_data = {
    polled_after,
    item_after,
    s9_placement,
    s9_since,
    rest_after,
    shared_after,
    taken_after,
    listed_after,
    deficit_after
  };

  assign taken_write_enable = write_valid;
  assign taken_write_index = flow_index_reg[WRITE_STAGE];
  assign taken_write_data = {s9_wavelength, taken_after};

  // The item write is registered, away from the stage's RAM write data.
  reg item_write_reg;
  reg [ADDRESS_W-1:0] item_address_reg;
  reg [ITEM_W-2:0] item_fields_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      item_write_reg <= 1'b0;
    end else begin
      item_write_reg <= flow_valid_reg[WRITE_STAGE] & s9_granted_reg;
    end
  end

  always @(posedge clk) begin
    item_address_reg <= item_after[ADDRESS_W-1:0];
    item_fields_reg <= {
      s9_wavelength,
      flow_index_reg[WRITE_STAGE],
      s9_ride[RIDE_ALLOC_ID_LSB+:ALLOC_ID_W],
      s9_ride[RIDE_ONU_LSB+:ONU_W],
      s9_ride[RIDE_PROFILE_LSB+:PROFILE_W],
      listed_after,
      polled_after
    };
  end

  // STAGE 10: CLASS WEIGHT SUMS AND WORDS TAKEN
  wire demand_left = s9_demand != {{(DEMAND_W - WORD_W) {1'b0}}, s9_grant_reg};
  wire [WORD_W-1:0] taken_now = demand_short ? s9_demand[WORD_W-1:0] : s9_grant_reg;
  wire sums_adding;

  dsc_dba_sums #(
      .WEIGHT_SUM_W(WEIGHT_SUM_W),
      .WAVELENGTHS (WAVELENGTHS)
  ) sums (
      .clk             (clk),
      .rst_n           (rst_n),
      .list_begin      (list_begin),
      .write_valid     (write_valid),
      .write_kind      (write_kind),
      .granted         (s9_granted_reg),
      .demand_left     (demand_left),
      .write_class     (s9_ride[RIDE_CLASS_LSB+:CLASS_W]),
      .write_wavelength(s9_wavelength),
      .write_weight    (s9_ride[RIDE_WEIGHT_LSB+:WEIGHT_W]),
      .taken_now       (taken_now),
      .adding          (sums_adding),
      .weight_sums     (weight_sums),
      .taken_words     (taken_words)
  );

  // OUTPUTS
  assign walk_issuing = issue_active_reg | walk_start;
  assign walk_empty = ~issue_active_reg & (flight_reg == {FLIGHT_W{1'b0}}) & ~sums_adding &
      ~item_write_reg;

  genvar lane;
  generate
    for (lane = 0; lane < WAVELENGTHS; lane = lane + 1) begin : lanes
      assign capacity_left[lane*CAPACITY_W+:CAPACITY_W] = capacity_reg[lane];
      assign region_end[lane*REGION_W+:REGION_W] = next_reg[lane];
    end
  endgenerate

  assign item_write = item_write_reg;
  assign item_address = item_address_reg;
  assign item_fields = item_fields_reg;

  assign alloc_rd_enable = issue;
  assign alloc_rd_index = issue_index_reg;
  assign demand_read_enable = issue;
  assign demand_read_index = issue_index_reg;
  assign state_read_enable = issue;
  assign state_read_index = issue_index_reg;

  wire unused = &{1'b0, append_address};

endmodule
