// Records and grant reports of the gap fill.

`include "dsc_widths.vh"
`include "dsc_packer_widths.vh"

module dsc_packer_records #(
    parameter integer FH_ALLOCS = 32
) (
    input wire clk,
    input wire rst_n,

    input wire [                      `DSC_FRAME_W-1:0] build_frame,
    input wire [         FH_ALLOCS*`DSC_ALLOC_ID_W-1:0] cfg_fh_alloc_id,
    input wire [`DSC_QUIET_WINDOWS*`DSC_ALLOC_ID_W-1:0] cfg_quiet_alloc_id,

    // Stack item of the current gap
    input wire [`DSC_PACKER_FILL_ITEM_W-1:0] current_item,
    input wire [      `DSC_WAVELENGTH_W-1:0] current_wavelength,
    input wire                               item_written,

    // Fragment of the current grant
    input wire                       place_fragment,
    input wire                       joins_burst,
    input wire [    `DSC_WORD_W-1:0] fragment_start,
    input wire [    `DSC_WORD_W-1:0] fragment_words,
    input wire [   `DSC_INDEX_W-1:0] grant_index,
    input wire [`DSC_ALLOC_ID_W-1:0] grant_alloc_id,
    input wire [     `DSC_ONU_W-1:0] grant_onu,
    input wire [ `DSC_PROFILE_W-1:0] grant_profile,
    input wire                       grant_status,
    input wire [ `DSC_TAG_SUB_W-1:0] grant_fragment,
    input wire [    `DSC_WORD_W-1:0] grant_words,     // still to place
    input wire [    `DSC_WORD_W-1:0] grant_total,

    // Grant release, and the list item returned after a stop
    input wire                    release_grant,
    input wire                    release_all,
    input wire                    drain_grant,
    input wire [`DSC_INDEX_W-1:0] be_index,
    input wire [ `DSC_WORD_W-1:0] be_words,
    input wire                    cap_event,

    output wire                     record_write_valid,
    output wire [`DSC_RECORD_W-1:0] record_write_data,
    output wire                     record_write_pinned,

    output wire                       scheduled_valid,
    output wire [`DSC_FH_INDEX_W-1:0] scheduled_index,
    output wire [    `DSC_SLOT_W-1:0] scheduled_slot,
    output wire [   `DSC_BYTES_W-1:0] scheduled_bytes,

    output wire                    placed_valid,
    output wire [`DSC_INDEX_W-1:0] placed_index,
    output wire [ `DSC_WORD_W-1:0] placed_words,
    output wire                    unplaced_valid,
    output wire [`DSC_INDEX_W-1:0] unplaced_index,
    output wire [ `DSC_WORD_W-1:0] unplaced_words,
    output wire                    record_cap
);

  `include "dsc_defs.vh"
  `include "dsc_packer_fields.vh"

  localparam integer QUIET_SELECT_W = $clog2(QUIET_WINDOWS);
  localparam integer FLAGS_W = 8;

  // Per-entry tables padded to every index value, so that no read passes the end
  localparam integer INDEX_SLOTS = 1 << FH_INDEX_W;

  wire [INDEX_SLOTS*ALLOC_ID_W-1:0] alloc_id_table;

  generate
    if (FH_ALLOCS < INDEX_SLOTS) begin : pad_tables
      assign alloc_id_table = {{((INDEX_SLOTS - FH_ALLOCS) * ALLOC_ID_W) {1'b0}}, cfg_fh_alloc_id};
    end else begin : full_tables
      assign alloc_id_table = cfg_fh_alloc_id;
    end
  endgenerate

  // RECORD FIELDS
  wire current_quiet = current_item[ITEM_QUIET];
  wire [FH_INDEX_W-1:0] current_index = current_item[ITEM_INDEX_LSB+:FH_INDEX_W];
  wire [SLOT_W-1:0] current_slot = current_item[ITEM_SLOT_LSB+:SLOT_W];
  wire [ONU_W-1:0] current_onu = current_item[ITEM_ONU_LSB+:ONU_W];
  wire [ITEM_BYTES_W-1:0] current_bytes = current_item[ITEM_BYTES_LSB+:ITEM_BYTES_W];
  wire [WORD_W-1:0] current_start = current_item[ITEM_START_LSB+:WORD_W];
  wire [WORD_W-1:0] current_words = current_item[ITEM_WORDS_LSB+:WORD_W];
  wire [PROFILE_W-1:0] current_profile = current_item[ITEM_PROFILE_LSB+:PROFILE_W];
  wire [ALLOC_ID_W-1:0] current_fh_alloc_id = alloc_id_table[current_index*ALLOC_ID_W+:ALLOC_ID_W];
  wire [ALLOC_ID_W-1:0] current_quiet_alloc_id = cfg_quiet_alloc_id[current_index[QUIET_SELECT_W-1:0]*ALLOC_ID_W+:ALLOC_ID_W];

  reg [FLAGS_W-1:0] item_flags;
  reg [FLAGS_W-1:0] fragment_flags;
  reg [RECORD_W-1:0] item_record;
  reg [RECORD_W-1:0] fragment_record;

  always @* begin
    item_flags = {FLAGS_W{1'b0}};
    item_flags[FLAG_PINNED] = ~current_quiet;
    item_flags[FLAG_FIRST] = current_item[ITEM_FIRST];
    item_flags[FLAG_QUIET] = current_quiet;
    item_flags[FLAG_COLLISION] = current_item[ITEM_COLLISION];

    fragment_flags = {FLAGS_W{1'b0}};
    fragment_flags[FLAG_FIRST] = ~joins_burst;
    fragment_flags[FLAG_STATUS_REQUEST] = grant_status;

    item_record = {RECORD_W{1'b0}};
    item_record[REC_FRAME_LSB+:FRAME_W] = build_frame;
    item_record[REC_START_LSB+:WORD_W] = current_start;
    item_record[REC_SIZE_LSB+:WORD_W] = current_words;
    item_record[REC_FLAGS_LSB+:FLAGS_W] = item_flags;
    item_record[REC_ONU_LSB+:ONU_W] = current_quiet ? {ONU_W{1'b1}} : current_onu;
    item_record[REC_PROFILE_LSB+:PROFILE_W] = current_quiet ? {PROFILE_W{1'b0}} : current_profile;
    item_record[REC_WAVELENGTH_LSB+:WAVELENGTH_W] = current_item[ITEM_WAVELENGTH_LSB+:WAVELENGTH_W];
    item_record[REC_ALLOC_ID_LSB+:ALLOC_ID_W] = current_quiet ? current_quiet_alloc_id : current_fh_alloc_id;
    item_record[REC_TAG_LSB+:TAG_W] = current_quiet ? {TAG_W{1'b0}} :
        {{(INDEX_W - FH_INDEX_W) {1'b0}}, current_index, {(TAG_SUB_W - SLOT_W) {1'b0}}, current_slot};

    fragment_record = {RECORD_W{1'b0}};
    fragment_record[REC_FRAME_LSB+:FRAME_W] = build_frame;
    fragment_record[REC_START_LSB+:WORD_W] = fragment_start;
    fragment_record[REC_SIZE_LSB+:WORD_W] = fragment_words;
    fragment_record[REC_FLAGS_LSB+:FLAGS_W] = fragment_flags;
    fragment_record[REC_ONU_LSB+:ONU_W] = grant_onu;
    fragment_record[REC_PROFILE_LSB+:PROFILE_W] = grant_profile;
    fragment_record[REC_WAVELENGTH_LSB+:WAVELENGTH_W] = current_wavelength;
    fragment_record[REC_ALLOC_ID_LSB+:ALLOC_ID_W] = grant_alloc_id;
    fragment_record[REC_TAG_LSB+:TAG_W] = {grant_index, grant_fragment};
  end

  reg record_valid_reg;
  reg record_pinned_reg;
  reg [RECORD_W-1:0] record_data_reg;
  reg scheduled_valid_reg;
  reg [FH_INDEX_W-1:0] scheduled_index_reg;
  reg [SLOT_W-1:0] scheduled_slot_reg;
  reg [ITEM_BYTES_W-1:0] scheduled_bytes_reg;
  reg placed_valid_reg;
  reg [INDEX_W-1:0] placed_index_reg;
  reg [WORD_W-1:0] placed_words_reg;
  reg unplaced_valid_reg;
  reg [INDEX_W-1:0] unplaced_index_reg;
  reg [WORD_W-1:0] unplaced_words_reg;
  reg record_cap_reg;

  wire [WORD_W-1:0] release_placed = release_all ? grant_total : grant_total - grant_words;
  wire release_unplaced = release_grant & ~release_all;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_valid_reg    <= 1'b0;
      scheduled_valid_reg <= 1'b0;
      placed_valid_reg    <= 1'b0;
      unplaced_valid_reg  <= 1'b0;
      record_cap_reg      <= 1'b0;
    end else begin
      record_valid_reg    <= item_written | place_fragment;
      scheduled_valid_reg <= item_written & ~current_quiet;
      placed_valid_reg    <= release_grant & (release_all | (grant_total != grant_words));
      unplaced_valid_reg  <= (release_unplaced & (grant_words != {WORD_W{1'b0}})) | drain_grant;
      record_cap_reg      <= cap_event;
    end
  end

  always @(posedge clk) begin
    record_pinned_reg   <= item_written;
    record_data_reg     <= place_fragment ? fragment_record : item_record;
    scheduled_index_reg <= current_index;
    scheduled_slot_reg  <= current_slot;
    scheduled_bytes_reg <= current_bytes;
    placed_index_reg    <= grant_index;
    placed_words_reg    <= release_placed;
    unplaced_index_reg  <= drain_grant ? be_index : grant_index;
    unplaced_words_reg  <= drain_grant ? be_words : grant_words;
  end

  assign record_write_valid = record_valid_reg;
  assign record_write_data = record_data_reg;
  assign record_write_pinned = record_pinned_reg;
  assign scheduled_valid = scheduled_valid_reg;
  assign scheduled_index = scheduled_index_reg;
  assign scheduled_slot = scheduled_slot_reg;
  assign scheduled_bytes = {{(BYTES_W - ITEM_BYTES_W) {1'b0}}, scheduled_bytes_reg};
  assign placed_valid = placed_valid_reg;
  assign placed_index = placed_index_reg;
  assign placed_words = placed_words_reg;
  assign unplaced_valid = unplaced_valid_reg;
  assign unplaced_index = unplaced_index_reg;
  assign unplaced_words = unplaced_words_reg;
  assign record_cap = record_cap_reg;

endmodule
