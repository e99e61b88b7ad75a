// Deficit share arithmetic of the DBA walk, from r times the weight to the saturated deficit.

`include "dsc_widths.vh"
`include "dsc_dba_widths.vh"

module dsc_dba_share (
    input wire clk,
    input wire rst_n,

    // Stage 2: share entry
    input wire                        share_entry,
    input wire [`DSC_DBA_SHARE_W-1:0] per_weight,   // r of the entry's wavelength
    input wire [   `DSC_WEIGHT_W-1:0] weight,

    // Stage 5: deficit
    input wire                   share_sum,  // the entry in stage 5 is on a share walk
    input wire [`DSC_WORD_W-1:0] deficit,

    // Stage 6: bounds and results
    input  wire [`DSC_DBA_DEMAND_W-1:0] demand,
    input  wire [      `DSC_WORD_W-1:0] maximum,
    input  wire [      `DSC_WORD_W-1:0] room,
    output wire [      `DSC_WORD_W-1:0] deficit_full,
    output reg  [      `DSC_WORD_W-1:0] share_want
);

  `include "dsc_defs.vh"
  `include "dsc_dba_fields.vh"

  // SIZES
  localparam integer SHARE_W = `DSC_DBA_SHARE_W;
  localparam integer PRODUCT_W = SHARE_W + WEIGHT_W;
  localparam integer NIBBLE_W = WEIGHT_W / 2;
  localparam integer PART_W = SHARE_W + NIBBLE_W;
  localparam integer SUM_W = PRODUCT_W + 1;

  // SHARE TIMES WEIGHT, READY IN STAGE 5
  // The weight is split in two nibbles, each multiplied on its own, because
  // a whole 16x8 partial product with its operand fan-out does not fit one
  // cycle. Stage 5 adds the two parts with the deficit.
  wire product_valid;
  wire [PART_W-1:0] product_low;
  wire [PART_W-1:0] product_high;
  wire [1:0] product_tags;
  wire product_high_valid;

  dsc_mult #(
      .A_WIDTH  (SHARE_W),
      .B_WIDTH  (NIBBLE_W),
      .TAG_WIDTH(1)
  ) share_mult_low (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (share_entry),
      .in_a       (per_weight),
      .in_b       (weight[NIBBLE_W-1:0]),
      .in_tag     (1'b0),
      .out_valid  (product_valid),
      .out_product(product_low),
      .out_tag    (product_tags[0])
  );

  dsc_mult #(
      .A_WIDTH  (SHARE_W),
      .B_WIDTH  (WEIGHT_W - NIBBLE_W),
      .TAG_WIDTH(1)
  ) share_mult_high (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (share_entry),
      .in_a       (per_weight),
      .in_b       (weight[WEIGHT_W-1:NIBBLE_W]),
      .in_tag     (1'b0),
      .out_valid  (product_high_valid),
      .out_product(product_high),
      .out_tag    (product_tags[1])
  );

  // STAGE 5: DEFICIT PLUS ITS SHARE, NOT YET SATURATED
  wire [SUM_W-1:0] s5_low = share_sum ? {{(SUM_W - PART_W) {1'b0}}, product_low} : {SUM_W{1'b0}};
  wire [SUM_W-1:0] s5_high = share_sum ?
      {{(SUM_W - PART_W - NIBBLE_W) {1'b0}}, product_high, {NIBBLE_W{1'b0}}} : {SUM_W{1'b0}};
  wire [SUM_W-1:0] deficit_sum = {{(SUM_W - WORD_W) {1'b0}}, deficit} + s5_low + s5_high;

  reg [SUM_W-1:0] s6_sum_reg;
  always @(posedge clk) begin
    s6_sum_reg <= deficit_sum;
  end

  // STAGE 6: SATURATED DEFICIT AND THE FIRST CLASS WALK'S WANT
  // The room is at most the maximum, so the want takes the unsaturated sum
  // and the three compares run side by side.
  wire [SUM_W-1:0] s6_demand_wide = {{(SUM_W - DEMAND_W) {1'b0}}, demand};
  wire [SUM_W-1:0] s6_room_wide = {{(SUM_W - WORD_W) {1'b0}}, room};
  wire [SUM_W-1:0] s6_maximum_wide = {{(SUM_W - WORD_W) {1'b0}}, maximum};
  wire sum_below_demand = s6_sum_reg < s6_demand_wide;
  wire sum_below_room = s6_sum_reg < s6_room_wide;
  wire demand_below_room = s6_demand_wide < s6_room_wide;
  assign deficit_full = (s6_sum_reg > s6_maximum_wide) ? maximum : s6_sum_reg[WORD_W-1:0];

  always @* begin
    if (sum_below_demand && sum_below_room) begin
      share_want = s6_sum_reg[WORD_W-1:0];
    end else if (demand_below_room) begin
      share_want = demand[WORD_W-1:0];
    end else begin
      share_want = room;
    end
  end

  // The product valid bits only mirror the walk's own stage flow
  wire unused = &{1'b0, product_valid, product_high_valid, product_tags};

endmodule
