// Output stage of the splitter: payload buffer, fetch at the merge root and output FIFO.

`include "dsc_widths.vh"

module dsc_splitter_output #(
    parameter integer FH_ALLOCS  = 32,
    parameter integer MAX_SPLITS = 16
) (
    input wire clk,
    input wire rst_n,

    // Active configuration
    input wire [FH_ALLOCS*`DSC_ONU_W-1:0] cfg_fh_onu,
    input wire [FH_ALLOCS*`DSC_PROFILE_W-1:0] cfg_fh_profile,

    // Items from the last stage, in entry and slot order
    input wire                       item_valid,
    input wire                       item_end,
    input wire [`DSC_FH_INDEX_W-1:0] item_index,
    input wire [    `DSC_SLOT_W-1:0] item_slot,
    input wire [    `DSC_WORD_W-1:0] item_words,
    input wire [    `DSC_WORD_W-1:0] item_cap,
    input wire [    `DSC_WORD_W+1:0] item_bytes,  // at most 4 * cap

    // Root of the merge tree
    input wire root_valid,
    output wire root_ready,
    input  wire [`DSC_WAVELENGTH_W+`DSC_WORD_W+`DSC_FH_INDEX_W+`DSC_SLOT_W:0] root_data,   // end, wavelength, start, index, slot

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
    output wire [`DSC_WAVELENGTH_W-1:0] m_pin_wavelength,
    output wire                         out_end_taken
);

  `include "dsc_defs.vh"

  // GEOMETRY
  localparam integer LEAF_BITS = (FH_ALLOCS > 1) ? $clog2(FH_ALLOCS) : 0;
  localparam integer SLOT_BITS = (MAX_SPLITS > 1) ? $clog2(MAX_SPLITS) : 0;
  localparam integer ADDRESS_W = (LEAF_BITS + SLOT_BITS > 0) ? LEAF_BITS + SLOT_BITS : 1;
  localparam integer PAYLOAD_DEPTH = 1 << ADDRESS_W;
  localparam integer ITEM_BYTES_W = WORD_W + 2;
  localparam integer PAYLOAD_W = 2 * WORD_W + ITEM_BYTES_W;
  localparam integer WIDE_ADDRESS_W = FH_INDEX_W + SLOT_W;

  // Merge keys: end flag, wavelength, start word, entry index, slot
  localparam integer KEY_SLOT_LSB = 0;
  localparam integer KEY_INDEX_LSB = SLOT_W;
  localparam integer KEY_START_LSB = SLOT_W + FH_INDEX_W;
  localparam integer KEY_WAVELENGTH_LSB = KEY_START_LSB + WORD_W;
  localparam integer KEY_W = WAVELENGTH_W + WORD_W + FH_INDEX_W + SLOT_W + 1;
  localparam integer KEY_END_BIT = KEY_W - 1;

  // Output FIFO words
  localparam integer OUT_WAVELENGTH_LSB = 0;
  localparam integer OUT_PROFILE_LSB = OUT_WAVELENGTH_LSB + WAVELENGTH_W;
  localparam integer OUT_ONU_LSB = OUT_PROFILE_LSB + PROFILE_W;
  localparam integer OUT_BYTES_LSB = OUT_ONU_LSB + ONU_W;
  localparam integer OUT_CAP_LSB = OUT_BYTES_LSB + ITEM_BYTES_W;
  localparam integer OUT_WORDS_LSB = OUT_CAP_LSB + WORD_W;
  localparam integer OUT_START_LSB = OUT_WORDS_LSB + WORD_W;
  localparam integer OUT_SLOT_LSB = OUT_START_LSB + WORD_W;
  localparam integer OUT_INDEX_LSB = OUT_SLOT_LSB + SLOT_W;
  localparam integer OUT_END_BIT = OUT_INDEX_LSB + FH_INDEX_W;
  localparam integer OUT_W = OUT_END_BIT + 1;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam [OUT_COUNT_W-1:0] OUT_CREDITS = OUT_DEPTH[OUT_COUNT_W-1:0];

  // Per-entry tables padded to every index value, so that no read passes the end
  localparam integer INDEX_SLOTS = 1 << FH_INDEX_W;

  wire [INDEX_SLOTS*PROFILE_W-1:0] profile_table;
  wire [INDEX_SLOTS*ONU_W-1:0] onu_table;

  generate
    if (FH_ALLOCS < INDEX_SLOTS) begin : pad_tables
      assign profile_table = {{((INDEX_SLOTS - FH_ALLOCS) * PROFILE_W) {1'b0}}, cfg_fh_profile};
      assign onu_table = {{((INDEX_SLOTS - FH_ALLOCS) * ONU_W) {1'b0}}, cfg_fh_onu};
    end else begin : full_tables
      assign profile_table = cfg_fh_profile;
      assign onu_table = cfg_fh_onu;
    end
  endgenerate

  wire [PAYLOAD_W-1:0] item_payload = {item_words, item_cap, item_bytes};

  // PAYLOAD BUFFER
  // Items are written in entry and slot order, so the last address written
  // tells which items the merge may fetch.
  reg written_any_reg;
  reg written_all_reg;
  reg [FH_INDEX_W-1:0] written_index_reg;
  reg [SLOT_W-1:0] written_slot_reg;

  // The RAM has no reset, so its enables are held low through reset.
  wire payload_write = rst_n & item_valid & ~item_end;
  wire [WIDE_ADDRESS_W-1:0] write_wide_address =
      ({{SLOT_W{1'b0}}, item_index} << SLOT_BITS) | {{FH_INDEX_W{1'b0}}, item_slot};

  wire fetch;
  wire fetch_item;
  wire [FH_INDEX_W-1:0] root_index;
  wire [SLOT_W-1:0] root_slot;
  wire [WIDE_ADDRESS_W-1:0] read_wide_address =
      ({{SLOT_W{1'b0}}, root_index} << SLOT_BITS) | {{FH_INDEX_W{1'b0}}, root_slot};
  wire [PAYLOAD_W-1:0] payload_read_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      written_any_reg <= 1'b0;
      written_all_reg <= 1'b0;
    end else if (out_end_taken) begin
      written_any_reg <= 1'b0;
      written_all_reg <= 1'b0;
    end else begin
      written_any_reg <= written_any_reg | payload_write;
      written_all_reg <= written_all_reg | (item_valid & item_end);
    end
  end

  always @(posedge clk) begin
    if (payload_write) begin
      written_index_reg <= item_index;
      written_slot_reg  <= item_slot;
    end
  end

  dsc_ram_1r1w #(
      .WIDTH(PAYLOAD_W),
      .DEPTH(PAYLOAD_DEPTH)
  ) payload_ram (
      .clk          (clk),
      .read_enable  (fetch_item),
      .read_address (read_wide_address[ADDRESS_W-1:0]),
      .read_data    (payload_read_data),
      .write_enable (payload_write),
      .write_address(write_wide_address[ADDRESS_W-1:0]),
      .write_data   (item_payload)
  );

  // FETCH
  // Reads go out only while the output FIFO has room for every item in
  // flight, so the FIFO never refuses a word. The end beat also waits for the
  // input end beat to pass the last stage, so the pipeline is empty when the
  // build closes and the write marks are cleared.
  wire                    root_end = root_data[KEY_END_BIT];
  wire [      WORD_W-1:0] root_start = root_data[KEY_START_LSB+:WORD_W];
  wire [WAVELENGTH_W-1:0] root_wavelength = root_data[KEY_WAVELENGTH_LSB+:WAVELENGTH_W];

  assign root_index = root_data[KEY_INDEX_LSB+:FH_INDEX_W];
  assign root_slot  = root_data[KEY_SLOT_LSB+:SLOT_W];

  reg fetch1_valid_reg;
  reg fetch1_end_reg;
  reg [FH_INDEX_W-1:0] fetch1_index_reg;
  reg [SLOT_W-1:0] fetch1_slot_reg;
  reg [WORD_W-1:0] fetch1_start_reg;
  reg [WAVELENGTH_W-1:0] fetch1_wavelength_reg;
  reg fetch2_valid_reg;
  reg fetch2_end_reg;
  reg [FH_INDEX_W-1:0] fetch2_index_reg;
  reg [SLOT_W-1:0] fetch2_slot_reg;
  reg [WORD_W-1:0] fetch2_start_reg;
  reg [ONU_W-1:0] fetch2_onu_reg;
  reg [PROFILE_W-1:0] fetch2_profile_reg;
  reg [WAVELENGTH_W-1:0] fetch2_wavelength_reg;

  wire [OUT_COUNT_W-1:0] out_count;
  wire out_ready;
  wire [OUT_COUNT_W-1:0] fetch_in_flight = {{(OUT_COUNT_W - 1) {1'b0}}, fetch1_valid_reg} +
      {{(OUT_COUNT_W - 1) {1'b0}}, fetch2_valid_reg};
  wire [OUT_COUNT_W-1:0] fetch_credit_used = out_count + fetch_in_flight;
  wire fetch_room = fetch_credit_used < OUT_CREDITS;
  wire       root_written = written_all_reg |
      (written_any_reg & ({root_index, root_slot} <= {written_index_reg, written_slot_reg}));

  assign fetch      = root_valid & fetch_room & (root_end ? written_all_reg : root_written);
  assign fetch_item = rst_n & fetch & ~root_end;
  assign root_ready = fetch;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch1_valid_reg <= 1'b0;
      fetch2_valid_reg <= 1'b0;
    end else begin
      fetch1_valid_reg <= fetch;
      fetch2_valid_reg <= fetch1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (fetch) begin
      fetch1_end_reg <= root_end;
      fetch1_index_reg <= root_index;
      fetch1_slot_reg <= root_slot;
      fetch1_start_reg <= root_start;
      fetch1_wavelength_reg <= root_wavelength;
    end
    if (fetch1_valid_reg) begin
      fetch2_end_reg        <= fetch1_end_reg;
      fetch2_index_reg      <= fetch1_index_reg;
      fetch2_slot_reg       <= fetch1_slot_reg;
      fetch2_start_reg      <= fetch1_start_reg;
      fetch2_onu_reg        <= onu_table[fetch1_index_reg*ONU_W+:ONU_W];
      fetch2_profile_reg    <= profile_table[fetch1_index_reg*PROFILE_W+:PROFILE_W];
      fetch2_wavelength_reg <= fetch1_wavelength_reg;
    end
  end

  // OUTPUT FIFO
  wire [OUT_W-1:0] out_push_data = {
    fetch2_end_reg,
    fetch2_index_reg,
    fetch2_slot_reg,
    fetch2_start_reg,
    payload_read_data,
    fetch2_onu_reg,
    fetch2_profile_reg,
    fetch2_wavelength_reg
  };
  wire [OUT_W-1:0] out_data;

  dsc_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) output_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fetch2_valid_reg),
      .s_ready(out_ready),
      .s_data (out_push_data),
      .m_valid(m_pin_valid),
      .m_ready(m_pin_ready),
      .m_data (out_data),
      .count  (out_count)
  );

  assign out_end_taken = m_pin_valid & m_pin_ready & out_data[OUT_END_BIT];

  assign m_pin_end = out_data[OUT_END_BIT];
  assign m_pin_index = out_data[OUT_INDEX_LSB+:FH_INDEX_W];
  assign m_pin_slot = out_data[OUT_SLOT_LSB+:SLOT_W];
  assign m_pin_start = out_data[OUT_START_LSB+:WORD_W];
  assign m_pin_words = out_data[OUT_WORDS_LSB+:WORD_W];
  assign m_pin_cap = out_data[OUT_CAP_LSB+:WORD_W];
  assign m_pin_bytes = {{(BYTES_W - ITEM_BYTES_W) {1'b0}}, out_data[OUT_BYTES_LSB+:ITEM_BYTES_W]};
  assign m_pin_onu = out_data[OUT_ONU_LSB+:ONU_W];
  assign m_pin_profile = out_data[OUT_PROFILE_LSB+:PROFILE_W];
  assign m_pin_wavelength = out_data[OUT_WAVELENGTH_LSB+:WAVELENGTH_W];

  wire unused_output = ^{out_ready, write_wide_address, read_wide_address};

endmodule
