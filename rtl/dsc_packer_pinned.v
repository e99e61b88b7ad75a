// Pinned placement of quiet windows and fronthaul grants on a stack in start order.

`include "dsc_widths.vh"
`include "dsc_packer_widths.vh"

module dsc_packer_pinned #(
    parameter integer FH_ALLOCS    = 32,
    parameter integer STACK_DEPTH  = 516,
    parameter integer CACHE_DEPTH  = 4,
    parameter integer ONUS         = 128,
    parameter integer WAVELENGTHS  = 4,
    parameter integer SPILL_COPIES = 4
) (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire [SPILL_COPIES-1:0] spill_start,  // copies of start for the spill table

    // Active configuration
    input wire [FH_ALLOCS*`DSC_WORD_W-1:0] cfg_fh_fixed_words,
    input wire [`DSC_PROFILES*`DSC_OVERHEAD_W-1:0] cfg_profile_overhead,
    input wire [`DSC_QUIET_WINDOWS-1:0] cfg_quiet_enable,
    input wire [`DSC_QUIET_WINDOWS*`DSC_WORD_W-1:0] cfg_quiet_start,
    input wire [`DSC_QUIET_WINDOWS*`DSC_WORD_W-1:0] cfg_quiet_length,
    input wire [`DSC_QUIET_WINDOWS*`DSC_WAVELENGTH_W-1:0] cfg_quiet_wavelength,
    input wire [ONUS-1:0] cfg_onu_moving,

    // Blackout end of each ONU
    input wire                        pin_hold,
    input wire [ONUS*`DSC_WORD_W-1:0] blackout_end,

    // Pinned items in start-word order
    input  wire                         s_pin_valid,
    output wire                         s_pin_ready,
    input  wire                         s_pin_end,
    input  wire [  `DSC_FH_INDEX_W-1:0] s_pin_index,
    input  wire [      `DSC_SLOT_W-1:0] s_pin_slot,
    input  wire [      `DSC_WORD_W-1:0] s_pin_start,
    input  wire [      `DSC_WORD_W-1:0] s_pin_words,
    input  wire [      `DSC_WORD_W-1:0] s_pin_cap,
    input  wire [     `DSC_BYTES_W-1:0] s_pin_bytes,
    input  wire [       `DSC_ONU_W-1:0] s_pin_onu,
    input  wire [   `DSC_PROFILE_W-1:0] s_pin_profile,
    input  wire [`DSC_WAVELENGTH_W-1:0] s_pin_wavelength,

    // Stack list RAM
    output wire                           stack_read_enable,
    output wire [$clog2(STACK_DEPTH)-1:0] stack_read_address,
    input  wire [`DSC_PACKER_STACK_W-1:0] stack_read_data,
    output wire                           stack_write_enable,
    output wire [$clog2(STACK_DEPTH)-1:0] stack_write_address,
    output wire [`DSC_PACKER_STACK_W-1:0] stack_write_data,

    // Result
    output wire placed,  // pulse, stack complete in RAM
    output wire placed_fill,  // copy of placed for the fill
    output wire [$clog2(STACK_DEPTH+1)-1:0] stack_size,
    output wire [WAVELENGTHS*$clog2(
STACK_DEPTH+1
)-1:0] section_base,  // first item of each wavelength
    output wire [WAVELENGTHS*`DSC_WORD_W-1:0] occupied_words,
    output wire carry_done,
    output wire collision,
    output wire blackout_drop,

    // Spill of each entry to its carry
    output wire                       carry_valid,
    output wire [`DSC_FH_INDEX_W-1:0] carry_index,
    output wire [   `DSC_BYTES_W-1:0] carry_bytes
);

  `include "dsc_defs.vh"
  `include "dsc_packer_fields.vh"

  localparam integer SIZE_W = $clog2(STACK_DEPTH + 1);

  localparam [1:0] OCC_POP = 2'd1;
  localparam [1:0] OCC_CUT_PUSH = 2'd2;

  wire                     carry_last;
  wire                     carry_run;
  wire                     refill_allowed;
  wire                     in_loop;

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
  wire                     incoming_load;
  wire [   FH_INDEX_W-1:0] incoming_next_index;
  wire [ WAVELENGTH_W-1:0] next_wavelength;
  wire                     next_blackout;

  dsc_packer_head #(
      .FH_ALLOCS  (FH_ALLOCS),
      .ONUS       (ONUS),
      .WAVELENGTHS(WAVELENGTHS)
  ) head (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start                (start),
      .cfg_fh_fixed_words   (cfg_fh_fixed_words),
      .cfg_profile_overhead (cfg_profile_overhead),
      .cfg_quiet_enable     (cfg_quiet_enable),
      .cfg_quiet_start      (cfg_quiet_start),
      .cfg_quiet_length     (cfg_quiet_length),
      .cfg_quiet_wavelength (cfg_quiet_wavelength),
      .cfg_onu_moving       (cfg_onu_moving),
      .pin_hold             (pin_hold),
      .blackout_end         (blackout_end),
      .s_pin_valid          (s_pin_valid),
      .s_pin_ready          (s_pin_ready),
      .s_pin_end            (s_pin_end),
      .s_pin_index          (s_pin_index),
      .s_pin_slot           (s_pin_slot),
      .s_pin_start          (s_pin_start),
      .s_pin_words          (s_pin_words),
      .s_pin_cap            (s_pin_cap),
      .s_pin_bytes          (s_pin_bytes),
      .s_pin_onu            (s_pin_onu),
      .s_pin_profile        (s_pin_profile),
      .s_pin_wavelength     (s_pin_wavelength),
      .m_head_valid         (next_valid),
      .m_head_ready         (head_load),
      .m_head_end           (next_end),
      .m_head_quiet         (next_quiet),
      .m_head_index         (next_index),
      .m_head_slot          (next_slot),
      .m_head_onu           (next_onu),
      .m_head_profile       (next_profile),
      .m_head_wavelength    (next_wavelength),
      .m_head_blackout      (next_blackout),
      .m_head_start         (next_start),
      .m_head_span_start    (next_span_start),
      .m_head_words         (next_words),
      .m_head_bytes         (next_bytes),
      .m_head_end_word      (next_end_word),
      .m_head_fixed_start   (next_fixed_start),
      .m_head_bytes_fixed   (next_bytes_fixed),
      .m_head_overhead      (next_overhead),
      .m_head_cap           (next_cap),
      .m_head_covers        (next_covers),
      .m_head_limit         (next_limit),
      .m_head_over          (next_over),
      .m_head_round         (next_round),
      .m_head_pin_index     (incoming_index),
      .m_head_pin_bytes     (incoming_bytes),
      .m_head_pin_over      (incoming_over),
      .m_head_pin_round     (incoming_round),
      .m_head_pin_load      (incoming_load),
      .m_head_pin_next_index(incoming_next_index)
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
  reg [WAVELENGTH_W-1:0] head_wavelength_reg;
  reg head_blackout_reg;

  wire head_take;

  assign head_load = ~head_valid_reg | head_take;

  // Re-split results
  wire split_tail;  // bytes beyond the limit remain
  wire resplit;
  wire [BYTES_W:0] split_total;  // bytes + spill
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

  wire head_collision_set;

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
      head_wavelength_reg  <= next_wavelength;
      head_blackout_reg    <= next_blackout;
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
  // The top CACHE_DEPTH items live in flops, the rest in the list RAM.
  wire top_valid;
  wire [STACK_W-1:0] top_item;
  wire [WORD_W-1:0] top_end;
  wire [FIXED_START_W-1:0] top_fixed_start;
  wire second_valid;
  wire [STACK_W-1:0] second_item;
  wire [WORD_W-1:0] second_end;
  wire [FIXED_START_W-1:0] second_fixed_start;
  wire stack_empty;
  wire refill_busy;
  wire write_pending;
  wire [SIZE_W-1:0] base;
  wire top_missing = ~top_valid & ~stack_empty;

  wire top_quiet = top_item[ITEM_QUIET];
  wire top_first = top_item[ITEM_FIRST];
  wire [FH_INDEX_W-1:0] top_index = top_item[ITEM_INDEX_LSB+:FH_INDEX_W];
  wire [ONU_W-1:0] top_onu = top_item[ITEM_ONU_LSB+:ONU_W];
  wire [PROFILE_W-1:0] top_profile = top_item[ITEM_PROFILE_LSB+:PROFILE_W];
  wire [WORD_W-1:0] top_words = top_item[ITEM_WORDS_LSB+:WORD_W];
  wire [ITEM_BYTES_W-1:0] top_bytes = top_item[ITEM_BYTES_LSB+:ITEM_BYTES_W];
  wire [WAVELENGTH_W-1:0] top_wavelength = top_item[ITEM_WAVELENGTH_LSB+:WAVELENGTH_W];

  // An item of an earlier wavelength is no top for the head, which starts a
  // timeline of its own.
  wire top_same = top_valid & (top_wavelength == head_wavelength_reg);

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
  wire run_join = ~head_quiet_reg & top_same & ~top_quiet & (top_onu == head_onu_reg) &
      (top_end == head_start_reg);
  wire run_collide = top_same & ~run_join & (top_end > head_span_start_reg);
  wire head_blacked_out = ~head_quiet_reg & head_blackout_reg;
  wire run_higher = top_quiet | (~head_quiet_reg & (top_index <= head_index_reg));

  // Loop terms against a chosen stack item: the top, or the one below it when
  // the top is being popped. A cut in the first cycle takes its terms
  // straight from the top, and a cut after pops takes them from the loop.
  wire loop_from_second;
  wire loop_load;
  wire loop_valid;
  wire loop_collide;
  wire loop_higher;
  wire loop_keep;
  wire top_keep;
  wire [WORD_W-1:0] cut_words;
  wire cut_limit_positive;
  wire [WORD_W-1:0] cut_limit_words;
  wire cut_trim;
  wire [ITEM_BYTES_W-1:0] cut_trim_bytes;

  dsc_packer_terms terms (
      .clk               (clk),
      .rst_n             (rst_n),
      .head_quiet        (head_quiet_reg),
      .head_index        (head_index_reg),
      .head_wavelength   (head_wavelength_reg),
      .head_span_start   (head_span_start_reg),
      .top_valid         (top_valid),
      .top_item          (top_item),
      .top_end           (top_end),
      .top_fixed_start   (top_fixed_start),
      .second_valid      (second_valid),
      .second_item       (second_item),
      .second_end        (second_end),
      .second_fixed_start(second_fixed_start),
      .loop_load         (loop_load),
      .loop_from_second  (loop_from_second),
      .loop_valid        (loop_valid),
      .loop_collide      (loop_collide),
      .loop_higher       (loop_higher),
      .loop_keep         (loop_keep),
      .cut_in_loop       (in_loop),
      .top_keep          (top_keep),
      .cut_words         (cut_words),
      .cut_limit_positive(cut_limit_positive),
      .cut_limit_words   (cut_limit_words),
      .cut_trim          (cut_trim),
      .cut_trim_bytes    (cut_trim_bytes)
  );

  // ENGINE CONTROL
  wire take_head;
  wire push;
  wire push_first;
  wire pop;
  wire cut;
  wire flag_top;
  wire flush;
  wire spill_add;
  wire [FH_INDEX_W-1:0] spill_add_index;
  wire [ITEM_BYTES_W-1:0] spill_add_bytes;
  wire occupancy_event;
  wire [1:0] occupancy_kind;
  wire occupancy_idle;
  wire spill_idle;

  wire [ITEM_BYTES_W-1:0] cut_removed = ~cut_limit_positive ? top_bytes :
      (cut_trim ? cut_trim_bytes : {ITEM_BYTES_W{1'b0}});

  dsc_packer_engine #(
      .STACK_DEPTH(STACK_DEPTH),
      .WAVELENGTHS(WAVELENGTHS)
  ) engine (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (start),
      .head_valid        (head_valid_reg),
      .head_end          (head_end_reg),
      .head_quiet        (head_quiet_reg),
      .head_item         (head_item),
      .head_skip         (head_skip),
      .head_blacked_out  (head_blacked_out),
      .head_spill_hit    (head_spill_hit),
      .head_index        (head_index_reg),
      .head_bytes        (head_bytes_reg),
      .head_wavelength   (head_wavelength_reg),
      .split_ready       (split_ready),
      .top_valid         (top_valid),
      .top_missing       (top_missing),
      .top_index         (top_index),
      .top_bytes         (top_bytes),
      .stack_empty       (stack_empty),
      .run_join          (run_join),
      .run_collide       (run_collide),
      .run_higher        (run_higher),
      .top_keep          (top_keep),
      .loop_valid        (loop_valid),
      .loop_collide      (loop_collide),
      .loop_higher       (loop_higher),
      .loop_keep         (loop_keep),
      .cut_removed       (cut_removed),
      .refill_busy       (refill_busy),
      .write_pending     (write_pending),
      .occupancy_idle    (occupancy_idle),
      .spill_idle        (spill_idle),
      .carry_last        (carry_last),
      .refill_allowed    (refill_allowed),
      .in_loop           (in_loop),
      .carry_run         (carry_run),
      .carry_done        (carry_done),
      .take_head         (take_head),
      .resplit           (resplit),
      .head_collision_set(head_collision_set),
      .push              (push),
      .push_first        (push_first),
      .pop               (pop),
      .cut               (cut),
      .flag_top          (flag_top),
      .flush             (flush),
      .loop_load         (loop_load),
      .loop_from_second  (loop_from_second),
      .spill_add         (spill_add),
      .spill_add_index   (spill_add_index),
      .spill_add_bytes   (spill_add_bytes),
      .occupancy_event   (occupancy_event),
      .occupancy_kind    (occupancy_kind),
      .base              (base),
      .placed            (placed),
      .placed_fill       (placed_fill),
      .stack_size        (stack_size),
      .section_base      (section_base),
      .collision         (collision),
      .blackout_drop     (blackout_drop)
  );

  assign head_take = take_head;

  // ITEM UPDATES
  reg [STACK_W-1:0] top_updated;
  reg [STACK_W-1:0] push_item;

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
    push_item[ITEM_WAVELENGTH_LSB+:WAVELENGTH_W]   = head_wavelength_reg;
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
        top_updated[ITEM_BYTES_FIXED_LSB+:BYTES_FIXED_W] = {1'b0, top_fixed_start, 2'b00};
      end else if (cut_trim) begin
        top_updated[ITEM_BYTES_LSB+:ITEM_BYTES_W] = {cut_limit_words, 2'b00};
        top_updated[ITEM_BYTES_FIXED_LSB+:BYTES_FIXED_W] = {2'b00, head_span_start_reg, 2'b00};
      end
    end
  end

  dsc_packer_cache #(
      .FH_ALLOCS  (FH_ALLOCS),
      .STACK_DEPTH(STACK_DEPTH),
      .CACHE_DEPTH(CACHE_DEPTH)
  ) cache (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (start),
      .cfg_fh_fixed_words (cfg_fh_fixed_words),
      .refill_allowed     (refill_allowed),
      .push               (push),
      .pop                (pop),
      .flush              (flush),
      .cut                (cut),
      .push_item          (push_item),
      .push_end           (push_end_word),
      .push_fixed_start   (head_fixed_start_reg),
      .top_updated        (top_updated),
      .cut_end            (head_span_start_reg),
      .top_valid          (top_valid),
      .top_item           (top_item),
      .top_end            (top_end),
      .top_fixed_start    (top_fixed_start),
      .second_valid       (second_valid),
      .second_item        (second_item),
      .second_end         (second_end),
      .second_fixed_start (second_fixed_start),
      .stack_empty        (stack_empty),
      .refill_busy        (refill_busy),
      .write_pending      (write_pending),
      .base               (base),
      .stack_read_enable  (stack_read_enable),
      .stack_read_address (stack_read_address),
      .stack_read_data    (stack_read_data),
      .stack_write_enable (stack_write_enable),
      .stack_write_address(stack_write_address),
      .stack_write_data   (stack_write_data)
  );

  // SPILL
  dsc_packer_spill #(
      .FH_ALLOCS   (FH_ALLOCS),
      .CLEAR_COPIES(SPILL_COPIES)
  ) spill (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (start),
      .clear_start        (spill_start),
      .spill_add          (spill_add),
      .spill_add_index    (spill_add_index),
      .spill_add_bytes    (spill_add_bytes),
      .head_load          (head_load),
      .head_index         (head_index_reg),
      .head_bytes         (head_bytes_reg),
      .head_over          (head_over_reg),
      .head_round         (head_round_reg),
      .incoming_index     (incoming_index),
      .incoming_bytes     (incoming_bytes),
      .incoming_over      (incoming_over),
      .incoming_round     (incoming_round),
      .incoming_load      (incoming_load),
      .incoming_next_index(incoming_next_index),
      .resplit            (resplit),
      .spill_pending_hit  (spill_pending_hit),
      .split_ready        (split_ready),
      .split_tail         (split_tail),
      .split_total        (split_total),
      .split_round        (split_round),
      .spill_idle         (spill_idle),
      .carry_run          (carry_run),
      .carry_last         (carry_last),
      .carry_valid        (carry_valid),
      .carry_index        (carry_index),
      .carry_bytes        (carry_bytes)
  );

  // OCCUPANCY
  wire [OVERHEAD_W-1:0] top_overhead = cfg_profile_overhead[top_profile*OVERHEAD_W+:OVERHEAD_W];
  wire [OVERHEAD_W-1:0] event_overhead = (occupancy_kind == OCC_POP) ?
      (top_first ? top_overhead : {OVERHEAD_W{1'b0}}) :
      (push_first ? head_overhead_reg : {OVERHEAD_W{1'b0}});

  dsc_packer_occupancy #(
      .WAVELENGTHS(WAVELENGTHS)
  ) occupancy (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .event_valid     (occupancy_event),
      .event_pop       (occupancy_kind == OCC_POP),
      .event_cut       (occupancy_kind == OCC_CUT_PUSH),
      .event_wavelength(head_wavelength_reg),
      .event_words     ((occupancy_kind == OCC_POP) ? top_words : push_words),
      .event_overhead  (event_overhead),
      .new_end         (push_end_word),
      .old_end         (top_end),
      .occupied_words  (occupied_words),
      .idle            (occupancy_idle)
  );

  wire unused_pinned = ^{
    split_total[BYTES_W:ITEM_BYTES_W],
    split_round[BYTES_W+1:WORD_W+2],
    split_round[1:0]
  };

endmodule
