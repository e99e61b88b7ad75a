// Pinned placement of quiet windows and fronthaul grants on a stack in start order.

`include "dsc_widths.vh"

module dsc_packer_pinned #(
    parameter integer FH_ALLOCS   = 32,
    parameter integer STACK_DEPTH = 516,
    parameter integer CACHE_DEPTH = 4,
    parameter integer STACK_W     = 92
) (
    input wire clk,
    input wire rst_n,
    input wire start,

    // Active configuration
    input wire [FH_ALLOCS*`DSC_WORD_W-1:0] cfg_fh_fixed_words,
    input wire [`DSC_PROFILES*`DSC_OVERHEAD_W-1:0] cfg_profile_overhead,
    input wire [`DSC_QUIET_WINDOWS-1:0] cfg_quiet_enable,
    input wire [`DSC_QUIET_WINDOWS*`DSC_WORD_W-1:0] cfg_quiet_start,
    input wire [`DSC_QUIET_WINDOWS*`DSC_WORD_W-1:0] cfg_quiet_length,

    // Pinned items in start-word order
    input  wire                       s_pin_valid,
    output wire                       s_pin_ready,
    input  wire                       s_pin_end,
    input  wire [`DSC_FH_INDEX_W-1:0] s_pin_index,
    input  wire [    `DSC_SLOT_W-1:0] s_pin_slot,
    input  wire [    `DSC_WORD_W-1:0] s_pin_start,
    input  wire [    `DSC_WORD_W-1:0] s_pin_words,
    input  wire [    `DSC_WORD_W-1:0] s_pin_cap,
    input  wire [   `DSC_BYTES_W-1:0] s_pin_bytes,
    input  wire [     `DSC_ONU_W-1:0] s_pin_onu,
    input  wire [ `DSC_PROFILE_W-1:0] s_pin_profile,

    // Stack list RAM
    output wire                           stack_read_enable,
    output wire [$clog2(STACK_DEPTH)-1:0] stack_read_address,
    input  wire [            STACK_W-1:0] stack_read_data,
    output wire                           stack_write_enable,
    output wire [$clog2(STACK_DEPTH)-1:0] stack_write_address,
    output wire [            STACK_W-1:0] stack_write_data,

    // Result
    output wire                             placed,          // pulse, stack complete in RAM
    output wire [$clog2(STACK_DEPTH+1)-1:0] stack_size,
    output wire [          `DSC_WORD_W-1:0] occupied_words,
    output wire                             carry_done,
    output wire                             collision,

    // Spill of each entry to its carry
    output wire                       carry_valid,
    output wire [`DSC_FH_INDEX_W-1:0] carry_index,
    output wire [   `DSC_BYTES_W-1:0] carry_bytes
);

  `include "dsc_defs.vh"

  localparam integer ADDRESS_W = $clog2(STACK_DEPTH);
  localparam integer SIZE_W = $clog2(STACK_DEPTH + 1);
  localparam integer CACHE_COUNT_W = $clog2(CACHE_DEPTH + 1);
  localparam integer ITEM_BYTES_W = WORD_W + 2;  // at most 4 * cap
  localparam integer FIXED_START_W = WORD_W + 1;  // start + F
  localparam integer BYTES_FIXED_W = WORD_W + 4;  // bytes + 4 * (start + F)
  localparam integer CARRY_INDEX_LIMIT = FH_ALLOCS - 1;
  localparam integer ENTRY_BITS = (FH_ALLOCS > 1) ? $clog2(FH_ALLOCS) : 1;
  localparam integer SPILL_SLOTS = 1 << ENTRY_BITS;
  localparam integer CACHE_INDEX_W = (CACHE_DEPTH > 1) ? $clog2(CACHE_DEPTH) : 1;

  // Stack item layout, shared with the fill
  localparam integer ITEM_QUIET = 0;
  localparam integer ITEM_FIRST = 1;
  localparam integer ITEM_COLLISION = 2;
  localparam integer ITEM_INDEX_LSB = 3;
  localparam integer ITEM_SLOT_LSB = 8;
  localparam integer ITEM_ONU_LSB = 12;
  localparam integer ITEM_PROFILE_LSB = 20;
  localparam integer ITEM_START_LSB = 22;
  localparam integer ITEM_WORDS_LSB = 38;
  localparam integer ITEM_BYTES_LSB = 54;
  localparam integer ITEM_BYTES_FIXED_LSB = 72;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_RUN = 4'd1;
  localparam [3:0] ST_LOOP = 4'd2;
  localparam [3:0] ST_DRAIN = 4'd5;
  localparam [3:0] ST_CARRY = 4'd6;
  localparam [3:0] ST_DONE = 4'd7;

  localparam [1:0] OCC_PUSH = 2'd0;
  localparam [1:0] OCC_POP = 2'd1;
  localparam [1:0] OCC_CUT_PUSH = 2'd2;

  localparam [CACHE_COUNT_W-1:0] CACHE_FULL = CACHE_DEPTH[CACHE_COUNT_W-1:0];
  localparam [CACHE_COUNT_W-1:0] CACHE_ONE = 1;
  localparam [SIZE_W-1:0] SIZE_ONE = 1;

  reg  [           3:0] state_reg;
  reg  [           3:0] state_next;
  reg  [FH_INDEX_W-1:0] carry_walk_reg;
  wire                  carry_last = carry_walk_reg == CARRY_INDEX_LIMIT[FH_INDEX_W-1:0];

  // Per-entry tables padded to every index value, so that no read passes the end
  localparam integer INDEX_SLOTS = 1 << FH_INDEX_W;

  wire [INDEX_SLOTS*WORD_W-1:0] fixed_table;

  generate
    if (FH_ALLOCS < INDEX_SLOTS) begin : pad_tables
      assign fixed_table = {{((INDEX_SLOTS - FH_ALLOCS) * WORD_W) {1'b0}}, cfg_fh_fixed_words};
    end else begin : full_tables
      assign fixed_table = cfg_fh_fixed_words;
    end
  endgenerate

  // ITEM PREPARATION
  wire                     next_valid;
  wire                     next_end;
  wire                     next_quiet;
  wire [   FH_INDEX_W-1:0] next_index;
  wire [       SLOT_W-1:0] next_slot;
  wire [        ONU_W-1:0] next_onu;
  wire [    PROFILE_W-1:0] next_profile;
  wire [       WORD_W-1:0] next_start;
  wire [       WORD_W-1:0] next_span_start;
  wire [       WORD_W-1:0] next_words;
  wire [ ITEM_BYTES_W-1:0] next_bytes;
  wire [       WORD_W-1:0] next_end_word;
  wire [FIXED_START_W-1:0] next_fixed_start;
  wire [BYTES_FIXED_W-1:0] next_bytes_fixed;
  wire [   OVERHEAD_W-1:0] next_overhead;
  wire [       WORD_W-1:0] next_cap;
  wire                     next_covers;
  wire [ ITEM_BYTES_W-1:0] next_limit;
  wire [   ITEM_BYTES_W:0] next_over;
  wire [ ITEM_BYTES_W+1:0] next_round;
  wire                     head_load;
  wire [   FH_INDEX_W-1:0] incoming_index;
  wire [ ITEM_BYTES_W-1:0] incoming_bytes;
  wire [   ITEM_BYTES_W:0] incoming_over;
  wire [ ITEM_BYTES_W+1:0] incoming_round;

  dsc_packer_head #(
      .FH_ALLOCS(FH_ALLOCS)
  ) head (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start               (start),
      .cfg_fh_fixed_words  (cfg_fh_fixed_words),
      .cfg_profile_overhead(cfg_profile_overhead),
      .cfg_quiet_enable    (cfg_quiet_enable),
      .cfg_quiet_start     (cfg_quiet_start),
      .cfg_quiet_length    (cfg_quiet_length),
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
      .m_head_valid        (next_valid),
      .m_head_ready        (head_load),
      .m_head_end          (next_end),
      .m_head_quiet        (next_quiet),
      .m_head_index        (next_index),
      .m_head_slot         (next_slot),
      .m_head_onu          (next_onu),
      .m_head_profile      (next_profile),
      .m_head_start        (next_start),
      .m_head_span_start   (next_span_start),
      .m_head_words        (next_words),
      .m_head_bytes        (next_bytes),
      .m_head_end_word     (next_end_word),
      .m_head_fixed_start  (next_fixed_start),
      .m_head_bytes_fixed  (next_bytes_fixed),
      .m_head_overhead     (next_overhead),
      .m_head_cap          (next_cap),
      .m_head_covers       (next_covers),
      .m_head_limit        (next_limit),
      .m_head_over         (next_over),
      .m_head_round        (next_round),
      .m_head_pin_index    (incoming_index),
      .m_head_pin_bytes    (incoming_bytes),
      .m_head_pin_over     (incoming_over),
      .m_head_pin_round    (incoming_round)
  );

  // HEAD ITEM
  // The engine works on this register in place: a re-split rewrites its size
  // and a cut of the top marks its collision.
  reg head_valid_reg;
  reg head_end_reg;
  reg head_quiet_reg;
  reg [FH_INDEX_W-1:0] head_index_reg;
  reg [SLOT_W-1:0] head_slot_reg;
  reg [ONU_W-1:0] head_onu_reg;
  reg [PROFILE_W-1:0] head_profile_reg;
  reg [WORD_W-1:0] head_start_reg;
  reg [WORD_W-1:0] head_span_start_reg;
  reg [WORD_W-1:0] head_words_reg;
  reg [ITEM_BYTES_W-1:0] head_bytes_reg;
  reg [WORD_W-1:0] head_end_word_reg;
  reg [FIXED_START_W-1:0] head_fixed_start_reg;
  reg [BYTES_FIXED_W-1:0] head_bytes_fixed_reg;
  reg [OVERHEAD_W-1:0] head_overhead_reg;
  reg [WORD_W-1:0] head_cap_reg;
  reg head_covers_reg;
  reg [ITEM_BYTES_W-1:0] head_limit_reg;
  reg [ITEM_BYTES_W:0] head_over_reg;
  reg [ITEM_BYTES_W+1:0] head_round_reg;
  reg head_collision_reg;
  reg head_resplit_reg;

  wire head_take;

  assign head_load = ~head_valid_reg | head_take;

  // Re-split results
  reg split_tail;  // bytes beyond the limit remain
  reg resplit;
  wire [BYTES_W:0] split_total;  // bytes + spill
  wire [BYTES_W+1:0] split_over;  // bytes + spill - limit, signed
  wire [BYTES_W+1:0] split_round;  // bytes + spill + 4F + 3

  wire [WORD_W-1:0] split_words = (head_covers_reg | split_tail) ? head_cap_reg :
      split_round[WORD_W+1:2];
  wire [ITEM_BYTES_W-1:0] split_bytes = split_tail ? head_limit_reg : split_total[ITEM_BYTES_W-1:0];

  // Head as pushed, also in its re-split cycle
  wire [WORD_W-1:0] split_end_word = head_start_reg + split_words;
  wire [BYTES_FIXED_W-1:0] split_bytes_fixed = {2'b00, split_bytes} + {1'b0, head_fixed_start_reg, 2'b00};
  wire [WORD_W-1:0] push_words = resplit ? split_words : head_words_reg;
  wire [ITEM_BYTES_W-1:0] push_bytes = resplit ? split_bytes : head_bytes_reg;
  wire [WORD_W-1:0] push_end_word = resplit ? split_end_word : head_end_word_reg;
  wire [BYTES_FIXED_W-1:0] push_bytes_fixed = resplit ? split_bytes_fixed : head_bytes_fixed_reg;

  reg head_collision_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
    end else if (head_load) begin
      head_valid_reg <= next_valid;
    end
  end

  always @(posedge clk) begin
    if (head_load) begin
      head_collision_reg   <= 1'b0;
      head_resplit_reg     <= 1'b0;
      head_end_reg         <= next_end;
      head_quiet_reg       <= next_quiet;
      head_index_reg       <= next_index;
      head_slot_reg        <= next_slot;
      head_onu_reg         <= next_onu;
      head_profile_reg     <= next_profile;
      head_start_reg       <= next_start;
      head_span_start_reg  <= next_span_start;
      head_words_reg       <= next_words;
      head_bytes_reg       <= next_bytes;
      head_end_word_reg    <= next_end_word;
      head_fixed_start_reg <= next_fixed_start;
      head_bytes_fixed_reg <= next_bytes_fixed;
      head_overhead_reg    <= next_overhead;
      head_cap_reg         <= next_cap;
      head_covers_reg      <= next_covers;
      head_limit_reg       <= next_limit;
      head_over_reg        <= next_over;
      head_round_reg       <= next_round;
    end else begin
      if (head_collision_set) begin
        head_collision_reg <= 1'b1;
      end
      if (resplit) begin
        head_words_reg       <= split_words;
        head_bytes_reg       <= split_bytes;
        head_end_word_reg    <= split_end_word;
        head_bytes_fixed_reg <= split_bytes_fixed;
        head_resplit_reg     <= 1'b1;
      end
    end
  end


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

  wire [STACK_W-1:0] top_item = cache_item_reg[0];
  wire [WORD_W-1:0] top_end = cache_end_reg[0];
  wire top_valid = cache_count_reg != {CACHE_COUNT_W{1'b0}};
  wire stack_empty = ~top_valid & (base_reg == {SIZE_W{1'b0}});
  wire top_missing = ~top_valid & ~stack_empty;

  wire top_quiet = top_item[ITEM_QUIET];
  wire top_first = top_item[ITEM_FIRST];
  wire [FH_INDEX_W-1:0] top_index = top_item[ITEM_INDEX_LSB+:FH_INDEX_W];
  wire [ONU_W-1:0] top_onu = top_item[ITEM_ONU_LSB+:ONU_W];
  wire [PROFILE_W-1:0] top_profile = top_item[ITEM_PROFILE_LSB+:PROFILE_W];
  wire [WORD_W-1:0] top_words = top_item[ITEM_WORDS_LSB+:WORD_W];
  wire [ITEM_BYTES_W-1:0] top_bytes = top_item[ITEM_BYTES_LSB+:ITEM_BYTES_W];

  // Refill
  // Up to two reads are in flight, for the items just below the cache. They
  // land in order, and one that no longer fits under the cache (an eviction
  // moved the base, or pushes filled the cache) is dropped, and so is any read
  // behind it.
  reg refill1_valid_reg;
  reg refill2_valid_reg;
  reg [ADDRESS_W-1:0] refill1_position_reg;
  reg [ADDRESS_W-1:0] refill2_position_reg;

  wire refill_busy = refill1_valid_reg | refill2_valid_reg;
  wire [1:0] refill_in_flight = {1'b0, refill1_valid_reg} + {1'b0, refill2_valid_reg};
  wire [SIZE_W-1:0] refill_depth = {{(SIZE_W - 2) {1'b0}}, refill_in_flight} + SIZE_ONE;
  wire refill_allowed = (state_reg == ST_RUN) | (state_reg == ST_LOOP);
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

  // ENGINE DECISIONS
  // a is the first word of the head's span with its overhead. Inside the
  // collision loop the head never joins a burst, so a is start - OH there.
  wire head_item = head_valid_reg & ~head_end_reg;
  wire spill_pending_hit;
  wire split_ready;
  wire head_spill_hit = ~head_quiet_reg & ~head_resplit_reg & spill_pending_hit;
  wire head_no_cap = head_cap_reg == {WORD_W{1'b0}};
  wire head_no_words = head_words_reg == {WORD_W{1'b0}};

  // With a spill the re-split gives words unless the cap is 0, so the skip is
  // known before the re-split.
  wire head_skip = ~head_quiet_reg & (head_spill_hit ? head_no_cap : head_no_words);
  wire run_join = ~head_quiet_reg & top_valid & ~top_quiet & (top_onu == head_onu_reg) &
      (top_end == head_start_reg);
  wire run_collide = top_valid & ~run_join & (top_end > head_span_start_reg);
  wire run_higher = top_quiet | (~head_quiet_reg & (top_index <= head_index_reg));

  // Loop terms against a chosen stack item: the top, or the one below it when
  // the top is being popped.
  reg loop_valid_reg;
  reg loop_collide_reg;
  reg loop_higher_reg;  // the stack item wins
  reg loop_keep_reg;  // the cut leaves at least a word
  reg [WORD_W-1:0] loop_words_reg;  // a - start
  reg loop_limit_positive_reg;  // a - (start + F) > 0
  reg [WORD_W-1:0] loop_limit_words_reg;
  reg loop_trim_reg;  // bytes above 4 * (a - start - F)
  reg [ITEM_BYTES_W-1:0] loop_trim_bytes_reg;

  reg loop_from_second;
  reg loop_load;
  wire [STACK_W-1:0] probe_item = loop_from_second ? cache_item_reg[1] : cache_item_reg[0];
  wire [WORD_W-1:0] probe_end = loop_from_second ? cache_end_reg[1] : cache_end_reg[0];
  wire [  FIXED_START_W-1:0] probe_fixed_start = loop_from_second ? cache_fixed_start_reg[1] :
      cache_fixed_start_reg[0];
  wire probe_valid = loop_from_second ? (cache_count_reg > CACHE_ONE) : top_valid;
  wire [FH_INDEX_W-1:0] probe_index = probe_item[ITEM_INDEX_LSB+:FH_INDEX_W];
  wire [WORD_W-1:0] probe_start = probe_item[ITEM_START_LSB+:WORD_W];
  wire [BYTES_FIXED_W-1:0] probe_bytes_fixed = probe_item[ITEM_BYTES_FIXED_LSB+:BYTES_FIXED_W];
  wire [WORD_W:0] probe_diff = {1'b0, head_span_start_reg} - {1'b0, probe_start};
  wire [FIXED_START_W:0] probe_limit_words = {2'b00, head_span_start_reg} - {1'b0, probe_fixed_start};
  wire [BYTES_FIXED_W:0] probe_trim = {1'b0, probe_bytes_fixed} - {3'b000, head_span_start_reg, 2'b00};

  // The same terms against the top alone, for a cut in the first cycle
  wire [WORD_W-1:0] top_start = top_item[ITEM_START_LSB+:WORD_W];
  wire [BYTES_FIXED_W-1:0] top_bytes_fixed = top_item[ITEM_BYTES_FIXED_LSB+:BYTES_FIXED_W];
  wire [WORD_W:0] top_diff = {1'b0, head_span_start_reg} - {1'b0, top_start};
  wire [FIXED_START_W:0] top_limit_words = {2'b00, head_span_start_reg} - {1'b0, cache_fixed_start_reg[0]};
  wire [BYTES_FIXED_W:0] top_trim = {1'b0, top_bytes_fixed} - {3'b000, head_span_start_reg, 2'b00};
  wire top_keep = ~top_diff[WORD_W] & (top_diff[WORD_W-1:0] != {WORD_W{1'b0}});
  wire top_limit_positive = ~top_limit_words[FIXED_START_W] &
      (top_limit_words[FIXED_START_W-1:0] != {FIXED_START_W{1'b0}});
  wire top_trim_any = ~top_trim[BYTES_FIXED_W] & (top_trim[BYTES_FIXED_W-1:0] != {BYTES_FIXED_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      loop_valid_reg <= 1'b0;
    end else if (loop_load) begin
      loop_valid_reg <= probe_valid;
    end
  end

  always @(posedge clk) begin
    if (loop_load) begin
      loop_collide_reg <= probe_valid & (probe_end > head_span_start_reg);
      loop_higher_reg <= probe_item[ITEM_QUIET] | (~head_quiet_reg & (probe_index <= head_index_reg));
      loop_keep_reg <= ~probe_diff[WORD_W] & (probe_diff[WORD_W-1:0] != {WORD_W{1'b0}});
      loop_words_reg <= probe_diff[WORD_W-1:0];
      loop_limit_positive_reg <= ~probe_limit_words[FIXED_START_W] &
          (probe_limit_words[FIXED_START_W-1:0] != {FIXED_START_W{1'b0}});
      loop_limit_words_reg <= probe_limit_words[WORD_W-1:0];
      loop_trim_reg <= ~probe_trim[BYTES_FIXED_W] &
          (probe_trim[BYTES_FIXED_W-1:0] != {BYTES_FIXED_W{1'b0}});
      loop_trim_bytes_reg <= probe_trim[ITEM_BYTES_W-1:0];
    end
  end

  // ENGINE CONTROL
  reg push;
  reg push_first;
  reg pop;
  reg cut;
  reg flag_top;
  reg take_head;
  reg collide_event;
  reg spill_add;
  reg [FH_INDEX_W-1:0] spill_add_index;
  reg [ITEM_BYTES_W-1:0] spill_add_bytes;
  reg occupancy_event;
  reg [1:0] occupancy_kind;
  reg flush;
  reg finish_placement;

  // A cut in the first cycle takes its terms straight from the top, and a
  // cut after pops takes them from the loop registers.
  wire cut_in_loop = state_reg == ST_LOOP;
  wire [WORD_W-1:0] cut_words = cut_in_loop ? loop_words_reg : top_diff[WORD_W-1:0];
  wire cut_limit_positive = cut_in_loop ? loop_limit_positive_reg : top_limit_positive;
  wire [WORD_W-1:0] cut_limit_words = cut_in_loop ? loop_limit_words_reg : top_limit_words[WORD_W-1:0];
  wire cut_trim = cut_in_loop ? loop_trim_reg : top_trim_any;
  wire [ITEM_BYTES_W-1:0] cut_trim_bytes = cut_in_loop ? loop_trim_bytes_reg : top_trim[ITEM_BYTES_W-1:0];

  wire [  ITEM_BYTES_W-1:0] cut_removed = ~cut_limit_positive ? top_bytes :
      (cut_trim ? cut_trim_bytes : {ITEM_BYTES_W{1'b0}});

  reg occupancy_idle;
  reg spill_idle;

  always @* begin
    state_next         = state_reg;
    push               = 1'b0;
    push_first         = 1'b0;
    pop                = 1'b0;
    cut                = 1'b0;
    flag_top           = 1'b0;
    take_head          = 1'b0;
    collide_event      = 1'b0;
    spill_add          = 1'b0;
    spill_add_index    = head_index_reg;
    spill_add_bytes    = head_bytes_reg;
    occupancy_event    = 1'b0;
    occupancy_kind     = OCC_PUSH;
    loop_load          = 1'b0;
    loop_from_second   = 1'b0;
    head_collision_set = 1'b0;
    resplit            = 1'b0;
    flush              = 1'b0;
    finish_placement   = 1'b0;

    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          state_next = ST_RUN;
        end
      end

      // The loop terms are always taken against the item below the top,
      // because the loop is entered only with the top popped.
      ST_RUN: begin
        loop_load        = 1'b1;
        loop_from_second = 1'b1;
        if (head_valid_reg && head_end_reg) begin
          state_next = ST_DRAIN;
        end else if (head_item && head_skip) begin
          take_head = 1'b1;
        end else if (head_item && !top_missing) begin
          if (run_collide && run_higher) begin
            // Dropped at once. The bytes go to the spill, which is what the
            // re-split and the drop together would leave there.
            flag_top      = 1'b1;
            take_head     = 1'b1;
            collide_event = 1'b1;
            spill_add     = ~head_quiet_reg;
          end else if (head_spill_hit && !split_ready) begin
            // Wait for the sums to take in the spill add in flight.
          end else if (run_collide && top_keep) begin
            // The top is cut short and nothing below it can reach a.
            resplit         = head_spill_hit;
            cut             = 1'b1;
            push            = 1'b1;
            push_first      = ~head_quiet_reg;
            take_head       = 1'b1;
            collide_event   = 1'b1;
            spill_add       = 1'b1;
            spill_add_index = top_index;
            spill_add_bytes = cut_removed;
            occupancy_event = 1'b1;
            occupancy_kind  = OCC_CUT_PUSH;
          end else if (run_collide) begin
            resplit            = head_spill_hit;
            pop                = 1'b1;
            collide_event      = 1'b1;
            head_collision_set = 1'b1;
            spill_add          = 1'b1;
            spill_add_index    = top_index;
            spill_add_bytes    = top_bytes;
            occupancy_event    = 1'b1;
            occupancy_kind     = OCC_POP;
            state_next         = ST_LOOP;
          end else begin
            resplit         = head_spill_hit;
            push            = 1'b1;
            push_first      = ~run_join & ~head_quiet_reg;
            take_head       = 1'b1;
            occupancy_event = 1'b1;
          end
        end
      end

      ST_LOOP: begin
        if (!loop_valid_reg) begin
          if (top_valid) begin
            loop_load = 1'b1;
          end else if (stack_empty) begin
            push            = 1'b1;
            push_first      = ~head_quiet_reg;
            take_head       = 1'b1;
            occupancy_event = 1'b1;
            state_next      = ST_RUN;
          end
        end else if (!loop_collide_reg) begin
          push            = 1'b1;
          push_first      = ~head_quiet_reg;
          take_head       = 1'b1;
          occupancy_event = 1'b1;
          state_next      = ST_RUN;
        end else if (loop_higher_reg) begin
          // The head is dropped and its bytes wait for the entry's next slot.
          flag_top      = 1'b1;
          take_head     = 1'b1;
          collide_event = 1'b1;
          spill_add     = ~head_quiet_reg;
          state_next    = ST_RUN;
        end else if (!loop_keep_reg) begin
          pop                = 1'b1;
          collide_event      = 1'b1;
          head_collision_set = 1'b1;
          spill_add          = 1'b1;
          spill_add_index    = top_index;
          spill_add_bytes    = top_bytes;
          occupancy_event    = 1'b1;
          occupancy_kind     = OCC_POP;
          loop_load          = 1'b1;
          loop_from_second   = 1'b1;
        end else begin
          cut             = 1'b1;
          push            = 1'b1;
          push_first      = ~head_quiet_reg;
          take_head       = 1'b1;
          collide_event   = 1'b1;
          spill_add       = 1'b1;
          spill_add_index = top_index;
          spill_add_bytes = cut_removed;
          occupancy_event = 1'b1;
          occupancy_kind  = OCC_CUT_PUSH;
          state_next      = ST_RUN;
        end
      end

      ST_DRAIN: begin
        if (!refill_busy) begin
          if (top_valid) begin
            flush = 1'b1;
          end else if (occupancy_idle && spill_idle && !write_valid_reg) begin
            take_head        = 1'b1;
            finish_placement = 1'b1;
            state_next       = ST_CARRY;
          end
        end
      end

      ST_CARRY: begin
        if (carry_last) begin
          state_next = ST_DONE;
        end
      end

      default: begin
        if (start) begin
          state_next = ST_RUN;
        end
      end
    endcase
  end

  assign head_take = take_head;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // CACHE UPDATE
  wire evict = push & (cache_count_reg == CACHE_FULL);
  wire refill_land = refill2_valid_reg & (refill2_position_wide + SIZE_ONE == base_reg);

  reg [STACK_W-1:0] top_updated;
  reg [STACK_W-1:0] push_item;
  reg [CACHE_COUNT_W-1:0] shifted_count;
  reg refill_insert;
  integer slot_index;

  always @* begin
    // Head as a stack item
    push_item                                      = {STACK_W{1'b0}};
    push_item[ITEM_QUIET]                          = head_quiet_reg;
    push_item[ITEM_FIRST]                          = push_first;
    push_item[ITEM_COLLISION]                      = head_collision_reg | cut;
    push_item[ITEM_INDEX_LSB+:FH_INDEX_W]          = head_index_reg;
    push_item[ITEM_SLOT_LSB+:SLOT_W]               = head_slot_reg;
    push_item[ITEM_ONU_LSB+:ONU_W]                 = head_onu_reg;
    push_item[ITEM_PROFILE_LSB+:PROFILE_W]         = head_profile_reg;
    push_item[ITEM_START_LSB+:WORD_W]              = head_start_reg;
    push_item[ITEM_WORDS_LSB+:WORD_W]              = push_words;
    push_item[ITEM_BYTES_LSB+:ITEM_BYTES_W]        = push_bytes;
    push_item[ITEM_BYTES_FIXED_LSB+:BYTES_FIXED_W] = push_bytes_fixed;

    // Top after a cut or a flag. The cut keeps
    // min(bytes, 4 * max(words - F, 0)) with the new words.
    top_updated                                    = top_item;
    if (flag_top | cut) begin
      top_updated[ITEM_COLLISION] = 1'b1;
    end
    if (cut) begin
      top_updated[ITEM_WORDS_LSB+:WORD_W] = cut_words;
      if (!cut_limit_positive) begin
        top_updated[ITEM_BYTES_LSB+:ITEM_BYTES_W] = {ITEM_BYTES_W{1'b0}};
        top_updated[ITEM_BYTES_FIXED_LSB+:BYTES_FIXED_W] = {1'b0, cache_fixed_start_reg[0], 2'b00};
      end else if (cut_trim) begin
        top_updated[ITEM_BYTES_LSB+:ITEM_BYTES_W] = {cut_limit_words, 2'b00};
        top_updated[ITEM_BYTES_FIXED_LSB+:BYTES_FIXED_W] = {2'b00, head_span_start_reg, 2'b00};
      end
    end

    for (slot_index = 0; slot_index < CACHE_DEPTH; slot_index = slot_index + 1) begin
      cache_item_next[slot_index]        = cache_item_reg[slot_index];
      cache_end_next[slot_index]         = cache_end_reg[slot_index];
      cache_fixed_start_next[slot_index] = cache_fixed_start_reg[slot_index];
    end
    cache_item_next[0] = top_updated;
    if (cut) begin
      cache_end_next[0] = head_span_start_reg;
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
      cache_end_next[0]         = push_end_word;
      cache_fixed_start_next[0] = head_fixed_start_reg;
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
  wire [BYTES_W-1:0] head_spill = spill_reg[head_index_reg[ENTRY_BITS-1:0]];

  assign spill_pending_hit = spill_nonzero_reg[head_index_reg[ENTRY_BITS-1:0]] |
      (spill_add_valid_reg & (spill_add_index_reg == head_index_reg));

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

  // RE-SPLIT SUMS
  // The sums are taken every cycle both for the head and for the item behind
  // it, so a head with a spill is split again in its first cycle unless an
  // add to its entry landed since the sums were taken.
  wire [BYTES_W-1:0] incoming_spill = spill_reg[incoming_index[ENTRY_BITS-1:0]];
  wire spill_lands_head = spill_add_valid_reg & (spill_add_index_reg == head_index_reg);
  wire spill_lands_incoming = spill_add_valid_reg & (spill_add_index_reg == incoming_index);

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
    head_total_reg <= {1'b0, head_spill} + {{(BYTES_W + 1 - ITEM_BYTES_W) {1'b0}}, head_bytes_reg};
    head_over_sum_reg <= {2'b00, head_spill} +
        {{(BYTES_W + 1 - ITEM_BYTES_W) {head_over_reg[ITEM_BYTES_W]}}, head_over_reg};
    head_round_sum_reg <= {2'b00, head_spill} + {{(BYTES_W - ITEM_BYTES_W) {1'b0}}, head_round_reg};
    incoming_total_reg <= {1'b0, incoming_spill} + {{(BYTES_W + 1 - ITEM_BYTES_W) {1'b0}}, incoming_bytes};
    incoming_over_sum_reg <= {2'b00, incoming_spill} +
        {{(BYTES_W + 1 - ITEM_BYTES_W) {incoming_over[ITEM_BYTES_W]}}, incoming_over};
    incoming_round_sum_reg <= {2'b00, incoming_spill} + {{(BYTES_W - ITEM_BYTES_W) {1'b0}}, incoming_round};
    head_sums_fresh_reg <= ~spill_lands_head & ~resplit;
    incoming_sums_fresh_reg <= ~spill_lands_incoming & ~(resplit & (head_index_reg == incoming_index));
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

  always @* begin
    split_tail = ~split_over[BYTES_W+1] & (split_over[BYTES_W:0] != {(BYTES_W + 1) {1'b0}});
  end

  // A re-split and an add never meet on one entry, because the re-split
  // waits for an add in flight to its entry.
  integer entry;
  always @(posedge clk) begin
    for (entry = 0; entry < SPILL_SLOTS; entry = entry + 1) begin
      if (start) begin
        spill_reg[entry] <= {BYTES_W{1'b0}};
      end else if (resplit && head_index_reg[ENTRY_BITS-1:0] == entry[ENTRY_BITS-1:0]) begin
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
      end else if (resplit && head_index_reg[ENTRY_BITS-1:0] == entry[ENTRY_BITS-1:0]) begin
        spill_nonzero_reg[entry] <= split_tail;
      end else if (spill_add_valid_reg && spill_add_index_reg[ENTRY_BITS-1:0] == entry[ENTRY_BITS-1:0]) begin
        spill_nonzero_reg[entry] <= 1'b1;
      end
    end
  end

  always @* begin
    spill_idle = ~spill_add_valid_reg;
  end

  // OCCUPANCY
  // Words covered by spans, kept as a running sum so the capacity is known as
  // soon as the placement ends: a push adds its span, a pop takes the popped
  // span away, a cut followed by a push moves the end by the difference.
  reg occupancy1_valid_reg;
  reg [1:0] occupancy1_kind_reg;
  reg [WORD_W-1:0] occupancy1_words_reg;
  reg [OVERHEAD_W-1:0] occupancy1_overhead_reg;
  reg [WORD_W-1:0] occupancy1_new_end_reg;
  reg [WORD_W-1:0] occupancy1_old_end_reg;
  reg occupancy2_valid_reg;
  reg occupancy2_negative_reg;
  reg [WORD_W:0] occupancy2_delta_reg;  // signed for a cut
  reg [WORD_W:0] occupancy_reg;

  wire [OVERHEAD_W-1:0] top_overhead = cfg_profile_overhead[top_profile*OVERHEAD_W+:OVERHEAD_W];
  wire [OVERHEAD_W-1:0] event_overhead = (occupancy_kind == OCC_POP) ?
      (top_first ? top_overhead : {OVERHEAD_W{1'b0}}) :
      (push_first ? head_overhead_reg : {OVERHEAD_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      occupancy1_valid_reg <= 1'b0;
      occupancy2_valid_reg <= 1'b0;
    end else begin
      occupancy1_valid_reg <= occupancy_event;
      occupancy2_valid_reg <= occupancy1_valid_reg;
    end
  end

  always @(posedge clk) begin
    occupancy1_kind_reg <= occupancy_kind;
    occupancy1_words_reg <= (occupancy_kind == OCC_POP) ? top_words : push_words;
    occupancy1_overhead_reg <= event_overhead;
    occupancy1_new_end_reg <= push_end_word;
    occupancy1_old_end_reg <= top_end;
    occupancy2_negative_reg <= occupancy1_kind_reg == OCC_POP;
    occupancy2_delta_reg    <= (occupancy1_kind_reg == OCC_CUT_PUSH) ?
        {1'b0, occupancy1_new_end_reg} - {1'b0, occupancy1_old_end_reg} :
        {1'b0, occupancy1_words_reg} + {{(WORD_W + 1 - OVERHEAD_W) {1'b0}}, occupancy1_overhead_reg};
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      occupancy_reg <= {(WORD_W + 1) {1'b0}};
    end else if (occupancy2_valid_reg) begin
      occupancy_reg <= occupancy2_negative_reg ? occupancy_reg - occupancy2_delta_reg :
          occupancy_reg + occupancy2_delta_reg;
    end
  end

  always @* begin
    occupancy_idle = ~occupancy1_valid_reg & ~occupancy2_valid_reg;
  end

  // SPILL TO CARRY
  reg                  carry_valid_reg;
  reg [FH_INDEX_W-1:0] carry_index_reg;
  reg [   BYTES_W-1:0] carry_bytes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      carry_valid_reg <= 1'b0;
    end else begin
      carry_valid_reg <= (state_reg == ST_CARRY) & spill_nonzero_reg[carry_walk_reg[ENTRY_BITS-1:0]];
    end
  end

  always @(posedge clk) begin
    if (state_reg != ST_CARRY) begin
      carry_walk_reg <= {FH_INDEX_W{1'b0}};
    end else begin
      carry_walk_reg <= carry_walk_reg + 1'b1;
    end
    carry_index_reg <= carry_walk_reg;
    carry_bytes_reg <= spill_reg[carry_walk_reg[ENTRY_BITS-1:0]];
  end

  // RESULTS
  reg              placed_reg;
  reg              collision_reg;
  reg [SIZE_W-1:0] stack_size_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      placed_reg    <= 1'b0;
      collision_reg <= 1'b0;
    end else begin
      placed_reg    <= finish_placement;
      collision_reg <= collide_event;
    end
  end

  always @(posedge clk) begin
    if (finish_placement) begin
      stack_size_reg <= base_reg;
    end
  end

  assign placed         = placed_reg;
  assign stack_size     = stack_size_reg;
  assign occupied_words = occupancy_reg[WORD_W-1:0];
  assign carry_done     = state_reg == ST_DONE;
  assign collision      = collision_reg;
  assign carry_valid    = carry_valid_reg;
  assign carry_index    = carry_index_reg;
  assign carry_bytes    = carry_bytes_reg;

  wire unused_pinned = ^{
    occupancy_reg[WORD_W],
    probe_limit_words[FIXED_START_W-1:WORD_W],
    probe_trim[BYTES_FIXED_W-1:ITEM_BYTES_W],
    top_limit_words[FIXED_START_W-1:WORD_W],
    top_trim[BYTES_FIXED_W-1:ITEM_BYTES_W],
    split_total[BYTES_W:ITEM_BYTES_W],
    split_round[BYTES_W+1:WORD_W+2],
    split_round[1:0],
    flush_slot,
    base_below
  };

endmodule
