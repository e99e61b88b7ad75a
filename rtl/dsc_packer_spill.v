// Spill table of the pinned placement, with the re-split sums of the head and the carry walk.

`include "dsc_widths.vh"
`include "dsc_packer_widths.vh"

module dsc_packer_spill #(
    parameter integer FH_ALLOCS = 32,
    parameter integer CLEAR_COPIES = 4
) (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire [CLEAR_COPIES-1:0] clear_start,  // copies of start, one per group of entries

    // Adds from the engine
    input wire                                spill_add,
    input wire [         `DSC_FH_INDEX_W-1:0] spill_add_index,
    input wire [`DSC_PACKER_ITEM_BYTES_W-1:0] spill_add_bytes,

    // Head and the item behind it
    input wire                                head_load,
    input wire [         `DSC_FH_INDEX_W-1:0] head_index,
    input wire [`DSC_PACKER_ITEM_BYTES_W-1:0] head_bytes,
    input wire [  `DSC_PACKER_ITEM_BYTES_W:0] head_over,           // bytes - limit, signed
    input wire [`DSC_PACKER_ITEM_BYTES_W+1:0] head_round,          // bytes + 4F + 3
    input wire [         `DSC_FH_INDEX_W-1:0] incoming_index,
    input wire [`DSC_PACKER_ITEM_BYTES_W-1:0] incoming_bytes,
    input wire [  `DSC_PACKER_ITEM_BYTES_W:0] incoming_over,
    input wire [`DSC_PACKER_ITEM_BYTES_W+1:0] incoming_round,
    input wire                                incoming_load,
    input wire [         `DSC_FH_INDEX_W-1:0] incoming_next_index,

    // Re-split of the head
    input  wire                    resplit,
    output wire                    spill_pending_hit,
    output wire                    split_ready,
    output wire                    split_tail,         // bytes beyond the limit remain
    output wire [  `DSC_BYTES_W:0] split_total,        // bytes + spill
    output wire [`DSC_BYTES_W+1:0] split_round,        // bytes + spill + 4F + 3
    output wire                    spill_idle,

    // Spill of each entry to its carry
    input  wire                       carry_run,
    output wire                       carry_last,
    output wire                       carry_valid,
    output wire [`DSC_FH_INDEX_W-1:0] carry_index,
    output wire [   `DSC_BYTES_W-1:0] carry_bytes
);

  `include "dsc_defs.vh"
  `include "dsc_packer_fields.vh"

  localparam integer CARRY_INDEX_LIMIT = FH_ALLOCS - 1;
  localparam integer ENTRY_BITS = (FH_ALLOCS > 1) ? $clog2(FH_ALLOCS) : 1;
  localparam integer SPILL_SLOTS = 1 << ENTRY_BITS;

  // SPILL
  // An add is applied one cycle after its event. The re-split of a head whose
  // entry has an add in flight waits for it, so it always reads the sum.
  reg [BYTES_W-1:0] spill_reg[0:SPILL_SLOTS-1];
  reg [SPILL_SLOTS-1:0] spill_nonzero_reg;
  reg spill_add_valid_reg;
  reg [FH_INDEX_W-1:0] spill_add_index_reg;
  reg [ITEM_BYTES_W-1:0] spill_add_bytes_reg;

  wire [BYTES_W-1:0] spill_add_sum = spill_reg[spill_add_index_reg[ENTRY_BITS-1:0]] +
      {{(BYTES_W - ITEM_BYTES_W) {1'b0}}, spill_add_bytes_reg};

  assign spill_pending_hit = spill_nonzero_reg[head_index[ENTRY_BITS-1:0]] |
      (spill_add_valid_reg & (spill_add_index_reg == head_index));

  always @(posedge clk) begin
    if (!rst_n) begin
      spill_add_valid_reg <= 1'b0;
    end else begin
      spill_add_valid_reg <= spill_add & (spill_add_bytes != {ITEM_BYTES_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    spill_add_index_reg <= spill_add_index;
    spill_add_bytes_reg <= spill_add_bytes;
  end

  wire [BYTES_W+1:0] split_over;  // bytes + spill - limit, signed
  wire spill_lands_head = spill_add_valid_reg & (spill_add_index_reg == head_index);
  wire spill_lands_incoming = spill_add_valid_reg & (spill_add_index_reg == incoming_index);

  // ENTRY COPIES
  // The spill entries of the head and of the item behind it are held in
  // registers that take every write to their entry, so that the sums below
  // start from a flop instead of a select over all entries. An add to a
  // copied entry is applied to the copy itself. A quiet head keeps the entry
  // of the pinned item behind it, which no re-split reads.
  wire [BYTES_W-1:0] resplit_value = split_tail ? split_over[BYTES_W-1:0] : {BYTES_W{1'b0}};
  wire [ENTRY_BITS-1:0] head_entry = head_index[ENTRY_BITS-1:0];
  wire [ENTRY_BITS-1:0] incoming_entry = incoming_index[ENTRY_BITS-1:0];
  wire [ENTRY_BITS-1:0] next_entry = incoming_next_index[ENTRY_BITS-1:0];
  wire [ENTRY_BITS-1:0] add_entry = spill_add_index_reg[ENTRY_BITS-1:0];
  wire [BYTES_W-1:0] add_bytes = {{(BYTES_W - ITEM_BYTES_W) {1'b0}}, spill_add_bytes_reg};

  reg [BYTES_W-1:0] head_spill_reg;
  reg [BYTES_W-1:0] incoming_spill_reg;
  reg [BYTES_W-1:0] head_spill_next;
  reg [BYTES_W-1:0] incoming_spill_next;
  reg [BYTES_W-1:0] next_spill;

  always @* begin
    if (resplit) begin
      head_spill_next = resplit_value;
    end else if (spill_add_valid_reg && add_entry == head_entry) begin
      head_spill_next = head_spill_reg + add_bytes;
    end else begin
      head_spill_next = head_spill_reg;
    end

    if (resplit && head_entry == incoming_entry) begin
      incoming_spill_next = resplit_value;
    end else if (spill_add_valid_reg && add_entry == incoming_entry) begin
      incoming_spill_next = incoming_spill_reg + add_bytes;
    end else begin
      incoming_spill_next = incoming_spill_reg;
    end

    if (resplit && head_entry == next_entry) begin
      next_spill = resplit_value;
    end else if (spill_add_valid_reg && add_entry == next_entry) begin
      next_spill = spill_add_sum;
    end else begin
      next_spill = spill_reg[next_entry];
    end
  end

  always @(posedge clk) begin
    if (start) begin
      head_spill_reg     <= {BYTES_W{1'b0}};
      incoming_spill_reg <= {BYTES_W{1'b0}};
    end else begin
      head_spill_reg     <= head_load ? incoming_spill_next : head_spill_next;
      incoming_spill_reg <= incoming_load ? next_spill : incoming_spill_next;
    end
  end

  // RE-SPLIT SUMS
  // The sums are taken every cycle both for the head and for the item behind
  // it, so a head with a spill is split again in its first cycle unless an
  // add to its entry landed since the sums were taken.
  reg [BYTES_W:0] head_total_reg;
  reg [BYTES_W+1:0] head_over_sum_reg;
  reg [BYTES_W+1:0] head_round_sum_reg;
  reg head_sums_fresh_reg;
  reg [BYTES_W:0] incoming_total_reg;
  reg [BYTES_W+1:0] incoming_over_sum_reg;
  reg [BYTES_W+1:0] incoming_round_sum_reg;
  reg incoming_sums_fresh_reg;
  reg head_loaded_reg;  // the head came in at the last edge

  always @(posedge clk) begin
    head_total_reg <= {1'b0, head_spill_reg} + {{(BYTES_W + 1 - ITEM_BYTES_W) {1'b0}}, head_bytes};
    head_over_sum_reg <= {2'b00, head_spill_reg} +
        {{(BYTES_W + 1 - ITEM_BYTES_W) {head_over[ITEM_BYTES_W]}}, head_over};
    head_round_sum_reg <= {2'b00, head_spill_reg} + {{(BYTES_W - ITEM_BYTES_W) {1'b0}}, head_round};
    incoming_total_reg <= {1'b0, incoming_spill_reg} + {{(BYTES_W + 1 - ITEM_BYTES_W) {1'b0}}, incoming_bytes};
    incoming_over_sum_reg <= {2'b00, incoming_spill_reg} +
        {{(BYTES_W + 1 - ITEM_BYTES_W) {incoming_over[ITEM_BYTES_W]}}, incoming_over};
    incoming_round_sum_reg <= {2'b00, incoming_spill_reg} + {{(BYTES_W - ITEM_BYTES_W) {1'b0}}, incoming_round};
    head_sums_fresh_reg <= ~spill_lands_head & ~resplit;
    incoming_sums_fresh_reg <= ~spill_lands_incoming & ~(resplit & (head_index == incoming_index));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_loaded_reg <= 1'b0;
    end else begin
      head_loaded_reg <= head_load;
    end
  end

  assign split_total = head_loaded_reg ? incoming_total_reg : head_total_reg;
  assign split_over  = head_loaded_reg ? incoming_over_sum_reg : head_over_sum_reg;
  assign split_round = head_loaded_reg ? incoming_round_sum_reg : head_round_sum_reg;

  wire split_fresh = head_loaded_reg ? incoming_sums_fresh_reg : head_sums_fresh_reg;
  assign split_ready = split_fresh & ~spill_lands_head;

  assign split_tail  = ~split_over[BYTES_W+1] & (split_over[BYTES_W:0] != {(BYTES_W + 1) {1'b0}});

  // A re-split and an add never meet on one entry, because the re-split
  // waits for an add in flight to its entry.
  integer entry;
  always @(posedge clk) begin
    for (entry = 0; entry < SPILL_SLOTS; entry = entry + 1) begin
      if (clear_start[entry*CLEAR_COPIES/SPILL_SLOTS]) begin
        spill_reg[entry] <= {BYTES_W{1'b0}};
      end else if (resplit && head_index[ENTRY_BITS-1:0] == entry[ENTRY_BITS-1:0]) begin
        spill_reg[entry] <= split_tail ? split_over[BYTES_W-1:0] : {BYTES_W{1'b0}};
      end else if (spill_add_valid_reg && spill_add_index_reg[ENTRY_BITS-1:0] == entry[ENTRY_BITS-1:0]) begin
        spill_reg[entry] <= spill_add_sum;
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < SPILL_SLOTS; entry = entry + 1) begin
      if (!rst_n || start) begin
        spill_nonzero_reg[entry] <= 1'b0;
      end else if (resplit && head_index[ENTRY_BITS-1:0] == entry[ENTRY_BITS-1:0]) begin
        spill_nonzero_reg[entry] <= split_tail;
      end else if (spill_add_valid_reg && spill_add_index_reg[ENTRY_BITS-1:0] == entry[ENTRY_BITS-1:0]) begin
        spill_nonzero_reg[entry] <= 1'b1;
      end
    end
  end

  assign spill_idle = ~spill_add_valid_reg;

  // SPILL TO CARRY
  reg                  carry_valid_reg;
  reg [FH_INDEX_W-1:0] carry_walk_reg;
  reg [FH_INDEX_W-1:0] carry_index_reg;
  reg [   BYTES_W-1:0] carry_bytes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      carry_valid_reg <= 1'b0;
    end else begin
      carry_valid_reg <= carry_run & spill_nonzero_reg[carry_walk_reg[ENTRY_BITS-1:0]];
    end
  end

  always @(posedge clk) begin
    if (!carry_run) begin
      carry_walk_reg <= {FH_INDEX_W{1'b0}};
    end else begin
      carry_walk_reg <= carry_walk_reg + 1'b1;
    end
    carry_index_reg <= carry_walk_reg;
    carry_bytes_reg <= spill_reg[carry_walk_reg[ENTRY_BITS-1:0]];
  end

  assign carry_last  = carry_walk_reg == CARRY_INDEX_LIMIT[FH_INDEX_W-1:0];
  assign carry_valid = carry_valid_reg;
  assign carry_index = carry_index_reg;
  assign carry_bytes = carry_bytes_reg;

  wire unused_spill = ^incoming_next_index;

endmodule
