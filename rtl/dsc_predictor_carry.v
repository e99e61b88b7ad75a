// Per-entry carries: the one a build consumes and the one it fills for the next build.
module dsc_predictor_carry #(
    parameter integer FH_ALLOCS = 32
) (
    input wire clk,
    input wire rst_n,

    input wire build_start,

    // Generation changes and the disable walk
    input  wire                 switch_grant,
    input  wire [FH_ALLOCS-1:0] cfg_fh_flush,
    input  wire                 flush_request,
    output wire                 flush_busy,

    // Additions for the next build
    input wire        drain_add_valid,
    input wire [ 4:0] drain_add_index,
    input wire [15:0] drain_add_bytes,
    input wire        splitter_carry_valid,
    input wire [ 4:0] splitter_carry_index,
    input wire [31:0] splitter_carry_bytes,
    input wire        packer_carry_valid,
    input wire [ 4:0] packer_carry_index,
    input wire [31:0] packer_carry_bytes,

    // Carry of this build, taken by the walk
    input  wire        take_valid,
    input  wire [ 4:0] take_index,
    output wire [31:0] take_bytes,
    output wire        walk_allowed,

    // Carries flushed
    output wire        flush_valid,
    input  wire        flush_accept,
    output wire [ 4:0] flush_index,
    output wire [31:0] flush_bytes
);

  `include "dsc_defs.vh"

  localparam integer SLOTS = 2 * FH_ALLOCS;  // both banks, bank 1 in the upper half
  localparam integer POSITION_W = FH_INDEX_W + 1;  // bank and entry index
  localparam integer LAST_ENTRY_VALUE = FH_ALLOCS - 1;
  localparam [FH_INDEX_W-1:0] LAST_ENTRY = LAST_ENTRY_VALUE[FH_INDEX_W-1:0];
  localparam [FH_INDEX_W-1:0] ENTRY_ONE = 1;

  integer                     bank;
  integer                     entry;
  integer                     base_bank;
  integer                     base_entry;
  integer                     take_bank;
  integer                     take_entry;
  integer                     walk_bank;
  integer                     walk_entry;

  reg     [SLOTS*BYTES_W-1:0] carry_reg;
  reg                         next_bank_reg;  // bank filled for the next build

  // INPUT STAGE
  // The drain ends before the walk that feeds the splitter, so the drain and
  // the splitter never add in one cycle and share lane A. The bank is taken
  // here, so an addition in flight at a build start lands in the bank it
  // belongs to.
  reg                         lane_a_valid_reg;
  reg     [   POSITION_W-1:0] lane_a_slot_reg;
  reg     [      BYTES_W-1:0] lane_a_bytes_reg;
  reg                         lane_b_valid_reg;
  reg     [   POSITION_W-1:0] lane_b_slot_reg;
  reg     [      BYTES_W-1:0] lane_b_bytes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_a_valid_reg <= 1'b0;
      lane_b_valid_reg <= 1'b0;
    end else begin
      lane_a_valid_reg <= drain_add_valid | splitter_carry_valid;
      lane_b_valid_reg <= packer_carry_valid;
    end
  end

  always @(posedge clk) begin
    if (drain_add_valid) begin
      lane_a_slot_reg  <= {next_bank_reg, drain_add_index};
      lane_a_bytes_reg <= {{(BYTES_W - REPORT_BYTES_W) {1'b0}}, drain_add_bytes};
    end else begin
      lane_a_slot_reg  <= {next_bank_reg, splitter_carry_index};
      lane_a_bytes_reg <= splitter_carry_bytes;
    end
    lane_b_slot_reg  <= {next_bank_reg, packer_carry_index};
    lane_b_bytes_reg <= packer_carry_bytes;
  end

  // MERGE STAGE
  // Both lanes on one entry are summed here, so the update stage writes
  // every entry at most once.
  wire lanes_same = lane_a_valid_reg & lane_b_valid_reg & (lane_a_slot_reg == lane_b_slot_reg);

  reg update_a_valid_reg;
  reg [POSITION_W-1:0] update_a_slot_reg;
  reg [BYTES_W-1:0] update_a_bytes_reg;
  reg update_b_valid_reg;
  reg [POSITION_W-1:0] update_b_slot_reg;
  reg [BYTES_W-1:0] update_b_bytes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      update_a_valid_reg <= 1'b0;
      update_b_valid_reg <= 1'b0;
    end else begin
      update_a_valid_reg <= lane_a_valid_reg | lane_b_valid_reg;
      update_b_valid_reg <= lane_a_valid_reg & lane_b_valid_reg & ~lanes_same;
    end
  end

  always @(posedge clk) begin
    if (lane_a_valid_reg) begin
      update_a_slot_reg  <= lane_a_slot_reg;
      update_a_bytes_reg <= lane_a_bytes_reg + (lanes_same ? lane_b_bytes_reg : {BYTES_W{1'b0}});
    end else begin
      update_a_slot_reg  <= lane_b_slot_reg;
      update_a_bytes_reg <= lane_b_bytes_reg;
    end
    update_b_slot_reg  <= lane_b_slot_reg;
    update_b_bytes_reg <= lane_b_bytes_reg;
  end

  // UPDATE STAGE
  reg [BYTES_W-1:0] update_a_base;
  reg [BYTES_W-1:0] update_b_base;

  always @* begin
    update_a_base = {BYTES_W{1'b0}};
    update_b_base = {BYTES_W{1'b0}};
    for (base_bank = 0; base_bank < 2; base_bank = base_bank + 1) begin
      for (base_entry = 0; base_entry < FH_ALLOCS; base_entry = base_entry + 1) begin
        if (update_a_slot_reg == {base_bank[0], base_entry[FH_INDEX_W-1:0]}) begin
          update_a_base = carry_reg[(base_bank*FH_ALLOCS+base_entry)*BYTES_W+:BYTES_W];
        end
        if (update_b_slot_reg == {base_bank[0], base_entry[FH_INDEX_W-1:0]}) begin
          update_b_base = carry_reg[(base_bank*FH_ALLOCS+base_entry)*BYTES_W+:BYTES_W];
        end
      end
    end
  end

  wire [BYTES_W-1:0] update_a_sum = update_a_base + update_a_bytes_reg;
  wire [BYTES_W-1:0] update_b_sum = update_b_base + update_b_bytes_reg;

  // TAKE
  wire [POSITION_W-1:0] take_slot = {~next_bank_reg, take_index};
  reg  [   BYTES_W-1:0] take_value;

  always @* begin
    take_value = {BYTES_W{1'b0}};
    for (take_bank = 0; take_bank < 2; take_bank = take_bank + 1) begin
      for (take_entry = 0; take_entry < FH_ALLOCS; take_entry = take_entry + 1) begin
        if (take_slot == {take_bank[0], take_entry[FH_INDEX_W-1:0]}) begin
          take_value = carry_reg[(take_bank*FH_ALLOCS+take_entry)*BYTES_W+:BYTES_W];
        end
      end
    end
  end

  assign take_bytes = take_value;

  // FLUSH WALK
  // Generation changes flush the carry the coming build would take, and the
  // disable walk flushes both banks. Flagged entries are visited in order and
  // each nonzero carry waits for a free cycle on the flush lane.
  reg [     SLOTS-1:0] flagged_reg;
  reg                  walking_reg;
  reg [POSITION_W-1:0] walk_position_reg;
  reg                  offer_reg;
  reg [FH_INDEX_W-1:0] offer_index_reg;
  reg [   BYTES_W-1:0] offer_bytes_reg;

  reg [     SLOTS-1:0] flag_new;

  always @* begin
    flag_new = {SLOTS{1'b0}};
    if (flush_request) begin
      flag_new = {SLOTS{1'b1}};
    end else if (switch_grant) begin
      if (next_bank_reg) begin
        flag_new = {cfg_fh_flush, {FH_ALLOCS{1'b0}}};
      end else begin
        flag_new = {{FH_ALLOCS{1'b0}}, cfg_fh_flush};
      end
    end
  end

  reg [BYTES_W-1:0] walk_value;
  reg               walk_flagged;

  always @* begin
    walk_value   = {BYTES_W{1'b0}};
    walk_flagged = 1'b0;
    for (walk_bank = 0; walk_bank < 2; walk_bank = walk_bank + 1) begin
      for (walk_entry = 0; walk_entry < FH_ALLOCS; walk_entry = walk_entry + 1) begin
        if (walk_position_reg == {walk_bank[0], walk_entry[FH_INDEX_W-1:0]}) begin
          walk_value   = carry_reg[(walk_bank*FH_ALLOCS+walk_entry)*BYTES_W+:BYTES_W];
          walk_flagged = flagged_reg[walk_bank*FH_ALLOCS+walk_entry];
        end
      end
    end
  end

  // The walk starts once no addition is in flight, and none comes later.
  wire additions_quiet = ~lane_a_valid_reg & ~lane_b_valid_reg & ~update_a_valid_reg &
      ~update_b_valid_reg & ~drain_add_valid & ~splitter_carry_valid & ~packer_carry_valid;
  wire walk_visit = walking_reg & ~offer_reg & additions_quiet;
  wire walk_offer = walk_visit & walk_flagged & (walk_value != {BYTES_W{1'b0}});
  wire walk_advance = (walk_visit & ~walk_offer) | (offer_reg & flush_accept);
  wire walk_last = walk_advance & (walk_position_reg == {1'b1, LAST_ENTRY});
  wire [POSITION_W-1:0] walk_position_next = (walk_position_reg[FH_INDEX_W-1:0] == LAST_ENTRY) ?
      {1'b1, {FH_INDEX_W{1'b0}}} : {walk_position_reg[FH_INDEX_W], walk_position_reg[FH_INDEX_W-1:0] + ENTRY_ONE};

  always @(posedge clk) begin
    if (!rst_n) begin
      flagged_reg       <= {SLOTS{1'b0}};
      walking_reg       <= 1'b0;
      walk_position_reg <= {POSITION_W{1'b0}};
      offer_reg         <= 1'b0;
    end else begin
      if (flag_new != {SLOTS{1'b0}}) begin
        flagged_reg       <= flagged_reg | flag_new;
        walking_reg       <= 1'b1;
        walk_position_reg <= {POSITION_W{1'b0}};
      end else if (walk_last) begin
        walking_reg <= 1'b0;
        flagged_reg <= {SLOTS{1'b0}};
      end else if (walk_advance) begin
        walk_position_reg <= walk_position_next;
      end
      if (walk_offer) begin
        offer_reg <= 1'b1;
      end else if (flush_accept) begin
        offer_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (walk_offer) begin
      offer_index_reg <= walk_position_reg[FH_INDEX_W-1:0];
      offer_bytes_reg <= walk_value;
    end
  end

  assign flush_valid  = offer_reg;
  assign flush_index  = offer_index_reg;
  assign flush_bytes  = offer_bytes_reg;
  assign flush_busy   = walking_reg | offer_reg | flush_request;
  assign walk_allowed = ~walking_reg & ~offer_reg & ~switch_grant & ~flush_request;

  // CARRY REGISTERS
  wire flush_clear = offer_reg & flush_accept;

  always @(posedge clk) begin
    if (!rst_n) begin
      carry_reg     <= {(SLOTS * BYTES_W) {1'b0}};
      next_bank_reg <= 1'b0;
    end else begin
      if (build_start) begin
        next_bank_reg <= ~next_bank_reg;
      end
      for (bank = 0; bank < 2; bank = bank + 1) begin
        for (entry = 0; entry < FH_ALLOCS; entry = entry + 1) begin
          if (update_a_valid_reg && update_a_slot_reg == {bank[0], entry[FH_INDEX_W-1:0]}) begin
            carry_reg[(bank*FH_ALLOCS+entry)*BYTES_W+:BYTES_W] <= update_a_sum;
          end
          if (update_b_valid_reg && update_b_slot_reg == {bank[0], entry[FH_INDEX_W-1:0]}) begin
            carry_reg[(bank*FH_ALLOCS+entry)*BYTES_W+:BYTES_W] <= update_b_sum;
          end
          if (take_valid && take_slot == {bank[0], entry[FH_INDEX_W-1:0]}) begin
            carry_reg[(bank*FH_ALLOCS+entry)*BYTES_W+:BYTES_W] <= {BYTES_W{1'b0}};
          end
          if (flush_clear && walk_position_reg == {bank[0], entry[FH_INDEX_W-1:0]}) begin
            carry_reg[(bank*FH_ALLOCS+entry)*BYTES_W+:BYTES_W] <= {BYTES_W{1'b0}};
          end
        end
      end
    end
  end

endmodule
