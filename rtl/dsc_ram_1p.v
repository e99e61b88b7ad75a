// One-port RAM with a registered output, as flops or as tiled PDK macros.

`include "dsc_widths.vh"

module dsc_ram_1p #(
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

  localparam FLOP_LIMIT = 4096;  // bits

  generate
    if (WIDTH * DEPTH <= FLOP_LIMIT) begin : flops

      localparam ADDRESS_WIDTH = $clog2(DEPTH);
      localparam integer LAST_INDEX = DEPTH - 1;
      localparam [ADDRESS_WIDTH-1:0] LAST_ADDRESS = LAST_INDEX[ADDRESS_WIDTH-1:0];

      reg  [WIDTH-1:0] memory                                     [0:DEPTH-1];
      reg  [WIDTH-1:0] array_data_reg;
      reg  [WIDTH-1:0] read_data_reg;
      reg              read_pending_reg;
      wire             read_pending_next = enable & ~write_enable;

      // ARRAY
      always @(posedge clk) begin
        if (enable & write_enable) begin
          memory[address] <= write_data;
        end
      end

      // A read past the last word gives zeros, so that the netlist matches
      // the simulation when DEPTH is not a power of two.
      if ((1 << ADDRESS_WIDTH) == DEPTH) begin : full_range
        always @(posedge clk) begin
          if (read_pending_next) begin
            array_data_reg <= memory[address];
          end
        end
      end else begin : partial_range
        always @(posedge clk) begin
          if (read_pending_next) begin
            array_data_reg <= (address <= LAST_ADDRESS) ? memory[address] : {WIDTH{1'b0}};
          end
        end
      end

      // Not reset because the interface carries no reset. The flag follows
      // enable one cycle later, so it is known from the first clock on.
      always @(posedge clk) begin
        read_pending_reg <= read_pending_next;
      end

      // OUTPUT REGISTER
      always @(posedge clk) begin
        if (read_pending_reg) begin
          read_data_reg <= array_data_reg;
        end
      end

      assign read_data = read_data_reg;

    end else begin : macros

      dsc_ram_1p_tiles #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) array (
          .clk         (clk),
          .enable      (enable),
          .write_enable(write_enable),
          .address     (address),
          .write_data  (write_data),
          .read_data   (read_data)
      );

    end
  endgenerate

endmodule
