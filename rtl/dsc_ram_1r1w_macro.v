// One PDK register-file macro with one read and one write port, chosen by its depth and width.

`include "dsc_widths.vh"

module dsc_ram_1r1w_macro #(
    parameter MACRO_DEPTH = 128,
    parameter MACRO_WIDTH = 64
) (
    input  wire                           clk,
    input  wire                           read_enable,
    input  wire [$clog2(MACRO_DEPTH)-1:0] read_address,
    output wire [        MACRO_WIDTH-1:0] read_data,
    input  wire                           write_enable,
    input  wire [$clog2(MACRO_DEPTH)-1:0] write_address,
    input  wire [        MACRO_WIDTH-1:0] write_data
);

  wire [MACRO_WIDTH-1:0] write_mask = {MACRO_WIDTH{1'b1}};

  generate
    if (MACRO_DEPTH == 32 && MACRO_WIDTH == 46) begin : regfile_32x46
      fakeregfile_32x46 macro (
          .rclk     (clk),
          .ren_in   (read_enable),
          .raddr_in (read_address),
          .rdata_out(read_data),
          .wclk     (clk),
          .wen_in   (write_enable),
          .waddr_in (write_address),
          .wdata_in (write_data),
          .wmask_in (write_mask)
      );
    end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 64) begin : regfile_64x64
      fakeregfile_64x64 macro (
          .rclk     (clk),
          .ren_in   (read_enable),
          .raddr_in (read_address),
          .rdata_out(read_data),
          .wclk     (clk),
          .wen_in   (write_enable),
          .waddr_in (write_address),
          .wdata_in (write_data),
          .wmask_in (write_mask)
      );
    end else begin : regfile_128x64
      fakeregfile_128x64 macro (
          .rclk     (clk),
          .ren_in   (read_enable),
          .raddr_in (read_address),
          .rdata_out(read_data),
          .wclk     (clk),
          .wen_in   (write_enable),
          .waddr_in (write_address),
          .wdata_in (write_data),
          .wmask_in (write_mask)
      );
    end
  endgenerate

endmodule
