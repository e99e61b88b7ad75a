// DBA state walks outside the list: clearing every entry, and preparing every entry for a build.

`include "dsc_widths.vh"
`include "dsc_dba_widths.vh"

module dsc_dba_prep #(
    parameter integer ALLOCS         = 512,
    parameter integer FH_ALLOCS      = 32,
    parameter integer OUTCOME_FRAMES = 4
) (
    input wire clk,
    input wire rst_n,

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
    output wire [                   `DSC_WORD_W-1:0] unplaced_write_data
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

  integer                    slot;

  // WALK
  reg                        active_reg;
  reg                        clearing_reg;
  reg     [     INDEX_W-1:0] index_reg;
  reg     [SLOT_INDEX_W-1:0] slot_reg;
  reg     [SLOT_INDEX_W-1:0] previous_slot_reg;
  reg                        previous_valid_reg;

  wire                       step = active_reg;
  wire                       step_last = index_reg == LAST_INDEX;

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
    if (clear_start || prep_start) begin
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

  // Unplaced words are the tail of the entry's grants in list order: first the
  // second class walk's, then the first's, then the assured or poll grant.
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

  wire unused = &{1'b0, state_read_data[STATE_LISTED_LSB+:WORD_W]};

  // OUTPUTS
  assign busy = active_reg | clear_start | prep_start | p1_valid_reg | p2_valid_reg |
      p3_valid_reg | p4_valid_reg;

  assign read_enable = prep_issue;
  assign read_index = index_reg;

  assign write_enable = clear_write | p4_valid_reg;
  assign write_index = clearing_reg ? index_reg : p4_index_reg;
  assign demand_write_data = clearing_reg ? {DEMAND_WORD_W{1'b0}} : {1'b0, p4_demand_reg};
  assign state_write_data = clearing_reg ? {STATE_WORD_W{1'b0}} :
      {p4_since_reg, {(STATE_WORD_W - 2 * WORD_W) {1'b0}}, deficit_next};
  assign history_write_data = clearing_reg ? {HISTORY_W{1'b0}} : history_next;
  assign unplaced_write_data = {WORD_W{1'b0}};

endmodule
