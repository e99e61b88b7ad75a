// One one-port PDK macro, chosen by its depth and width.

`include "dsc_widths.vh"

module dsc_ram_1p_macro #(
    parameter MACRO_DEPTH = 256,
    parameter MACRO_WIDTH = 64
) (
    input  wire                           clk,
    input  wire                           enable,
    input  wire                           write_enable,
    input  wire [$clog2(MACRO_DEPTH)-1:0] address,
    input  wire [        MACRO_WIDTH-1:0] write_data,
    output wire [        MACRO_WIDTH-1:0] read_data
);

  generate
    if (MACRO_DEPTH == 512 && MACRO_WIDTH == 8) begin : ram_512x8
      fakeram_512x8 macro (
          .clk    (clk),
          .ce_in  (enable),
          .we_in  (write_enable),
          .addr_in(address),
          .wd_in  (write_data),
          .rd_out (read_data)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : ram_256x32
      fakeram7_256x32 macro (
          .clk    (clk),
          .ce_in  (enable),
          .we_in  (write_enable),
          .addr_in(address),
          .wd_in  (write_data),
          .rd_out (read_data)
      );
    end else if (MACRO_DEPTH == 128 && MACRO_WIDTH == 64) begin : ram_128x64
      fakeram7_128x64 macro (
          .clk    (clk),
          .ce_in  (enable),
          .we_in  (write_enable),
          .addr_in(address),
          .wd_in  (write_data),
          .rd_out (read_data)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 64) begin : ram_256x64
      fakeram_256x64 macro (
          .clk    (clk),
          .ce_in  (enable),
          .we_in  (write_enable),
          .addr_in(address),
          .wd_in  (write_data),
          .rd_out (read_data)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 128) begin : ram_256x128
      fakeram_256x128 macro (
          .clk    (clk),
          .ce_in  (enable),
          .we_in  (write_enable),
          .addr_in(address),
          .wd_in  (write_data),
          .rd_out (read_data)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 256) begin : ram_256x256
      fakeram7_256x256 macro (
          .clk    (clk),
          .ce_in  (enable),
          .we_in  (write_enable),
          .addr_in(address),
          .wd_in  (write_data),
          .rd_out (read_data)
      );
    end else begin : ram_2048x39
      fakeram7_2048x39 macro (
          .clk    (clk),
          .ce_in  (enable),
          .we_in  (write_enable),
          .addr_in(address),
          .wd_in  (write_data),
          .rd_out (read_data)
      );
    end
  endgenerate

endmodule
