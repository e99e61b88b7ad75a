// Sequential restoring divider, one quotient bit per cycle.

`include "dsc_widths.vh"

module dsc_divider #(
    parameter NUMERATOR_WIDTH   = 32,
    parameter DENOMINATOR_WIDTH = 16
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         start,
    input  wire [  NUMERATOR_WIDTH-1:0] numerator,
    input  wire [DENOMINATOR_WIDTH-1:0] denominator,
    output wire                         busy,
    output wire                         done,
    output wire [  NUMERATOR_WIDTH-1:0] quotient,
    output wire [DENOMINATOR_WIDTH-1:0] remainder
);

  localparam COUNT_WIDTH = $clog2(NUMERATOR_WIDTH + 1);
  localparam integer STEP_COUNT = NUMERATOR_WIDTH;
  localparam [COUNT_WIDTH-1:0] STEPS = STEP_COUNT[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;

  reg                          busy_reg;
  reg                          done_reg;
  reg  [      COUNT_WIDTH-1:0] count_reg;
  reg  [  NUMERATOR_WIDTH-1:0] quotient_reg;  // numerator bits leave at the top
  reg  [DENOMINATOR_WIDTH-1:0] remainder_reg;
  reg  [DENOMINATOR_WIDTH-1:0] denominator_reg;

  wire                         accept = start & ~busy_reg;
  wire                         last_step = busy_reg & (count_reg == COUNT_ONE);

  // TRIAL SUBTRACTION
  // A zero denominator never borrows, so the quotient comes out all ones and
  // the remainder holds the low bits of the numerator.
  wire [  DENOMINATOR_WIDTH:0] shifted = {remainder_reg, quotient_reg[NUMERATOR_WIDTH-1]};
  wire [DENOMINATOR_WIDTH+1:0] difference = {1'b0, shifted} - {2'b00, denominator_reg};
  wire                         fits = ~difference[DENOMINATOR_WIDTH+1];

  // CONTROL
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      done_reg  <= 1'b0;
      count_reg <= {COUNT_WIDTH{1'b0}};
    end else begin
      done_reg <= last_step;
      if (accept) begin
        busy_reg  <= 1'b1;
        count_reg <= STEPS;
      end else if (busy_reg) begin
        busy_reg  <= ~last_step;
        count_reg <= count_reg - COUNT_ONE;
      end
    end
  end

  // DATAPATH
  always @(posedge clk) begin
    if (accept) begin
      quotient_reg    <= numerator;
      remainder_reg   <= {DENOMINATOR_WIDTH{1'b0}};
      denominator_reg <= denominator;
    end else if (busy_reg) begin
      quotient_reg  <= {quotient_reg[NUMERATOR_WIDTH-2:0], fits};
      remainder_reg <= fits ? difference[DENOMINATOR_WIDTH-1:0] : shifted[DENOMINATOR_WIDTH-1:0];
    end
  end

  assign busy      = busy_reg;
  assign done      = done_reg;
  assign quotient  = quotient_reg;
  assign remainder = remainder_reg;

  wire unused_difference = difference[DENOMINATOR_WIDTH];

endmodule
