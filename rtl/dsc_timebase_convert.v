// Radio time to frame and word conversion, one report per cycle at a fixed latency.

`include "dsc_widths.vh"

module dsc_timebase_convert #(
    parameter integer ONUS       = 128,
    parameter integer LOOKAHEAD  = 8,
    parameter integer SPAN_W     = 20,
    parameter integer QUOTIENT_W = 21,
    parameter integer VALUE_W    = 23
) (
    input wire clk,
    input wire rst_n,

    // Reports in
    input wire                        conv_in_valid,
    input wire [     `DSC_TIME_W-1:0] conv_in_arrival,
    input wire [      `DSC_ONU_W-1:0] conv_in_onu,
    input wire [`DSC_CONV_META_W-1:0] conv_in_meta,

    // Results out
    output wire                         conv_out_valid,
    output wire [`DSC_CONV_CLASS_W-1:0] conv_out_class,
    output wire [     `DSC_FRAME_W-1:0] conv_out_frame,
    output wire [      `DSC_WORD_W-1:0] conv_out_word,
    output wire [ `DSC_CONV_META_W-1:0] conv_out_meta,

    // Equalization delays
    input wire [ONUS*`DSC_WORD_W-1:0] cfg_onu_eqd,

    // Conversion context
    input wire [               `DSC_TIME_W-1:0] ctx_rint,
    input wire [              `DSC_RATIO_W-1:0] ctx_rrem,
    input wire [              `DSC_RATIO_W-1:0] ctx_num,
    input wire [              `DSC_RATIO_W-1:0] ctx_den,
    input wire [            `DSC_RATIO_W+2-1:0] ctx_den_minus_one,
    input wire [            `DSC_RATIO_W+2-1:0] ctx_den_twice_minus_one,
    input wire [                QUOTIENT_W-1:0] ctx_recip,
    input wire [      $clog2(`DSC_RATIO_W)-1:0] ctx_shift,
    input wire [`DSC_TIME_W/2+`DSC_RATIO_W-1:0] ctx_sat_mask,
    input wire [                   VALUE_W-1:0] ctx_multiple_low,
    input wire [     (LOOKAHEAD+1)*VALUE_W-1:0] ctx_multiples,
    input wire [    LOOKAHEAD*`DSC_FRAME_W-1:0] ctx_frames
);

  `include "dsc_defs.vh"

  localparam integer X_W = 56;  // D * NUM - Rrem, signed
  localparam integer DIVIDEND_W = RATIO_W + SPAN_W;
  localparam integer REM_W = RATIO_W + 2;
  localparam integer META_W = 32;
  localparam integer HALF_W = TIME_W / 2;  // split subtract of arrival and Rint

  // INPUT REGISTERS
  reg              in_valid_reg;
  reg [TIME_W-1:0] in_arrival_reg;
  reg [ ONU_W-1:0] in_onu_reg;
  reg [META_W-1:0] in_meta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= conv_in_valid;
    end
    in_arrival_reg <= conv_in_arrival;
    in_onu_reg <= conv_in_onu;
    in_meta_reg <= conv_in_meta;
  end

  // DISTANCE, LOW WORD
  wire [HALF_W:0] distance_low = {1'b0, in_arrival_reg[HALF_W-1:0]} - {1'b0, ctx_rint[HALF_W-1:0]};

  reg low_valid_reg;
  reg [HALF_W-1:0] low_distance_reg;
  reg low_borrow_reg;
  reg [HALF_W-1:0] low_arrival_high_reg;
  reg [ONU_W-1:0] low_onu_reg;
  reg [META_W-1:0] low_meta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      low_valid_reg <= 1'b0;
    end else begin
      low_valid_reg <= in_valid_reg;
    end
    low_distance_reg <= distance_low[HALF_W-1:0];
    low_borrow_reg <= distance_low[HALF_W];
    low_arrival_high_reg <= in_arrival_reg[TIME_W-1:HALF_W];
    low_onu_reg <= in_onu_reg;
    low_meta_reg <= in_meta_reg;
  end

  // DISTANCE, HIGH WORD
  wire [HALF_W-1:0] distance_high = low_arrival_high_reg - ctx_rint[TIME_W-1:HALF_W] - {31'd0, low_borrow_reg};

  reg high_valid_reg;
  reg [HALF_W-1:0] high_distance_low_reg;
  reg [HALF_W-1:0] high_distance_high_reg;
  reg [ONU_W-1:0] high_onu_reg;
  reg [META_W-1:0] high_meta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      high_valid_reg <= 1'b0;
    end else begin
      high_valid_reg <= low_valid_reg;
    end
    high_distance_low_reg <= low_distance_reg;
    high_distance_high_reg <= distance_high;
    high_onu_reg <= low_onu_reg;
    high_meta_reg <= low_meta_reg;
  end

  // D * NUM
  // D outside the signed 32-bit range is out of window. The multiplier is
  // unsigned, so a negative D is corrected by NUM * 2^32 afterwards.
  localparam integer SCALE_TAG_W = META_W + ONU_W + 2;

  wire                   distance_negative = high_distance_low_reg[HALF_W-1];
  wire                   distance_outside = (high_distance_high_reg != {HALF_W{distance_negative}});
  wire                   scale_valid;
  wire [        X_W-1:0] scale_product;
  wire [SCALE_TAG_W-1:0] scale_tag;

  dsc_mult #(
      .A_WIDTH  (HALF_W),
      .B_WIDTH  (RATIO_W),
      .TAG_WIDTH(SCALE_TAG_W)
  ) u_scale (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(high_valid_reg),
      .in_a(high_distance_low_reg),
      .in_b(ctx_num),
      .in_tag({high_meta_reg, high_onu_reg, distance_outside, distance_negative}),
      .out_valid(scale_valid),
      .out_product(scale_product),
      .out_tag(scale_tag)
  );

  wire [META_W-1:0] scale_meta = scale_tag[SCALE_TAG_W-1-:META_W];
  wire [ONU_W-1:0] scale_onu = scale_tag[2+:ONU_W];
  wire scale_outside = scale_tag[1];
  wire scale_negative = scale_tag[0];

  // x = D * NUM - Rrem, LOW WORD AND HIGH CORRECTION
  wire [HALF_W:0] offset_low = {1'b0, scale_product[HALF_W-1:0]} - {9'd0, ctx_rrem};
  wire [RATIO_W-1:0] offset_high = scale_product[X_W-1:HALF_W] - (scale_negative ? ctx_num : 24'd0);

  reg offset_valid_reg;
  reg [HALF_W-1:0] offset_low_reg;
  reg offset_borrow_reg;
  reg [RATIO_W-1:0] offset_high_reg;
  reg offset_outside_reg;
  reg [ONU_W-1:0] offset_onu_reg;
  reg [META_W-1:0] offset_meta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      offset_valid_reg <= 1'b0;
    end else begin
      offset_valid_reg <= scale_valid;
    end
    offset_low_reg <= offset_low[HALF_W-1:0];
    offset_borrow_reg <= offset_low[HALF_W];
    offset_high_reg <= offset_high;
    offset_outside_reg <= scale_outside;
    offset_onu_reg <= scale_onu;
    offset_meta_reg <= scale_meta;
  end

  // x, HIGH WORD
  wire [RATIO_W-1:0] x_high = offset_high_reg - {23'd0, offset_borrow_reg};

  reg                x_valid_reg;
  reg  [    X_W-1:0] x_reg;
  reg                x_outside_reg;
  reg  [  ONU_W-1:0] x_onu_reg;
  reg  [ META_W-1:0] x_meta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      x_valid_reg <= 1'b0;
    end else begin
      x_valid_reg <= offset_valid_reg;
    end
    x_reg <= {x_high, offset_low_reg};
    x_outside_reg <= offset_outside_reg;
    x_onu_reg <= offset_onu_reg;
    x_meta_reg <= offset_meta_reg;
  end

  // QUOTIENT ESTIMATE
  // A negative x is folded to ~x = -x - 1, so one reciprocal serves both signs.
  // A folded value at or above 2^s has a quotient far outside the window.
  localparam integer ESTIMATE_TAG_W = META_W + ONU_W + 2 + REM_W;

  wire                             x_negative = x_reg[X_W-1];
  wire [                  X_W-1:0] x_folded = x_reg ^ {X_W{x_negative}};
  wire                             x_saturated = |(x_folded & ctx_sat_mask);
  wire                             estimate_valid;
  wire [DIVIDEND_W+QUOTIENT_W-1:0] estimate_product;
  wire [       ESTIMATE_TAG_W-1:0] estimate_tag;

  dsc_mult #(
      .A_WIDTH  (DIVIDEND_W),
      .B_WIDTH  (QUOTIENT_W),
      .TAG_WIDTH(ESTIMATE_TAG_W)
  ) u_estimate (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(x_valid_reg),
      .in_a(x_folded[DIVIDEND_W-1:0]),
      .in_b(ctx_recip),
      .in_tag({
        x_meta_reg, x_onu_reg, x_outside_reg | x_saturated, x_negative, x_folded[REM_W-1:0]
      }),
      .out_valid(estimate_valid),
      .out_product(estimate_product),
      .out_tag(estimate_tag)
  );

  wire [DIVIDEND_W-1:0] estimate_scaled = estimate_product[DIVIDEND_W+QUOTIENT_W-1:QUOTIENT_W];
  wire [DIVIDEND_W-1:0] estimate_shifted = estimate_scaled >> ctx_shift;
  wire [QUOTIENT_W-1:0] estimate = estimate_shifted[QUOTIENT_W-1:0];

  // MULTIPLY BACK
  localparam integer CHECK_TAG_W = ESTIMATE_TAG_W + QUOTIENT_W;

  wire                          check_valid;
  wire [QUOTIENT_W+RATIO_W-1:0] check_product;
  wire [       CHECK_TAG_W-1:0] check_tag;

  dsc_mult #(
      .A_WIDTH  (QUOTIENT_W),
      .B_WIDTH  (RATIO_W),
      .TAG_WIDTH(CHECK_TAG_W)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(estimate_valid),
      .in_a(estimate),
      .in_b(ctx_den),
      .in_tag({estimate_tag, estimate}),
      .out_valid(check_valid),
      .out_product(check_product),
      .out_tag(check_tag)
  );

  wire [QUOTIENT_W-1:0] check_estimate = check_tag[QUOTIENT_W-1:0];
  wire [     REM_W-1:0] check_folded_low = check_tag[QUOTIENT_W+:REM_W];
  wire                  check_negative = check_tag[QUOTIENT_W+REM_W];
  wire                  check_outside = check_tag[QUOTIENT_W+REM_W+1];
  wire [     ONU_W-1:0] check_onu = check_tag[QUOTIENT_W+REM_W+2+:ONU_W];
  wire [    META_W-1:0] check_meta = check_tag[CHECK_TAG_W-1-:META_W];

  // REMAINDER OF THE ESTIMATE
  // The estimate is at most one low, so the remainder is below 2 * DEN.
  wire [     REM_W-1:0] remainder = check_folded_low - check_product[REM_W-1:0];

  reg                   rem_valid_reg;
  reg  [     REM_W-1:0] rem_reg;
  reg  [QUOTIENT_W-1:0] rem_estimate_reg;
  reg                   rem_negative_reg;
  reg                   rem_outside_reg;
  reg  [     ONU_W-1:0] rem_onu_reg;
  reg  [    META_W-1:0] rem_meta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rem_valid_reg <= 1'b0;
    end else begin
      rem_valid_reg <= check_valid;
    end
    rem_reg <= remainder;
    rem_estimate_reg <= check_estimate;
    rem_negative_reg <= check_negative;
    rem_outside_reg <= check_outside;
    rem_onu_reg <= check_onu;
    rem_meta_reg <= check_meta;
  end

  // ROUNDING STEP
  // Positive x: floor plus one unless exact. Negative x: -x = folded + 1, so
  // the floor of -x steps up when the folded remainder is DEN - 1.
  wire [REM_W:0] rem_above = {1'b0, rem_reg} - {3'b000, ctx_den};
  wire rem_at_least = ~rem_above[REM_W];
  wire rem_exact = (rem_reg == {REM_W{1'b0}}) | (rem_reg == {2'b00, ctx_den});
  wire rem_last = (rem_reg == ctx_den_minus_one) | (rem_reg == ctx_den_twice_minus_one);
  wire [1:0] step_positive = {1'b0, rem_at_least} + {1'b0, ~rem_exact};
  wire [1:0] step_negative = {1'b0, rem_at_least} + {1'b0, rem_last};

  reg step_valid_reg;
  reg [1:0] step_reg;
  reg [QUOTIENT_W-1:0] step_estimate_reg;
  reg step_negative_reg;
  reg step_outside_reg;
  reg [ONU_W-1:0] step_onu_reg;
  reg [META_W-1:0] step_meta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_valid_reg <= 1'b0;
    end else begin
      step_valid_reg <= rem_valid_reg;
    end
    step_reg <= rem_negative_reg ? step_negative : step_positive;
    step_estimate_reg <= rem_estimate_reg;
    step_negative_reg <= rem_negative_reg;
    step_outside_reg <= rem_outside_reg;
    step_onu_reg <= rem_onu_reg;
    step_meta_reg <= rem_meta_reg;
  end

  // WORD OF ARRIVAL
  // w = q + step for positive x, and -(q + step) = ~q + 1 - step for negative x.
  wire [VALUE_W-1:0] quotient_extended = {{(VALUE_W - QUOTIENT_W) {1'b0}}, step_estimate_reg};
  wire [VALUE_W-1:0] arrival_base = quotient_extended ^ {VALUE_W{step_negative_reg}};
  reg  [VALUE_W-1:0] arrival_addend;
  always @* begin
    if (!step_negative_reg) begin
      arrival_addend = {{(VALUE_W - 2) {1'b0}}, step_reg};
    end else if (step_reg == 2'd0) begin
      arrival_addend = {{(VALUE_W - 1) {1'b0}}, 1'b1};
    end else if (step_reg == 2'd1) begin
      arrival_addend = {VALUE_W{1'b0}};
    end else begin
      arrival_addend = {VALUE_W{1'b1}};
    end
  end

  wire [VALUE_W-1:0] arrival_word = arrival_base + arrival_addend;

  // Equalization delay of the report's ONU
  // The table is padded to a power of two so that no index passes its end
  localparam integer ONU_INDEX_W = (ONUS > 1) ? $clog2(ONUS) : 1;
  localparam integer ONU_SLOTS = 1 << ONU_INDEX_W;

  wire [ONU_SLOTS*WORD_W-1:0] eqd_table;
  wire [     ONU_INDEX_W-1:0] eqd_index = step_onu_reg[ONU_INDEX_W-1:0];
  wire                        onu_known = ({24'd0, step_onu_reg} < ONUS);
  wire [          WORD_W-1:0] onu_eqd = onu_known ? eqd_table[eqd_index*WORD_W+:WORD_W] : 16'd0;

  generate
    if (ONU_SLOTS > ONUS) begin : eqd_padded
      assign eqd_table = {{((ONU_SLOTS - ONUS) * WORD_W) {1'b0}}, cfg_onu_eqd};
    end else begin : eqd_exact
      assign eqd_table = cfg_onu_eqd;
    end
  endgenerate

  reg arrival_valid_reg;
  reg [VALUE_W-1:0] arrival_reg;
  reg [WORD_W-1:0] arrival_eqd_reg;
  reg arrival_outside_reg;
  reg [META_W-1:0] arrival_meta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      arrival_valid_reg <= 1'b0;
    end else begin
      arrival_valid_reg <= step_valid_reg;
    end
    arrival_reg <= arrival_word;
    arrival_eqd_reg <= onu_eqd;
    arrival_outside_reg <= step_outside_reg;
    arrival_meta_reg <= step_meta_reg;
  end

  // EQUALIZED WORD
  wire [VALUE_W-1:0] equalized = arrival_reg + {{(VALUE_W - WORD_W) {1'b0}}, arrival_eqd_reg};

  reg                equalized_valid_reg;
  reg  [VALUE_W-1:0] equalized_reg;
  reg                equalized_outside_reg;
  reg  [ META_W-1:0] equalized_meta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      equalized_valid_reg <= 1'b0;
    end else begin
      equalized_valid_reg <= arrival_valid_reg;
    end
    equalized_reg <= equalized;
    equalized_outside_reg <= arrival_outside_reg;
    equalized_meta_reg <= arrival_meta_reg;
  end

  // FRAME COMPARES
  // at_least[i] is v >= (i + 2) * FL, and above_low is v >= -L * FL.
  reg [LOOKAHEAD:0] at_least;
  wire [  VALUE_W:0] low_difference = {equalized_reg[VALUE_W-1], equalized_reg} -
      {ctx_multiple_low[VALUE_W-1], ctx_multiple_low};
  wire above_low = ~low_difference[VALUE_W];

  integer compare_index;
  reg [VALUE_W-1:0] compare_multiple;
  reg [VALUE_W:0] compare_difference;
  always @* begin
    at_least = {(LOOKAHEAD + 1) {1'b0}};
    compare_multiple = {VALUE_W{1'b0}};
    compare_difference = {(VALUE_W + 1) {1'b0}};
    for (compare_index = 0; compare_index <= LOOKAHEAD; compare_index = compare_index + 1) begin
      compare_multiple = ctx_multiples[compare_index*VALUE_W+:VALUE_W];
      compare_difference = {equalized_reg[VALUE_W-1], equalized_reg} -
          {compare_multiple[VALUE_W-1], compare_multiple};
      at_least[compare_index] = ~compare_difference[VALUE_W];
    end
  end

  reg               compare_valid_reg;
  reg [VALUE_W-1:0] compare_value_reg;
  reg [LOOKAHEAD:0] compare_at_least_reg;
  reg               compare_above_low_reg;
  reg               compare_outside_reg;
  reg [ META_W-1:0] compare_meta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      compare_valid_reg <= 1'b0;
    end else begin
      compare_valid_reg <= equalized_valid_reg;
    end
    compare_value_reg <= equalized_reg;
    compare_at_least_reg <= at_least;
    compare_above_low_reg <= above_low;
    compare_outside_reg <= equalized_outside_reg;
    compare_meta_reg <= equalized_meta_reg;
  end

  // TARGET FRAME AND WORD
  integer select_index;
  reg [VALUE_W-1:0] selected_multiple;
  reg [FRAME_W-1:0] selected_frame;
  always @* begin
    selected_multiple = {VALUE_W{1'b0}};
    selected_frame = ctx_frames[FRAME_W-1:0];
    for (select_index = 0; select_index < LOOKAHEAD; select_index = select_index + 1) begin
      if (compare_at_least_reg[select_index] && !compare_at_least_reg[select_index+1]) begin
        selected_multiple = selected_multiple | ctx_multiples[select_index*VALUE_W+:VALUE_W];
        selected_frame = ctx_frames[select_index*FRAME_W+:FRAME_W];
      end
    end
  end

  wire               target_outside = compare_outside_reg | ~compare_above_low_reg |
      compare_at_least_reg[LOOKAHEAD];
  wire target_late = ~compare_at_least_reg[0];
  wire [VALUE_W-1:0] target_word = compare_value_reg - selected_multiple;

  reg out_valid_reg;
  reg [1:0] out_class_reg;
  reg [FRAME_W-1:0] out_frame_reg;
  reg [WORD_W-1:0] out_word_reg;
  reg [META_W-1:0] out_meta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= compare_valid_reg;
    end
    out_meta_reg <= compare_meta_reg;
    if (target_outside) begin
      out_class_reg <= CONV_OUT_OF_WINDOW;
      out_frame_reg <= ctx_frames[FRAME_W-1:0];
      out_word_reg  <= 16'd0;
    end else if (target_late) begin
      out_class_reg <= CONV_LATE;
      out_frame_reg <= ctx_frames[FRAME_W-1:0];
      out_word_reg  <= 16'd0;
    end else begin
      out_class_reg <= CONV_IN_WINDOW;
      out_frame_reg <= selected_frame;
      out_word_reg  <= target_word[WORD_W-1:0];
    end
  end

  assign conv_out_valid = out_valid_reg;
  assign conv_out_class = out_class_reg;
  assign conv_out_frame = out_frame_reg;
  assign conv_out_word  = out_word_reg;
  assign conv_out_meta  = out_meta_reg;

  wire unused_convert = ^{estimate_shifted[DIVIDEND_W-1:QUOTIENT_W], estimate_product[QUOTIENT_W-1:0],
      check_product[QUOTIENT_W+RATIO_W-1:REM_W], target_word[VALUE_W-1:WORD_W]};

endmodule
