// Micro-TDM splitter: capped pinned items from slot demand, merged in start-word order.

`include "dsc_widths.vh"

module dsc_splitter #(
    parameter integer FH_ALLOCS   = 32,
    parameter integer MAX_SPLITS  = 16,
    parameter integer WAVELENGTHS = 4
) (
    input wire clk,
    input wire rst_n,

    // Active configuration
    input wire [`DSC_WORD_W-1:0] cfg_frame_length,
    input wire [FH_ALLOCS*`DSC_ONU_W-1:0] cfg_fh_onu,
    input wire [FH_ALLOCS*`DSC_WORD_W-1:0] cfg_fh_phase,
    input wire [FH_ALLOCS*`DSC_WORD_W-1:0] cfg_fh_spacing,
    input wire [FH_ALLOCS*`DSC_SPLITS_W-1:0] cfg_fh_splits,
    input wire [FH_ALLOCS*`DSC_PROFILE_W-1:0] cfg_fh_profile,
    input wire [FH_ALLOCS*`DSC_WORD_W-1:0] cfg_fh_fixed_words,
    input wire [`DSC_PROFILES*`DSC_OVERHEAD_W-1:0] cfg_profile_overhead,
    input wire [FH_ALLOCS*`DSC_WAVELENGTH_W-1:0] cfg_fh_wavelength,

    // Slot demand in entry and slot order
    input  wire                       s_slot_valid,
    output wire                       s_slot_ready,
    input  wire                       s_slot_end,
    input  wire [`DSC_FH_INDEX_W-1:0] s_slot_index,
    input  wire [    `DSC_SLOT_W-1:0] s_slot_number,
    input  wire [   `DSC_BYTES_W-1:0] s_slot_bytes,

    // Excess of each entry's last slot
    output wire                       carry_valid,
    output wire [`DSC_FH_INDEX_W-1:0] carry_index,
    output wire [   `DSC_BYTES_W-1:0] carry_bytes,

    // Pinned items in start-word order
    output wire                         m_pin_valid,
    input  wire                         m_pin_ready,
    output wire                         m_pin_end,
    output wire [  `DSC_FH_INDEX_W-1:0] m_pin_index,
    output wire [      `DSC_SLOT_W-1:0] m_pin_slot,
    output wire [      `DSC_WORD_W-1:0] m_pin_start,
    output wire [      `DSC_WORD_W-1:0] m_pin_words,
    output wire [      `DSC_WORD_W-1:0] m_pin_cap,
    output wire [     `DSC_BYTES_W-1:0] m_pin_bytes,
    output wire [       `DSC_ONU_W-1:0] m_pin_onu,
    output wire [   `DSC_PROFILE_W-1:0] m_pin_profile,
    output wire [`DSC_WAVELENGTH_W-1:0] m_pin_wavelength
);

  `include "dsc_defs.vh"

  // GEOMETRY
  localparam integer LEAF_BITS = (FH_ALLOCS > 1) ? $clog2(FH_ALLOCS) : 0;
  localparam integer LEAVES = 1 << LEAF_BITS;
  localparam integer ITEM_BYTES_W = WORD_W + 2;  // a slot carries at most 4 * cap bytes

  // Merge keys: end flag, wavelength, start word, entry index, slot
  localparam integer KEY_START_LSB = SLOT_W + FH_INDEX_W;
  localparam integer KEY_ORDER_W = WAVELENGTH_W + WORD_W;
  localparam integer KEY_W = KEY_ORDER_W + FH_INDEX_W + SLOT_W + 1;

  // Wavelength fields above the last wavelength are ignored, so the key
  // bits of a one-wavelength build are constant.
  localparam integer WAVELENGTH_LAST = WAVELENGTHS - 1;
  localparam [WAVELENGTH_W-1:0] WAVELENGTH_MASK = WAVELENGTH_LAST[WAVELENGTH_W-1:0];

  localparam [1:0] LEAF_IDLE = 2'd0;
  localparam [1:0] LEAF_ACTIVE = 2'd1;
  localparam [1:0] LEAF_ENDED = 2'd2;
  localparam [1:0] LEAF_DONE = 2'd3;

  // Per-entry tables padded to every index value, so that no read passes the end
  localparam integer INDEX_SLOTS = 1 << FH_INDEX_W;

  wire [INDEX_SLOTS*SPLITS_W-1:0] splits_table;
  wire [INDEX_SLOTS*PROFILE_W-1:0] profile_table;
  wire [INDEX_SLOTS*WORD_W-1:0] phase_table;
  wire [INDEX_SLOTS*WORD_W-1:0] spacing_table;
  wire [INDEX_SLOTS*WORD_W-1:0] fixed_table;

  generate
    if (FH_ALLOCS < INDEX_SLOTS) begin : pad_tables
      assign splits_table  = {{((INDEX_SLOTS - FH_ALLOCS) * SPLITS_W) {1'b0}}, cfg_fh_splits};
      assign profile_table = {{((INDEX_SLOTS - FH_ALLOCS) * PROFILE_W) {1'b0}}, cfg_fh_profile};
      assign phase_table   = {{((INDEX_SLOTS - FH_ALLOCS) * WORD_W) {1'b0}}, cfg_fh_phase};
      assign spacing_table = {{((INDEX_SLOTS - FH_ALLOCS) * WORD_W) {1'b0}}, cfg_fh_spacing};
      assign fixed_table   = {{((INDEX_SLOTS - FH_ALLOCS) * WORD_W) {1'b0}}, cfg_fh_fixed_words};
    end else begin : full_tables
      assign splits_table  = cfg_fh_splits;
      assign profile_table = cfg_fh_profile;
      assign phase_table   = cfg_fh_phase;
      assign spacing_table = cfg_fh_spacing;
      assign fixed_table   = cfg_fh_fixed_words;
    end
  endgenerate

  // INPUT HANDSHAKE
  // The input closes after the end beat until that build's end beat has left,
  // so the leaves and the payload buffer hold one build at a time.
  reg  ready_reg;
  reg  busy_reg;
  wire in_take = s_slot_valid & ready_reg;
  wire out_end_taken;
  wire busy_next = (busy_reg | (in_take & s_slot_end)) & ~out_end_taken;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      ready_reg <= 1'b0;
    end else begin
      busy_reg  <= busy_next;
      ready_reg <= ~busy_next;
    end
  end

  assign s_slot_ready = ready_reg;

  // STAGE 0: INPUT REGISTER
  // The entry index is also kept one-hot, so that the table reads of the
  // next stage and the leaves do not all hang on five index bits.
  integer                   slot_entry;
  reg                       s0_valid_reg;
  reg                       s0_end_reg;
  reg     [ FH_INDEX_W-1:0] s0_index_reg;
  reg     [INDEX_SLOTS-1:0] s0_select_reg;  // one-hot entry
  reg     [  FH_ALLOCS-1:0] s0_later_reg;  // the entry is below the index
  reg     [     SLOT_W-1:0] s0_slot_reg;
  reg     [    BYTES_W-1:0] s0_bytes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s0_valid_reg <= 1'b0;
    end else begin
      s0_valid_reg <= in_take;
    end
  end

  always @(posedge clk) begin
    if (in_take) begin
      s0_end_reg   <= s_slot_end;
      s0_index_reg <= s_slot_index;
      for (slot_entry = 0; slot_entry < INDEX_SLOTS; slot_entry = slot_entry + 1) begin
        s0_select_reg[slot_entry] <= s_slot_index == slot_entry[FH_INDEX_W-1:0];
      end
      for (slot_entry = 0; slot_entry < FH_ALLOCS; slot_entry = slot_entry + 1) begin
        s0_later_reg[slot_entry] <= s_slot_index > slot_entry[FH_INDEX_W-1:0];
      end
      s0_slot_reg  <= s_slot_number;
      s0_bytes_reg <= s_slot_bytes;
    end
  end

  // STAGE 1: ENTRY CONFIGURATION
  reg                  s1_valid_reg;
  reg                  s1_end_reg;
  reg [FH_INDEX_W-1:0] s1_index_reg;
  reg [    SLOT_W-1:0] s1_slot_reg;
  reg [   BYTES_W-1:0] s1_bytes_reg;
  reg                  s1_last_reg;
  reg [    WORD_W-1:0] s1_phase_reg;
  reg [    WORD_W-1:0] s1_spacing_reg;
  reg [    WORD_W-1:0] s1_fixed_reg;
  reg [OVERHEAD_W-1:0] s1_overhead_reg;

  reg [  SPLITS_W-1:0] s0_splits;
  reg [ PROFILE_W-1:0] s0_profile;
  reg [    WORD_W-1:0] s0_phase;
  reg [    WORD_W-1:0] s0_spacing;
  reg [    WORD_W-1:0] s0_fixed;

  always @* begin
    s0_splits  = {SPLITS_W{1'b0}};
    s0_profile = {PROFILE_W{1'b0}};
    s0_phase   = {WORD_W{1'b0}};
    s0_spacing = {WORD_W{1'b0}};
    s0_fixed   = {WORD_W{1'b0}};
    for (slot_entry = 0; slot_entry < INDEX_SLOTS; slot_entry = slot_entry + 1) begin
      if (s0_select_reg[slot_entry]) begin
        s0_splits  = s0_splits | splits_table[slot_entry*SPLITS_W+:SPLITS_W];
        s0_profile = s0_profile | profile_table[slot_entry*PROFILE_W+:PROFILE_W];
        s0_phase   = s0_phase | phase_table[slot_entry*WORD_W+:WORD_W];
        s0_spacing = s0_spacing | spacing_table[slot_entry*WORD_W+:WORD_W];
        s0_fixed   = s0_fixed | fixed_table[slot_entry*WORD_W+:WORD_W];
      end
    end
  end
  wire [SPLITS_W-1:0] s0_slot_count = {{(SPLITS_W - SLOT_W) {1'b0}}, s0_slot_reg} + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s0_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s0_valid_reg) begin
      s1_end_reg      <= s0_end_reg;
      s1_index_reg    <= s0_index_reg;
      s1_slot_reg     <= s0_slot_reg;
      s1_bytes_reg    <= s0_bytes_reg;
      s1_last_reg     <= (s0_slot_count == s0_splits);
      s1_phase_reg    <= s0_phase;
      s1_spacing_reg  <= s0_spacing;
      s1_fixed_reg    <= s0_fixed;
      s1_overhead_reg <= cfg_profile_overhead[s0_profile*OVERHEAD_W+:OVERHEAD_W];
    end
  end

  // STAGE 2: SLOT START
  // The start register doubles as the running sum of the spacing, because the
  // slots of one entry pass this stage back to back in slot order.
  reg                  s2_valid_reg;
  reg                  s2_end_reg;
  reg [FH_INDEX_W-1:0] s2_index_reg;
  reg [    SLOT_W-1:0] s2_slot_reg;
  reg [   BYTES_W-1:0] s2_bytes_reg;
  reg                  s2_last_reg;
  reg [    WORD_W-1:0] s2_fixed_reg;
  reg [    WORD_W-1:0] s2_start_reg;
  reg [    WORD_W-1:0] s2_inner_cap_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_end_reg <= s1_end_reg;
      s2_index_reg <= s1_index_reg;
      s2_slot_reg <= s1_slot_reg;
      s2_bytes_reg <= s1_bytes_reg;
      s2_last_reg <= s1_last_reg;
      s2_fixed_reg <= s1_fixed_reg;
      s2_start_reg     <= (s1_slot_reg == {SLOT_W{1'b0}}) ? s1_phase_reg : s2_start_reg + s1_spacing_reg;
      s2_inner_cap_reg <= s1_spacing_reg - {{(WORD_W - OVERHEAD_W) {1'b0}}, s1_overhead_reg};
    end
  end

  // STAGE 3: CAP
  reg                  s3_valid_reg;
  reg                  s3_end_reg;
  reg [FH_INDEX_W-1:0] s3_index_reg;
  reg [    SLOT_W-1:0] s3_slot_reg;
  reg [   BYTES_W-1:0] s3_bytes_reg;
  reg                  s3_last_reg;
  reg [    WORD_W-1:0] s3_fixed_reg;
  reg [    WORD_W-1:0] s3_cap_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_end_reg   <= s2_end_reg;
      s3_index_reg <= s2_index_reg;
      s3_slot_reg  <= s2_slot_reg;
      s3_bytes_reg <= s2_bytes_reg;
      s3_last_reg  <= s2_last_reg;
      s3_fixed_reg <= s2_fixed_reg;
      s3_cap_reg   <= s2_last_reg ? cfg_frame_length - s2_start_reg : s2_inner_cap_reg;
    end
  end

  // STAGE 4: ROOM FOR DATA
  reg                   s4_valid_reg;
  reg                   s4_end_reg;
  reg  [FH_INDEX_W-1:0] s4_index_reg;
  reg  [    SLOT_W-1:0] s4_slot_reg;
  reg  [   BYTES_W-1:0] s4_bytes_reg;
  reg                   s4_last_reg;
  reg  [    WORD_W-1:0] s4_fixed_reg;
  reg  [    WORD_W-1:0] s4_cap_reg;
  reg  [    WORD_W-1:0] s4_room_reg;  // cap - F, when positive
  reg                   s4_fixed_covers_reg;  // F >= cap

  wire [      WORD_W:0] s3_room = {1'b0, s3_cap_reg} - {1'b0, s3_fixed_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      s4_end_reg          <= s3_end_reg;
      s4_index_reg        <= s3_index_reg;
      s4_slot_reg         <= s3_slot_reg;
      s4_bytes_reg        <= s3_bytes_reg;
      s4_last_reg         <= s3_last_reg;
      s4_fixed_reg        <= s3_fixed_reg;
      s4_cap_reg          <= s3_cap_reg;
      s4_room_reg         <= s3_room[WORD_W-1:0];
      s4_fixed_covers_reg <= (s3_fixed_reg >= s3_cap_reg);
    end
  end

  // STAGE 5: BYTE LIMIT
  localparam integer DELTA_W = BYTES_W + 2;

  reg s5_valid_reg;
  reg s5_end_reg;
  reg [FH_INDEX_W-1:0] s5_index_reg;
  reg [SLOT_W-1:0] s5_slot_reg;
  reg [BYTES_W-1:0] s5_bytes_reg;
  reg s5_last_reg;
  reg [WORD_W-1:0] s5_fixed_reg;
  reg [WORD_W-1:0] s5_cap_reg;
  reg s5_fixed_covers_reg;
  reg [DELTA_W-1:0] s5_delta_reg;  // bytes - limit, signed

  wire [ITEM_BYTES_W-1:0] s4_limit = s4_fixed_covers_reg ? {ITEM_BYTES_W{1'b0}} : {s4_room_reg, 2'b00};

  always @(posedge clk) begin
    if (!rst_n) begin
      s5_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s4_valid_reg) begin
      s5_end_reg          <= s4_end_reg;
      s5_index_reg        <= s4_index_reg;
      s5_slot_reg         <= s4_slot_reg;
      s5_bytes_reg        <= s4_bytes_reg;
      s5_last_reg         <= s4_last_reg;
      s5_fixed_reg        <= s4_fixed_reg;
      s5_cap_reg          <= s4_cap_reg;
      s5_fixed_covers_reg <= s4_fixed_covers_reg;
      s5_delta_reg        <= {2'b00, s4_bytes_reg} - {{(DELTA_W - ITEM_BYTES_W) {1'b0}}, s4_limit};
    end
  end

  // STAGE 6: EXCESS CHAIN
  // excess(j) = max(excess(j-1) + bytes(j) - limit(j), 0) is the only loop, one
  // add wide.
  reg s6_valid_reg;
  reg s6_end_reg;
  reg [FH_INDEX_W-1:0] s6_index_reg;
  reg [SLOT_W-1:0] s6_slot_reg;
  reg s6_last_reg;
  reg [WORD_W-1:0] s6_fixed_reg;
  reg [WORD_W-1:0] s6_cap_reg;
  reg s6_fixed_covers_reg;
  reg [BYTES_W:0] s6_total_reg;  // bytes plus the excess brought in
  reg [BYTES_W-1:0] s6_excess_reg;

  wire [BYTES_W-1:0] s5_excess_in = (s5_slot_reg == {SLOT_W{1'b0}}) ? {BYTES_W{1'b0}} : s6_excess_reg;
  wire [DELTA_W-1:0] s5_excess_sum = {2'b00, s5_excess_in} + s5_delta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s6_valid_reg <= 1'b0;
    end else begin
      s6_valid_reg <= s5_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s5_valid_reg) begin
      s6_end_reg <= s5_end_reg;
      s6_index_reg <= s5_index_reg;
      s6_slot_reg <= s5_slot_reg;
      s6_last_reg <= s5_last_reg;
      s6_fixed_reg <= s5_fixed_reg;
      s6_cap_reg <= s5_cap_reg;
      s6_fixed_covers_reg <= s5_fixed_covers_reg;
      s6_total_reg <= {1'b0, s5_bytes_reg} + {1'b0, s5_excess_in};
      s6_excess_reg <= s5_excess_sum[DELTA_W-1] ? {BYTES_W{1'b0}} : s5_excess_sum[BYTES_W-1:0];
    end
  end

  // STAGE 7: PLACED BYTES AND CARRY
  reg                     s7_valid_reg;
  reg                     s7_end_reg;
  reg  [  FH_INDEX_W-1:0] s7_index_reg;
  reg  [      SLOT_W-1:0] s7_slot_reg;
  reg  [      WORD_W-1:0] s7_fixed_reg;
  reg  [      WORD_W-1:0] s7_cap_reg;
  reg                     s7_fixed_covers_reg;
  reg  [ITEM_BYTES_W-1:0] s7_bytes_reg;
  reg                     carry_valid_reg;
  reg  [  FH_INDEX_W-1:0] carry_index_reg;
  reg  [     BYTES_W-1:0] carry_bytes_reg;

  wire [       BYTES_W:0] s6_placed = s6_total_reg - {1'b0, s6_excess_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      s7_valid_reg    <= 1'b0;
      carry_valid_reg <= 1'b0;
    end else begin
      s7_valid_reg    <= s6_valid_reg;
      carry_valid_reg <= s6_valid_reg & ~s6_end_reg & s6_last_reg & (|s6_excess_reg);
    end
  end

  always @(posedge clk) begin
    if (s6_valid_reg) begin
      s7_end_reg          <= s6_end_reg;
      s7_index_reg        <= s6_index_reg;
      s7_slot_reg         <= s6_slot_reg;
      s7_fixed_reg        <= s6_fixed_reg;
      s7_cap_reg          <= s6_cap_reg;
      s7_fixed_covers_reg <= s6_fixed_covers_reg;
      s7_bytes_reg        <= s6_placed[ITEM_BYTES_W-1:0];
      carry_index_reg     <= s6_index_reg;
      carry_bytes_reg     <= s6_excess_reg;
    end
  end

  assign carry_valid = carry_valid_reg;
  assign carry_index = carry_index_reg;
  assign carry_bytes = carry_bytes_reg;

  // STAGE 8: DATA WORDS
  reg                    s8_valid_reg;
  reg                    s8_end_reg;
  reg [  FH_INDEX_W-1:0] s8_index_reg;
  reg [      SLOT_W-1:0] s8_slot_reg;
  reg [      WORD_W-1:0] s8_fixed_reg;
  reg [      WORD_W-1:0] s8_cap_reg;
  reg                    s8_fixed_covers_reg;
  reg [ITEM_BYTES_W-1:0] s8_bytes_reg;
  reg [      WORD_W-1:0] s8_data_words_reg;  // ceil(bytes / 4)

  always @(posedge clk) begin
    if (!rst_n) begin
      s8_valid_reg <= 1'b0;
    end else begin
      s8_valid_reg <= s7_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s7_valid_reg) begin
      s8_end_reg <= s7_end_reg;
      s8_index_reg <= s7_index_reg;
      s8_slot_reg <= s7_slot_reg;
      s8_fixed_reg <= s7_fixed_reg;
      s8_cap_reg <= s7_cap_reg;
      s8_fixed_covers_reg <= s7_fixed_covers_reg;
      s8_bytes_reg <= s7_bytes_reg;
      s8_data_words_reg   <= s7_bytes_reg[ITEM_BYTES_W-1:2] + {{(WORD_W - 1) {1'b0}}, |s7_bytes_reg[1:0]};
    end
  end

  // STAGE 9: GRANT WORDS
  reg s9_valid_reg;
  reg s9_end_reg;
  reg [FH_INDEX_W-1:0] s9_index_reg;
  reg [SLOT_W-1:0] s9_slot_reg;
  reg [WORD_W-1:0] s9_words_reg;
  reg [WORD_W-1:0] s9_cap_reg;
  reg [ITEM_BYTES_W-1:0] s9_bytes_reg;

  wire [WORD_W-1:0] s8_words = s8_fixed_covers_reg ? s8_cap_reg : s8_data_words_reg + s8_fixed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s9_valid_reg <= 1'b0;
    end else begin
      s9_valid_reg <= s8_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s8_valid_reg) begin
      s9_end_reg   <= s8_end_reg;
      s9_index_reg <= s8_index_reg;
      s9_slot_reg  <= s8_slot_reg;
      s9_words_reg <= s8_words;
      s9_cap_reg   <= s8_cap_reg;
      s9_bytes_reg <= s8_bytes_reg;
    end
  end

  // MERGE TREE
  // Heap numbering: node p merges positions 2p and 2p+1, entry k sits at leaf
  // position LEAVES + k and the root is position 1. A leaf makes its entry's
  // slot starts from the configuration, so only keys move through the tree.
  wire [2*LEAVES-1:1] tree_valid;
  wire [2*LEAVES-1:1] tree_ready;
  wire [2*LEAVES*KEY_W-1:KEY_W] tree_data;

  genvar leaf;
  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : leaves
      localparam integer POSITION = LEAVES + leaf;
      localparam [FH_INDEX_W-1:0] LEAF_INDEX = leaf;

      if (leaf < FH_ALLOCS) begin : entry
        reg  [             1:0] state_reg;
        reg  [WAVELENGTH_W-1:0] wavelength_reg;
        reg  [      WORD_W-1:0] start_reg;
        reg  [      SLOT_W-1:0] slot_reg;
        reg  [    SPLITS_W-1:0] remaining_reg;

        wire                    pop = tree_valid[POSITION] & tree_ready[POSITION];
        wire                    arrive = s0_valid_reg & ~s0_end_reg & s0_select_reg[leaf];
        wire                    passed = s0_valid_reg & (s0_end_reg | s0_later_reg[leaf]);

        always @(posedge clk) begin
          if (!rst_n) begin
            state_reg <= LEAF_IDLE;
          end else begin
            case (state_reg)
              LEAF_IDLE: begin
                if (arrive) begin
                  state_reg <= LEAF_ACTIVE;
                end else if (passed) begin
                  state_reg <= LEAF_ENDED;
                end
              end
              LEAF_ACTIVE: begin
                if (pop && remaining_reg == {{(SPLITS_W - 1) {1'b0}}, 1'b1}) begin
                  state_reg <= LEAF_ENDED;
                end
              end
              LEAF_ENDED: begin
                if (pop) begin
                  state_reg <= LEAF_DONE;
                end
              end
              default: begin
                if (out_end_taken) begin
                  state_reg <= LEAF_IDLE;
                end
              end
            endcase
          end
        end

        always @(posedge clk) begin
          if (state_reg == LEAF_IDLE) begin
            wavelength_reg <= cfg_fh_wavelength[leaf*WAVELENGTH_W+:WAVELENGTH_W] & WAVELENGTH_MASK;
          end
        end

        always @(posedge clk) begin
          if (state_reg == LEAF_IDLE) begin
            start_reg     <= cfg_fh_phase[leaf*WORD_W+:WORD_W];
            slot_reg      <= {SLOT_W{1'b0}};
            remaining_reg <= cfg_fh_splits[leaf*SPLITS_W+:SPLITS_W];
          end else if (pop) begin
            start_reg     <= start_reg + cfg_fh_spacing[leaf*WORD_W+:WORD_W];
            slot_reg      <= slot_reg + 1'b1;
            remaining_reg <= remaining_reg - 1'b1;
          end
        end

        assign tree_valid[POSITION] = (state_reg == LEAF_ACTIVE) | (state_reg == LEAF_ENDED);
        assign tree_data[POSITION*KEY_W+:KEY_W] = {
          state_reg == LEAF_ENDED, wavelength_reg, start_reg, LEAF_INDEX, slot_reg
        };

      end else begin : padding
        assign tree_valid[POSITION] = 1'b1;
        assign tree_data[POSITION*KEY_W+:KEY_W] = {1'b1, {(KEY_W - 1) {1'b0}}};
        wire unused_ready = tree_ready[POSITION];
      end
    end
  endgenerate

  genvar node;
  generate
    for (node = 1; node < LEAVES; node = node + 1) begin : nodes
      dsc_merge_node #(
          .DATA_W (KEY_W),
          .KEY_LSB(KEY_START_LSB),
          .KEY_W  (KEY_ORDER_W)
      ) merge (
          .clk          (clk),
          .rst_n        (rst_n),
          .s_left_valid (tree_valid[2*node]),
          .s_left_ready (tree_ready[2*node]),
          .s_left_data  (tree_data[2*node*KEY_W+:KEY_W]),
          .s_right_valid(tree_valid[2*node+1]),
          .s_right_ready(tree_ready[2*node+1]),
          .s_right_data (tree_data[(2*node+1)*KEY_W+:KEY_W]),
          .m_valid      (tree_valid[node]),
          .m_ready      (tree_ready[node]),
          .m_data       (tree_data[node*KEY_W+:KEY_W])
      );
    end
  endgenerate

  // OUTPUT STAGE
  dsc_splitter_output #(
      .FH_ALLOCS (FH_ALLOCS),
      .MAX_SPLITS(MAX_SPLITS)
  ) output_stage (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_fh_onu      (cfg_fh_onu),
      .cfg_fh_profile  (cfg_fh_profile),
      .item_valid      (s9_valid_reg),
      .item_end        (s9_end_reg),
      .item_index      (s9_index_reg),
      .item_slot       (s9_slot_reg),
      .item_words      (s9_words_reg),
      .item_cap        (s9_cap_reg),
      .item_bytes      (s9_bytes_reg),
      .root_valid      (tree_valid[1]),
      .root_ready      (tree_ready[1]),
      .root_data       (tree_data[KEY_W+:KEY_W]),
      .m_pin_valid     (m_pin_valid),
      .m_pin_ready     (m_pin_ready),
      .m_pin_end       (m_pin_end),
      .m_pin_index     (m_pin_index),
      .m_pin_slot      (m_pin_slot),
      .m_pin_start     (m_pin_start),
      .m_pin_words     (m_pin_words),
      .m_pin_cap       (m_pin_cap),
      .m_pin_bytes     (m_pin_bytes),
      .m_pin_onu       (m_pin_onu),
      .m_pin_profile   (m_pin_profile),
      .m_pin_wavelength(m_pin_wavelength),
      .out_end_taken   (out_end_taken)
  );

  wire unused_splitter = ^{
    s6_placed[BYTES_W:ITEM_BYTES_W],
    s3_room[WORD_W],
    s5_excess_sum[DELTA_W-2:BYTES_W]
  };

endmodule
