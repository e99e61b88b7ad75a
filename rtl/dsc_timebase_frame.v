// Exact frame time, conversion constants and the TOD offset, computed sequentially.

`include "dsc_widths.vh"

module dsc_timebase_frame #(
    parameter integer LOOKAHEAD  = 8,
    parameter integer SPAN_W     = 20,
    parameter integer QUOTIENT_W = 21,
    parameter integer VALUE_W    = 23
) (
    input wire clk,
    input wire rst_n,

    // Run control
    input  wire                    start,
    input  wire                    tod_enable,
    input  wire [`DSC_FRAME_W-1:0] frame,
    input  wire [ `DSC_TIME_W-1:0] tod_sample,
    output wire                    busy,
    output wire                    time_busy,
    output wire                    time_done,

    // Active configuration
    input wire [`DSC_WORD_W-1:0] cfg_frame_length,
    input wire [`DSC_RATIO_W-1:0] cfg_ratio_num,
    input wire [`DSC_RATIO_W-1:0] cfg_ratio_den,
    input wire [`DSC_TIME_W-1:0] cfg_anchor_tick,
    input wire [`DSC_FRAME_W-1:0] cfg_anchor_frame,
    input wire [`DSC_TOD_OFFSET_W-1:0] cfg_tod_threshold,

    // Conversion context
    output wire [               `DSC_TIME_W-1:0] ctx_rint,
    output wire [              `DSC_RATIO_W-1:0] ctx_rrem,
    output wire [              `DSC_RATIO_W-1:0] ctx_num,
    output wire [              `DSC_RATIO_W-1:0] ctx_den,
    output wire [            `DSC_RATIO_W+2-1:0] ctx_den_minus_one,
    output wire [            `DSC_RATIO_W+2-1:0] ctx_den_twice_minus_one,
    output wire [                QUOTIENT_W-1:0] ctx_recip,
    output wire [      $clog2(`DSC_RATIO_W)-1:0] ctx_shift,
    output wire [`DSC_TIME_W/2+`DSC_RATIO_W-1:0] ctx_sat_mask,
    output wire [                   VALUE_W-1:0] ctx_multiple_low,
    output wire [     (LOOKAHEAD+1)*VALUE_W-1:0] ctx_multiples,
    output wire [    LOOKAHEAD*`DSC_FRAME_W-1:0] ctx_frames,

    // TOD monitor
    output wire [`DSC_TOD_OFFSET_W-1:0] tod_offset,
    output wire                         tod_alarm
);

  `include "dsc_defs.vh"

  localparam integer MULT_A_W = 64;
  localparam integer MULT_P_W = MULT_A_W + RATIO_W;
  localparam integer TIME_NUM_W = 72;
  localparam integer AUX_NUM_W = MULT_P_W;
  localparam integer LOOP_W = $clog2(LOOKAHEAD + 3);
  localparam integer HALF_W = TIME_W / 2;  // halves of the split TOD adds
  localparam integer QUARTER_W = TIME_W / 4;
  localparam integer OFFSET_W = 32;
  localparam integer DEN_BITS_W = 5;
  localparam integer SHIFT_SUM_W = DEN_BITS_W + 1;
  localparam integer REM_W = RATIO_W + 2;
  localparam integer LENGTH_PRODUCT_W = FRAME_W + WORD_W;
  localparam integer SAT_MASK_W = 56;
  localparam integer STATE_W = 5;
  localparam [LOOP_W-1:0] LOOP_ONE = 1;
  localparam [LOOP_W-1:0] LOOP_FIRST_KEPT = 2;
  localparam [LOOP_W-1:0] LOOP_LOW_LAST = LOOKAHEAD[LOOP_W-1:0];
  localparam [LOOP_W-1:0] LOOP_FRAME_LAST = LOOKAHEAD[LOOP_W-1:0] + 1;
  localparam [LOOP_W-1:0] LOOP_LAST = LOOKAHEAD[LOOP_W-1:0] + 2;
  localparam [OFFSET_W-1:0] OFFSET_MAX = 32'h7FFF_FFFF;
  localparam [OFFSET_W-1:0] OFFSET_MIN_MAGNITUDE = 32'h8000_0000;

  // STATES
  localparam [STATE_W-1:0] ST_IDLE = 5'd0;
  localparam [STATE_W-1:0] ST_PREP = 5'd1;
  localparam [STATE_W-1:0] ST_LENGTH = 5'd2;
  localparam [STATE_W-1:0] ST_LENGTH_WAIT = 5'd3;
  localparam [STATE_W-1:0] ST_SCALE = 5'd4;
  localparam [STATE_W-1:0] ST_SCALE_WAIT = 5'd5;
  localparam [STATE_W-1:0] ST_DIVIDE = 5'd6;
  localparam [STATE_W-1:0] ST_ANCHOR_LOW = 5'd7;
  localparam [STATE_W-1:0] ST_ANCHOR_HIGH = 5'd8;
  localparam [STATE_W-1:0] ST_CONSTANTS = 5'd9;
  localparam [STATE_W-1:0] ST_TOD_LOW = 5'd10;
  localparam [STATE_W-1:0] ST_TOD_HIGH = 5'd11;
  localparam [STATE_W-1:0] ST_ABS_LOW = 5'd12;
  localparam [STATE_W-1:0] ST_ABS_HIGH = 5'd13;
  localparam [STATE_W-1:0] ST_TOD_MULT = 5'd14;
  localparam [STATE_W-1:0] ST_TOD_MULT_WAIT = 5'd15;
  localparam [STATE_W-1:0] ST_ADJUST_0 = 5'd16;
  localparam [STATE_W-1:0] ST_ADJUST_1 = 5'd17;
  localparam [STATE_W-1:0] ST_ADJUST_2 = 5'd18;
  localparam [STATE_W-1:0] ST_FLIP = 5'd19;
  localparam [STATE_W-1:0] ST_TOD_DIVIDE = 5'd20;
  localparam [STATE_W-1:0] ST_TOD_DIVIDE_WAIT = 5'd21;
  localparam [STATE_W-1:0] ST_ROUND = 5'd22;
  localparam [STATE_W-1:0] ST_SATURATE = 5'd23;
  localparam [STATE_W-1:0] ST_OFFSET = 5'd24;

  reg  [              STATE_W-1:0] state_reg;
  reg  [              STATE_W-1:0] state_next;

  // LATCHED INPUTS
  reg  [              FRAME_W-1:0] frame_reg;
  reg  [               WORD_W-1:0] length_reg;
  reg  [              RATIO_W-1:0] num_reg;
  reg  [              RATIO_W-1:0] den_reg;
  reg  [               TIME_W-1:0] anchor_tick_reg;
  reg  [              FRAME_W-1:0] anchor_frame_reg;
  reg  [               TIME_W-1:0] tod_reg;

  // WORKING REGISTERS
  reg  [              FRAME_W-1:0] distance_reg;  // frames since the anchor
  reg  [           DEN_BITS_W-1:0] den_bits_reg;  // bit length of DEN
  reg  [     LENGTH_PRODUCT_W-1:0] length_product_reg;
  reg                              carry_reg;
  reg  [               HALF_W-1:0] tod_low_reg;
  reg  [               HALF_W-1:0] tod_high_reg;
  reg                              tod_negative_reg;
  reg                              below_rrem_reg;  // product under Rrem, so x is negative
  reg  [             MULT_P_W-1:0] product_reg;
  reg  [            AUX_NUM_W-1:0] magnitude_reg;
  reg                              result_negative_reg;
  reg                              recip_ready_reg;
  reg                              quotient_large_reg;
  reg  [             OFFSET_W-1:0] rounded_reg;
  reg  [             OFFSET_W-1:0] offset_magnitude_reg;

  // RESULTS
  reg  [               TIME_W-1:0] rint_reg;
  reg  [              RATIO_W-1:0] rrem_reg;
  reg  [                REM_W-1:0] den_minus_one_reg;
  reg  [                REM_W-1:0] den_twice_minus_one_reg;
  reg  [           QUOTIENT_W-1:0] recip_reg;
  reg  [           DEN_BITS_W-1:0] shift_reg;
  reg  [           SAT_MASK_W-1:0] sat_mask_reg;
  reg  [              VALUE_W-1:0] multiple_low_reg;
  reg  [(LOOKAHEAD+1)*VALUE_W-1:0] multiples_reg;
  reg  [    LOOKAHEAD*FRAME_W-1:0] frames_reg;
  reg  [             OFFSET_W-1:0] tod_offset_reg;
  reg                              tod_alarm_reg;

  // SHARED MULTIPLIER
  reg                              mult_valid;
  reg  [             MULT_A_W-1:0] mult_a;
  reg  [              RATIO_W-1:0] mult_b;
  wire                             mult_out_valid;
  wire [             MULT_P_W-1:0] mult_product;
  wire                             mult_out_tag;

  always @* begin
    mult_valid = 1'b0;
    mult_a = {MULT_A_W{1'b0}};
    mult_b = {RATIO_W{1'b0}};
    case (state_reg)
      ST_LENGTH: begin
        mult_valid = 1'b1;
        mult_a = {32'd0, distance_reg};
        mult_b = {8'd0, length_reg};
      end
      ST_SCALE: begin
        mult_valid = 1'b1;
        mult_a = {16'd0, length_product_reg};
        mult_b = den_reg;
      end
      ST_TOD_MULT: begin
        mult_valid = 1'b1;
        mult_a = {tod_high_reg, tod_low_reg};
        mult_b = num_reg;
      end
      default: begin
      end
    endcase
  end

  dsc_mult #(
      .A_WIDTH  (MULT_A_W),
      .B_WIDTH  (RATIO_W),
      .TAG_WIDTH(1)
  ) u_mult (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mult_valid),
      .in_a(mult_a),
      .in_b(mult_b),
      .in_tag(1'b0),
      .out_valid(mult_out_valid),
      .out_product(mult_product),
      .out_tag(mult_out_tag)
  );

  // FRAME TIME DIVIDER
  wire                  time_div_start = (state_reg == ST_SCALE_WAIT) & mult_out_valid;
  wire                  time_div_busy;
  wire                  time_div_done;
  wire [TIME_NUM_W-1:0] time_div_quotient;
  wire [   RATIO_W-1:0] time_div_remainder;

  dsc_divider #(
      .NUMERATOR_WIDTH  (TIME_NUM_W),
      .DENOMINATOR_WIDTH(RATIO_W)
  ) u_time_divider (
      .clk(clk),
      .rst_n(rst_n),
      .start(time_div_start),
      .numerator(mult_product[TIME_NUM_W-1:0]),
      .denominator(num_reg),
      .busy(time_div_busy),
      .done(time_div_done),
      .quotient(time_div_quotient),
      .remainder(time_div_remainder)
  );

  // RECIPROCAL AND TOD DIVIDER
  // The reciprocal is floor((2^s - 1) / DEN) with s = bit length of DEN plus
  // SPAN_W, so a product with it is the exact quotient or one less.
  wire [SHIFT_SUM_W-1:0] recip_shift = {1'b0, den_bits_reg} + SPAN_W[SHIFT_SUM_W-1:0];
  wire [  AUX_NUM_W-1:0] recip_numerator = ~({AUX_NUM_W{1'b1}} << recip_shift);
  wire                   aux_start_recip = (state_reg == ST_LENGTH);
  wire                   aux_start_tod = (state_reg == ST_TOD_DIVIDE);
  wire                   aux_busy;
  wire                   aux_done;
  wire [  AUX_NUM_W-1:0] aux_quotient;
  wire [    RATIO_W-1:0] aux_remainder;

  dsc_divider #(
      .NUMERATOR_WIDTH  (AUX_NUM_W),
      .DENOMINATOR_WIDTH(RATIO_W)
  ) u_aux_divider (
      .clk(clk),
      .rst_n(rst_n),
      .start(aux_start_recip | aux_start_tod),
      .numerator(aux_start_recip ? recip_numerator : magnitude_reg),
      .denominator(den_reg),
      .busy(aux_busy),
      .done(aux_done),
      .quotient(aux_quotient),
      .remainder(aux_remainder)
  );

  // BIT LENGTH OF DEN
  reg [DEN_BITS_W-1:0] den_bits;
  integer bit_index;
  always @* begin
    den_bits = 5'd1;
    for (bit_index = 1; bit_index < RATIO_W; bit_index = bit_index + 1) begin
      if (den_reg[bit_index]) begin
        den_bits = bit_index[DEN_BITS_W-1:0] + 5'd1;
      end
    end
  end

  // MULTIPLES OF FL AND FRAME NUMBERS
  reg                loop_active_reg;
  reg  [ LOOP_W-1:0] loop_count_reg;
  reg  [VALUE_W-1:0] loop_sum_reg;
  reg  [FRAME_W-1:0] loop_frame_reg;
  wire [VALUE_W-1:0] loop_length = {{(VALUE_W - WORD_W) {1'b0}}, length_reg};
  wire [VALUE_W-1:0] loop_sum_next = loop_sum_reg + loop_length;
  wire [VALUE_W-1:0] loop_low_next = multiple_low_reg - loop_length;
  wire [FRAME_W-1:0] loop_frame_next = loop_frame_reg + 32'd1;
  wire               loop_last = loop_active_reg & (loop_count_reg == LOOP_LAST);

  always @(posedge clk) begin
    if (!rst_n) begin
      loop_active_reg <= 1'b0;
      loop_count_reg <= {LOOP_W{1'b0}};
      loop_sum_reg <= {VALUE_W{1'b0}};
      loop_frame_reg <= 32'd0;
      multiple_low_reg <= {VALUE_W{1'b0}};
      multiples_reg <= {((LOOKAHEAD + 1) * VALUE_W) {1'b0}};
      frames_reg <= {(LOOKAHEAD * FRAME_W) {1'b0}};
    end else if (state_reg == ST_LENGTH) begin
      loop_active_reg <= 1'b1;
      loop_count_reg <= LOOP_ONE;
      loop_sum_reg <= {VALUE_W{1'b0}};
      loop_frame_reg <= frame_reg;
      multiple_low_reg <= {VALUE_W{1'b0}};
    end else if (loop_active_reg) begin
      loop_count_reg <= loop_count_reg + LOOP_ONE;
      loop_sum_reg   <= loop_sum_next;
      loop_frame_reg <= loop_frame_next;
      if (loop_last) begin
        loop_active_reg <= 1'b0;
      end
      if (loop_count_reg <= LOOP_LOW_LAST) begin
        multiple_low_reg <= loop_low_next;
      end
      if (loop_count_reg >= LOOP_FIRST_KEPT) begin
        multiples_reg <= {loop_sum_next, multiples_reg[(LOOKAHEAD+1)*VALUE_W-1:VALUE_W]};
      end
      if (loop_count_reg >= LOOP_FIRST_KEPT && loop_count_reg <= LOOP_FRAME_LAST) begin
        frames_reg <= {loop_frame_next, frames_reg[LOOKAHEAD*FRAME_W-1:FRAME_W]};
      end
    end
  end

  // TOD ARITHMETIC
  wire [QUARTER_W:0] tod_first_difference = {1'b0, tod_reg[QUARTER_W-1:0]} -
      {1'b0, rint_reg[QUARTER_W-1:0]};
  wire [QUARTER_W:0] tod_second_difference = {1'b0, tod_reg[HALF_W-1:QUARTER_W]} -
      {1'b0, rint_reg[HALF_W-1:QUARTER_W]} - {16'd0, carry_reg};
  wire [HALF_W-1:0] tod_high_difference = tod_reg[TIME_W-1:HALF_W] - rint_reg[TIME_W-1:HALF_W] - {31'd0, carry_reg};
  wire [HALF_W:0] abs_low_sum = {1'b0, ~tod_low_reg} + 33'd1;
  wire [HALF_W-1:0] abs_high_sum = ~tod_high_reg + {31'd0, carry_reg};

  // Chunks of the product plus or minus Rrem, low chunk first
  wire [HALF_W:0] adjust_0 = tod_negative_reg ? ({1'b0, product_reg[HALF_W-1:0]} + {9'd0, rrem_reg}) :
      ({1'b0, product_reg[HALF_W-1:0]} - {9'd0, rrem_reg});
  wire [HALF_W:0] adjust_1 = tod_negative_reg ?
      ({1'b0, product_reg[TIME_W-1:HALF_W]} + {32'd0, carry_reg}) :
      ({1'b0, product_reg[TIME_W-1:HALF_W]} - {32'd0, carry_reg});
  wire [RATIO_W:0] adjust_2 = tod_negative_reg ?
      ({1'b0, product_reg[MULT_P_W-1:TIME_W]} + {24'd0, carry_reg}) :
      ({1'b0, product_reg[MULT_P_W-1:TIME_W]} - {24'd0, carry_reg});
  wire product_high_zero = (product_reg[MULT_P_W-1:HALF_W] == {(MULT_P_W - HALF_W) {1'b0}});
  wire [HALF_W-1:0] flip_difference = {8'd0, rrem_reg} - product_reg[HALF_W-1:0];

  wire remainder_nonzero = (aux_remainder != {RATIO_W{1'b0}});
  wire quotient_large = |aux_quotient[AUX_NUM_W-1:OFFSET_W-1];
  wire [OFFSET_W-1:0] rounded_sum = {1'b0, aux_quotient[OFFSET_W-2:0]} +
      {31'd0, ~result_negative_reg & remainder_nonzero};
  wire [OFFSET_W-1:0] negated_offset = ~offset_magnitude_reg + 32'd1;
  wire [OFFSET_W:0] threshold_difference = {1'b0, cfg_tod_threshold} - {1'b0, offset_magnitude_reg};

  // STATE MACHINE
  always @* begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          state_next = ST_PREP;
        end
      end
      ST_PREP: state_next = ST_LENGTH;
      ST_LENGTH: state_next = ST_LENGTH_WAIT;
      ST_LENGTH_WAIT: begin
        if (mult_out_valid) begin
          state_next = ST_SCALE;
        end
      end
      ST_SCALE: state_next = ST_SCALE_WAIT;
      ST_SCALE_WAIT: begin
        if (mult_out_valid) begin
          state_next = ST_DIVIDE;
        end
      end
      ST_DIVIDE: begin
        if (time_div_done) begin
          state_next = ST_ANCHOR_LOW;
        end
      end
      ST_ANCHOR_LOW: state_next = ST_ANCHOR_HIGH;
      ST_ANCHOR_HIGH: state_next = ST_CONSTANTS;
      ST_CONSTANTS: begin
        if (recip_ready_reg && !loop_active_reg) begin
          state_next = tod_enable ? ST_TOD_LOW : ST_IDLE;
        end
      end
      ST_TOD_LOW: state_next = ST_TOD_HIGH;
      ST_TOD_HIGH: state_next = ST_ABS_LOW;
      ST_ABS_LOW: state_next = ST_ABS_HIGH;
      ST_ABS_HIGH: state_next = ST_TOD_MULT;
      ST_TOD_MULT: state_next = ST_TOD_MULT_WAIT;
      ST_TOD_MULT_WAIT: begin
        if (mult_out_valid) begin
          state_next = ST_ADJUST_0;
        end
      end
      ST_ADJUST_0: state_next = ST_ADJUST_1;
      ST_ADJUST_1: state_next = ST_ADJUST_2;
      ST_ADJUST_2: begin
        if (below_rrem_reg) begin
          state_next = ST_FLIP;
        end else begin
          state_next = ST_TOD_DIVIDE;
        end
      end
      ST_FLIP: state_next = ST_TOD_DIVIDE;
      ST_TOD_DIVIDE: state_next = ST_TOD_DIVIDE_WAIT;
      ST_TOD_DIVIDE_WAIT: begin
        if (aux_done) begin
          state_next = ST_ROUND;
        end
      end
      ST_ROUND: state_next = ST_SATURATE;
      ST_SATURATE: state_next = ST_OFFSET;
      ST_OFFSET: state_next = ST_IDLE;
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // DATAPATH
  always @(posedge clk) begin
    if (!rst_n) begin
      frame_reg <= 32'd0;
      length_reg <= 16'd0;
      num_reg <= 24'd0;
      den_reg <= 24'd0;
      anchor_tick_reg <= 64'd0;
      anchor_frame_reg <= 32'd0;
      tod_reg <= 64'd0;
      distance_reg <= 32'd0;
      den_bits_reg <= 5'd1;
      length_product_reg <= 48'd0;
      carry_reg <= 1'b0;
      tod_low_reg <= 32'd0;
      tod_high_reg <= 32'd0;
      tod_negative_reg <= 1'b0;
      below_rrem_reg <= 1'b0;
      product_reg <= {MULT_P_W{1'b0}};
      magnitude_reg <= {AUX_NUM_W{1'b0}};
      result_negative_reg <= 1'b0;
      recip_ready_reg <= 1'b0;
      quotient_large_reg <= 1'b0;
      rounded_reg <= 32'd0;
      offset_magnitude_reg <= 32'd0;
      rint_reg <= 64'd0;
      rrem_reg <= 24'd0;
      den_minus_one_reg <= 26'd0;
      den_twice_minus_one_reg <= 26'd0;
      recip_reg <= {QUOTIENT_W{1'b0}};
      shift_reg <= 5'd0;
      sat_mask_reg <= {SAT_MASK_W{1'b1}};
      tod_offset_reg <= 32'd0;
      tod_alarm_reg <= 1'b0;
    end else begin
      tod_alarm_reg <= 1'b0;

      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            frame_reg <= frame;
            length_reg <= cfg_frame_length;
            num_reg <= cfg_ratio_num;
            den_reg <= cfg_ratio_den;
            anchor_tick_reg <= cfg_anchor_tick;
            anchor_frame_reg <= cfg_anchor_frame;
            tod_reg <= tod_sample;
          end
        end

        ST_PREP: begin
          distance_reg <= frame_reg - anchor_frame_reg;
          den_bits_reg <= den_bits;
          den_minus_one_reg <= {2'b00, den_reg} - 26'd1;
          den_twice_minus_one_reg <= {1'b0, den_reg, 1'b0} - 26'd1;
          recip_ready_reg <= 1'b0;
        end

        ST_LENGTH: begin
          shift_reg <= den_bits_reg - 5'd1;
          sat_mask_reg <= {SAT_MASK_W{1'b1}} << recip_shift;
        end

        ST_LENGTH_WAIT: begin
          if (mult_out_valid) begin
            length_product_reg <= mult_product[LENGTH_PRODUCT_W-1:0];
          end
        end

        ST_DIVIDE: begin
          if (time_div_done) begin
            rrem_reg <= time_div_remainder;
          end
        end

        ST_ANCHOR_LOW: begin
          {carry_reg, rint_reg[HALF_W-1:0]} <= {1'b0, anchor_tick_reg[HALF_W-1:0]} +
              {1'b0, time_div_quotient[HALF_W-1:0]};
        end

        ST_ANCHOR_HIGH: begin
          rint_reg[TIME_W-1:HALF_W] <= anchor_tick_reg[TIME_W-1:HALF_W] + time_div_quotient[TIME_W-1:HALF_W] + {31'd0, carry_reg};
        end

        // The low half of TOD minus Rint is taken 16 bits a cycle. The
        // first quarter repeats while the state waits, from stable operands.
        ST_CONSTANTS: begin
          tod_low_reg[QUARTER_W-1:0] <= tod_first_difference[QUARTER_W-1:0];
          carry_reg <= tod_first_difference[QUARTER_W];
        end

        ST_TOD_LOW: begin
          tod_low_reg[HALF_W-1:QUARTER_W] <= tod_second_difference[QUARTER_W-1:0];
          carry_reg <= tod_second_difference[QUARTER_W];
        end

        ST_TOD_HIGH: begin
          tod_high_reg <= tod_high_difference;
          tod_negative_reg <= tod_high_difference[HALF_W-1];
        end

        ST_ABS_LOW: begin
          if (tod_negative_reg) begin
            tod_low_reg <= abs_low_sum[HALF_W-1:0];
            carry_reg   <= abs_low_sum[HALF_W];
          end
        end

        ST_ABS_HIGH: begin
          if (tod_negative_reg) begin
            tod_high_reg <= abs_high_sum;
          end
        end

        ST_TOD_MULT_WAIT: begin
          if (mult_out_valid) begin
            product_reg <= mult_product;
          end
        end

        ST_ADJUST_0: begin
          magnitude_reg[HALF_W-1:0] <= adjust_0[HALF_W-1:0];
          carry_reg <= adjust_0[HALF_W];
          result_negative_reg <= tod_negative_reg;
        end

        // Decide the flip here from the low borrow and a zero upper product,
        // to keep the sign and the adjust add off the state register.
        ST_ADJUST_1: begin
          magnitude_reg[TIME_W-1:HALF_W] <= adjust_1[HALF_W-1:0];
          carry_reg <= adjust_1[HALF_W];
          below_rrem_reg <= ~tod_negative_reg & carry_reg & product_high_zero;
        end

        ST_ADJUST_2: begin
          magnitude_reg[MULT_P_W-1:TIME_W] <= adjust_2[RATIO_W-1:0];
        end

        // The product was below Rrem, so x is negative and small
        ST_FLIP: begin
          magnitude_reg <= {{(AUX_NUM_W - HALF_W) {1'b0}}, flip_difference};
          result_negative_reg <= 1'b1;
        end

        ST_ROUND: begin
          quotient_large_reg <= quotient_large;
          rounded_reg <= rounded_sum;
        end

        ST_SATURATE: begin
          if (result_negative_reg) begin
            offset_magnitude_reg <= quotient_large_reg ? OFFSET_MIN_MAGNITUDE : rounded_reg[OFFSET_W-1:0];
          end else begin
            offset_magnitude_reg <= (quotient_large_reg || rounded_reg[OFFSET_W-1]) ? OFFSET_MAX :
                rounded_reg[OFFSET_W-1:0];
          end
        end

        ST_OFFSET: begin
          tod_offset_reg <= result_negative_reg ? negated_offset : offset_magnitude_reg;
          tod_alarm_reg  <= threshold_difference[OFFSET_W];
        end

        default: begin
        end
      endcase

      if (aux_done && !recip_ready_reg && state_reg != ST_IDLE && state_reg <= ST_CONSTANTS) begin
        recip_reg <= aux_quotient[QUOTIENT_W-1:0];
        recip_ready_reg <= 1'b1;
      end
    end
  end

  // OUTPUTS
  assign busy = (state_reg != ST_IDLE);
  assign time_busy = busy & (state_reg <= ST_CONSTANTS);
  assign time_done = (state_reg == ST_CONSTANTS) & recip_ready_reg & ~loop_active_reg;

  assign ctx_rint = rint_reg;
  assign ctx_rrem = rrem_reg;
  assign ctx_num = num_reg;
  assign ctx_den = den_reg;
  assign ctx_den_minus_one = den_minus_one_reg;
  assign ctx_den_twice_minus_one = den_twice_minus_one_reg;
  assign ctx_recip = recip_reg;
  assign ctx_shift = shift_reg;
  assign ctx_sat_mask = sat_mask_reg;
  assign ctx_multiple_low = multiple_low_reg;
  assign ctx_multiples = multiples_reg;
  assign ctx_frames = frames_reg;
  assign tod_offset = tod_offset_reg;
  assign tod_alarm = tod_alarm_reg;

  wire unused_engine = ^{mult_out_tag, time_div_busy, aux_busy, time_div_quotient[TIME_NUM_W-1:TIME_W],
      aux_quotient[AUX_NUM_W-1:AUX_NUM_W-1], abs_low_sum[HALF_W], adjust_1[HALF_W:HALF_W], adjust_2[RATIO_W], threshold_difference[OFFSET_W-1:0]};

endmodule
