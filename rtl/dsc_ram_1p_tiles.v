// One-port RAM array tiled from PDK macros, with a registered output mux.

`include "dsc_widths.vh"

module dsc_ram_1p_tiles #(
    parameter WIDTH = 32,
    parameter DEPTH = 512
) (
    input  wire                     clk,
    input  wire                     enable,
    input  wire                     write_enable,
    input  wire [$clog2(DEPTH)-1:0] address,
    input  wire [        WIDTH-1:0] write_data,
    output wire [        WIDTH-1:0] read_data
);

  // MACRO TABLE
  localparam MACRO_COUNT = 7;
  localparam HALO = 40;  // 0.1 um, 2 um on each side

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0: macro_depth = 512;
        1: macro_depth = 256;
        2: macro_depth = 128;
        3: macro_depth = 256;
        4: macro_depth = 256;
        5: macro_depth = 256;
        default: macro_depth = 2048;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 8;
        1: macro_width = 32;
        2: macro_width = 64;
        3: macro_width = 64;
        4: macro_width = 128;
        5: macro_width = 256;
        default: macro_width = 39;
      endcase
    end
  endfunction

  // Placed footprint in 0.1 um squared, halo included
  function integer macro_area;
    input integer index;
    begin
      case (index)
        0: macro_area = (42 + HALO) * (420 + HALO);
        1: macro_area = (84 + HALO) * (420 + HALO);
        2: macro_area = (167 + HALO) * (216 + HALO);
        3: macro_area = (167 + HALO) * (420 + HALO);
        4: macro_area = (167 + HALO) * (840 + HALO);
        5: macro_area = (333 + HALO) * (840 + HALO);
        default: macro_area = (203 + HALO) * (1666 + HALO);
      endcase
    end
  endfunction

  `include "dsc_ram_best_macro.vh"

  // GEOMETRY
  localparam MACRO = best_macro(WIDTH, DEPTH);
  localparam MACRO_DEPTH = macro_depth(MACRO);
  localparam MACRO_WIDTH = macro_width(MACRO);
  localparam MACRO_ADDRESS_WIDTH = $clog2(MACRO_DEPTH);
  localparam ADDRESS_WIDTH = $clog2(DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  // ADDRESS AND DATA SPLIT
  wire [MACRO_ADDRESS_WIDTH-1:0] macro_address;
  wire [          ROW_WIDTH-1:0] row;
  wire [       PADDED_WIDTH-1:0] padded_write_data;
  wire [  ROWS*PADDED_WIDTH-1:0] tile_read_data;

  generate
    if (ROWS > 1) begin : row_select
      assign macro_address = address[MACRO_ADDRESS_WIDTH-1:0];
      assign row = address[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
    end else if (ADDRESS_WIDTH < MACRO_ADDRESS_WIDTH) begin : short_address
      assign macro_address = {{(MACRO_ADDRESS_WIDTH - ADDRESS_WIDTH) {1'b0}}, address};
      assign row = 1'b0;
    end else begin : full_address
      assign macro_address = address;
      assign row = 1'b0;
    end

    if (PADDED_WIDTH > WIDTH) begin : pad
      assign padded_write_data = {{(PADDED_WIDTH - WIDTH) {1'b0}}, write_data};
    end else begin : no_pad
      assign padded_write_data = write_data;
    end
  endgenerate

  // TILES
  genvar row_index;
  genvar column_index;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : tile_row
      wire row_enable = enable & (row == row_index);

      for (column_index = 0; column_index < COLUMNS; column_index = column_index + 1) begin : tile
        dsc_ram_1p_macro #(
            .MACRO_DEPTH(MACRO_DEPTH),
            .MACRO_WIDTH(MACRO_WIDTH)
        ) macro (
            .clk         (clk),
            .enable      (row_enable),
            .write_enable(write_enable),
            .address     (macro_address),
            .write_data  (padded_write_data[column_index*MACRO_WIDTH+:MACRO_WIDTH]),
            .read_data   (tile_read_data[(row_index*COLUMNS+column_index)*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  endgenerate

  // READ PIPELINE
  // The read flag and the row are copied for every 32 output bits, so that no
  // one flop drives the whole output register and mux. The copies are equal,
  // and are kept so that synthesis does not join them again.
  localparam SLICE_WIDTH = 32;
  localparam SLICES = (WIDTH + SLICE_WIDTH - 1) / SLICE_WIDTH;

  wire read_pending_next = enable & ~write_enable;

  (* keep *) reg [SLICES-1:0] read_pending_reg;
  reg [WIDTH-1:0] read_data_reg;

  // Not reset because the interface carries no reset. The flags follow
  // the enable one cycle later, so they are known from the first clock on.
  always @(posedge clk) begin
    read_pending_reg <= {SLICES{read_pending_next}};
  end

  // The mux is padded to a power of two rows, so that no row number reads
  // past the array.
  localparam MUX_ROWS = (ROWS > 1) ? 1 << ROW_WIDTH : 1;

  wire [MUX_ROWS*PADDED_WIDTH-1:0] mux_data;

  generate
    if (MUX_ROWS > ROWS) begin : pad_rows
      assign mux_data = {{((MUX_ROWS - ROWS) * PADDED_WIDTH) {1'b0}}, tile_read_data};
    end else begin : full_rows
      assign mux_data = tile_read_data;
    end
  endgenerate

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : read_slice
      localparam LOW = slice * SLICE_WIDTH;
      localparam BITS = (WIDTH - LOW < SLICE_WIDTH) ? WIDTH - LOW : SLICE_WIDTH;

      wire [BITS-1:0] selected;

      if (ROWS > 1) begin : row_mux
        (* keep *) reg [ROW_WIDTH-1:0] read_row_reg;

        always @(posedge clk) begin
          if (read_pending_next) begin
            read_row_reg <= row;
          end
        end

        assign selected = mux_data[read_row_reg*PADDED_WIDTH+LOW+:BITS];
      end else begin : single_row
        assign selected = mux_data[LOW+:BITS];
      end

      always @(posedge clk) begin
        if (read_pending_reg[slice]) begin
          read_data_reg[LOW+:BITS] <= selected;
        end
      end
    end
  endgenerate

  generate
    if (PADDED_WIDTH > WIDTH) begin : padding_sink
      wire unused_padding = ^mux_data[PADDED_WIDTH-1:WIDTH];
    end
  endgenerate

  assign read_data = read_data_reg;

endmodule
