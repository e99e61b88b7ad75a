// DBA list output: the first group streams through the FIFO, later groups wait in a region of the list RAM.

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

    // Items from the walks, in the order made
    input  wire                            item_push,
    input  wire                            item_stream,
    input  wire [     `DSC_DBA_ITEM_W-2:0] item_fields,
    output wire [   `DSC_WAVELENGTH_W-1:0] stream_wavelength,
    output wire                            list_ready,
    output wire [$clog2(LIST_DEPTH+1)-1:0] list_count,

    // Stored groups, then the end beat
    input  wire readout_start,
    output wire readout_busy,
    input  wire end_push,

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
  // An entry gives at most three items per build (assured or poll, and one in
  // each class walk), so the regions of all wavelengths together fit three
  // words per best-effort entry.
  localparam integer LIST_COUNT_W = $clog2(LIST_DEPTH + 1);
  localparam integer ENTRIES = ALLOCS - FH_ALLOCS;
  localparam integer COUNT_W = $clog2(ALLOCS + 1);
  localparam integer RAM_DEPTH = 3 * ENTRIES;
  localparam integer RAM_ADDRESS_W = $clog2(RAM_DEPTH);
  localparam integer OFFSET_W = RAM_ADDRESS_W + 1;

  // Region writes, for the checker only
  wire                    region_write;
  wire [WAVELENGTH_W-1:0] region_wavelength;
  wire [    OFFSET_W-1:0] region_offset;
  wire                    unused_region = &{1'b0, region_write, region_wavelength, region_offset};

  // OUTPUT FIFO
  // The end beat is zeroed at the output, where its bit selects, because
  // end_push would otherwise drive the data of every FIFO entry.
  wire                    stream_push;
  wire                    stored_push;
  wire [      ITEM_W-2:0] stored_fields;
  wire                    list_valid;
  wire [      ITEM_W-1:0] list_data;
  wire [      ITEM_W-1:0] push_data = stored_push ? {1'b0, stored_fields} : {end_push, item_fields};

  dsc_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(LIST_DEPTH)
  ) list_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stream_push | stored_push | end_push),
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

  generate
    if (WAVELENGTHS == 1) begin : single

      // ONE WAVELENGTH
      // Every item streams, as the list of a one-wavelength build.
      assign stream_push = item_push;
      assign stream_wavelength = {WAVELENGTH_W{1'b0}};
      assign stored_push = 1'b0;
      assign stored_fields = {(ITEM_W - 1) {1'b0}};
      assign readout_busy = 1'b0;
      assign region_write = 1'b0;
      assign region_wavelength = {WAVELENGTH_W{1'b0}};
      assign region_offset = {OFFSET_W{1'b0}};

      wire unused_single = &{
        1'b0, list_begin, group_first, entry_counts, readout_start, item_stream
      };

    end else begin : grouped

      localparam integer SPACE = 1 << WAVELENGTH_W;
      localparam integer WAVELENGTH_LAST = WAVELENGTHS - 1;
      localparam [WAVELENGTH_W-1:0] WAVELENGTH_MASK = WAVELENGTH_LAST[WAVELENGTH_W-1:0];
      localparam [WAVELENGTH_W-1:0] GROUP_LAST = WAVELENGTH_LAST[WAVELENGTH_W-1:0];
      localparam [OFFSET_W-1:0] OFFSET_ONE = 1;
      localparam [LIST_COUNT_W:0] LIST_LIMIT = LIST_DEPTH[LIST_COUNT_W:0];

      integer wavelength;

      // REGION BASES
      // Region w starts at three words per entry of the wavelengths below w.
      // The bases follow the counts through one add per stage and settle
      // four cycles after the preparation walk, long before the first item
      // of the walks is written.
      reg [OFFSET_W-1:0] triple_reg[0:SPACE-1];
      reg [OFFSET_W-1:0] base_reg[0:SPACE-1];
      wire [OFFSET_W-1:0] count_wide[0:SPACE-1];

      genvar lane;
      for (lane = 0; lane < SPACE; lane = lane + 1) begin : counts
        if (lane < WAVELENGTHS) begin : used
          assign count_wide[lane] = {
            {(OFFSET_W - COUNT_W) {1'b0}}, entry_counts[lane*COUNT_W+:COUNT_W]
          };
        end else begin : unused
          assign count_wide[lane] = {OFFSET_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        for (wavelength = 0; wavelength < SPACE; wavelength = wavelength + 1) begin
          triple_reg[wavelength] <= count_wide[wavelength] +
              {count_wide[wavelength][OFFSET_W-2:0], 1'b0};
          if (wavelength == 0) begin
            base_reg[wavelength] <= {OFFSET_W{1'b0}};
          end else begin
            base_reg[wavelength] <= base_reg[wavelength-1] + triple_reg[wavelength-1];
          end
        end
      end

      // STREAMED GROUP
      // The first group in the order that can hold an item streams while the
      // walks run. Earlier groups have no entry and stay empty.
      reg [WAVELENGTH_W-1:0] group_first_reg;
      reg [WAVELENGTH_W-1:0] stream_wavelength_reg;
      reg [WAVELENGTH_W-1:0] stream_pick;
      reg [WAVELENGTH_W-1:0] stream_candidate;

      always @* begin
        stream_pick = group_first & WAVELENGTH_MASK;
        for (wavelength = WAVELENGTHS - 1; wavelength >= 0; wavelength = wavelength - 1) begin
          stream_candidate = (group_first + wavelength[WAVELENGTH_W-1:0]) & WAVELENGTH_MASK;
          if (entry_counts[stream_candidate*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}}) begin
            stream_pick = stream_candidate;
          end
        end
      end

      always @(posedge clk) begin
        if (list_begin) begin
          group_first_reg       <= group_first & WAVELENGTH_MASK;
          stream_wavelength_reg <= stream_pick;
        end
      end

      // REGION WRITES
      // A stored item is registered first, because the wavelength bits of the
      // walk's last stage fan out widely. The walk ends two cycles after its
      // last push at the earliest, so the readout sees every offset.
      wire [WAVELENGTH_W-1:0] item_wavelength = item_fields[ITEM_WAVELENGTH_LSB+:WAVELENGTH_W];
      wire stored_item = item_push & ~item_stream;

      reg store_reg;
      reg [WAVELENGTH_W-1:0] store_wavelength_reg;
      reg [SPACE-1:0] store_select_reg;  // one-hot wavelength
      reg [ITEM_W-2:0] store_fields_reg;
      reg [OFFSET_W-1:0] offset_reg[0:SPACE-1];  // items written to each region
      reg write_reg;
      reg [RAM_ADDRESS_W-1:0] write_address_reg;
      reg [ITEM_W-2:0] write_data_reg;

      wire [OFFSET_W-1:0] write_address = base_reg[store_wavelength_reg] +
          offset_reg[store_wavelength_reg];

      always @(posedge clk) begin
        if (!rst_n) begin
          store_reg <= 1'b0;
          write_reg <= 1'b0;
        end else begin
          store_reg <= stored_item;
          write_reg <= store_reg;
        end
      end

      always @(posedge clk) begin
        if (stored_item) begin
          store_wavelength_reg <= item_wavelength;
          store_fields_reg     <= item_fields;
          for (wavelength = 0; wavelength < SPACE; wavelength = wavelength + 1) begin
            store_select_reg[wavelength] <= item_wavelength == wavelength[WAVELENGTH_W-1:0];
          end
        end
      end

      always @(posedge clk) begin
        for (wavelength = 0; wavelength < SPACE; wavelength = wavelength + 1) begin
          if (!rst_n || list_begin) begin
            offset_reg[wavelength] <= {OFFSET_W{1'b0}};
          end else if (store_reg && store_select_reg[wavelength]) begin
            offset_reg[wavelength] <= offset_reg[wavelength] + OFFSET_ONE;
          end
        end
      end

      always @(posedge clk) begin
        if (store_reg) begin
          write_address_reg <= write_address[RAM_ADDRESS_W-1:0];
          write_data_reg    <= store_fields_reg;
        end
      end

      // READOUT
      // Groups are read in the order of the frame, each from its base. A read
      // goes out only while the FIFO has room for every read in flight.
      reg readout_active_reg;
      reg [WAVELENGTH_W-1:0] group_reg;  // groups after the first in the order
      reg [OFFSET_W-1:0] read_offset_reg;
      reg read_reg;
      reg [RAM_ADDRESS_W-1:0] read_address_reg;
      reg read1_reg;
      reg read2_reg;

      wire [WAVELENGTH_W-1:0] read_wavelength = (group_first_reg + group_reg) & WAVELENGTH_MASK;
      wire group_done = read_offset_reg == offset_reg[read_wavelength];
      wire [LIST_COUNT_W:0] read_reserved = {1'b0, list_count} +
          {{LIST_COUNT_W{1'b0}}, read_reg} + {{LIST_COUNT_W{1'b0}}, read1_reg} +
          {{LIST_COUNT_W{1'b0}}, read2_reg};
      wire read_room = read_reserved < LIST_LIMIT;
      wire read_issue = readout_active_reg & ~group_done & read_room;
      wire [OFFSET_W-1:0] read_address = base_reg[read_wavelength] + read_offset_reg;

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
          group_reg       <= {WAVELENGTH_W{1'b0}};
          read_offset_reg <= {OFFSET_W{1'b0}};
        end else if (readout_active_reg && group_done) begin
          group_reg       <= group_reg + 1'b1;
          read_offset_reg <= {OFFSET_W{1'b0}};
        end else if (read_issue) begin
          read_offset_reg <= read_offset_reg + OFFSET_ONE;
        end
      end

      always @(posedge clk) begin
        if (read_issue) begin
          read_address_reg <= read_address[RAM_ADDRESS_W-1:0];
        end
      end

      // LIST RAM
      // The RAM has no reset, so its enables are held low through reset.
      wire [ITEM_W-2:0] read_data;

      dsc_ram_1r1w #(
          .WIDTH(ITEM_W - 1),
          .DEPTH(RAM_DEPTH)
      ) list_ram (
          .clk          (clk),
          .read_enable  (rst_n & read_reg),
          .read_address (read_address_reg),
          .read_data    (read_data),
          .write_enable (rst_n & write_reg),
          .write_address(write_address_reg),
          .write_data   (write_data_reg)
      );

      assign stream_push = item_push & item_stream;
      assign stream_wavelength = stream_wavelength_reg;
      assign stored_push = read2_reg;
      assign stored_fields = read_data;
      assign readout_busy = readout_start | readout_active_reg | read_reg | read1_reg | read2_reg;
      assign region_write = store_reg;
      assign region_wavelength = store_wavelength_reg;
      assign region_offset = offset_reg[store_wavelength_reg];

      wire unused_grouped = &{
        1'b0, write_address[OFFSET_W-1:RAM_ADDRESS_W], read_address[OFFSET_W-1:RAM_ADDRESS_W]
      };

    end
  endgenerate

endmodule
