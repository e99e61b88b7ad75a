// Stack readout of the fill: each stack item with the gap in front of it, wavelength by wavelength in start order.

`include "dsc_widths.vh"
`include "dsc_packer_widths.vh"

module dsc_packer_readout #(
    parameter integer STACK_DEPTH = 516,
    parameter integer WAVELENGTHS = 4
) (
    input wire                                         clk,
    input wire                                         rst_n,
    input wire                                         start,
    input wire [            $clog2(STACK_DEPTH+1)-1:0] stack_size,
    input wire [WAVELENGTHS*$clog2(STACK_DEPTH+1)-1:0] section_base,
    input wire [                `DSC_WAVELENGTH_W-1:0] first_wavelength,
    input wire [                      `DSC_WORD_W-1:0] frame_length,

    // Active configuration
    input wire [`DSC_PROFILES*`DSC_OVERHEAD_W-1:0] cfg_profile_overhead,

    // Stack list RAM
    output wire                           stack_read_enable,
    output wire [$clog2(STACK_DEPTH)-1:0] stack_read_address,
    input  wire [`DSC_PACKER_STACK_W-1:0] stack_read_data,

    // Entries: a gap and the item after it, or the last gap alone
    output wire                               m_entry_valid,
    input  wire                               m_entry_ready,
    output wire                               m_entry_last,        // gap up to the frame end
    output wire                               m_entry_final,       // of the last group
    output wire [      `DSC_WAVELENGTH_W-1:0] m_entry_wavelength,
    output wire [            `DSC_WORD_W-1:0] m_entry_position,    // end of the item before
    output wire [            `DSC_WORD_W-1:0] m_entry_gap_end,
    output wire [            `DSC_WORD_W-1:0] m_entry_room,
    output wire [`DSC_PACKER_FILL_ITEM_W-1:0] m_entry_item
);

  `include "dsc_defs.vh"
  `include "dsc_packer_fields.vh"

  localparam integer ADDRESS_W = $clog2(STACK_DEPTH);
  localparam integer SIZE_W = $clog2(STACK_DEPTH + 1);
  localparam integer ITEM_W = ITEM_FILL_W;
  localparam integer ENTRY_DEPTH = 8;
  localparam integer ENTRY_COUNT_W = $clog2(ENTRY_DEPTH + 1);
  localparam integer ENTRY_W = 2 + WAVELENGTH_W + 3 * WORD_W + ITEM_W;
  localparam integer WAVELENGTH_MASK = WAVELENGTHS - 1;
  localparam integer GROUP_LAST = WAVELENGTHS - 1;

  localparam [SIZE_W-1:0] SIZE_ONE = 1;

  // STACK READOUT
  // Each entry is a gap and the stack item after it. The last entry of a
  // wavelength is the gap up to the frame end, with no item. The wavelengths
  // follow from first_wavelength, each reading its own section of the stack.
  reg                    issue_active_reg;
  reg [      SIZE_W-1:0] issue_position_reg;
  reg [      SIZE_W-1:0] issue_size_reg;  // end of the section
  reg [WAVELENGTH_W-1:0] issue_group_reg;
  reg [WAVELENGTH_W-1:0] issue_wavelength_reg;
  reg                    read1_valid_reg;
  reg                    read1_last_reg;
  reg                    read1_final_reg;
  reg [WAVELENGTH_W-1:0] read1_wavelength_reg;
  reg                    read2_valid_reg;
  reg                    read2_last_reg;
  reg                    read2_final_reg;
  reg [WAVELENGTH_W-1:0] read2_wavelength_reg;
  reg                    gap_valid_reg;
  reg                    gap_last_reg;
  reg                    gap_final_reg;
  reg [WAVELENGTH_W-1:0] gap_wavelength_reg;
  reg [      ITEM_W-1:0] gap_item_reg;
  reg [      WORD_W-1:0] gap_span_start_reg;
  reg [      WORD_W-1:0] gap_end_word_reg;
  reg [      WORD_W-1:0] previous_end_reg;

  localparam [ENTRY_COUNT_W-1:0] ENTRY_CREDITS = ENTRY_DEPTH[ENTRY_COUNT_W-1:0];

  wire [ENTRY_COUNT_W-1:0] entry_count;
  wire entry_ready;
  wire [ENTRY_W-1:0] entry_data;
  wire [ENTRY_COUNT_W-1:0] readout_in_flight = {{(ENTRY_COUNT_W - 1) {1'b0}}, read1_valid_reg} +
      {{(ENTRY_COUNT_W - 1) {1'b0}}, read2_valid_reg} + {{(ENTRY_COUNT_W - 1) {1'b0}}, gap_valid_reg};
  wire readout_room = (entry_count + readout_in_flight) < ENTRY_CREDITS;
  wire issue = issue_active_reg & readout_room;
  wire issue_last = issue_position_reg == issue_size_reg;
  wire issue_final = issue_group_reg == GROUP_LAST[WAVELENGTH_W-1:0];

  // Section of each wavelength: from its base to the next base
  wire [WAVELENGTH_W-1:0] start_wavelength = first_wavelength & WAVELENGTH_MASK[WAVELENGTH_W-1:0];
  wire [WAVELENGTH_W-1:0] next_wavelength = (issue_wavelength_reg + 1'b1) & WAVELENGTH_MASK[WAVELENGTH_W-1:0];
  wire [WAVELENGTH_W:0] start_after = {1'b0, start_wavelength} + 1'b1;
  wire [WAVELENGTH_W:0] next_after = {1'b0, next_wavelength} + 1'b1;
  // Padded to every index value, so that no read passes the end
  localparam integer BOUND_SLOTS = 2 << WAVELENGTH_W;

  wire [BOUND_SLOTS*SIZE_W-1:0] section_bounds = {
    {(BOUND_SLOTS - WAVELENGTHS) {stack_size}}, section_base
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_active_reg <= 1'b0;
    end else if (start) begin
      issue_active_reg <= 1'b1;
    end else if (issue && issue_last && issue_final) begin
      issue_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      issue_group_reg      <= {WAVELENGTH_W{1'b0}};
      issue_wavelength_reg <= start_wavelength;
      issue_position_reg   <= section_bounds[start_wavelength*SIZE_W+:SIZE_W];
      issue_size_reg       <= section_bounds[start_after*SIZE_W+:SIZE_W];
    end else if (issue && issue_last) begin
      issue_group_reg      <= issue_group_reg + 1'b1;
      issue_wavelength_reg <= next_wavelength;
      issue_position_reg   <= section_bounds[next_wavelength*SIZE_W+:SIZE_W];
      issue_size_reg       <= section_bounds[next_after*SIZE_W+:SIZE_W];
    end else if (issue) begin
      issue_position_reg <= issue_position_reg + SIZE_ONE;
    end
  end

  // The RAM has no reset, so its enable is held low through reset.
  assign stack_read_enable  = rst_n & issue & ~issue_last;
  assign stack_read_address = issue_position_reg[ADDRESS_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      read1_valid_reg <= 1'b0;
      read2_valid_reg <= 1'b0;
      gap_valid_reg   <= 1'b0;
    end else begin
      read1_valid_reg <= issue;
      read2_valid_reg <= read1_valid_reg;
      gap_valid_reg   <= read2_valid_reg;
    end
  end

  wire                  read_first = stack_read_data[ITEM_FIRST];
  wire [    WORD_W-1:0] read_start = stack_read_data[ITEM_START_LSB+:WORD_W];
  wire [    WORD_W-1:0] read_words = stack_read_data[ITEM_WORDS_LSB+:WORD_W];
  wire [ PROFILE_W-1:0] read_profile = stack_read_data[ITEM_PROFILE_LSB+:PROFILE_W];
  wire [OVERHEAD_W-1:0] read_overhead = cfg_profile_overhead[read_profile*OVERHEAD_W+:OVERHEAD_W];

  always @(posedge clk) begin
    read1_last_reg <= issue_last;
    read1_final_reg <= issue_last & issue_final;
    read1_wavelength_reg <= issue_wavelength_reg;
    read2_last_reg <= read1_last_reg;
    read2_final_reg <= read1_final_reg;
    read2_wavelength_reg <= read1_wavelength_reg;
    if (read2_valid_reg) begin
      gap_last_reg <= read2_last_reg;
      gap_final_reg <= read2_final_reg;
      gap_wavelength_reg <= read2_wavelength_reg;
      gap_item_reg <= stack_read_data[ITEM_W-1:0];
      gap_span_start_reg <= read_first ?
          read_start - {{(WORD_W - OVERHEAD_W) {1'b0}}, read_overhead} : read_start;
      gap_end_word_reg <= read_start + read_words;
    end
  end

  wire [WORD_W-1:0] gap_end = gap_last_reg ? frame_length : gap_span_start_reg;
  wire [WORD_W-1:0] gap_room = gap_end - previous_end_reg;

  always @(posedge clk) begin
    if (start) begin
      previous_end_reg <= {WORD_W{1'b0}};
    end else if (gap_valid_reg) begin
      previous_end_reg <= gap_last_reg ? {WORD_W{1'b0}} : gap_end_word_reg;
    end
  end

  dsc_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRY_DEPTH)
  ) entry_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(gap_valid_reg),
      .s_ready(entry_ready),
      .s_data({
        gap_last_reg,
        gap_final_reg,
        gap_wavelength_reg,
        previous_end_reg,
        gap_end,
        gap_room,
        gap_item_reg
      }),
      .m_valid(m_entry_valid),
      .m_ready(m_entry_ready),
      .m_data(entry_data),
      .count(entry_count)
  );

  assign {m_entry_last, m_entry_final, m_entry_wavelength, m_entry_position, m_entry_gap_end,
          m_entry_room, m_entry_item} = entry_data;

  wire unused_readout = ^{stack_read_data[STACK_W-1:ITEM_W], entry_ready};

endmodule
