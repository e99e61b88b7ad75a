// Ledger exposure of sent frames: tag bytes and marks per slot, and outcome matching and credit.

`include "dsc_widths.vh"
`include "dsc_ledger_widths.vh"

module dsc_ledger_exposure #(
    parameter integer FH_ALLOCS = 32,
    parameter integer MAX_SPLITS = 16,
    parameter integer OUTCOME_FRAMES = 4
) (
    input wire clk,
    input wire rst_n,

    // Outcomes
    input wire                      outcome_valid,
    input wire [  `DSC_INDEX_W-1:0] outcome_index,
    input wire [`DSC_TAG_SUB_W-1:0] outcome_slot,
    input wire [  `DSC_FRAME_W-1:0] outcome_frame,
    input wire                      outcome_received,
    input wire [   `DSC_WORD_W-1:0] outcome_used,
    input wire [  `DSC_FRAME_W-1:0] current_frame,

    input wire [FH_ALLOCS-1:0] generation_flush,

    // Slot of the list being sent, whose entries cannot close yet
    input wire                                list_open,
    input wire [$clog2(OUTCOME_FRAMES+1)-1:0] list_slot,

    // Commands, at most one of them per cycle besides copy
    input wire allocate_valid,
    input wire [$clog2(OUTCOME_FRAMES+1)-1:0] allocate_slot,
    input wire [`DSC_FRAME_W-1:0] allocate_frame,
    input wire closing_valid,
    input wire [$clog2(OUTCOME_FRAMES+1)-1:0] closing_slot,
    input wire first_valid,
    input wire [$clog2(OUTCOME_FRAMES+1)-1:0] first_slot,
    input wire [FH_ALLOCS-1:0] first_select,
    input wire [`DSC_LEDGER_FRAME_BYTES_W-1:0] first_bytes,
    input wire first_stale,
    input wire copy_valid,
    input wire [$clog2(OUTCOME_FRAMES+1)-1:0] copy_slot,
    input wire [`DSC_FH_INDEX_W-1:0] copy_index,
    input wire [`DSC_SLOT_W-1:0] copy_tag,
    input wire [`DSC_LEDGER_FRAME_BYTES_W-1:0] copy_bytes,
    input wire add_valid,
    input wire [(OUTCOME_FRAMES+1)*FH_ALLOCS-1:0] add_select,  // slot s entry i at s * FH_ALLOCS + i
    input wire add_live,  // the slot still holds the frame
    input wire [FH_ALLOCS-1:0] add_mask,
    input wire [FH_ALLOCS*`DSC_LEDGER_FRAME_BYTES_W-1:0] add_bytes,
    input wire [FH_ALLOCS-1:0] add_stale,
    input wire check_valid,
    input wire [$clog2(OUTCOME_FRAMES+1)-1:0] check_slot,
    input wire close_valid,
    input wire [$clog2(OUTCOME_FRAMES+1)-1:0] close_slot,
    input wire close_quiet,  // an eviction or a stop, which flushes every open entry

    // Slot table
    output wire [   OUTCOME_FRAMES:0] slot_valid,
    output wire [(OUTCOME_FRAMES+1)*`DSC_FRAME_W-1:0] slot_frame,
    output wire [   OUTCOME_FRAMES:0] slot_closing,

    // Bytes leaving the exposure through a command, in the command's cycle
    output reg [FH_ALLOCS*`DSC_LEDGER_FRAME_BYTES_W-1:0] move_backlog,
    output reg [FH_ALLOCS*`DSC_LEDGER_FRAME_BYTES_W-1:0] move_flush,
    output reg [   FH_ALLOCS-1:0] timeout_mask,

    // Outcome results, one cycle after the exposure changed
    output wire                                 delivered_valid,
    output wire [          `DSC_FH_INDEX_W-1:0] delivered_index,
    output wire [                FH_ALLOCS-1:0] delivered_select,  // of closures too
    output wire [`DSC_LEDGER_FRAME_BYTES_W-1:0] delivered_bytes,
    output wire                                 closed_valid,
    output wire [          `DSC_FH_INDEX_W-1:0] closed_index,
    output wire [`DSC_LEDGER_FRAME_BYTES_W-1:0] closed_bytes,
    output wire                                 closed_flush,
    output wire                                 event_duplicate,
    output wire                                 event_stale,
    output wire                                 event_unknown,

    // Outcome pipeline occupancy
    output wire                                outcome_busy,
    output wire [            OUTCOME_FRAMES:0] outcome_slot_busy,
    output wire                                commit_valid,
    output wire [$clog2(OUTCOME_FRAMES+1)-1:0] commit_slot,
    output wire [               FH_ALLOCS-1:0] commit_select,

    // Places, slot s entry i at (s * FH_ALLOCS + i)
    output wire [(OUTCOME_FRAMES+1)*FH_ALLOCS*`DSC_LEDGER_FRAME_BYTES_W-1:0] remaining,
    output wire [   (OUTCOME_FRAMES+1)*FH_ALLOCS-1:0] open
);

  `include "dsc_defs.vh"

  // SIZES
  localparam integer SLOTS = OUTCOME_FRAMES + 1;
  localparam integer SLOT_INDEX_W = $clog2(SLOTS);
  localparam integer ENTRY_W = (FH_ALLOCS > 1) ? $clog2(FH_ALLOCS) : 1;
  localparam integer TAG_SLOT_W = (MAX_SPLITS > 1) ? $clog2(MAX_SPLITS) : 1;
  localparam integer FRAME_BYTES_W = `DSC_LEDGER_FRAME_BYTES_W;
  localparam integer HALF_W = FRAME_W / 2;
  localparam integer TABLE_DEPTH = SLOTS << (ENTRY_W + TAG_SLOT_W);
  localparam integer ROW_W = 1 + 2 * MAX_SPLITS + FRAME_BYTES_W;  // stale, received, sent, bytes
  localparam integer TABLE_ADDRESS_W = $clog2(TABLE_DEPTH);
  localparam [INDEX_W-1:0] ENTRY_LIMIT = FH_ALLOCS[INDEX_W-1:0];
  localparam [TAG_SUB_W-1:0] TAG_LIMIT = MAX_SPLITS[TAG_SUB_W-1:0];
  localparam [MAX_SPLITS-1:0] ONE_TAG = 1;
  localparam [FRAME_W-1:0] AGE_LIMIT = OUTCOME_FRAMES;

  // OUTCOME CLASSES
  localparam [1:0] CLASS_MATCH = 2'd0;
  localparam [1:0] CLASS_STALE = 2'd1;
  localparam [1:0] CLASS_UNKNOWN = 2'd2;

  integer               s;
  integer               i;

  // tag slot bits above MAX_SPLITS, present only in the small build
  wire                  unused_copy_tag = &{1'b0, copy_tag};

  // SLOT TABLE
  reg     [  SLOTS-1:0] slot_valid_reg;
  reg     [  SLOTS-1:0] slot_closing_reg;
  reg     [FRAME_W-1:0] slot_frame_reg                      [0:SLOTS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg   <= {SLOTS{1'b0}};
      slot_closing_reg <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_frame_reg[s] <= 32'd0;
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (allocate_valid && allocate_slot == s[SLOT_INDEX_W-1:0]) begin
          slot_valid_reg[s]   <= 1'b1;
          slot_closing_reg[s] <= 1'b0;
          slot_frame_reg[s]   <= allocate_frame;
        end
        if (closing_valid && closing_slot == s[SLOT_INDEX_W-1:0]) begin
          slot_closing_reg[s] <= 1'b1;
        end
        if (close_valid && close_slot == s[SLOT_INDEX_W-1:0]) begin
          slot_valid_reg[s]   <= 1'b0;
          slot_closing_reg[s] <= 1'b0;
        end
      end
    end
  end

  // OUTCOME STAGE 1: slot match, sent marks and tag bytes read
  // The sent mark of the tag is taken from every slot here, and the slot
  // that matched picks its mark in the next stage, so the frame compare and
  // the mark select do not follow each other. The marks are picked through
  // one-hot selects of entry and tag registered with the outcome, the tag
  // select once per slot, so that no index bit drives every mark multiplexer.
  reg                                   x1_valid_reg;
  reg  [                FH_INDEX_W-1:0] x1_index_reg;
  reg  [                 TAG_SUB_W-1:0] x1_tag_reg;
  reg  [                   FRAME_W-1:0] x1_frame_reg;
  reg  [                   FRAME_W-1:0] x1_current_reg;
  reg                                   x1_received_reg;
  reg  [                    WORD_W-1:0] x1_used_reg;
  reg  [                 FH_ALLOCS-1:0] x1_entry_select_reg;
  (* keep *)reg  [          SLOTS*MAX_SPLITS-1:0] x1_tag_select_reg;

  wire [SLOTS*FH_ALLOCS*MAX_SPLITS-1:0] sent_flat;
  wire [SLOTS*FH_ALLOCS*MAX_SPLITS-1:0] received_flat;
  wire [           SLOTS*FH_ALLOCS-1:0] stale_flat;

  reg  [                     SLOTS-1:0] x1_match;
  reg                                   x1_hit;
  reg  [              SLOT_INDEX_W-1:0] x1_slot;
  reg  [                     SLOTS-1:0] x1_sent;
  reg  [                 FH_ALLOCS-1:0] x1_entry_marks;

  wire                                  x1_tag_ok = (x1_tag_reg < TAG_LIMIT);
  wire [                TAG_SLOT_W-1:0] x1_tag_slot = x1_tag_reg[TAG_SLOT_W-1:0];

  always @* begin
    x1_hit = 1'b0;
    x1_slot = {SLOT_INDEX_W{1'b0}};
    x1_sent = {SLOTS{1'b0}};
    x1_entry_marks = {FH_ALLOCS{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      x1_match[s] = slot_valid_reg[s] && !slot_closing_reg[s] && slot_frame_reg[s] == x1_frame_reg;
    end
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (x1_match[s]) begin
        x1_hit  = 1'b1;
        x1_slot = s[SLOT_INDEX_W-1:0];
      end
    end
    for (s = 0; s < SLOTS; s = s + 1) begin
      for (i = 0; i < FH_ALLOCS; i = i + 1) begin
        x1_entry_marks[i] = |(sent_flat[(s*FH_ALLOCS+i)*MAX_SPLITS+:MAX_SPLITS] &
            x1_tag_select_reg[s*MAX_SPLITS+:MAX_SPLITS]);
      end
      x1_sent[s] = |(x1_entry_marks & x1_entry_select_reg);
    end
  end

  wire x1_read = rst_n & x1_valid_reg & x1_hit & x1_tag_ok;
  // the age n - f in halves, the high half in the next stage
  wire [HALF_W:0] x1_age_low = {1'b0, x1_current_reg[HALF_W-1:0]} -
      {1'b0, x1_frame_reg[HALF_W-1:0]};
  wire [TABLE_ADDRESS_W-1:0] x1_address = {x1_slot, x1_index_reg[ENTRY_W-1:0], x1_tag_slot};

  always @(posedge clk) begin
    if (!rst_n) begin
      x1_valid_reg <= 1'b0;
    end else begin
      x1_valid_reg <= outcome_valid && (outcome_index < ENTRY_LIMIT);
    end
  end

  always @(posedge clk) begin
    x1_index_reg    <= outcome_index[FH_INDEX_W-1:0];
    x1_tag_reg      <= outcome_slot;
    x1_frame_reg    <= outcome_frame;
    x1_current_reg  <= current_frame;
    x1_received_reg <= outcome_received;
    x1_used_reg     <= outcome_used;
    for (i = 0; i < FH_ALLOCS; i = i + 1) begin
      x1_entry_select_reg[i] <= outcome_index == i[INDEX_W-1:0];
    end
    for (s = 0; s < SLOTS; s = s + 1) begin
      for (i = 0; i < MAX_SPLITS; i = i + 1) begin
        x1_tag_select_reg[s*MAX_SPLITS+i] <= outcome_slot == i[TAG_SUB_W-1:0];
      end
    end
  end

  // OUTCOME STAGE 2: class
  reg x2_valid_reg;
  reg [FH_INDEX_W-1:0] x2_index_reg;
  reg [TAG_SLOT_W-1:0] x2_tag_reg;
  reg [SLOT_INDEX_W-1:0] x2_slot_reg;
  reg x2_hit_reg;
  reg x2_tag_ok_reg;
  reg [SLOTS-1:0] x2_sent_reg;
  reg [HALF_W:0] x2_age_low_reg;  // borrow on top
  reg [HALF_W-1:0] x2_current_high_reg;
  reg [HALF_W-1:0] x2_frame_high_reg;
  reg x2_received_reg;
  reg [WORD_W-1:0] x2_used_reg;

  reg x2_sent;

  always @* begin
    x2_sent = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (x2_slot_reg == s[SLOT_INDEX_W-1:0]) x2_sent = x2_sent_reg[s];
    end
  end

  // A frame after the current one counts as never sent, not as stale.
  wire [HALF_W-1:0] x2_age_high = x2_current_high_reg - x2_frame_high_reg -
      {{(HALF_W - 1) {1'b0}}, x2_age_low_reg[HALF_W]};
  wire [FRAME_W-1:0] x2_age = {x2_age_high, x2_age_low_reg[HALF_W-1:0]};
  wire x2_known = x2_tag_ok_reg & x2_sent;
  wire x2_too_old = !x2_age[FRAME_W-1] && (x2_age > AGE_LIMIT);
  wire [1:0] x2_class = !x2_hit_reg ? (x2_too_old ? CLASS_STALE : CLASS_UNKNOWN) :
      (x2_known ? CLASS_MATCH : CLASS_UNKNOWN);

  always @(posedge clk) begin
    if (!rst_n) begin
      x2_valid_reg <= 1'b0;
    end else begin
      x2_valid_reg <= x1_valid_reg;
    end
  end

  always @(posedge clk) begin
    x2_index_reg        <= x1_index_reg;
    x2_tag_reg          <= x1_tag_slot;
    x2_slot_reg         <= x1_slot;
    x2_hit_reg          <= x1_hit;
    x2_tag_ok_reg       <= x1_tag_ok;
    x2_sent_reg         <= x1_sent;
    x2_age_low_reg      <= x1_age_low;
    x2_current_high_reg <= x1_current_reg[FRAME_W-1:HALF_W];
    x2_frame_high_reg   <= x1_frame_reg[FRAME_W-1:HALF_W];
    x2_received_reg     <= x1_received_reg;
    x2_used_reg         <= x1_used_reg;
  end

  // OUTCOME STAGE 3: duplicate check, credit and exposure update
  reg x3_valid_reg;
  reg [1:0] x3_class_reg;
  reg [FH_INDEX_W-1:0] x3_index_reg;
  reg [FH_ALLOCS-1:0] x3_select_reg;  // the index again, one-hot
  reg [SLOTS*FH_ALLOCS-1:0] x3_row_select_reg;  // slot and index, one-hot
  reg [TAG_SLOT_W-1:0] x3_tag_reg;
  reg [SLOT_INDEX_W-1:0] x3_slot_reg;
  reg x3_received_reg;
  reg [WORD_W-1:0] x3_used_reg;

  wire [FRAME_BYTES_W-1:0] tag_bytes;
  wire [SLOTS*FH_ALLOCS*FRAME_BYTES_W-1:0] remaining_flat;
  wire [SLOTS*FH_ALLOCS-1:0] open_flat;

  // The row is read through an AND-OR tree under a one-hot select of slot
  // and entry, which keeps the wide read off the stage's binary index.
  reg [ROW_W-1:0] x3_row;

  always @* begin
    x3_row = {ROW_W{1'b0}};
    for (i = 0; i < SLOTS * FH_ALLOCS; i = i + 1) begin
      x3_row = x3_row | ({
        stale_flat[i],
        received_flat[i*MAX_SPLITS+:MAX_SPLITS],
        sent_flat[i*MAX_SPLITS+:MAX_SPLITS],
        remaining_flat[i*FRAME_BYTES_W+:FRAME_BYTES_W]
      } & {ROW_W{x3_row_select_reg[i]}});
    end
  end

  wire [FRAME_BYTES_W-1:0] x3_remaining = x3_row[FRAME_BYTES_W-1:0];
  wire [MAX_SPLITS-1:0] x3_sent_row = x3_row[FRAME_BYTES_W+:MAX_SPLITS];
  wire [MAX_SPLITS-1:0] x3_received_row = x3_row[FRAME_BYTES_W+MAX_SPLITS+:MAX_SPLITS];
  wire x3_stale = x3_row[ROW_W-1];

  wire [MAX_SPLITS-1:0] x3_tag_mask = ONE_TAG << x3_tag_reg;
  wire x3_duplicate = |(x3_received_row & x3_tag_mask);
  wire x3_candidate = x3_valid_reg && (x3_class_reg == CLASS_MATCH);
  wire x3_commit = x3_candidate & ~x3_duplicate;

  // The credit is min(4 * USED, tag bytes, remaining). Both differences from
  // the remaining bytes are formed at once and the borrows pick the result,
  // so the stage holds one subtraction.
  wire [FRAME_BYTES_W-1:0] used_bytes = {x3_used_reg, 2'b00};
  wire used_within_tag = (used_bytes <= tag_bytes);
  wire [FRAME_BYTES_W:0] left_after_used = {1'b0, x3_remaining} - {1'b0, used_bytes};
  wire [FRAME_BYTES_W:0] left_after_tag = {1'b0, x3_remaining} - {1'b0, tag_bytes};
  wire [FRAME_BYTES_W:0] left_after = used_within_tag ? left_after_used : left_after_tag;
  wire left_borrow = left_after[FRAME_BYTES_W];

  reg [FRAME_BYTES_W-1:0] x3_credit;
  reg [FRAME_BYTES_W-1:0] x3_left;

  always @* begin
    if (!x3_received_reg) begin
      x3_credit = {FRAME_BYTES_W{1'b0}};
      x3_left   = x3_remaining;
    end else if (left_borrow) begin
      x3_credit = x3_remaining;
      x3_left   = {FRAME_BYTES_W{1'b0}};
    end else begin
      x3_credit = used_within_tag ? used_bytes : tag_bytes;
      x3_left   = left_after[FRAME_BYTES_W-1:0];
    end
  end

  wire x3_all_received = ~|(x3_sent_row & ~x3_received_row & ~x3_tag_mask);
  wire x3_list_done = !(list_open && list_slot == x3_slot_reg);
  wire x3_close = x3_commit & x3_all_received & x3_list_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      x3_valid_reg <= 1'b0;
    end else begin
      x3_valid_reg <= x2_valid_reg;
    end
  end

  always @(posedge clk) begin
    x3_class_reg <= x2_class;
    x3_index_reg <= x2_index_reg;
    for (i = 0; i < FH_ALLOCS; i = i + 1) begin
      x3_select_reg[i] <= x2_index_reg == i[FH_INDEX_W-1:0];
      for (s = 0; s < SLOTS; s = s + 1) begin
        x3_row_select_reg[s*FH_ALLOCS+i] <= x2_slot_reg == s[SLOT_INDEX_W-1:0] &&
            x2_index_reg == i[FH_INDEX_W-1:0];
      end
    end
    x3_tag_reg      <= x2_tag_reg;
    x3_slot_reg     <= x2_slot_reg;
    x3_received_reg <= x2_received_reg;
    x3_used_reg     <= x2_used_reg;
  end

  // OUTCOME STAGE 4: credit and closure towards the accounts
  reg                     x4_delivered_reg;
  reg                     x4_closed_reg;
  reg [   FH_INDEX_W-1:0] x4_index_reg;
  reg [    FH_ALLOCS-1:0] x4_select_reg;
  reg [FRAME_BYTES_W-1:0] x4_credit_reg;
  reg [FRAME_BYTES_W-1:0] x4_left_reg;
  reg                     x4_flush_reg;
  reg                     x4_duplicate_reg;
  reg                     x4_stale_reg;
  reg                     x4_unknown_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      x4_delivered_reg <= 1'b0;
      x4_closed_reg    <= 1'b0;
      x4_duplicate_reg <= 1'b0;
      x4_stale_reg     <= 1'b0;
      x4_unknown_reg   <= 1'b0;
      x4_index_reg     <= 5'd0;
      x4_select_reg    <= {FH_ALLOCS{1'b0}};
      x4_credit_reg    <= {FRAME_BYTES_W{1'b0}};
      x4_left_reg      <= {FRAME_BYTES_W{1'b0}};
      x4_flush_reg     <= 1'b0;
    end else begin
      x4_delivered_reg <= x3_commit;
      x4_closed_reg    <= x3_close;
      x4_duplicate_reg <= x3_candidate & x3_duplicate;
      x4_stale_reg     <= x3_valid_reg && (x3_class_reg == CLASS_STALE);
      x4_unknown_reg   <= x3_valid_reg && (x3_class_reg == CLASS_UNKNOWN);
      x4_index_reg     <= x3_index_reg;
      x4_select_reg    <= x3_select_reg;
      x4_credit_reg    <= x3_commit ? x3_credit : {FRAME_BYTES_W{1'b0}};
      x4_left_reg      <= x3_close ? x3_left : {FRAME_BYTES_W{1'b0}};
      x4_flush_reg     <= x3_stale;
    end
  end

  // TAG BYTES OF SENT FRAMES
  dsc_ram_1r1w #(
      .WIDTH(FRAME_BYTES_W),
      .DEPTH(TABLE_DEPTH)
  ) u_tag_bytes (
      .clk          (clk),
      .read_enable  (x1_read),
      .read_address (x1_address),
      .read_data    (tag_bytes),
      .write_enable (rst_n & copy_valid),
      .write_address({copy_slot, copy_index[ENTRY_W-1:0], copy_tag[TAG_SLOT_W-1:0]}),
      .write_data   (copy_bytes)
  );

  // EXPOSURE PER SLOT AND ENTRY
  genvar gs, gi;
  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : exposure_slot
      localparam [SLOT_INDEX_W-1:0] SLOT_ID = gs;

      wire allocate_here = allocate_valid && allocate_slot == SLOT_ID;
      wire check_here = check_valid && check_slot == SLOT_ID;
      wire close_here = close_valid && close_slot == SLOT_ID;
      wire add_here = add_valid && add_live;

      for (gi = 0; gi < FH_ALLOCS; gi = gi + 1) begin : exposure_entry
        localparam [FH_INDEX_W-1:0] ENTRY_ID = gi;
        localparam integer FLAT = gs * FH_ALLOCS + gi;

        reg [FRAME_BYTES_W-1:0] remaining_reg;
        reg open_reg;
        reg stale_reg;
        reg [MAX_SPLITS-1:0] sent_reg;
        reg [MAX_SPLITS-1:0] received_reg;

        wire first_here = first_valid && first_slot == SLOT_ID && first_select[gi];
        wire copy_here = copy_valid && copy_slot == SLOT_ID && copy_index == ENTRY_ID;
        wire commit_here = x3_commit && x3_row_select_reg[FLAT];
        wire add_entry = add_here && add_select[FLAT] && add_mask[gi] && open_reg;
        wire settled = ~|(sent_reg & ~received_reg);
        wire check_close = check_here && open_reg && settled;
        wire [MAX_SPLITS-1:0] copy_mask = ONE_TAG << copy_tag[TAG_SLOT_W-1:0];

        always @(posedge clk) begin
          if (!rst_n) begin
            remaining_reg <= {FRAME_BYTES_W{1'b0}};
            open_reg      <= 1'b0;
            stale_reg     <= 1'b0;
            sent_reg      <= {MAX_SPLITS{1'b0}};
            received_reg  <= {MAX_SPLITS{1'b0}};
          end else begin
            stale_reg <= stale_reg | generation_flush[gi];

            if (allocate_here) begin
              open_reg     <= 1'b0;
              stale_reg    <= 1'b0;
              sent_reg     <= {MAX_SPLITS{1'b0}};
              received_reg <= {MAX_SPLITS{1'b0}};
            end

            if (first_here) begin
              remaining_reg <= first_bytes;
              open_reg      <= 1'b1;
              stale_reg     <= first_stale | generation_flush[gi];
              sent_reg      <= {MAX_SPLITS{1'b0}};
              received_reg  <= {MAX_SPLITS{1'b0}};
            end

            if (copy_here) begin
              sent_reg <= (first_here ? {MAX_SPLITS{1'b0}} : sent_reg) | copy_mask;
            end

            if (commit_here) begin
              received_reg  <= received_reg | x3_tag_mask;
              remaining_reg <= x3_close ? {FRAME_BYTES_W{1'b0}} : x3_left;
              if (x3_close) begin
                open_reg <= 1'b0;
              end
            end

            if (add_entry) begin
              remaining_reg <= remaining_reg + add_bytes[gi*FRAME_BYTES_W+:FRAME_BYTES_W];
            end

            if (check_close || (close_here && open_reg)) begin
              remaining_reg <= {FRAME_BYTES_W{1'b0}};
              open_reg      <= 1'b0;
            end
          end
        end

        assign remaining_flat[FLAT*FRAME_BYTES_W+:FRAME_BYTES_W] = remaining_reg;
        assign open_flat[FLAT] = open_reg;
        assign stale_flat[FLAT] = stale_reg;
        assign sent_flat[FLAT*MAX_SPLITS+:MAX_SPLITS] = sent_reg;
        assign received_flat[FLAT*MAX_SPLITS+:MAX_SPLITS] = received_reg;
      end
    end
  endgenerate

  // BYTES LEAVING THROUGH COMMANDS
  // At most one command moves bytes in a cycle, each from one slot, so the
  // moves are gathered with OR rather than chosen in turn.
  reg                     add_open;
  reg                     take_first;
  reg                     take_check;
  reg                     take_close;
  reg                     take_settled;
  reg                     take_add;
  reg [FRAME_BYTES_W-1:0] slot_bytes;
  reg [FRAME_BYTES_W-1:0] entry_backlog;
  reg [FRAME_BYTES_W-1:0] entry_flush;

  always @* begin
    move_backlog = {(FH_ALLOCS * FRAME_BYTES_W) {1'b0}};
    move_flush   = {(FH_ALLOCS * FRAME_BYTES_W) {1'b0}};
    timeout_mask = {FH_ALLOCS{1'b0}};
    for (i = 0; i < FH_ALLOCS; i = i + 1) begin
      entry_backlog = {FRAME_BYTES_W{1'b0}};
      entry_flush   = {FRAME_BYTES_W{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_bytes = remaining_flat[(s*FH_ALLOCS+i)*FRAME_BYTES_W+:FRAME_BYTES_W];

        // replaced exposure of a frame sent again
        take_first = open_flat[s*FH_ALLOCS+i] && first_valid &&
            first_slot == s[SLOT_INDEX_W-1:0] && first_select[i];

        // every sent tag received once the list has ended
        take_check = open_flat[s*FH_ALLOCS+i] && check_valid &&
            check_slot == s[SLOT_INDEX_W-1:0] &&
            ~|(sent_flat[(s*FH_ALLOCS+i)*MAX_SPLITS+:MAX_SPLITS] &
               ~received_flat[(s*FH_ALLOCS+i)*MAX_SPLITS+:MAX_SPLITS]);

        // closed slot: timeout, giving up or stop
        take_close = open_flat[s*FH_ALLOCS+i] && close_valid && close_slot == s[SLOT_INDEX_W-1:0];

        // An entry of the list's slot stays open after its last outcome until
        // the list ends. If a timeout closes the slot then, an entry with every
        // sent tag received has none outstanding, so it closes as a check does.
        take_settled = take_close && !close_quiet &&
            ~|(sent_flat[(s*FH_ALLOCS+i)*MAX_SPLITS+:MAX_SPLITS] &
               ~received_flat[(s*FH_ALLOCS+i)*MAX_SPLITS+:MAX_SPLITS]);
        take_close = take_close && !take_settled;

        if (take_first || take_close ||
            ((take_check || take_settled) && stale_flat[s*FH_ALLOCS+i])) begin
          entry_flush = entry_flush | slot_bytes;
        end
        if ((take_check || take_settled) && !stale_flat[s*FH_ALLOCS+i]) begin
          entry_backlog = entry_backlog | slot_bytes;
        end
        if (take_close) begin
          timeout_mask[i] = 1'b1;
        end
      end

      // added bytes whose exposure has closed go where the closure sent the rest
      add_open = 1'b0;
      for (s = 0; s < SLOTS; s = s + 1) begin
        add_open = add_open | (open_flat[s*FH_ALLOCS+i] & add_select[s*FH_ALLOCS+i]);
      end
      take_add = add_valid && add_mask[i] && !(add_live && add_open);
      if (take_add && add_stale[i]) begin
        entry_flush = entry_flush | add_bytes[i*FRAME_BYTES_W+:FRAME_BYTES_W];
      end
      if (take_add && !add_stale[i]) begin
        entry_backlog = entry_backlog | add_bytes[i*FRAME_BYTES_W+:FRAME_BYTES_W];
      end

      move_backlog[i*FRAME_BYTES_W+:FRAME_BYTES_W] = entry_backlog;
      move_flush[i*FRAME_BYTES_W+:FRAME_BYTES_W]   = entry_flush;
    end
  end

  // OUTPUTS
  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : slot_view
      assign slot_frame[gs*FRAME_W+:FRAME_W] = slot_frame_reg[gs];
      assign outcome_slot_busy[gs] = (x1_valid_reg && x1_match[gs]) ||
          (x2_valid_reg && x2_hit_reg && x2_slot_reg == gs) ||
          (x3_valid_reg && x3_class_reg == CLASS_MATCH && x3_slot_reg == gs);
    end
  endgenerate

  assign slot_valid = slot_valid_reg;
  assign slot_closing = slot_closing_reg;

  assign delivered_valid = x4_delivered_reg;
  assign delivered_index = x4_index_reg;
  assign delivered_select = x4_select_reg;
  assign delivered_bytes = x4_credit_reg;
  assign closed_valid = x4_closed_reg;
  assign closed_index = x4_index_reg;
  assign closed_bytes = x4_left_reg;
  assign closed_flush = x4_flush_reg;
  assign event_duplicate = x4_duplicate_reg;
  assign event_stale = x4_stale_reg;
  assign event_unknown = x4_unknown_reg;

  assign outcome_busy    = x1_valid_reg | x2_valid_reg | x3_valid_reg | x4_delivered_reg |
      x4_closed_reg;
  // An outcome that may commit in this cycle, duplicate or not, so that a
  // record step waits on registers alone.
  assign commit_valid = x3_candidate;
  assign commit_slot = x3_slot_reg;
  assign commit_select = x3_select_reg;

  assign remaining = remaining_flat;
  assign open = open_flat;

endmodule
