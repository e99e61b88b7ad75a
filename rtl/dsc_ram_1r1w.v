// RAM with one read and one write port and a registered output, as flops or as tiled PDK macros.

`include "dsc_widths.vh"

module dsc_ram_1r1w #(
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

  localparam FLOP_LIMIT = 4096;  // bits

  generate
    if (WIDTH * DEPTH <= FLOP_LIMIT) begin : flops

      localparam ADDRESS_WIDTH = $clog2(DEPTH);
      localparam integer LAST_INDEX = DEPTH - 1;
      localparam [ADDRESS_WIDTH-1:0] LAST_ADDRESS = LAST_INDEX[ADDRESS_WIDTH-1:0];

      reg [WIDTH-1:0] memory           [0:DEPTH-1];
      reg [WIDTH-1:0] array_data_reg;
      reg [WIDTH-1:0] read_data_reg;
      reg             read_pending_reg;

      // ARRAY
      always @(posedge clk) begin
        if (write_enable) begin
          memory[write_address] <= write_data;
        end
      end

      // A read of the address being written returns the old word, as the
      // macros do. A read past the last word gives zeros, so that the netlist
      // matches the simulation when DEPTH is not a power of two.
      if ((1 << ADDRESS_WIDTH) == DEPTH) begin : full_range
        always @(posedge clk) begin
          if (read_enable) begin
            array_data_reg <= memory[read_address];
          end
        end
      end else begin : partial_range
        always @(posedge clk) begin
          if (read_enable) begin
            array_data_reg <= (read_address <= LAST_ADDRESS) ? memory[read_address] : {WIDTH{1'b0}};
          end
        end
      end

      // Not reset because the interface carries no reset. The flag follows
      // read_enable one cycle later, so it is known from the first clock on.
      always @(posedge clk) begin
        read_pending_reg <= read_enable;
      end

      // OUTPUT REGISTER
      always @(posedge clk) begin
        if (read_pending_reg) begin
          read_data_reg <= array_data_reg;
        end
      end

      assign read_data = read_data_reg;

    end else begin : macros

      dsc_ram_1r1w_tiles #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) array (
          .clk          (clk),
          .read_enable  (read_enable),
          .read_address (read_address),
          .read_data    (read_data),
          .write_enable (write_enable),
          .write_address(write_address),
          .write_data   (write_data)
      );

    end
  endgenerate

endmodule
