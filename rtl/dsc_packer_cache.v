// Top-of-stack cache of the pinned placement, with the refill from the stack list RAM.

`include "dsc_widths.vh"
`include "dsc_packer_widths.vh"

module dsc_packer_cache #(
    parameter integer FH_ALLOCS   = 32,
    parameter integer STACK_DEPTH = 516,
    parameter integer CACHE_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire start,

    // Active configuration
    input wire [FH_ALLOCS*`DSC_WORD_W-1:0] cfg_fh_fixed_words,

    // Stack operations
    input wire                                 refill_allowed,
    input wire                                 push,
    input wire                                 pop,
    input wire                                 flush,
    input wire                                 cut,
    input wire [      `DSC_PACKER_STACK_W-1:0] push_item,
    input wire [              `DSC_WORD_W-1:0] push_end,
    input wire [`DSC_PACKER_FIXED_START_W-1:0] push_fixed_start,
    input wire [      `DSC_PACKER_STACK_W-1:0] top_updated,       // top after a cut or a flag
    input wire [              `DSC_WORD_W-1:0] cut_end,

    // Top two items
    output wire                                 top_valid,
    output wire [      `DSC_PACKER_STACK_W-1:0] top_item,
    output wire [              `DSC_WORD_W-1:0] top_end,
    output wire [`DSC_PACKER_FIXED_START_W-1:0] top_fixed_start,
    output wire                                 second_valid,
    output wire [      `DSC_PACKER_STACK_W-1:0] second_item,
    output wire [              `DSC_WORD_W-1:0] second_end,
    output wire [`DSC_PACKER_FIXED_START_W-1:0] second_fixed_start,
    output wire                                 stack_empty,
    output wire                                 refill_busy,
    output wire                                 write_pending,
    output wire [    $clog2(STACK_DEPTH+1)-1:0] base,                // items held only in RAM

    // Stack list RAM
    output wire                           stack_read_enable,
    output wire [$clog2(STACK_DEPTH)-1:0] stack_read_address,
    input  wire [`DSC_PACKER_STACK_W-1:0] stack_read_data,
    output wire                           stack_write_enable,
    output wire [$clog2(STACK_DEPTH)-1:0] stack_write_address,
    output wire [`DSC_PACKER_STACK_W-1:0] stack_write_data
);

  `include "dsc_defs.vh"
  `include "dsc_packer_fields.vh"

  localparam integer ADDRESS_W = $clog2(STACK_DEPTH);
  localparam integer SIZE_W = $clog2(STACK_DEPTH + 1);
  localparam integer CACHE_COUNT_W = $clog2(CACHE_DEPTH + 1);
  localparam integer CACHE_INDEX_W = (CACHE_DEPTH > 1) ? $clog2(CACHE_DEPTH) : 1;

  localparam [CACHE_COUNT_W-1:0] CACHE_FULL = CACHE_DEPTH[CACHE_COUNT_W-1:0];
  localparam [CACHE_COUNT_W-1:0] CACHE_ONE = 1;
  localparam [SIZE_W-1:0] SIZE_ONE = 1;

  // Per-entry table padded to every index value, so that no read passes the end
  localparam integer INDEX_SLOTS = 1 << FH_INDEX_W;

  wire [INDEX_SLOTS*WORD_W-1:0] fixed_table;

  generate
    if (FH_ALLOCS < INDEX_SLOTS) begin : pad_tables
      assign fixed_table = {{((INDEX_SLOTS - FH_ALLOCS) * WORD_W) {1'b0}}, cfg_fh_fixed_words};
    end else begin : full_tables
      assign fixed_table = cfg_fh_fixed_words;
    end
  endgenerate

  // TOP-OF-STACK CACHE
  // The top CACHE_DEPTH items live in flops, the rest in the list RAM. A push
  // into a full cache writes the bottom item out, and a refill reads the item
  // below the cache back whenever there is room, so a pop seldom waits.
  reg [STACK_W-1:0] cache_item_reg[0:CACHE_DEPTH-1];
  reg [WORD_W-1:0] cache_end_reg[0:CACHE_DEPTH-1];
  reg [FIXED_START_W-1:0] cache_fixed_start_reg[0:CACHE_DEPTH-1];
  reg [CACHE_COUNT_W-1:0] cache_count_reg;
  reg [SIZE_W-1:0] base_reg;  // items held only in RAM
  reg write_valid_reg;
  reg [ADDRESS_W-1:0] write_address_reg;
  reg [STACK_W-1:0] write_item_reg;

  reg [STACK_W-1:0] cache_item_next[0:CACHE_DEPTH-1];
  reg [WORD_W-1:0] cache_end_next[0:CACHE_DEPTH-1];
  reg [FIXED_START_W-1:0] cache_fixed_start_next[0:CACHE_DEPTH-1];
  reg [CACHE_COUNT_W-1:0] cache_count_next;
  reg [SIZE_W-1:0] base_next;

  wire top_valid_wire = cache_count_reg != {CACHE_COUNT_W{1'b0}};

  // Refill
  // Up to two reads are in flight, for the items just below the cache. They
  // land in order, and one that no longer fits under the cache (an eviction
  // moved the base, or pushes filled the cache) is dropped, and so is any read
  // behind it.
  reg refill1_valid_reg;
  reg refill2_valid_reg;
  reg [ADDRESS_W-1:0] refill1_position_reg;
  reg [ADDRESS_W-1:0] refill2_position_reg;

  assign refill_busy = refill1_valid_reg | refill2_valid_reg;
  wire [1:0] refill_in_flight = {1'b0, refill1_valid_reg} + {1'b0, refill2_valid_reg};
  wire [SIZE_W-1:0] refill_depth = {{(SIZE_W - 2) {1'b0}}, refill_in_flight} + SIZE_ONE;
  wire refill_room = ({1'b0, cache_count_reg} + {{(CACHE_COUNT_W - 1) {1'b0}}, refill_in_flight}) <
      {1'b0, CACHE_FULL};
  wire refill_issue = rst_n & refill_allowed & refill_room & (base_reg >= refill_depth);
  wire [SIZE_W-1:0] base_below = base_reg - refill_depth;
  wire [ADDRESS_W-1:0] refill_position = base_below[ADDRESS_W-1:0];
  wire [SIZE_W-1:0] refill2_position_wide = {{(SIZE_W - ADDRESS_W) {1'b0}}, refill2_position_reg};

  wire [FH_INDEX_W-1:0] refill_index = stack_read_data[ITEM_INDEX_LSB+:FH_INDEX_W];
  wire [WORD_W-1:0] refill_start = stack_read_data[ITEM_START_LSB+:WORD_W];
  wire [WORD_W-1:0] refill_words = stack_read_data[ITEM_WORDS_LSB+:WORD_W];
  wire [WORD_W-1:0] refill_fixed = fixed_table[refill_index*WORD_W+:WORD_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      refill1_valid_reg <= 1'b0;
      refill2_valid_reg <= 1'b0;
    end else begin
      refill1_valid_reg <= refill_issue;
      refill2_valid_reg <= refill1_valid_reg;
    end
  end

  always @(posedge clk) begin
    refill1_position_reg <= refill_position;
    refill2_position_reg <= refill1_position_reg;
  end

  // UPDATE
  wire evict = push & (cache_count_reg == CACHE_FULL);
  wire refill_land = refill2_valid_reg & (refill2_position_wide + SIZE_ONE == base_reg);

  reg [CACHE_COUNT_W-1:0] shifted_count;
  reg refill_insert;
  integer slot_index;

  always @* begin
    for (slot_index = 0; slot_index < CACHE_DEPTH; slot_index = slot_index + 1) begin
      cache_item_next[slot_index]        = cache_item_reg[slot_index];
      cache_end_next[slot_index]         = cache_end_reg[slot_index];
      cache_fixed_start_next[slot_index] = cache_fixed_start_reg[slot_index];
    end
    cache_item_next[0] = top_updated;
    if (cut) begin
      cache_end_next[0] = cut_end;
    end
    cache_count_next = cache_count_reg;
    base_next        = base_reg;

    if (push) begin
      for (slot_index = CACHE_DEPTH - 1; slot_index > 0; slot_index = slot_index - 1) begin
        cache_item_next[slot_index]        = cache_item_next[slot_index-1];
        cache_end_next[slot_index]         = cache_end_next[slot_index-1];
        cache_fixed_start_next[slot_index] = cache_fixed_start_next[slot_index-1];
      end
      cache_item_next[0]        = push_item;
      cache_end_next[0]         = push_end;
      cache_fixed_start_next[0] = push_fixed_start;
      if (evict) begin
        base_next = base_reg + SIZE_ONE;
      end else begin
        cache_count_next = cache_count_reg + CACHE_ONE;
      end
    end else if (pop) begin
      for (slot_index = 0; slot_index < CACHE_DEPTH - 1; slot_index = slot_index + 1) begin
        cache_item_next[slot_index]        = cache_item_reg[slot_index+1];
        cache_end_next[slot_index]         = cache_end_reg[slot_index+1];
        cache_fixed_start_next[slot_index] = cache_fixed_start_reg[slot_index+1];
      end
      cache_count_next = cache_count_reg - CACHE_ONE;
    end else if (flush) begin
      cache_count_next = cache_count_reg - CACHE_ONE;
      base_next        = base_reg + SIZE_ONE;
    end

    // The refilled item goes under the cache after this cycle's push or pop.
    shifted_count = cache_count_next;
    refill_insert = refill_land & (shifted_count != CACHE_FULL) & ~evict;
    if (refill_insert) begin
      for (slot_index = 0; slot_index < CACHE_DEPTH; slot_index = slot_index + 1) begin
        if (shifted_count == slot_index[CACHE_COUNT_W-1:0]) begin
          cache_item_next[slot_index] = stack_read_data;
          cache_end_next[slot_index] = refill_start + refill_words;
          cache_fixed_start_next[slot_index] = {1'b0, refill_start} + {1'b0, refill_fixed};
        end
      end
      cache_count_next = cache_count_next + CACHE_ONE;
      base_next        = base_reg - SIZE_ONE;
    end

    if (start) begin
      cache_count_next = {CACHE_COUNT_W{1'b0}};
      base_next        = {SIZE_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cache_count_reg <= {CACHE_COUNT_W{1'b0}};
      base_reg        <= {SIZE_W{1'b0}};
    end else begin
      cache_count_reg <= cache_count_next;
      base_reg        <= base_next;
    end
  end

  integer cache_slot;
  always @(posedge clk) begin
    for (cache_slot = 0; cache_slot < CACHE_DEPTH; cache_slot = cache_slot + 1) begin
      cache_item_reg[cache_slot]        <= cache_item_next[cache_slot];
      cache_end_reg[cache_slot]         <= cache_end_next[cache_slot];
      cache_fixed_start_reg[cache_slot] <= cache_fixed_start_next[cache_slot];
    end
  end

  // LIST RAM PORTS
  // Writes leave from a register. The slot written is never read back in the
  // next cycle: an eviction leaves the cache full, so no refill issues then,
  // and the drain issues none. The RAM has no reset, so its enables are held
  // low through reset.
  wire [SIZE_W-1:0] flush_slot = {{(SIZE_W - CACHE_COUNT_W) {1'b0}}, cache_count_reg} - SIZE_ONE;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= evict | flush;
    end
  end

  always @(posedge clk) begin
    write_address_reg <= base_reg[ADDRESS_W-1:0];
    write_item_reg <= evict ? cache_item_reg[CACHE_DEPTH-1] :
        cache_item_reg[flush_slot[CACHE_INDEX_W-1:0]];
  end

  assign stack_read_enable   = refill_issue;
  assign stack_read_address  = refill_position;
  assign stack_write_enable  = rst_n & write_valid_reg;
  assign stack_write_address = write_address_reg;
  assign stack_write_data    = write_item_reg;

  assign top_valid           = top_valid_wire;
  assign top_item            = cache_item_reg[0];
  assign top_end             = cache_end_reg[0];
  assign top_fixed_start     = cache_fixed_start_reg[0];
  assign second_valid        = cache_count_reg > CACHE_ONE;
  assign second_item         = cache_item_reg[1];
  assign second_end          = cache_end_reg[1];
  assign second_fixed_start  = cache_fixed_start_reg[1];
  assign stack_empty         = ~top_valid_wire & (base_reg == {SIZE_W{1'b0}});
  assign write_pending       = write_valid_reg;
  assign base                = base_reg;

  wire unused_cache = ^flush_slot[SIZE_W-1:CACHE_INDEX_W];

  generate
    if (SIZE_W > ADDRESS_W) begin : wide_size
      wire unused_base_below = ^base_below[SIZE_W-1:ADDRESS_W];
    end
  endgenerate

endmodule
