// Register-file array tiled from PDK macros, with a registered output mux.

`include "dsc_widths.vh"

module dsc_ram_1r1w_tiles #(
    parameter WIDTH = 32,
    parameter DEPTH = 512
) (
    input  wire                     clk,
    input  wire                     read_enable,
    input  wire [$clog2(DEPTH)-1:0] read_address,
    output wire [        WIDTH-1:0] read_data,
    input  wire                     write_enable,
    input  wire [$clog2(DEPTH)-1:0] write_address,
    input  wire [        WIDTH-1:0] write_data
);

  // MACRO TABLE
  localparam MACRO_COUNT = 3;
  localparam HALO = 40;  // 0.1 um, 2 um on each side

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0: macro_depth = 32;
        1: macro_depth = 64;
        default: macro_depth = 128;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 46;
        default: macro_width = 64;
      endcase
    end
  endfunction

  // Placed footprint in 0.1 um squared, halo included
  function integer macro_area;
    input integer index;
    begin
      case (index)
        0: macro_area = (61 + HALO) * (168 + HALO);
        1: macro_area = (84 + HALO) * (280 + HALO);
        default: macro_area = (84 + HALO) * (336 + HALO);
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
  wire [MACRO_ADDRESS_WIDTH-1:0] macro_read_address;
  wire [MACRO_ADDRESS_WIDTH-1:0] macro_write_address;
  wire [          ROW_WIDTH-1:0] read_row;
  wire [          ROW_WIDTH-1:0] write_row;
  wire [       PADDED_WIDTH-1:0] padded_write_data;
  wire [  ROWS*PADDED_WIDTH-1:0] tile_read_data;

  generate
    if (ROWS > 1) begin : row_select
      assign macro_read_address  = read_address[MACRO_ADDRESS_WIDTH-1:0];
      assign macro_write_address = write_address[MACRO_ADDRESS_WIDTH-1:0];
      assign read_row            = read_address[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
      assign write_row           = write_address[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
    end else if (ADDRESS_WIDTH < MACRO_ADDRESS_WIDTH) begin : short_address
      assign macro_read_address  = {{(MACRO_ADDRESS_WIDTH - ADDRESS_WIDTH) {1'b0}}, read_address};
      assign macro_write_address = {{(MACRO_ADDRESS_WIDTH - ADDRESS_WIDTH) {1'b0}}, write_address};
      assign read_row            = 1'b0;
      assign write_row           = 1'b0;
    end else begin : full_address
      assign macro_read_address  = read_address;
      assign macro_write_address = write_address;
      assign read_row            = 1'b0;
      assign write_row           = 1'b0;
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
      wire row_read_enable = read_enable & (read_row == row_index);
      wire row_write_enable = write_enable & (write_row == row_index);

      for (column_index = 0; column_index < COLUMNS; column_index = column_index + 1) begin : tile
        dsc_ram_1r1w_macro #(
            .MACRO_DEPTH(MACRO_DEPTH),
            .MACRO_WIDTH(MACRO_WIDTH)
        ) macro (
            .clk(clk),
            .read_enable(row_read_enable),
            .read_address(macro_read_address),
            .read_data(tile_read_data[(row_index*COLUMNS+column_index)*MACRO_WIDTH+:MACRO_WIDTH]),
            .write_enable(row_write_enable),
            .write_address(macro_write_address),
            .write_data(padded_write_data[column_index*MACRO_WIDTH+:MACRO_WIDTH])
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

  (* keep *)reg [SLICES-1:0] read_pending_reg;
  reg [ WIDTH-1:0] read_data_reg;

  // Not reset because the interface carries no reset. The flags follow
  // the enable one cycle later, so they are known from the first clock on.
  always @(posedge clk) begin
    read_pending_reg <= {SLICES{read_enable}};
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
          if (read_enable) begin
            read_row_reg <= read_row;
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
