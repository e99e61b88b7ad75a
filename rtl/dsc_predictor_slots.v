// Slot binning of drained reports, slot demand accumulation and the slot walk to the splitter.

`include "dsc_widths.vh"

module dsc_predictor_slots #(
    parameter integer FH_ALLOCS  = 32,
    parameter integer MAX_SPLITS = 16
) (
    input wire clk,
    input wire rst_n,

    output wire init_done,

    // Active configuration
    input wire [               `DSC_EPOCH_W-1:0] cfg_epoch,
    input wire [                `DSC_WORD_W-1:0] cfg_wait_bin,
    input wire [                  FH_ALLOCS-1:0] cfg_fh_enable,
    input wire [      FH_ALLOCS*`DSC_WORD_W-1:0] cfg_fh_phase,
    input wire [      FH_ALLOCS*`DSC_WORD_W-1:0] cfg_fh_spacing,
    input wire [    FH_ALLOCS*`DSC_SPLITS_W-1:0] cfg_fh_splits,
    input wire [FH_ALLOCS*`DSC_GENERATION_W-1:0] cfg_fh_generation,

    // Build
    input  wire build_start,
    output wire drain_enable,
    input  wire drain_busy,
    input  wire walk_allowed,

    // Drained reports
    input wire                           drain_valid,
    input wire [    `DSC_FH_INDEX_W-1:0] drain_index,
    input wire [        `DSC_WORD_W-1:0] drain_word,
    input wire [`DSC_REPORT_BYTES_W-1:0] drain_bytes,
    input wire [  `DSC_GENERATION_W-1:0] drain_generation,

    // Reports flushed at the drain
    output wire                           drain_flush_valid,
    output wire [    `DSC_FH_INDEX_W-1:0] drain_flush_index,
    output wire [`DSC_REPORT_BYTES_W-1:0] drain_flush_bytes,

    // Bytes for the next build's carry
    output wire                           carry_add_valid,
    output wire [    `DSC_FH_INDEX_W-1:0] carry_add_index,
    output wire [`DSC_REPORT_BYTES_W-1:0] carry_add_bytes,

    // Carry of this build, taken at the walk
    output wire                       carry_take_valid,
    output wire [`DSC_FH_INDEX_W-1:0] carry_take_index,
    input  wire [   `DSC_BYTES_W-1:0] carry_take_bytes,

    input wire [FH_ALLOCS*`DSC_BYTES_W-1:0] regrant_bytes,

    // Wait histogram
    output wire                              wait_valid,
    output wire [$clog2(`DSC_HIST_BINS)-1:0] wait_bin,
    output wire [   `DSC_REPORT_BYTES_W-1:0] wait_bytes,

    // Slot demand to the splitter
    output wire                       m_slot_valid,
    input  wire                       m_slot_ready,
    output wire                       m_slot_end,
    output wire [`DSC_FH_INDEX_W-1:0] m_slot_index,
    output wire [    `DSC_SLOT_W-1:0] m_slot_number,
    output wire [   `DSC_BYTES_W-1:0] m_slot_bytes
);

  `include "dsc_defs.vh"

  // SIZES
  localparam integer SLOT_BITS = (MAX_SPLITS > 1) ? $clog2(MAX_SPLITS) : 0;
  localparam integer ENTRY_SLOTS = 1 << SLOT_BITS;
  localparam integer DEMAND_ENTRIES = FH_ALLOCS * ENTRY_SLOTS;
  localparam integer DEMAND_DEPTH = (DEMAND_ENTRIES > 2) ? DEMAND_ENTRIES : 2;
  localparam integer DEMAND_ADDRESS_W = $clog2(DEMAND_DEPTH);
  localparam integer ROW_W = MAX_SPLITS * WORD_W;
  localparam integer BIN_LIMIT = HIST_BINS - 1;  // multiples of WAIT_BIN compared
  localparam integer BIN_W = 4;
  localparam integer MULTIPLE_W = WORD_W + BIN_W;
  localparam integer FIFO_DEPTH = 4;
  localparam integer FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam integer SLOT_ITEM_W = 1 + FH_INDEX_W + SLOT_W + BYTES_W;

  localparam integer LAST_ENTRY_VALUE = FH_ALLOCS - 1;
  localparam integer LAST_DEMAND_VALUE = DEMAND_DEPTH - 1;
  localparam [FH_INDEX_W-1:0] LAST_ENTRY = LAST_ENTRY_VALUE[FH_INDEX_W-1:0];
  localparam [DEMAND_ADDRESS_W-1:0] LAST_DEMAND = LAST_DEMAND_VALUE[DEMAND_ADDRESS_W-1:0];
  localparam [BIN_W-1:0] LAST_MULTIPLE = BIN_LIMIT[BIN_W-1:0];
  localparam [SPLITS_W-1:0] SPLITS_LIMIT = MAX_SPLITS[SPLITS_W-1:0];
  localparam [FIFO_COUNT_W:0] FIFO_FULL = FIFO_DEPTH[FIFO_COUNT_W:0];

  // Build states
  localparam [1:0] BUILD_IDLE = 2'd0;
  localparam [1:0] BUILD_DRAIN = 2'd1;
  localparam [1:0] BUILD_WALK = 2'd2;
  localparam [1:0] BUILD_END = 2'd3;

  integer slot;
  integer bin;
  integer compare;

  // ENTRY FIELDS
  function [SPLITS_W-1:0] splits_of;
    input [FH_ALLOCS*SPLITS_W-1:0] table_splits;
    input [FH_INDEX_W-1:0] index;
    reg [SPLITS_W-1:0] value;
    integer i;
    begin
      value = {SPLITS_W{1'b0}};
      for (i = 0; i < FH_ALLOCS; i = i + 1) begin
        if (index == i[FH_INDEX_W-1:0]) begin
          value = table_splits[i*SPLITS_W+:SPLITS_W];
        end
      end
      splits_of = (value > SPLITS_LIMIT) ? SPLITS_LIMIT : value;
    end
  endfunction

  function enable_of;
    input [FH_ALLOCS-1:0] table_enable;
    input [FH_INDEX_W-1:0] index;
    integer i;
    begin
      enable_of = 1'b0;
      for (i = 0; i < FH_ALLOCS; i = i + 1) begin
        if (index == i[FH_INDEX_W-1:0]) begin
          enable_of = table_enable[i];
        end
      end
    end
  endfunction

  function [GENERATION_W-1:0] generation_of;
    input [FH_ALLOCS*GENERATION_W-1:0] table_generation;
    input [FH_INDEX_W-1:0] index;
    integer i;
    begin
      generation_of = {GENERATION_W{1'b0}};
      for (i = 0; i < FH_ALLOCS; i = i + 1) begin
        if (index == i[FH_INDEX_W-1:0]) begin
          generation_of = table_generation[i*GENERATION_W+:GENERATION_W];
        end
      end
    end
  endfunction

  function [BYTES_W-1:0] regrant_of;
    input [FH_ALLOCS*BYTES_W-1:0] table_regrant;
    input [FH_INDEX_W-1:0] index;
    integer i;
    begin
      regrant_of = {BYTES_W{1'b0}};
      for (i = 0; i < FH_ALLOCS; i = i + 1) begin
        if (index == i[FH_INDEX_W-1:0]) begin
          regrant_of = table_regrant[i*BYTES_W+:BYTES_W];
        end
      end
    end
  endfunction

  function [DEMAND_ADDRESS_W-1:0] demand_address;
    input [FH_INDEX_W-1:0] index;
    input [SLOT_W-1:0] number;
    reg [FH_INDEX_W+SLOT_W-1:0] wide;
    begin
      wide = {{SLOT_W{1'b0}}, index} << SLOT_BITS;
      wide = wide | {{FH_INDEX_W{1'b0}}, number};
      demand_address = wide[DEMAND_ADDRESS_W-1:0];
    end
  endfunction

  // DRAIN CHECKS
  // A report of a disabled entry or of an older generation is flushed here.
  wire drain_enabled = enable_of(cfg_fh_enable, drain_index);
  wire drain_current = (generation_of(cfg_fh_generation, drain_index) == drain_generation);
  wire drain_flush = drain_valid & ~(drain_enabled & drain_current);
  wire drain_bin = drain_valid & drain_enabled & drain_current;

  assign drain_flush_valid = drain_flush;
  assign drain_flush_index = drain_index;
  assign drain_flush_bytes = drain_bytes;

  // SLOT START TABLE
  wire                            table_ready;
  wire [               ROW_W-1:0] starts_row;
  wire [BIN_LIMIT*MULTIPLE_W-1:0] multiples;

  dsc_predictor_starts #(
      .FH_ALLOCS (FH_ALLOCS),
      .MAX_SPLITS(MAX_SPLITS)
  ) u_starts (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_epoch(cfg_epoch),
      .cfg_wait_bin(cfg_wait_bin),
      .cfg_fh_phase(cfg_fh_phase),
      .cfg_fh_spacing(cfg_fh_spacing),
      .ready(table_ready),
      .read_enable(rst_n & drain_bin),
      .read_index(drain_index),
      .starts_row(starts_row),
      .multiples(multiples)
  );

  // Stage 1: waiting for the start row
  reg                      lookup_valid_reg;
  reg                      lookup_wait_valid_reg;
  reg [    FH_INDEX_W-1:0] lookup_index_reg;
  reg [    FH_INDEX_W-1:0] lookup_wait_index_reg;
  reg [        WORD_W-1:0] lookup_word_reg;
  reg [        WORD_W-1:0] lookup_wait_word_reg;
  reg [REPORT_BYTES_W-1:0] lookup_bytes_reg;
  reg [REPORT_BYTES_W-1:0] lookup_wait_bytes_reg;
  reg [      SPLITS_W-1:0] lookup_splits_reg;
  reg [      SPLITS_W-1:0] lookup_wait_splits_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_reg      <= 1'b0;
      lookup_wait_valid_reg <= 1'b0;
    end else begin
      lookup_valid_reg      <= drain_bin;
      lookup_wait_valid_reg <= lookup_valid_reg;
    end
  end

  always @(posedge clk) begin
    lookup_index_reg       <= drain_index;
    lookup_word_reg        <= drain_word;
    lookup_bytes_reg       <= drain_bytes;
    lookup_splits_reg      <= splits_of(cfg_fh_splits, drain_index);
    lookup_wait_index_reg  <= lookup_index_reg;
    lookup_wait_word_reg   <= lookup_word_reg;
    lookup_wait_bytes_reg  <= lookup_bytes_reg;
    lookup_wait_splits_reg <= lookup_splits_reg;
  end

  // Stage 2: compare the word with every slot start at once
  reg [MAX_SPLITS-1:0] at_or_after;
  reg [MAX_SPLITS-1:0] first_slot;
  reg [    WORD_W-1:0] first_start;
  reg [    SLOT_W-1:0] first_number;
  reg                  slot_found;

  always @* begin
    for (slot = 0; slot < MAX_SPLITS; slot = slot + 1) begin
      at_or_after[slot] = (slot < lookup_wait_splits_reg) &
          (starts_row[slot*WORD_W+:WORD_W] >= lookup_wait_word_reg);
    end
    first_slot   = {MAX_SPLITS{1'b0}};
    first_start  = {WORD_W{1'b0}};
    first_number = {SLOT_W{1'b0}};
    slot_found   = 1'b0;
    for (slot = 0; slot < MAX_SPLITS; slot = slot + 1) begin
      first_slot[slot] = at_or_after[slot] & ~slot_found;
      slot_found = slot_found | at_or_after[slot];
    end
    for (slot = 0; slot < MAX_SPLITS; slot = slot + 1) begin
      if (first_slot[slot]) begin
        first_start  = first_start | starts_row[slot*WORD_W+:WORD_W];
        first_number = first_number | slot[SLOT_W-1:0];
      end
    end
  end

  reg                      bin_valid_reg;
  reg                      bin_found_reg;
  reg [    FH_INDEX_W-1:0] bin_index_reg;
  reg [        WORD_W-1:0] bin_word_reg;
  reg [        WORD_W-1:0] bin_start_reg;
  reg [        SLOT_W-1:0] bin_number_reg;
  reg [REPORT_BYTES_W-1:0] bin_bytes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bin_valid_reg <= 1'b0;
    end else begin
      bin_valid_reg <= lookup_wait_valid_reg;
    end
  end

  always @(posedge clk) begin
    bin_found_reg  <= slot_found;
    bin_index_reg  <= lookup_wait_index_reg;
    bin_word_reg   <= lookup_wait_word_reg;
    bin_start_reg  <= first_start;
    bin_number_reg <= first_number;
    bin_bytes_reg  <= lookup_wait_bytes_reg;
  end

  // Stage 3: slot demand read, or the carry for a report past the last slot
  wire                        bin_slot = bin_valid_reg & bin_found_reg;
  wire                        bin_carry = bin_valid_reg & ~bin_found_reg;
  wire [DEMAND_ADDRESS_W-1:0] bin_address = demand_address(bin_index_reg, bin_number_reg);
  wire [          WORD_W-1:0] bin_wait = bin_start_reg - bin_word_reg;

  reg                         carry_add_valid_reg;
  reg  [      FH_INDEX_W-1:0] carry_add_index_reg;
  reg  [  REPORT_BYTES_W-1:0] carry_add_bytes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      carry_add_valid_reg <= 1'b0;
    end else begin
      carry_add_valid_reg <= bin_carry;
    end
  end

  always @(posedge clk) begin
    carry_add_index_reg <= bin_index_reg;
    carry_add_bytes_reg <= bin_bytes_reg;
  end

  assign carry_add_valid = carry_add_valid_reg;
  assign carry_add_index = carry_add_index_reg;
  assign carry_add_bytes = carry_add_bytes_reg;

  // ACCUMULATION
  // The read-add-write spans three cycles, so a report meets up to three
  // older writes to its slot that the RAM does not show yet. Each is matched
  // and the youngest forwarded.
  reg                         acc1_slot_reg;
  reg                         acc1_wait_reg;
  reg  [DEMAND_ADDRESS_W-1:0] acc1_address_reg;
  reg  [  REPORT_BYTES_W-1:0] acc1_bytes_reg;
  reg  [          WORD_W-1:0] acc1_diff_reg;
  reg                         acc1_carry_reg;

  reg                         acc2_slot_reg;
  reg                         acc2_wait_reg;
  reg  [DEMAND_ADDRESS_W-1:0] acc2_address_reg;
  reg  [  REPORT_BYTES_W-1:0] acc2_bytes_reg;
  reg  [       BIN_LIMIT-1:0] acc2_reached_reg;  // diff at or above each multiple
  reg                         acc2_carry_reg;
  reg  [                 2:0] acc2_forward_reg;  // writes one, two and three ahead

  reg                         acc3_write_reg;
  reg  [DEMAND_ADDRESS_W-1:0] acc3_address_reg;
  reg  [         BYTES_W-1:0] acc3_sum_reg;

  reg                         history1_write_reg;
  reg  [DEMAND_ADDRESS_W-1:0] history1_address_reg;
  reg  [         BYTES_W-1:0] history1_sum_reg;
  reg  [         BYTES_W-1:0] history2_sum_reg;

  wire [         BYTES_W-1:0] demand_read_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc1_slot_reg      <= 1'b0;
      acc1_wait_reg      <= 1'b0;
      acc2_slot_reg      <= 1'b0;
      acc2_wait_reg      <= 1'b0;
      acc3_write_reg     <= 1'b0;
      history1_write_reg <= 1'b0;
    end else begin
      acc1_slot_reg      <= bin_slot;
      acc1_wait_reg      <= bin_valid_reg;
      acc2_slot_reg      <= acc1_slot_reg;
      acc2_wait_reg      <= acc1_wait_reg;
      acc3_write_reg     <= acc2_slot_reg;
      history1_write_reg <= acc3_write_reg;
    end
  end

  reg [BIN_LIMIT-1:0] reached;

  always @* begin
    for (compare = 0; compare < BIN_LIMIT; compare = compare + 1) begin
      reached[compare] = ({4'd0, acc1_diff_reg} >= multiples[compare*MULTIPLE_W+:MULTIPLE_W]);
    end
  end

  always @(posedge clk) begin
    acc1_address_reg <= bin_address;
    acc1_bytes_reg <= bin_bytes_reg;
    acc1_diff_reg <= bin_wait;
    acc1_carry_reg <= bin_carry;

    acc2_address_reg <= acc1_address_reg;
    acc2_bytes_reg <= acc1_bytes_reg;
    acc2_reached_reg <= reached;
    acc2_carry_reg <= acc1_carry_reg;
    acc2_forward_reg <= {
      history1_write_reg & (history1_address_reg == acc1_address_reg),
      acc3_write_reg & (acc3_address_reg == acc1_address_reg),
      acc2_slot_reg & (acc2_address_reg == acc1_address_reg)
    };

    history1_address_reg <= acc3_address_reg;
    history1_sum_reg <= acc3_sum_reg;
    history2_sum_reg <= history1_sum_reg;
  end

  reg [BYTES_W-1:0] demand_base;

  always @* begin
    if (acc2_forward_reg[0]) begin
      demand_base = acc3_sum_reg;
    end else if (acc2_forward_reg[1]) begin
      demand_base = history1_sum_reg;
    end else if (acc2_forward_reg[2]) begin
      demand_base = history2_sum_reg;
    end else begin
      demand_base = demand_read_data;
    end
  end

  always @(posedge clk) begin
    acc3_address_reg <= acc2_address_reg;
    acc3_sum_reg     <= demand_base + {{(BYTES_W - REPORT_BYTES_W) {1'b0}}, acc2_bytes_reg};
  end

  // Wait histogram event, with carried bytes in the last bin
  reg [BIN_W-1:0] reached_bin;

  always @* begin
    reached_bin = 4'd0;
    for (bin = 0; bin < BIN_LIMIT; bin = bin + 1) begin
      if (acc2_reached_reg[bin]) begin
        reached_bin = bin[BIN_W-1:0] + 4'd1;
      end
    end
  end

  reg                      wait_valid_reg;
  reg [         BIN_W-1:0] wait_bin_reg;
  reg [REPORT_BYTES_W-1:0] wait_bytes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_valid_reg <= 1'b0;
    end else begin
      wait_valid_reg <= acc2_wait_reg;
    end
  end

  always @(posedge clk) begin
    wait_bin_reg   <= acc2_carry_reg ? LAST_MULTIPLE : reached_bin;
    wait_bytes_reg <= acc2_bytes_reg;
  end

  assign wait_valid = wait_valid_reg;
  assign wait_bin   = wait_bin_reg;
  assign wait_bytes = wait_bytes_reg;

  wire bin_pipeline_busy = lookup_valid_reg | lookup_wait_valid_reg | bin_valid_reg |
      acc1_wait_reg | acc2_wait_reg | acc3_write_reg;

  // BUILD SEQUENCE
  reg [1:0] build_state_reg;
  reg [1:0] build_state_next;
  reg drain_seen_reg;  // the store has taken the bank

  reg [FH_INDEX_W-1:0] walk_entry_reg;
  reg [SLOT_W-1:0] walk_slot_reg;
  wire [FIFO_COUNT_W-1:0] fifo_count;
  reg walk1_valid_reg;
  reg walk2_valid_reg;

  // Issue only when the FIFO has room for every item still in the pipeline
  wire walk_room = ({1'b0, fifo_count} + {{FIFO_COUNT_W{1'b0}}, walk1_valid_reg} +
      {{FIFO_COUNT_W{1'b0}}, walk2_valid_reg}) < FIFO_FULL;
  wire walk_go = walk_allowed & walk_room;
  wire [SPLITS_W-1:0] walk_splits = splits_of(cfg_fh_splits, walk_entry_reg);
  wire walk_entry_on = enable_of(cfg_fh_enable, walk_entry_reg) & (walk_splits != {SPLITS_W{1'b0}});
  wire walk_last_slot = ({1'b0, walk_slot_reg} + {{SLOT_W{1'b0}}, 1'b1}) == walk_splits;
  wire walk_step = (build_state_reg == BUILD_WALK) & walk_go;
  wire walk_issue = walk_step & walk_entry_on;
  wire walk_entry_done = walk_step & (~walk_entry_on | walk_last_slot);
  wire walk_end_issue = (build_state_reg == BUILD_END) & walk_go;

  always @* begin
    build_state_next = build_state_reg;
    case (build_state_reg)
      BUILD_IDLE: begin
        if (build_start) begin
          build_state_next = BUILD_DRAIN;
        end
      end
      BUILD_DRAIN: begin
        if (drain_seen_reg && !drain_busy && !bin_pipeline_busy) begin
          build_state_next = BUILD_WALK;
        end
      end
      BUILD_WALK: begin
        if (walk_entry_done && walk_entry_reg == LAST_ENTRY) begin
          build_state_next = BUILD_END;
        end
      end
      default: begin
        if (walk_end_issue) begin
          build_state_next = BUILD_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      build_state_reg <= BUILD_IDLE;
      drain_seen_reg  <= 1'b0;
      walk_entry_reg  <= {FH_INDEX_W{1'b0}};
      walk_slot_reg   <= {SLOT_W{1'b0}};
    end else begin
      build_state_reg <= build_state_next;
      drain_seen_reg  <= (build_state_reg == BUILD_DRAIN);
      if (build_state_reg == BUILD_DRAIN) begin
        walk_entry_reg <= {FH_INDEX_W{1'b0}};
        walk_slot_reg  <= {SLOT_W{1'b0}};
      end else if (walk_entry_done) begin
        walk_entry_reg <= walk_entry_reg + {{(FH_INDEX_W - 1) {1'b0}}, 1'b1};
        walk_slot_reg  <= {SLOT_W{1'b0}};
      end else if (walk_issue) begin
        walk_slot_reg <= walk_slot_reg + {{(SLOT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  assign drain_enable = (build_state_reg == BUILD_DRAIN) & table_ready;

  // WALK PIPELINE
  // Stage 1 holds the carry and the regrant of slot 0 and stage 2 their sum.
  // Stage 2 adds the slot demand as the RAM returns it.
  wire walk_first = walk_issue & (walk_slot_reg == {SLOT_W{1'b0}});

  assign carry_take_valid = walk_first;
  assign carry_take_index = walk_entry_reg;

  reg                  walk1_end_reg;
  reg                  walk1_first_reg;
  reg [FH_INDEX_W-1:0] walk1_index_reg;
  reg [    SLOT_W-1:0] walk1_number_reg;
  reg [   BYTES_W-1:0] walk1_carry_reg;
  reg [   BYTES_W-1:0] walk1_regrant_reg;

  reg                  walk2_end_reg;
  reg [FH_INDEX_W-1:0] walk2_index_reg;
  reg [    SLOT_W-1:0] walk2_number_reg;
  reg [   BYTES_W-1:0] walk2_extra_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk1_valid_reg <= 1'b0;
      walk2_valid_reg <= 1'b0;
    end else begin
      walk1_valid_reg <= walk_issue | walk_end_issue;
      walk2_valid_reg <= walk1_valid_reg;
    end
  end

  always @(posedge clk) begin
    walk1_end_reg     <= walk_end_issue;
    walk1_first_reg   <= walk_first;
    walk1_index_reg   <= walk_end_issue ? {FH_INDEX_W{1'b0}} : walk_entry_reg;
    walk1_number_reg  <= walk_end_issue ? {SLOT_W{1'b0}} : walk_slot_reg;
    walk1_carry_reg   <= carry_take_bytes;
    walk1_regrant_reg <= regrant_of(regrant_bytes, walk_entry_reg);

    walk2_end_reg     <= walk1_end_reg;
    walk2_index_reg   <= walk1_index_reg;
    walk2_number_reg  <= walk1_number_reg;
    walk2_extra_reg   <= walk1_first_reg ? walk1_carry_reg + walk1_regrant_reg : {BYTES_W{1'b0}};
  end

  wire [BYTES_W-1:0] walk_bytes = walk2_end_reg ? {BYTES_W{1'b0}} : demand_read_data + walk2_extra_reg;
  wire [SLOT_ITEM_W-1:0] fifo_in = {walk2_end_reg, walk2_index_reg, walk2_number_reg, walk_bytes};
  wire [SLOT_ITEM_W-1:0] fifo_out;
  wire unused_fifo_ready;  // the issue check leaves room

  dsc_fifo #(
      .WIDTH(SLOT_ITEM_W),
      .DEPTH(FIFO_DEPTH)
  ) u_slot_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(walk2_valid_reg),
      .s_ready(unused_fifo_ready),
      .s_data(fifo_in),
      .m_valid(m_slot_valid),
      .m_ready(m_slot_ready),
      .m_data(fifo_out),
      .count(fifo_count)
  );

  assign m_slot_end    = fifo_out[SLOT_ITEM_W-1];
  assign m_slot_index  = fifo_out[SLOT_W+BYTES_W+:FH_INDEX_W];
  assign m_slot_number = fifo_out[BYTES_W+:SLOT_W];
  assign m_slot_bytes  = fifo_out[BYTES_W-1:0];

  // INITIALIZATION
  reg                        init_clear_reg;
  reg [DEMAND_ADDRESS_W-1:0] init_address_reg;
  reg                        init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_clear_reg   <= 1'b1;
      init_address_reg <= {DEMAND_ADDRESS_W{1'b0}};
      init_done_reg    <= 1'b0;
    end else begin
      if (init_clear_reg) begin
        init_address_reg <= init_address_reg + {{(DEMAND_ADDRESS_W - 1) {1'b0}}, 1'b1};
        if (init_address_reg == LAST_DEMAND) begin
          init_clear_reg <= 1'b0;
        end
      end
      init_done_reg <= init_done_reg | (~init_clear_reg & table_ready);
    end
  end

  assign init_done = init_done_reg;

  // SLOT DEMAND ARRAY
  wire [DEMAND_ADDRESS_W-1:0] walk_address = demand_address(walk_entry_reg, walk_slot_reg);

  dsc_ram_1r1w #(
      .WIDTH(BYTES_W),
      .DEPTH(DEMAND_DEPTH)
  ) u_demand (
      .clk(clk),
      .read_enable(rst_n & (bin_slot | walk_issue)),
      .read_address(walk_issue ? walk_address : bin_address),
      .read_data(demand_read_data),
      .write_enable(rst_n & (init_clear_reg | acc3_write_reg | walk_issue)),
      .write_address(init_clear_reg ? init_address_reg :
                     (acc3_write_reg ? acc3_address_reg : walk_address)),
      .write_data(acc3_write_reg ? acc3_sum_reg : {BYTES_W{1'b0}})
  );

endmodule
