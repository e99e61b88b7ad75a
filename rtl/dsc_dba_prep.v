// DBA state walks outside the list: clearing every entry, and preparing every entry for a build.

`include "dsc_widths.vh"
`include "dsc_dba_widths.vh"

module dsc_dba_prep #(
    parameter integer ONUS           = 128,
    parameter integer ALLOCS         = 512,
    parameter integer FH_ALLOCS      = 32,
    parameter integer OUTCOME_FRAMES = 4,
    parameter integer WAVELENGTHS    = 4
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire [ONUS-1:0] cfg_onu_active,
    input wire [ONUS*`DSC_WAVELENGTH_W-1:0] cfg_onu_wavelength,
    input wire [ONUS-1:0] cfg_onu_moving,

    // Control
    input  wire                       clear_start,
    input  wire                       prep_start,
    input  wire [`DSC_DBA_SLOT_W-1:0] prep_slot,            // history slot of the new build
    input  wire [`DSC_DBA_SLOT_W-1:0] prep_previous_slot,
    input  wire                       prep_previous_valid,
    output wire                       busy,

    // Reads
    output wire                                      read_enable,
    output wire [                  `DSC_INDEX_W-1:0] read_index,
    input  wire [        `DSC_DBA_DEMAND_WORD_W-1:0] demand_read_data,
    input  wire [              `DSC_DBA_STATE_W-1:0] state_read_data,
    input  wire [`DSC_WORD_W*(OUTCOME_FRAMES+1)-1:0] history_read_data,
    input  wire [                   `DSC_WORD_W-1:0] unplaced_read_data,

    // Writes
    output wire                                      write_enable,
    output wire [                  `DSC_INDEX_W-1:0] write_index,
    output wire [        `DSC_DBA_DEMAND_WORD_W-1:0] demand_write_data,
    output wire [              `DSC_DBA_STATE_W-1:0] state_write_data,
    output wire [`DSC_WORD_W*(OUTCOME_FRAMES+1)-1:0] history_write_data,
    output wire [                   `DSC_WORD_W-1:0] unplaced_write_data,

    // Alloc-ID table, read beside the state
    output wire                          alloc_rd_enable,
    input  wire [`DSC_ALLOC_ENTRY_W-1:0] alloc_rd_data,

    // Per wavelength: entries that take part in the walks, and the demand of
    // every best-effort entry at the start of the list
    output wire [WAVELENGTHS*($clog2(ALLOCS+1))-1:0] entry_counts,
    output wire [       WAVELENGTHS*`DSC_LOAD_W-1:0] demand_sums
);

  `include "dsc_defs.vh"
  `include "dsc_dba_fields.vh"

  localparam integer SLOTS = OUTCOME_FRAMES + 1;
  localparam integer HISTORY_W = WORD_W * SLOTS;
  localparam integer SLOT_INDEX_W = `DSC_DBA_SLOT_W;
  localparam integer FIRST_VALUE = FH_ALLOCS;
  localparam integer LAST_VALUE = ALLOCS - 1;
  localparam [INDEX_W-1:0] FIRST_INDEX = FIRST_VALUE[INDEX_W-1:0];
  localparam [INDEX_W-1:0] LAST_INDEX = LAST_VALUE[INDEX_W-1:0];
  localparam [WORD_W-1:0] SINCE_LIMIT = {WORD_W{1'b1}};
  localparam integer COUNT_W = $clog2(ALLOCS + 1);
  localparam integer HALF_W = LOAD_W / 2;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam integer ONU_SPACE = 1 << ONU_W;
  localparam integer WAVELENGTH_LAST = WAVELENGTHS - 1;
  localparam [WAVELENGTH_W-1:0] WAVELENGTH_MASK = WAVELENGTH_LAST[WAVELENGTH_W-1:0];

  integer                              slot;
  integer                              wavelength;

  // ONU TABLES
  // Padded to every ONU value; an ONU past the table is inactive.
  wire    [             ONU_SPACE-1:0] onu_active_all;
  wire    [ONU_SPACE*WAVELENGTH_W-1:0] onu_wavelength_all;
  wire    [             ONU_SPACE-1:0] onu_moving_all;

  generate
    if (ONUS < ONU_SPACE) begin : onu_pad
      assign onu_active_all = {{(ONU_SPACE - ONUS) {1'b0}}, cfg_onu_active};
      assign onu_wavelength_all = {
        {((ONU_SPACE - ONUS) * WAVELENGTH_W) {1'b0}}, cfg_onu_wavelength
      };
      assign onu_moving_all = {{(ONU_SPACE - ONUS) {1'b0}}, cfg_onu_moving};
    end else begin : onu_full
      assign onu_active_all = cfg_onu_active[ONU_SPACE-1:0];
      assign onu_wavelength_all = cfg_onu_wavelength[ONU_SPACE*WAVELENGTH_W-1:0];
      assign onu_moving_all = cfg_onu_moving[ONU_SPACE-1:0];
    end
  endgenerate

  // WALK
  reg                     active_reg;
  reg                     clearing_reg;
  reg  [     INDEX_W-1:0] index_reg;
  reg  [SLOT_INDEX_W-1:0] slot_reg;
  reg  [SLOT_INDEX_W-1:0] previous_slot_reg;
  reg                     previous_valid_reg;

  wire                    step = active_reg;
  wire                    step_last = index_reg == LAST_INDEX;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
    end else if (clear_start || prep_start) begin
      active_reg <= 1'b1;
    end else if (step && step_last) begin
      active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      clearing_reg       <= 1'b0;
      index_reg          <= {INDEX_W{1'b0}};
      slot_reg           <= {SLOT_INDEX_W{1'b0}};
      previous_slot_reg  <= {SLOT_INDEX_W{1'b0}};
      previous_valid_reg <= 1'b0;
    end else if (clear_start || prep_start) begin
      clearing_reg       <= clear_start;
      index_reg          <= clear_start ? {INDEX_W{1'b0}} : FIRST_INDEX;
      slot_reg           <= prep_slot;
      previous_slot_reg  <= prep_previous_slot;
      previous_valid_reg <= prep_previous_valid;
    end else if (step) begin
      index_reg <= index_reg + 1'b1;
    end
  end

  // PIPELINE
  // Reads leave in stage 0 and their data is used in stage 2. A clear walk
  // writes zeros from stage 0 and reads nothing.
  reg  [INDEX_W-1:0] p1_index_reg;
  reg  [INDEX_W-1:0] p2_index_reg;
  reg  [INDEX_W-1:0] p3_index_reg;
  reg  [INDEX_W-1:0] p4_index_reg;
  reg                p1_valid_reg;
  reg                p2_valid_reg;
  reg                p3_valid_reg;
  reg                p4_valid_reg;

  wire               prep_issue = step & ~clearing_reg;
  wire               clear_write = step & clearing_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
      p3_valid_reg <= 1'b0;
      p4_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= prep_issue;
      p2_valid_reg <= p1_valid_reg;
      p3_valid_reg <= p2_valid_reg;
      p4_valid_reg <= p3_valid_reg;
    end
  end

  always @(posedge clk) begin
    p1_index_reg <= index_reg;
    p2_index_reg <= p1_index_reg;
    p3_index_reg <= p2_index_reg;
    p4_index_reg <= p3_index_reg;
  end

  // Stage 2: returned demand, the unplaced words beyond the second class walk,
  // and the poll count from the previous build's placed words
  wire [DEMAND_W-1:0] read_demand = demand_read_data[DEMAND_W-1:0];
  wire read_fresh = demand_read_data[DEMAND_FRESH_BIT];
  wire [WORD_W-1:0] read_deficit = state_read_data[STATE_DEFICIT_LSB+:WORD_W];
  wire [WORD_W-1:0] read_taken = state_read_data[STATE_TAKEN_LSB+:WORD_W];
  wire [WORD_W-1:0] read_shared = state_read_data[STATE_SHARED_LSB+:WORD_W];
  wire [WORD_W-1:0] read_rest = state_read_data[STATE_REST_LSB+:WORD_W];
  wire [WORD_W-1:0] read_since = state_read_data[STATE_SINCE_LSB+:WORD_W];

  reg [WORD_W-1:0] previous_placed;
  always @* begin
    previous_placed = {WORD_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (previous_slot_reg == slot[SLOT_INDEX_W-1:0]) begin
        previous_placed = history_read_data[slot*WORD_W+:WORD_W];
      end
    end
  end

  // Unplaced words leave the item's parts from the latest back: the second
  // class walk's, then the first's, then the assured or poll part. The two
  // class parts took every word from demand and the first part took the rest
  // of TAKEN, so the parts give back min(U, TAKEN) of demand together, and
  // the first class walk's part gives back what U has beyond REST, up to
  // SHARED, to the deficit.
  wire [WORD_W-1:0] demand_return = (unplaced_read_data < read_taken) ? unplaced_read_data :
      read_taken;
  wire [WORD_W:0] beyond_rest = {1'b0, unplaced_read_data} - {1'b0, read_rest};
  wire [WORD_W-1:0] since_step = (read_since == SINCE_LIMIT) ? read_since : read_since + 1'b1;
  wire [WORD_W-1:0] since_next = !previous_valid_reg ? read_since :
      (previous_placed != {WORD_W{1'b0}}) ? {WORD_W{1'b0}} : since_step;

  reg [DEMAND_W-1:0] p3_demand_reg;
  reg p3_fresh_reg;
  reg [WORD_W-1:0] p3_deficit_reg;
  reg [WORD_W-1:0] p3_demand_return_reg;
  reg [WORD_W:0] p3_beyond_rest_reg;
  reg [WORD_W-1:0] p3_shared_reg;
  reg [WORD_W-1:0] p3_since_reg;
  reg [HISTORY_W-1:0] p3_history_reg;

  // The ONU lookups are 256-way multiplexers, so they end in a register.
  wire [ONU_W-1:0] entry_onu = alloc_rd_data[ENTRY_ONU_LSB+:ONU_W];
  wire entry_enable = alloc_rd_data[ENTRY_ENABLE_BIT];

  reg p3_best_effort_reg;
  reg p3_moving_reg;
  reg [WAVELENGTH_W-1:0] p3_wavelength_reg;

  always @(posedge clk) begin
    p3_best_effort_reg <= entry_enable & onu_active_all[entry_onu];
    p3_moving_reg <= onu_moving_all[entry_onu];
    p3_wavelength_reg <= onu_wavelength_all[entry_onu*WAVELENGTH_W+:WAVELENGTH_W] & WAVELENGTH_MASK;
  end

  always @(posedge clk) begin
    p3_demand_reg        <= read_demand;
    p3_fresh_reg         <= read_fresh;
    p3_deficit_reg       <= read_deficit;
    p3_demand_return_reg <= demand_return;
    p3_beyond_rest_reg   <= beyond_rest;
    p3_shared_reg        <= read_shared;
    p3_since_reg         <= since_next;
    p3_history_reg       <= history_read_data;
  end

  // Stage 3: returned deficit, and the demand with its return unless a status
  // report has replaced it since the build
  wire [WORD_W-1:0] deficit_return = p3_beyond_rest_reg[WORD_W] ? {WORD_W{1'b0}} :
      (p3_beyond_rest_reg[WORD_W-1:0] < p3_shared_reg) ? p3_beyond_rest_reg[WORD_W-1:0] :
      p3_shared_reg;
  wire [DEMAND_W-1:0] demand_next = p3_fresh_reg ? p3_demand_reg :
      p3_demand_reg + {{(DEMAND_W - WORD_W) {1'b0}}, p3_demand_return_reg};

  reg [DEMAND_W-1:0] p4_demand_reg;
  reg [WORD_W-1:0] p4_deficit_reg;
  reg [WORD_W-1:0] p4_deficit_return_reg;
  reg [WORD_W-1:0] p4_since_reg;
  reg [HISTORY_W-1:0] p4_history_reg;
  reg p4_moving_reg;
  reg [WAVELENGTH_W-1:0] p4_wavelength_reg;
  reg [WAVELENGTHS-1:0] p4_select_reg;  // one-hot wavelength of a best-effort entry

  always @(posedge clk) begin
    p4_moving_reg     <= p3_moving_reg;
    p4_wavelength_reg <= p3_wavelength_reg;
    for (wavelength = 0; wavelength < WAVELENGTHS; wavelength = wavelength + 1) begin
      p4_select_reg[wavelength] <= p3_best_effort_reg &
          (p3_wavelength_reg == wavelength[WAVELENGTH_W-1:0]);
    end
  end

  always @(posedge clk) begin
    p4_demand_reg         <= demand_next;
    p4_deficit_reg        <= p3_deficit_reg;
    p4_deficit_return_reg <= deficit_return;
    p4_since_reg          <= p3_since_reg;
    p4_history_reg        <= p3_history_reg;
  end

  // Stage 4: the deficit with its return, and the slot of the new build cleared
  wire [WORD_W-1:0] deficit_next = p4_deficit_reg + p4_deficit_return_reg;

  reg [HISTORY_W-1:0] history_next;
  always @* begin
    history_next = p4_history_reg;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (slot_reg == slot[SLOT_INDEX_W-1:0]) begin
        history_next[slot*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      end
    end
  end

  // Stage 4: entries and demand per wavelength. An entry of a moving ONU
  // counts in the demand only, because it takes part in no walk.
  // The demand sum adds its low half here and its high half with the carry
  // in stage 5, so that no 32-bit carry chain sits behind the wavelength
  // select.
  reg [COUNT_W-1:0] count_reg[0:WAVELENGTHS-1];
  reg [HALF_W-1:0] sum_low_reg[0:WAVELENGTHS-1];
  reg [HALF_W-1:0] sum_high_reg[0:WAVELENGTHS-1];
  reg [WAVELENGTHS-1:0] p5_select_reg;
  reg [WAVELENGTHS-1:0] p5_carry_reg;
  reg [DEMAND_W-HALF_W-1:0] p5_demand_high_reg;

  wire [DEMAND_W-HALF_W-1:0] demand_high = p4_demand_reg[DEMAND_W-1:HALF_W];

  always @(posedge clk) begin
    for (wavelength = 0; wavelength < WAVELENGTHS; wavelength = wavelength + 1) begin
      if (!rst_n || prep_start) begin
        count_reg[wavelength]    <= {COUNT_W{1'b0}};
        sum_low_reg[wavelength]  <= {HALF_W{1'b0}};
        p5_carry_reg[wavelength] <= 1'b0;
      end else if (p4_valid_reg && p4_select_reg[wavelength]) begin
        if (!p4_moving_reg) begin
          count_reg[wavelength] <= count_reg[wavelength] + COUNT_ONE;
        end
        {p5_carry_reg[wavelength], sum_low_reg[wavelength]} <=
            {1'b0, sum_low_reg[wavelength]} + {1'b0, p4_demand_reg[HALF_W-1:0]};
      end else begin
        p5_carry_reg[wavelength] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      p5_select_reg <= {WAVELENGTHS{1'b0}};
    end else begin
      p5_select_reg <= {WAVELENGTHS{p4_valid_reg}} & p4_select_reg;
    end
  end

  always @(posedge clk) begin
    p5_demand_high_reg <= demand_high;
  end

  // Stage 5: high half of the demand sum
  always @(posedge clk) begin
    for (wavelength = 0; wavelength < WAVELENGTHS; wavelength = wavelength + 1) begin
      if (!rst_n || prep_start) begin
        sum_high_reg[wavelength] <= {HALF_W{1'b0}};
      end else if (p5_select_reg[wavelength]) begin
        sum_high_reg[wavelength] <= sum_high_reg[wavelength] +
            {{(LOAD_W - DEMAND_W) {1'b0}}, p5_demand_high_reg} +
            {{(HALF_W - 1) {1'b0}}, p5_carry_reg[wavelength]};
      end
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < WAVELENGTHS; lane = lane + 1) begin : lanes
      assign entry_counts[lane*COUNT_W+:COUNT_W] = count_reg[lane];
      assign demand_sums[lane*LOAD_W+:LOAD_W] = {sum_high_reg[lane], sum_low_reg[lane]};
    end
  endgenerate

  wire unused = &{
    1'b0,
    state_read_data[STATE_LISTED_LSB+:WORD_W],
    state_read_data[STATE_WAVELENGTH_LSB+:WAVELENGTH_W],
    state_read_data[STATE_MOVING_BIT],
    state_read_data[STATE_WORD_W-1:STATE_ITEM_LSB],
    alloc_rd_data
  };

  // OUTPUTS
  assign busy = active_reg | clear_start | prep_start | p1_valid_reg | p2_valid_reg |
      p3_valid_reg | p4_valid_reg | (|p5_select_reg);

  assign read_enable = prep_issue;
  assign read_index = index_reg;
  assign alloc_rd_enable = prep_issue;

  assign write_enable = clear_write | p4_valid_reg;
  assign write_index = clearing_reg ? index_reg : p4_index_reg;
  assign demand_write_data = clearing_reg ? {DEMAND_WORD_W{1'b0}} : {1'b0, p4_demand_reg};
  assign state_write_data = clearing_reg ? {STATE_WORD_W{1'b0}} : {
    {(STATE_WORD_W - STATE_ITEM_LSB) {1'b0}},
    p4_moving_reg,
    p4_wavelength_reg,
    p4_since_reg,
    {(STATE_WAVELENGTH_LSB - 2 * WORD_W) {1'b0}},
    deficit_next
  };
  assign history_write_data = clearing_reg ? {HISTORY_W{1'b0}} : history_next;
  assign unplaced_write_data = {WORD_W{1'b0}};

endmodule
