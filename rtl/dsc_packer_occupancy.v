// Occupancy of the pinned placement: words covered by spans, as a running sum.

`include "dsc_widths.vh"

module dsc_packer_occupancy #(
    parameter integer WAVELENGTHS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire start,

    // Stack events
    input wire                         event_valid,
    input wire                         event_pop,         // a pop, else a push
    input wire                         event_cut,         // a cut followed by a push
    input wire [`DSC_WAVELENGTH_W-1:0] event_wavelength,
    input wire [      `DSC_WORD_W-1:0] event_words,
    input wire [  `DSC_OVERHEAD_W-1:0] event_overhead,
    input wire [      `DSC_WORD_W-1:0] new_end,
    input wire [      `DSC_WORD_W-1:0] old_end,

    output wire [WAVELENGTHS*`DSC_WORD_W-1:0] occupied_words,
    output wire                               idle
);

  `include "dsc_defs.vh"

  // A push adds its span, a pop takes the popped span away, and a cut
  // followed by a push moves the end by the difference. The sum is known as
  // soon as the placement ends.
  reg occupancy1_valid_reg;
  reg occupancy1_pop_reg;
  reg occupancy1_cut_reg;
  reg [WORD_W-1:0] occupancy1_words_reg;
  reg [OVERHEAD_W-1:0] occupancy1_overhead_reg;
  reg [WORD_W-1:0] occupancy1_new_end_reg;
  reg [WORD_W-1:0] occupancy1_old_end_reg;
  reg [WAVELENGTH_W-1:0] occupancy1_wavelength_reg;
  reg [WAVELENGTH_W-1:0] occupancy2_wavelength_reg;
  reg occupancy2_valid_reg;
  reg occupancy2_negative_reg;
  reg [WORD_W:0] occupancy2_delta_reg;  // signed for a cut
  reg [WORD_W:0] occupancy_reg[0:WAVELENGTHS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      occupancy1_valid_reg <= 1'b0;
      occupancy2_valid_reg <= 1'b0;
    end else begin
      occupancy1_valid_reg <= event_valid;
      occupancy2_valid_reg <= occupancy1_valid_reg;
    end
  end

  always @(posedge clk) begin
    occupancy1_pop_reg <= event_pop;
    occupancy1_cut_reg <= event_cut;
    occupancy1_words_reg <= event_words;
    occupancy1_overhead_reg <= event_overhead;
    occupancy1_new_end_reg <= new_end;
    occupancy1_old_end_reg <= old_end;
    occupancy1_wavelength_reg <= event_wavelength;
    occupancy2_wavelength_reg <= occupancy1_wavelength_reg;
    occupancy2_negative_reg <= occupancy1_pop_reg;
    occupancy2_delta_reg <= occupancy1_cut_reg ?
        {1'b0, occupancy1_new_end_reg} - {1'b0, occupancy1_old_end_reg} :
        {1'b0, occupancy1_words_reg} + {{(WORD_W + 1 - OVERHEAD_W) {1'b0}}, occupancy1_overhead_reg};
  end

  // One sum per wavelength
  genvar wavelength;
  generate
    for (wavelength = 0; wavelength < WAVELENGTHS; wavelength = wavelength + 1) begin : sums
      wire hit = occupancy2_valid_reg & (occupancy2_wavelength_reg == wavelength);

      always @(posedge clk) begin
        if (!rst_n || start) begin
          occupancy_reg[wavelength] <= {(WORD_W + 1) {1'b0}};
        end else if (hit) begin
          occupancy_reg[wavelength] <= occupancy2_negative_reg ?
              occupancy_reg[wavelength] - occupancy2_delta_reg :
              occupancy_reg[wavelength] + occupancy2_delta_reg;
        end
      end

      assign occupied_words[wavelength*WORD_W+:WORD_W] = occupancy_reg[wavelength][WORD_W-1:0];

      wire unused_occupancy = occupancy_reg[wavelength][WORD_W];
    end
  endgenerate

  assign idle = ~occupancy1_valid_reg & ~occupancy2_valid_reg;

endmodule
