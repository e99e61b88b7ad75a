// DBA list output: one item per entry held in a region of the list RAM per wavelength, read out after the walks.

`include "dsc_widths.vh"
`include "dsc_dba_widths.vh"

module dsc_dba_list #(
    parameter integer ALLOCS      = 512,
    parameter integer FH_ALLOCS   = 32,
    parameter integer LIST_DEPTH  = 16,
    parameter integer WAVELENGTHS = 4
) (
    input wire clk,
    input wire rst_n,

    // Build
    input wire                                      list_begin,
    input wire [             `DSC_WAVELENGTH_W-1:0] group_first,
    input wire [WAVELENGTHS*($clog2(ALLOCS+1))-1:0] entry_counts,

    // Regions and item writes of the walks
    output wire [WAVELENGTHS*$clog2(ALLOCS-FH_ALLOCS+1)-1:0] region_base,
    input  wire [WAVELENGTHS*$clog2(ALLOCS-FH_ALLOCS+1)-1:0] region_end,
    input  wire                                             item_write,
    input  wire [              $clog2(ALLOCS-FH_ALLOCS)-1:0] item_address,
    input  wire [                     `DSC_DBA_ITEM_W-2:0] item_fields,

    // Groups, then the end beat
    input  wire readout_start,
    output wire readout_busy,
    input  wire end_push,
    output wire list_ready,

    // Best-effort list
    output wire                         m_be_valid,
    input  wire                         m_be_ready,
    output wire                         m_be_end,
    output wire [     `DSC_INDEX_W-1:0] m_be_index,
    output wire [  `DSC_ALLOC_ID_W-1:0] m_be_alloc_id,
    output wire [       `DSC_ONU_W-1:0] m_be_onu,
    output wire [   `DSC_PROFILE_W-1:0] m_be_profile,
    output wire [      `DSC_WORD_W-1:0] m_be_words,
    output wire                         m_be_status_request,
    output wire [`DSC_WAVELENGTH_W-1:0] m_be_wavelength
);

  `include "dsc_defs.vh"
  `include "dsc_dba_fields.vh"

  // SIZES
  // An entry has at most one item per build, so the regions of all
  // wavelengths together fit one word per best-effort entry.
  localparam integer LIST_COUNT_W = $clog2(LIST_DEPTH + 1);
  localparam integer ENTRIES = ALLOCS - FH_ALLOCS;
  localparam integer COUNT_W = $clog2(ALLOCS + 1);
  localparam integer REGION_W = $clog2(ENTRIES + 1);
  localparam integer ADDRESS_W = $clog2(ENTRIES);
  localparam integer SPACE = 1 << WAVELENGTH_W;
  localparam integer WAVELENGTH_LAST = WAVELENGTHS - 1;
  localparam [WAVELENGTH_W-1:0] WAVELENGTH_MASK = WAVELENGTH_LAST[WAVELENGTH_W-1:0];
  localparam [WAVELENGTH_W-1:0] GROUP_LAST = WAVELENGTH_LAST[WAVELENGTH_W-1:0];
  localparam [REGION_W-1:0] POINTER_ONE = 1;
  localparam [LIST_COUNT_W:0] LIST_LIMIT = LIST_DEPTH[LIST_COUNT_W:0];

  integer wavelength;
  integer below;

  // REGION BASES
  // Region w starts at the count of walking entries of the wavelengths below
  // w. The bases are registered once, so they settle in the cycle after the
  // preparation walk's last count, before the walks load them.
  reg [REGION_W-1:0] count_wide[0:SPACE-1];
  reg [REGION_W-1:0] base_sum[0:SPACE-1];
  reg [REGION_W-1:0] base_reg[0:SPACE-1];
  reg [REGION_W-1:0] end_wide[0:SPACE-1];

  always @* begin
    for (wavelength = 0; wavelength < SPACE; wavelength = wavelength + 1) begin
      count_wide[wavelength] = {REGION_W{1'b0}};
      end_wide[wavelength]   = {REGION_W{1'b0}};
      if (wavelength < WAVELENGTHS) begin
        count_wide[wavelength] = entry_counts[wavelength*COUNT_W+:REGION_W];
        end_wide[wavelength]   = region_end[wavelength*REGION_W+:REGION_W];
      end
    end
    for (wavelength = 0; wavelength < SPACE; wavelength = wavelength + 1) begin
      base_sum[wavelength] = {REGION_W{1'b0}};
      for (below = 0; below < wavelength; below = below + 1) begin
        base_sum[wavelength] = base_sum[wavelength] + count_wide[below];
      end
    end
  end

  always @(posedge clk) begin
    for (wavelength = 0; wavelength < SPACE; wavelength = wavelength + 1) begin
      base_reg[wavelength] <= base_sum[wavelength];
    end
  end

  // READOUT
  // Groups are read in the order of the frame, each from its base to the
  // end the walks reached. A read goes out only while the FIFO has room for
  // every read in flight.
  wire [LIST_COUNT_W-1:0] list_count;
  reg [WAVELENGTH_W-1:0] group_first_reg;
  reg readout_active_reg;
  reg [WAVELENGTH_W-1:0] group_reg;  // groups after the first in the order
  reg [REGION_W-1:0] read_pointer_reg;
  reg read_reg;
  reg [ADDRESS_W-1:0] read_address_reg;
  reg read1_reg;
  reg read2_reg;

  always @(posedge clk) begin
    if (list_begin) begin
      group_first_reg <= group_first & WAVELENGTH_MASK;
    end
  end

  wire [WAVELENGTH_W-1:0] read_wavelength = (group_first_reg + group_reg) & WAVELENGTH_MASK;
  wire [WAVELENGTH_W-1:0] next_wavelength = (read_wavelength + 1'b1) & WAVELENGTH_MASK;
  wire group_done = read_pointer_reg == end_wide[read_wavelength];
  wire [LIST_COUNT_W:0] read_reserved = {1'b0, list_count} +
      {{LIST_COUNT_W{1'b0}}, read_reg} + {{LIST_COUNT_W{1'b0}}, read1_reg} +
      {{LIST_COUNT_W{1'b0}}, read2_reg};
  wire read_room = read_reserved < LIST_LIMIT;
  wire read_issue = readout_active_reg & ~group_done & read_room;

  always @(posedge clk) begin
    if (!rst_n) begin
      readout_active_reg <= 1'b0;
      read_reg           <= 1'b0;
      read1_reg          <= 1'b0;
      read2_reg          <= 1'b0;
    end else begin
      if (readout_start) begin
        readout_active_reg <= 1'b1;
      end else if (readout_active_reg && group_done && group_reg == GROUP_LAST) begin
        readout_active_reg <= 1'b0;
      end
      read_reg  <= read_issue;
      read1_reg <= read_reg;
      read2_reg <= read1_reg;
    end
  end

  always @(posedge clk) begin
    if (readout_start) begin
      group_reg        <= {WAVELENGTH_W{1'b0}};
      read_pointer_reg <= base_reg[group_first_reg];
    end else if (readout_active_reg && group_done) begin
      group_reg        <= group_reg + 1'b1;
      read_pointer_reg <= base_reg[next_wavelength];
    end else if (read_issue) begin
      read_pointer_reg <= read_pointer_reg + POINTER_ONE;
    end
  end

  always @(posedge clk) begin
    if (read_issue) begin
      read_address_reg <= read_pointer_reg[ADDRESS_W-1:0];
    end
  end

  // LIST RAM
  // The RAM has no reset, so its enables are held low through reset. The
  // walks write it and the readout reads it, never in the same list phase.
  wire [ITEM_W-2:0] read_data;

  dsc_ram_1r1w #(
      .WIDTH(ITEM_W - 1),
      .DEPTH(ENTRIES)
  ) list_ram (
      .clk          (clk),
      .read_enable  (rst_n & read_reg),
      .read_address (read_address_reg),
      .read_data    (read_data),
      .write_enable (rst_n & item_write),
      .write_address(item_address),
      .write_data   (item_fields)
  );

  // OUTPUT FIFO
  // The end beat is zeroed at the output, where its bit selects, because
  // end_push would otherwise drive the data of every FIFO entry.
  wire             list_valid;
  wire [ITEM_W-1:0] list_data;
  wire [ITEM_W-1:0] push_data = {end_push, read_data};

  dsc_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(LIST_DEPTH)
  ) list_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read2_reg | end_push),
      .s_ready(list_ready),
      .s_data (push_data),
      .m_valid(list_valid),
      .m_ready(m_be_ready),
      .m_data (list_data),
      .count  (list_count)
  );

  wire [ITEM_W-1:0] end_item = {1'b1, {(ITEM_W - 1) {1'b0}}};
  wire [ITEM_W-1:0] list_item = list_data[ITEM_END_BIT] ? end_item : list_data;

  assign m_be_valid = list_valid;
  assign m_be_end = list_item[ITEM_END_BIT];
  assign m_be_index = list_item[ITEM_INDEX_LSB+:INDEX_W];
  assign m_be_alloc_id = list_item[ITEM_ALLOC_ID_LSB+:ALLOC_ID_W];
  assign m_be_onu = list_item[ITEM_ONU_LSB+:ONU_W];
  assign m_be_profile = list_item[ITEM_PROFILE_LSB+:PROFILE_W];
  assign m_be_words = list_item[ITEM_WORDS_LSB+:WORD_W];
  assign m_be_status_request = list_item[ITEM_REQUEST_BIT];
  assign m_be_wavelength = list_item[ITEM_WAVELENGTH_LSB+:WAVELENGTH_W];

  // OUTPUTS
  genvar lane;
  genvar high;
  generate
    for (lane = 0; lane < WAVELENGTHS; lane = lane + 1) begin : lanes
      assign region_base[lane*REGION_W+:REGION_W] = base_reg[lane];
    end
  endgenerate

  assign readout_busy = readout_start | readout_active_reg | read_reg | read1_reg | read2_reg;

  // A count never passes the entries, so its top bits are 0.
  generate
    if (REGION_W < COUNT_W) begin : narrow_counts
      for (high = 0; high < WAVELENGTHS; high = high + 1) begin : counts
        wire unused_high = &{1'b0, entry_counts[high*COUNT_W+REGION_W+:COUNT_W-REGION_W]};
      end
    end
    if (ADDRESS_W < REGION_W) begin : narrow_pointer
      wire unused_pointer = &{1'b0, read_pointer_reg[REGION_W-1:ADDRESS_W]};
    end
  endgenerate

endmodule
