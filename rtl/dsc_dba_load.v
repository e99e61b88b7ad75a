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

    // Words taken from demand by each grant, and returned to it by each
    // unplaced result, one lane per wavelength
    input wire [WAVELENGTHS*`DSC_WORD_W-1:0] taken_words,
    input wire [WAVELENGTHS*`DSC_WORD_W-1:0] returned_words,

    output wire [WAVELENGTHS*`DSC_LOAD_W-1:0] load_unserved
);

  `include "dsc_defs.vh"

  localparam integer HIGH_W = LOAD_W - WORD_W;

  // Grants and returns may meet in one cycle, so each lane adds the return
  // and subtracts the grant in one three-input sum. A lane with neither
  // holds zeros in both, which leaves the sum as it is. The output is the
  // register itself, final one cycle after the last return is registered.
  genvar lane;
  generate
    for (lane = 0; lane < WAVELENGTHS; lane = lane + 1) begin : lanes
      wire [WORD_W-1:0] taken = taken_words[lane*WORD_W+:WORD_W];
      wire [WORD_W-1:0] returned = returned_words[lane*WORD_W+:WORD_W];

      reg [LOAD_W-1:0] unserved_reg;  // demand at the start, less taken, plus returned

      // The words taken enter as their two's complement, whose high half is
      // all ones. The low half then carries 0, 1 or 2 into the high half,
      // which moves it by -1, 0 or +1, so the high half only selects among
      // values formed beside the low sum.
      wire [WORD_W+1:0] low_sum = {2'b00, unserved_reg[WORD_W-1:0]} + {2'b00, ~taken} +
          {2'b00, returned} + {{(WORD_W + 1) {1'b0}}, 1'b1};
      wire [HIGH_W-1:0] high = unserved_reg[LOAD_W-1:WORD_W];
      wire [HIGH_W-1:0] high_down = high - {{(HIGH_W - 1) {1'b0}}, 1'b1};
      wire [HIGH_W-1:0] high_up = high + {{(HIGH_W - 1) {1'b0}}, 1'b1};
      wire [HIGH_W-1:0] high_next = (low_sum[WORD_W+1:WORD_W] == 2'd0) ? high_down :
          (low_sum[WORD_W+1:WORD_W] == 2'd1) ? high : high_up;

      always @(posedge clk) begin
        if (!rst_n) begin
          unserved_reg <= {LOAD_W{1'b0}};
        end else if (list_begin) begin
          unserved_reg <= demand_sums[lane*LOAD_W+:LOAD_W];
        end else begin
          unserved_reg <= {high_next, low_sum[WORD_W-1:0]};
        end
      end

      assign load_unserved[lane*LOAD_W+:LOAD_W] = unserved_reg;
    end
  endgenerate

endmodule
