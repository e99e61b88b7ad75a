// Best-effort input of the fill, where each list item looks up its entry's fragment number.

`include "dsc_widths.vh"

module dsc_packer_lookup #(
    parameter integer BE_DEPTH = 5
) (
    input wire clk,
    input wire rst_n,
    input wire start,

    // Best-effort list
    input  wire                         s_be_valid,
    output wire                         s_be_ready,
    input  wire                         s_be_end,
    input  wire [     `DSC_INDEX_W-1:0] s_be_index,
    input  wire [  `DSC_ALLOC_ID_W-1:0] s_be_alloc_id,
    input  wire [       `DSC_ONU_W-1:0] s_be_onu,
    input  wire [   `DSC_PROFILE_W-1:0] s_be_profile,
    input  wire [      `DSC_WORD_W-1:0] s_be_words,
    input  wire                         s_be_status_request,
    input  wire [`DSC_WAVELENGTH_W-1:0] s_be_wavelength,

    // Numbers written back by released grants
    input wire                      number_write,
    input wire [  `DSC_INDEX_W-1:0] number_index,
    input wire [`DSC_TAG_SUB_W-1:0] number_value,

    // List items with their numbers
    output wire                         m_be_valid,
    input  wire                         m_be_ready,
    output wire                         m_be_end,
    output wire [     `DSC_INDEX_W-1:0] m_be_index,
    output wire [  `DSC_ALLOC_ID_W-1:0] m_be_alloc_id,
    output wire [       `DSC_ONU_W-1:0] m_be_onu,
    output wire [   `DSC_PROFILE_W-1:0] m_be_profile,
    output wire [      `DSC_WORD_W-1:0] m_be_words,
    output wire                         m_be_status_request,
    output wire [`DSC_WAVELENGTH_W-1:0] m_be_wavelength,
    output wire [   `DSC_TAG_SUB_W-1:0] m_be_number
);

  `include "dsc_defs.vh"

  localparam integer BE_COUNT_W = $clog2(BE_DEPTH + 1);
  localparam integer FRAGMENT_TABLE = 1 << INDEX_W;

  // BEST-EFFORT INPUT
  // Each list item reads its entry's fragment number on the way in, from its
  // input register. The FIFO behind keeps room for every item in flight, so
  // an accepted item is never refused.
  localparam integer BE_ITEM_W = 1 + INDEX_W + ALLOC_ID_W + ONU_W + PROFILE_W + WORD_W + 1 +
      WAVELENGTH_W;
  localparam integer BE_W = BE_ITEM_W + TAG_SUB_W;
  localparam [BE_COUNT_W-1:0] BE_CREDITS = BE_DEPTH[BE_COUNT_W-1:0];

  reg be_accept_reg;
  wire be_fifo_ready;
  wire [BE_COUNT_W-1:0] be_fifo_count;
  wire [BE_W-1:0] be_fifo_data;

  reg lookup1_valid_reg;
  reg lookup2_valid_reg;
  reg lookup3_valid_reg;
  reg [BE_ITEM_W-1:0] lookup1_item_reg;
  reg [BE_ITEM_W-1:0] lookup2_item_reg;
  reg [BE_ITEM_W-1:0] lookup3_item_reg;
  reg lookup2_mark_reg;  // the entry has a number this build
  reg lookup3_mark_reg;
  wire [TAG_SUB_W-1:0] lookup_number;

  wire [INDEX_W-1:0] lookup1_index = lookup1_item_reg[BE_ITEM_W-2-:INDEX_W];
  wire [BE_COUNT_W-1:0] be_in_flight = {{(BE_COUNT_W - 1) {1'b0}}, lookup1_valid_reg} +
      {{(BE_COUNT_W - 1) {1'b0}}, lookup2_valid_reg} + {{(BE_COUNT_W - 1) {1'b0}}, lookup3_valid_reg};
  wire be_room = (be_fifo_count + be_in_flight) < BE_CREDITS;
  wire be_accept = s_be_valid & s_be_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      be_accept_reg <= 1'b0;
    end else if (start) begin
      be_accept_reg <= 1'b1;
    end else if (be_accept & s_be_end) begin
      be_accept_reg <= 1'b0;
    end
  end

  assign s_be_ready = be_accept_reg & be_room;

  // FRAGMENT NUMBERS
  // Fragment numbers per Alloc-ID index, valid where the mark is set. The
  // marks are flops, not a RAM, because each build clears them all in one cycle.
  reg [FRAGMENT_TABLE-1:0] fragment_mark_reg;

  // LOOKUP PIPELINE
  always @(posedge clk) begin
    if (!rst_n) begin
      lookup1_valid_reg <= 1'b0;
      lookup2_valid_reg <= 1'b0;
      lookup3_valid_reg <= 1'b0;
    end else begin
      lookup1_valid_reg <= be_accept;
      lookup2_valid_reg <= lookup1_valid_reg;
      lookup3_valid_reg <= lookup2_valid_reg;
    end
  end

  always @(posedge clk) begin
    lookup1_item_reg <= {
      s_be_end,
      s_be_index,
      s_be_alloc_id,
      s_be_onu,
      s_be_profile,
      s_be_words,
      s_be_status_request,
      s_be_wavelength
    };
    lookup2_item_reg <= lookup1_item_reg;
    lookup2_mark_reg <= fragment_mark_reg[lookup1_index];
    lookup3_item_reg <= lookup2_item_reg;
    lookup3_mark_reg <= lookup2_mark_reg;
  end

  // The RAM has no reset, so its write is held low through reset. The read
  // enable is a reset register and takes no gate, which would put the reset
  // net in front of the read multiplexer.
  dsc_ram_1r1w #(
      .WIDTH(TAG_SUB_W),
      .DEPTH(FRAGMENT_TABLE)
  ) fragment_ram (
      .clk          (clk),
      .read_enable  (lookup1_valid_reg),
      .read_address (lookup1_index),
      .read_data    (lookup_number),
      .write_enable (rst_n & number_write),
      .write_address(number_index),
      .write_data   (number_value)
  );

  // ITEM FIFO
  dsc_fifo #(
      .WIDTH(BE_W),
      .DEPTH(BE_DEPTH)
  ) be_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(lookup3_valid_reg),
      .s_ready(be_fifo_ready),
      .s_data ({lookup3_item_reg, lookup3_mark_reg ? lookup_number : {TAG_SUB_W{1'b0}}}),
      .m_valid(m_be_valid),
      .m_ready(m_be_ready),
      .m_data (be_fifo_data),
      .count  (be_fifo_count)
  );

  // MARKS
  always @(posedge clk) begin
    if (!rst_n || start) begin
      fragment_mark_reg <= {FRAGMENT_TABLE{1'b0}};
    end else if (number_write) begin
      fragment_mark_reg[number_index] <= 1'b1;
    end
  end

  assign {m_be_end, m_be_index, m_be_alloc_id, m_be_onu, m_be_profile, m_be_words,
          m_be_status_request, m_be_wavelength, m_be_number} = be_fifo_data;

  wire unused_lookup = be_fifo_ready;

endmodule
