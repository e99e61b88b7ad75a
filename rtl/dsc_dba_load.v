// Best-effort demand left on each wavelength after the fill, for the load report.

`include "dsc_widths.vh"

module dsc_dba_load #(
    parameter integer WAVELENGTHS = 4
) (
    input wire clk,
    input wire rst_n,

    // Start of the assured walk, and the demand at that point
    input wire                               list_begin,
    input wire [WAVELENGTHS*`DSC_LOAD_W-1:0] demand_sums,

    // Words taken from demand by each grant
    input wire                         taken_valid,
    input wire [`DSC_WAVELENGTH_W-1:0] taken_wavelength,
    input wire [      `DSC_WORD_W-1:0] taken_words,

    // Words returned to demand by each unplaced result
    input wire                         returned_valid,
    input wire [`DSC_WAVELENGTH_W-1:0] returned_wavelength,
    input wire [      `DSC_WORD_W-1:0] returned_words,

    output wire [WAVELENGTHS*`DSC_LOAD_W-1:0] load_unserved
);

  `include "dsc_defs.vh"

  // A wavelength gets back at most the words listed on it, which stay below
  // its capacity of one frame.
  localparam integer RETURNED_W = WORD_W + 2;

  // Grants and returns may meet in one cycle, so they go to two registers,
  // and one adder joins them at the output. The sum is final one cycle after
  // the last return is registered.
  genvar lane;
  generate
    for (lane = 0; lane < WAVELENGTHS; lane = lane + 1) begin : lanes
      localparam [WAVELENGTH_W-1:0] LANE_VALUE = lane;

      reg [LOAD_W-1:0] remaining_reg;  // demand at the start less the words taken
      reg [RETURNED_W-1:0] returned_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          remaining_reg <= {LOAD_W{1'b0}};
        end else if (list_begin) begin
          remaining_reg <= demand_sums[lane*LOAD_W+:LOAD_W];
        end else if (taken_valid && taken_wavelength == LANE_VALUE) begin
          remaining_reg <= remaining_reg - {{(LOAD_W - WORD_W) {1'b0}}, taken_words};
        end
      end

      always @(posedge clk) begin
        if (!rst_n || list_begin) begin
          returned_reg <= {RETURNED_W{1'b0}};
        end else if (returned_valid && returned_wavelength == LANE_VALUE) begin
          returned_reg <= returned_reg + {{(RETURNED_W - WORD_W) {1'b0}}, returned_words};
        end
      end

      assign load_unserved[lane*LOAD_W+:LOAD_W] = remaining_reg +
          {{(LOAD_W - RETURNED_W) {1'b0}}, returned_reg};
    end
  endgenerate

endmodule
