// Class weight sums and words taken per wavelength, one stage after the DBA walk's write stage.

`include "dsc_widths.vh"
`include "dsc_dba_widths.vh"

module dsc_dba_sums #(
    parameter integer WEIGHT_SUM_W = 17,
    parameter integer WAVELENGTHS  = 4
) (
    input wire clk,
    input wire rst_n,
    input wire list_begin,

    // Stage 9: the entry written back
    input wire                            write_valid,
    input wire [`DSC_DBA_WALK_KIND_W-1:0] write_kind,
    input wire                            granted,
    input wire                            demand_left,       // demand is left after the grant
    input wire [        `DSC_CLASS_W-1:0] write_class,
    input wire [   `DSC_WAVELENGTH_W-1:0] write_wavelength,
    input wire [       `DSC_WEIGHT_W-1:0] write_weight,
    input wire [         `DSC_WORD_W-1:0] taken_now,

    // Stage 10
    output wire                                  adding,
    output wire [4*WAVELENGTHS*WEIGHT_SUM_W-1:0] weight_sums,
    output wire [   WAVELENGTHS*`DSC_WORD_W-1:0] taken_words   // zero on every other wavelength
);

  `include "dsc_defs.vh"
  `include "dsc_dba_fields.vh"

  localparam integer SUMS = 4 * WAVELENGTHS;

  integer wavelength;

  // STAGE 10
  // The assured walk sums the weight of every entry left with demand, per
  // class and wavelength. Sum k is class k / WAVELENGTHS.
  reg s10_add_reg;
  reg [CLASS_W-1:0] s10_class_reg;
  reg [WAVELENGTH_W-1:0] s10_wavelength_reg;
  reg [WEIGHT_W-1:0] s10_weight_reg;
  reg [WORD_W-1:0] s10_taken_words_reg[0:WAVELENGTHS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      s10_add_reg <= 1'b0;
    end else begin
      s10_add_reg <= write_valid & (write_kind == WALK_ASSURED) & demand_left;
    end
  end

  always @(posedge clk) begin
    s10_class_reg      <= write_class;
    s10_wavelength_reg <= write_wavelength;
    s10_weight_reg     <= write_weight;
  end

  // The words taken leave in one lane per wavelength, zero in the others, so
  // the load report adds them with no select of its own.
  always @(posedge clk) begin
    for (wavelength = 0; wavelength < WAVELENGTHS; wavelength = wavelength + 1) begin
      if (!rst_n) begin
        s10_taken_words_reg[wavelength] <= {WORD_W{1'b0}};
      end else if (write_valid && granted && write_wavelength == wavelength[WAVELENGTH_W-1:0]) begin
        s10_taken_words_reg[wavelength] <= taken_now;
      end else begin
        s10_taken_words_reg[wavelength] <= {WORD_W{1'b0}};
      end
    end
  end

  genvar sum_index;
  generate
    for (sum_index = 0; sum_index < SUMS; sum_index = sum_index + 1) begin : class_sums
      localparam integer SUM_CLASS = sum_index / WAVELENGTHS;
      localparam integer SUM_WAVELENGTH = sum_index % WAVELENGTHS;
      localparam [CLASS_W-1:0] CLASS_VALUE = SUM_CLASS[CLASS_W-1:0];
      localparam [WAVELENGTH_W-1:0] WAVELENGTH_VALUE = SUM_WAVELENGTH[WAVELENGTH_W-1:0];

      reg [WEIGHT_SUM_W-1:0] sum_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          sum_reg <= {WEIGHT_SUM_W{1'b0}};
        end else if (list_begin) begin
          sum_reg <= {WEIGHT_SUM_W{1'b0}};
        end else if (s10_add_reg && s10_class_reg == CLASS_VALUE &&
                     s10_wavelength_reg == WAVELENGTH_VALUE) begin
          sum_reg <= sum_reg + {{(WEIGHT_SUM_W - WEIGHT_W) {1'b0}}, s10_weight_reg};
        end
      end

      assign weight_sums[sum_index*WEIGHT_SUM_W+:WEIGHT_SUM_W] = sum_reg;
    end
  endgenerate

  // OUTPUTS
  assign adding = s10_add_reg;

  genvar lane;
  generate
    for (lane = 0; lane < WAVELENGTHS; lane = lane + 1) begin : lanes
      assign taken_words[lane*WORD_W+:WORD_W] = s10_taken_words_reg[lane];
    end
  endgenerate

endmodule
