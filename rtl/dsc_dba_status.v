// Status reports into best-effort demand, less the words placed in later built frames.

`include "dsc_widths.vh"
`include "dsc_dba_widths.vh"

module dsc_dba_status #(
    parameter integer ONUS           = 128,
    parameter integer ALLOCS         = 512,
    parameter integer FH_ALLOCS      = 32,
    parameter integer OUTCOME_FRAMES = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [ONUS-1:0] cfg_onu_active,

    // Built frames
    input  wire                       history_clear,
    input  wire                       history_begin,
    input  wire [   `DSC_FRAME_W-1:0] history_frame,
    output wire [`DSC_DBA_SLOT_W-1:0] history_slot,   // slot of the newest build
    output wire                       history_any,    // a build since the last clear
    output wire                       busy,           // a report in the pipeline

    // Status reports
    input wire                        status_valid,
    input wire [    `DSC_INDEX_W-1:0] status_index,
    input wire [    `DSC_FRAME_W-1:0] status_frame,
    input wire [`DSC_OCCUPANCY_W-1:0] status_occupancy,

    // Alloc-ID table and granted history reads
    output wire                                      alloc_rd_enable,
    output wire [                  `DSC_INDEX_W-1:0] alloc_rd_index,
    input  wire [            `DSC_ALLOC_ENTRY_W-1:0] alloc_rd_data,
    output wire                                      history_read_enable,
    output wire [                  `DSC_INDEX_W-1:0] history_read_index,
    input  wire [`DSC_WORD_W*(OUTCOME_FRAMES+1)-1:0] history_read_data,

    // Demand write
    output wire                              demand_write_enable,
    output wire [          `DSC_INDEX_W-1:0] demand_write_index,
    output wire [`DSC_DBA_DEMAND_WORD_W-1:0] demand_write_data,

    output wire [`DSC_EVENT_COUNT-1:0] event_dba
);

  `include "dsc_defs.vh"
  `include "dsc_dba_fields.vh"

  localparam integer SLOTS = OUTCOME_FRAMES + 1;
  localparam integer HISTORY_W = WORD_W * SLOTS;
  localparam integer LEVELS = $clog2(SLOTS);
  localparam integer LATER_W = WORD_W + LEVELS;
  localparam integer SLOT_INDEX_W = `DSC_DBA_SLOT_W;
  localparam integer ONU_SPACE = 1 << ONU_W;
  localparam integer LAST_SLOT_VALUE = SLOTS - 1;
  localparam integer FIRST_VALUE = FH_ALLOCS;
  localparam integer LIMIT_VALUE = ALLOCS;
  localparam [SLOT_INDEX_W-1:0] LAST_SLOT = LAST_SLOT_VALUE[SLOT_INDEX_W-1:0];
  localparam [INDEX_W:0] FIRST_INDEX = FIRST_VALUE[INDEX_W:0];
  localparam [INDEX_W:0] INDEX_LIMIT = LIMIT_VALUE[INDEX_W:0];

  integer slot;
  integer node;

  wire [ONU_SPACE-1:0] onu_active_all;
  generate
    if (ONUS < ONU_SPACE) begin : onu_pad
      assign onu_active_all = {{(ONU_SPACE - ONUS) {1'b0}}, cfg_onu_active};
    end else begin : onu_full
      assign onu_active_all = cfg_onu_active[ONU_SPACE-1:0];
    end
  endgenerate

  // BUILT FRAMES
  // Slots fill from 0 after a clear, so the oldest is slot 0 until the ring
  // is full and the one after the newest from then on.
  reg [FRAME_W-1:0] frame_reg[0:SLOTS-1];
  reg [SLOTS-1:0] slot_valid_reg;
  reg [SLOT_INDEX_W-1:0] newest_reg;
  reg [FRAME_W-1:0] newest_frame_reg;
  reg [FRAME_W-1:0] oldest_frame_reg;

  wire ring_full = &slot_valid_reg;
  wire any_built = |slot_valid_reg;
  wire [SLOT_INDEX_W-1:0] next_slot = !any_built ? 3'd0 : (newest_reg == LAST_SLOT) ? 3'd0 : newest_reg + 1'b1;
  wire [SLOT_INDEX_W-1:0] after_next = (next_slot == LAST_SLOT) ? 3'd0 : next_slot + 1'b1;

  // Once the ring is full, the new build takes the oldest slot and the slot
  // after it holds the oldest frame.
  reg [FRAME_W-1:0] oldest_after_begin;
  always @* begin
    oldest_after_begin = oldest_frame_reg;
    if (!any_built || SLOTS == 1) begin
      oldest_after_begin = history_frame;
    end else if (ring_full) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (after_next == slot[SLOT_INDEX_W-1:0]) begin
          oldest_after_begin = frame_reg[slot];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {SLOTS{1'b0}};
      newest_reg     <= 3'd0;
    end else if (history_clear) begin
      slot_valid_reg <= {SLOTS{1'b0}};
      newest_reg     <= 3'd0;
    end else if (history_begin) begin
      slot_valid_reg <= slot_valid_reg | ({{(SLOTS - 1) {1'b0}}, 1'b1} << next_slot);
      newest_reg     <= next_slot;
    end
  end

  always @(posedge clk) begin
    if (history_begin) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (next_slot == slot[SLOT_INDEX_W-1:0]) begin
          frame_reg[slot] <= history_frame;
        end
      end
      newest_frame_reg <= history_frame;
      oldest_frame_reg <= oldest_after_begin;
    end
  end

  // STAGE 0: RANGE CHECK AND READS
  wire [INDEX_W:0] index_wide = {1'b0, status_index};
  wire in_range = (index_wide >= FIRST_INDEX) & (index_wide < INDEX_LIMIT);
  wire read_issue = rst_n & status_valid & in_range;

  reg t1_valid_reg;
  reg t2_valid_reg;
  reg [INDEX_W-1:0] t1_index_reg;
  reg [INDEX_W-1:0] t2_index_reg;
  reg t1_in_range_reg;
  reg t2_unknown_reg;  // decided before the table read
  reg t2_stale_reg;
  reg [FRAME_W-1:0] t1_frame_reg;
  reg [SLOTS-1:0] t2_mask_reg;
  reg [OCCUPANCY_W-1:0] t1_occupancy_reg;
  reg [OCCUPANCY_W-1:0] t2_occupancy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      t1_valid_reg <= 1'b0;
      t2_valid_reg <= 1'b0;
    end else begin
      t1_valid_reg <= status_valid;
      t2_valid_reg <= t1_valid_reg;
    end
  end

  // STAGE 1: FRAME CHECKS
  // a after b on wrapping frame numbers: the difference is below 2**31 and
  // not zero.
  wire [FRAME_W-1:0] newest_difference = t1_frame_reg - newest_frame_reg;
  wire [FRAME_W-1:0] oldest_difference = oldest_frame_reg - t1_frame_reg;
  wire after_newest = ~newest_difference[FRAME_W-1] & (t1_frame_reg != newest_frame_reg);
  wire before_oldest = ~oldest_difference[FRAME_W-1] & (t1_frame_reg != oldest_frame_reg);

  reg [SLOTS-1:0] later_mask;
  reg [FRAME_W-1:0] slot_difference;
  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_difference = frame_reg[slot] - t1_frame_reg;
      later_mask[slot] = slot_valid_reg[slot] & ~slot_difference[FRAME_W-1] &
          (frame_reg[slot] != t1_frame_reg);
    end
  end

  always @(posedge clk) begin
    t1_index_reg     <= status_index;
    t1_in_range_reg  <= in_range;
    t1_frame_reg     <= status_frame;
    t1_occupancy_reg <= status_occupancy;
    t2_index_reg     <= t1_index_reg;
    t2_unknown_reg   <= ~t1_in_range_reg | ~any_built | after_newest;
    t2_stale_reg     <= before_oldest;
    t2_mask_reg      <= later_mask;
    t2_occupancy_reg <= t1_occupancy_reg;
  end

  // STAGE 2: BEST-EFFORT CHECK AND THE LATER WORDS
  wire [ONU_W-1:0] entry_onu = alloc_rd_data[ENTRY_ONU_LSB+:ONU_W];
  wire best_effort = alloc_rd_data[ENTRY_ENABLE_BIT] & onu_active_all[entry_onu];
  wire unknown = t2_valid_reg & (t2_unknown_reg | ~best_effort);
  wire stale = t2_valid_reg & ~t2_unknown_reg & best_effort & t2_stale_reg;
  wire accept = t2_valid_reg & ~t2_unknown_reg & best_effort & ~t2_stale_reg;

  reg [HISTORY_W-1:0] later_words;
  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      later_words[slot*WORD_W+:WORD_W] = t2_mask_reg[slot] ?
          history_read_data[slot*WORD_W+:WORD_W] : {WORD_W{1'b0}};
    end
  end

  // Adder tree over the slots, one level of additions per stage
  reg [SLOTS*LATER_W-1:0] level_reg[0:LEVELS];
  reg [LEVELS:0] level_valid_reg;
  reg [INDEX_W-1:0] level_index_reg[0:LEVELS];
  reg [OCCUPANCY_W-1:0] level_occupancy_reg[0:LEVELS];

  always @(posedge clk) begin
    if (!rst_n) begin
      level_valid_reg <= {(LEVELS + 1) {1'b0}};
    end else begin
      level_valid_reg <= {level_valid_reg[LEVELS-1:0], accept};
    end
  end

  always @(posedge clk) begin
    level_reg[0] <= {SLOTS * LATER_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      level_reg[0][slot*LATER_W+:LATER_W] <= {{LEVELS{1'b0}}, later_words[slot*WORD_W+:WORD_W]};
    end
    level_index_reg[0]     <= t2_index_reg;
    level_occupancy_reg[0] <= t2_occupancy_reg;
    for (node = 1; node <= LEVELS; node = node + 1) begin
      level_reg[node] <= {SLOTS * LATER_W{1'b0}};
      for (slot = 0; 2 * slot < SLOTS; slot = slot + 1) begin
        if (2 * slot + 1 < SLOTS) begin
          level_reg[node][slot*LATER_W+:LATER_W] <=
              level_reg[node-1][(2*slot)*LATER_W+:LATER_W] +
              level_reg[node-1][(2*slot+1)*LATER_W+:LATER_W];
        end else begin
          level_reg[node][slot*LATER_W+:LATER_W] <= level_reg[node-1][(2*slot)*LATER_W+:LATER_W];
        end
      end
      level_index_reg[node]     <= level_index_reg[node-1];
      level_occupancy_reg[node] <= level_occupancy_reg[node-1];
    end
  end

  // LAST STAGE: DEMAND WRITE
  wire [LATER_W-1:0] later_total = level_reg[LEVELS][LATER_W-1:0];
  wire [OCCUPANCY_W:0] demand_difference = {1'b0, level_occupancy_reg[LEVELS]} -
      {{(OCCUPANCY_W + 1 - LATER_W) {1'b0}}, later_total};
  wire [DEMAND_W-1:0] demand_value = demand_difference[OCCUPANCY_W] ? {DEMAND_W{1'b0}} :
      demand_difference[DEMAND_W-1:0];

  reg [EVENT_COUNT-1:0] event_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      event_reg <= {EVENT_COUNT{1'b0}};
    end else begin
      event_reg <= {EVENT_COUNT{1'b0}};
      event_reg[EV_STS_UNKNOWN] <= unknown;
      event_reg[EV_STS_STALE] <= stale;
    end
  end

  // OUTPUTS
  assign history_slot = newest_reg;
  assign history_any = any_built;
  assign busy = status_valid | t1_valid_reg | t2_valid_reg | (|level_valid_reg);

  assign alloc_rd_enable = read_issue;
  assign alloc_rd_index = status_index;
  assign history_read_enable = read_issue;
  assign history_read_index = status_index;

  assign demand_write_enable = level_valid_reg[LEVELS];
  assign demand_write_index = level_index_reg[LEVELS];
  assign demand_write_data = {1'b1, demand_value};

  assign event_dba = event_reg;

endmodule
