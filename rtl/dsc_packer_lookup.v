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

    // Numbers written back by released grants, registered here
    input wire                      number_write,
    input wire [  `DSC_INDEX_W-1:0] number_index,
    input wire [`DSC_TAG_SUB_W-1:0] number_value,

    // Item staged in the fill, with its number as read
    input  wire [  `DSC_INDEX_W-1:0] stage_index,
    input  wire [`DSC_TAG_SUB_W-1:0] stage_number,
    output wire [`DSC_TAG_SUB_W-1:0] stage_latest,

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
  // marks are flops, not a RAM, because each build clears them all in one
  // cycle. The table is split in banks by the top bits of the index, and each
  // bank takes the write and the clear through registers of its own, so that
  // no single flop drives the whole table. The keep attribute stops
  // synthesis from joining the equal copies again.
  localparam integer NUMBER_BANKS = 4;
  localparam integer BANK_W = $clog2(NUMBER_BANKS);
  localparam integer BANK_DEPTH = FRAGMENT_TABLE / NUMBER_BANKS;
  localparam integer BANK_ADDRESS_W = INDEX_W - BANK_W;

  (* keep *) reg [NUMBER_BANKS-1:0] bank_write_reg;
  (* keep *) reg [NUMBER_BANKS*BANK_ADDRESS_W-1:0] bank_address_reg;
  (* keep *) reg [NUMBER_BANKS*TAG_SUB_W-1:0] bank_value_reg;
  (* keep *) reg [NUMBER_BANKS-1:0] bank_clear_reg;
  reg [FRAGMENT_TABLE-1:0] fragment_mark_reg;
  wire [NUMBER_BANKS*TAG_SUB_W-1:0] bank_read_data;
  integer bank;
  integer entry;

  // A write decided in the start cycle is dropped, as the fill drops it.
  always @(posedge clk) begin
    if (!rst_n || start) begin
      bank_write_reg <= {NUMBER_BANKS{1'b0}};
    end else begin
      for (bank = 0; bank < NUMBER_BANKS; bank = bank + 1) begin
        bank_write_reg[bank] <= number_write &
            (number_index[INDEX_W-1-:BANK_W] == bank[BANK_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    bank_address_reg <= {NUMBER_BANKS{number_index[BANK_ADDRESS_W-1:0]}};
    bank_value_reg   <= {NUMBER_BANKS{number_value}};
  end

  // The marks are cleared one cycle after the start. The first list item is
  // accepted a cycle after the start at the earliest and reads its mark a
  // cycle later still, and no number is written in between.
  always @(posedge clk) begin
    if (!rst_n) begin
      bank_clear_reg <= {NUMBER_BANKS{1'b0}};
    end else begin
      bank_clear_reg <= {NUMBER_BANKS{start}};
    end
  end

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
  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < NUMBER_BANKS; bank_index = bank_index + 1) begin : number_bank
      dsc_ram_1r1w #(
          .WIDTH(TAG_SUB_W),
          .DEPTH(BANK_DEPTH)
      ) fragment_ram (
          .clk          (clk),
          .read_enable  (lookup1_valid_reg),
          .read_address (lookup1_index[BANK_ADDRESS_W-1:0]),
          .read_data    (bank_read_data[bank_index*TAG_SUB_W+:TAG_SUB_W]),
          .write_enable (rst_n & bank_write_reg[bank_index]),
          .write_address(bank_address_reg[bank_index*BANK_ADDRESS_W+:BANK_ADDRESS_W]),
          .write_data   (bank_value_reg[bank_index*TAG_SUB_W+:TAG_SUB_W])
      );
    end
  endgenerate

  wire [BANK_W-1:0] lookup3_bank = lookup3_item_reg[BE_ITEM_W-2-:BANK_W];

  assign lookup_number = bank_read_data[lookup3_bank*TAG_SUB_W+:TAG_SUB_W];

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
    for (bank = 0; bank < NUMBER_BANKS; bank = bank + 1) begin
      for (entry = 0; entry < BANK_DEPTH; entry = entry + 1) begin
        if (!rst_n || bank_clear_reg[bank]) begin
          fragment_mark_reg[bank*BANK_DEPTH+entry] <= 1'b0;
        end else if (bank_write_reg[bank] &&
                     bank_address_reg[bank*BANK_ADDRESS_W+:BANK_ADDRESS_W] == entry[BANK_ADDRESS_W-1:0]) begin
          fragment_mark_reg[bank*BANK_DEPTH+entry] <= 1'b1;
        end
      end
    end
  end

  // WRITE HISTORY
  // Every write made after a list item read its number is still in the write
  // register or in the history, which hold one write for each item that can
  // be ahead of it, and the newest match wins.
  localparam integer HISTORY_DEPTH = BE_DEPTH + 1;

  reg number_write_reg;
  reg [INDEX_W-1:0] number_index_reg;
  reg [TAG_SUB_W-1:0] number_value_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      number_write_reg <= 1'b0;
    end else begin
      number_write_reg <= number_write;
    end
  end

  always @(posedge clk) begin
    number_index_reg <= number_index;
    number_value_reg <= number_value;
  end

  reg [HISTORY_DEPTH-1:0] history_valid_reg;
  reg [INDEX_W-1:0] history_index_reg[0:HISTORY_DEPTH-1];
  reg [TAG_SUB_W-1:0] history_number_reg[0:HISTORY_DEPTH-1];
  reg [TAG_SUB_W-1:0] history_number;
  integer age;

  always @* begin
    history_number = stage_number;
    for (age = HISTORY_DEPTH - 1; age >= 0; age = age - 1) begin
      if (history_valid_reg[age] && history_index_reg[age] == stage_index) begin
        history_number = history_number_reg[age];
      end
    end
    if (number_write_reg && number_index_reg == stage_index) begin
      history_number = number_value_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      history_valid_reg <= {HISTORY_DEPTH{1'b0}};
    end else if (number_write_reg) begin
      history_valid_reg <= {history_valid_reg[HISTORY_DEPTH-2:0], 1'b1};
    end
  end

  always @(posedge clk) begin
    if (number_write_reg) begin
      history_index_reg[0]  <= number_index_reg;
      history_number_reg[0] <= number_value_reg;
      for (age = 1; age < HISTORY_DEPTH; age = age + 1) begin
        history_index_reg[age]  <= history_index_reg[age-1];
        history_number_reg[age] <= history_number_reg[age-1];
      end
    end
  end

  assign stage_latest = history_number;

  assign {m_be_end, m_be_index, m_be_alloc_id, m_be_onu, m_be_profile, m_be_words,
          m_be_status_request, m_be_wavelength, m_be_number} = be_fifo_data;

  wire unused_lookup = be_fifo_ready;

endmodule
