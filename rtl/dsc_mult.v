// Pipelined unsigned multiplier built from 16x16 partial products.

`include "dsc_widths.vh"

module dsc_mult #(
    parameter A_WIDTH   = 32,
    parameter B_WIDTH   = 24,
    parameter TAG_WIDTH = 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       in_valid,
    input  wire [        A_WIDTH-1:0] in_a,
    input  wire [        B_WIDTH-1:0] in_b,
    input  wire [      TAG_WIDTH-1:0] in_tag,
    output wire                       out_valid,
    output wire [A_WIDTH+B_WIDTH-1:0] out_product,
    output wire [      TAG_WIDTH-1:0] out_tag
);

  `include "dsc_mult_latency.vh"

  // Operand count after a given number of 3:2 compressor levels
  function integer tree_operands;
    input integer layers;
    input integer stop_level;
    integer step;
    begin
      tree_operands = layers;
      for (step = 0; step < stop_level; step = step + 1) begin
        tree_operands = 2 * (tree_operands / 3) + tree_operands % 3;
      end
    end
  endfunction

  // Operands before a given level, where the words of that level begin
  function integer tree_offset;
    input integer layers;
    input integer stop_level;
    integer step;
    begin
      tree_offset = 0;
      for (step = 0; step < stop_level; step = step + 1) begin
        tree_offset = tree_offset + tree_operands(layers, step);
      end
    end
  endfunction

  function integer tree_depth;
    input integer layers;
    integer step;
    begin
      tree_depth = 0;
      for (step = 0; step < 32; step = step + 1) begin
        if (tree_operands(layers, step) > 2) begin
          tree_depth = step + 1;
        end
      end
    end
  endfunction

  // GEOMETRY
  localparam DIGIT_WIDTH = 16;
  localparam CHUNK_WIDTH = 32;
  localparam A_DIGITS = (A_WIDTH + DIGIT_WIDTH - 1) / DIGIT_WIDTH;
  localparam B_DIGITS = (B_WIDTH + DIGIT_WIDTH - 1) / DIGIT_WIDTH;
  localparam A_PADDED = A_DIGITS * DIGIT_WIDTH;
  localparam B_PADDED = B_DIGITS * DIGIT_WIDTH;
  localparam FULL_WIDTH = A_PADDED + B_PADDED;
  localparam PRODUCT_WIDTH = A_WIDTH + B_WIDTH;
  localparam PARTIAL_COUNT = A_DIGITS * B_DIGITS;
  localparam PARTIAL_WIDTH = 2 * DIGIT_WIDTH;
  localparam ROWS_BY_B = (A_DIGITS >= B_DIGITS);
  localparam MINOR_DIGITS = ROWS_BY_B ? B_DIGITS : A_DIGITS;
  localparam LAYERS = 2 * MINOR_DIGITS;
  localparam TREE_DEPTH = tree_depth(LAYERS);
  localparam CHUNKS = (PRODUCT_WIDTH + CHUNK_WIDTH - 1) / CHUNK_WIDTH;
  localparam SUM_WIDTH = CHUNKS * CHUNK_WIDTH;
  localparam LATENCY = dsc_mult_latency(A_WIDTH, B_WIDTH);

  // INPUT REGISTERS
  // Every partial product gets its own copy of both operand digits, so an
  // operand bit drives one 16x16 array and not every array of its row.
  wire [A_PADDED-1:0] padded_a;
  wire [B_PADDED-1:0] padded_b;

  (* keep *) reg [PARTIAL_COUNT*DIGIT_WIDTH-1:0] a_reg;
  (* keep *) reg [PARTIAL_COUNT*DIGIT_WIDTH-1:0] b_reg;

  generate
    if (A_PADDED > A_WIDTH) begin : pad_a
      assign padded_a = {{(A_PADDED - A_WIDTH) {1'b0}}, in_a};
    end else begin : full_a
      assign padded_a = in_a;
    end
    if (B_PADDED > B_WIDTH) begin : pad_b
      assign padded_b = {{(B_PADDED - B_WIDTH) {1'b0}}, in_b};
    end else begin : full_b
      assign padded_b = in_b;
    end
  endgenerate

  // PARTIAL PRODUCTS
  reg [PARTIAL_COUNT*PARTIAL_WIDTH-1:0] partial_reg;

  genvar a_index;
  genvar b_index;
  generate
    for (a_index = 0; a_index < A_DIGITS; a_index = a_index + 1) begin : partial_a
      for (b_index = 0; b_index < B_DIGITS; b_index = b_index + 1) begin : partial_b
        localparam PARTIAL = a_index * B_DIGITS + b_index;

        always @(posedge clk) begin
          a_reg[PARTIAL*DIGIT_WIDTH+:DIGIT_WIDTH] <= padded_a[a_index*DIGIT_WIDTH+:DIGIT_WIDTH];
          b_reg[PARTIAL*DIGIT_WIDTH+:DIGIT_WIDTH] <= padded_b[b_index*DIGIT_WIDTH+:DIGIT_WIDTH];
          partial_reg[PARTIAL*PARTIAL_WIDTH+:PARTIAL_WIDTH] <=
              a_reg[PARTIAL*DIGIT_WIDTH+:DIGIT_WIDTH] * b_reg[PARTIAL*DIGIT_WIDTH+:DIGIT_WIDTH];
        end
      end
    end
  endgenerate

  // LAYERS
  // Partial products of one minor digit whose columns share a parity never
  // overlap, so each layer is a plain concatenation.
  reg [LAYERS*FULL_WIDTH-1:0] layer_words;
  wire [LAYERS*SUM_WIDTH-1:0] tree_input;

  integer a_digit;
  integer b_digit;
  integer layer;
  always @* begin
    layer_words = {(LAYERS * FULL_WIDTH) {1'b0}};
    for (a_digit = 0; a_digit < A_DIGITS; a_digit = a_digit + 1) begin
      for (b_digit = 0; b_digit < B_DIGITS; b_digit = b_digit + 1) begin
        layer = 2 * (ROWS_BY_B ? b_digit : a_digit) + ((a_digit + b_digit) & 1);
        layer_words[layer*FULL_WIDTH+(a_digit+b_digit)*DIGIT_WIDTH+:PARTIAL_WIDTH] =
            partial_reg[(a_digit*B_DIGITS+b_digit)*PARTIAL_WIDTH+:PARTIAL_WIDTH];
      end
    end
  end

  genvar layer_index;
  generate
    for (layer_index = 0; layer_index < LAYERS; layer_index = layer_index + 1) begin : layer_trim
      if (SUM_WIDTH > PRODUCT_WIDTH) begin : short
        assign tree_input[layer_index*SUM_WIDTH+:SUM_WIDTH] = {
          {(SUM_WIDTH - PRODUCT_WIDTH) {1'b0}}, layer_words[layer_index*FULL_WIDTH+:PRODUCT_WIDTH]
        };
      end else begin : exact
        assign tree_input[layer_index*SUM_WIDTH+:SUM_WIDTH] =
            layer_words[layer_index*FULL_WIDTH+:PRODUCT_WIDTH];
      end
      if (FULL_WIDTH > PRODUCT_WIDTH) begin : padding_sink
        wire unused_padding = ^layer_words[layer_index*FULL_WIDTH+PRODUCT_WIDTH+:FULL_WIDTH-PRODUCT_WIDTH];
      end
    end
  endgenerate

  // COMPRESSOR TREE
  // Every operand is kept modulo 2^PRODUCT_WIDTH in a SUM_WIDTH word, since
  // the true product never exceeds PRODUCT_WIDTH bits.
  localparam FINAL_BASE = tree_offset(LAYERS, TREE_DEPTH) * SUM_WIDTH;

  wire [FINAL_BASE+2*SUM_WIDTH-1:0] tree_operand;

  assign tree_operand[0+:LAYERS*SUM_WIDTH] = tree_input;

  genvar level;
  genvar group;
  generate
    for (level = 0; level < TREE_DEPTH; level = level + 1) begin : tree_level
      localparam COUNT = tree_operands(LAYERS, level);
      localparam GROUPS = COUNT / 3;
      localparam LEFT = COUNT % 3;
      localparam NEXT_COUNT = 2 * GROUPS + LEFT;
      localparam BASE = tree_offset(LAYERS, level) * SUM_WIDTH;
      localparam NEXT_BASE = BASE + COUNT * SUM_WIDTH;

      reg [NEXT_COUNT*SUM_WIDTH-1:0] level_reg;

      for (group = 0; group < GROUPS; group = group + 1) begin : compressor
        wire [SUM_WIDTH-1:0] x = tree_operand[BASE+(3*group)*SUM_WIDTH+:SUM_WIDTH];
        wire [SUM_WIDTH-1:0] y = tree_operand[BASE+(3*group+1)*SUM_WIDTH+:SUM_WIDTH];
        wire [SUM_WIDTH-1:0] z = tree_operand[BASE+(3*group+2)*SUM_WIDTH+:SUM_WIDTH];
        wire [SUM_WIDTH-1:0] majority = (x & y) | (x & z) | (y & z);

        always @(posedge clk) begin
          level_reg[(2*group)*SUM_WIDTH+:SUM_WIDTH]   <= x ^ y ^ z;
          level_reg[(2*group+1)*SUM_WIDTH+:SUM_WIDTH] <= {majority[SUM_WIDTH-2:0], 1'b0};
        end

        wire unused_majority = majority[SUM_WIDTH-1];
      end

      for (group = 0; group < LEFT; group = group + 1) begin : passthrough
        always @(posedge clk) begin
          level_reg[(2*GROUPS+group)*SUM_WIDTH+:SUM_WIDTH] <=
              tree_operand[BASE+(3*GROUPS+group)*SUM_WIDTH+:SUM_WIDTH];
        end
      end

      assign tree_operand[NEXT_BASE+:NEXT_COUNT*SUM_WIDTH] = level_reg;
    end
  endgenerate

  // CARRY PROPAGATION
  // One 32-bit chunk per stage, lowest first. The operands shift down a chunk
  // per stage and the sum fills from the top, so it is aligned after the last.
  wire [    CHUNKS*SUM_WIDTH-1:0] carry_x;
  wire [    CHUNKS*SUM_WIDTH-1:0] carry_y;
  wire [(CHUNKS+1)*SUM_WIDTH-1:0] carry_sum;
  wire [              CHUNKS-1:0] carry_bit;

  assign carry_x[0+:SUM_WIDTH]   = tree_operand[FINAL_BASE+:SUM_WIDTH];
  assign carry_y[0+:SUM_WIDTH]   = tree_operand[FINAL_BASE+SUM_WIDTH+:SUM_WIDTH];
  assign carry_sum[0+:SUM_WIDTH] = {SUM_WIDTH{1'b0}};
  assign carry_bit[0]            = 1'b0;

  genvar chunk;
  generate
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : carry_stage
      wire [SUM_WIDTH-1:0] x = carry_x[chunk*SUM_WIDTH+:SUM_WIDTH];
      wire [SUM_WIDTH-1:0] y = carry_y[chunk*SUM_WIDTH+:SUM_WIDTH];
      wire [SUM_WIDTH-1:0] sum = carry_sum[chunk*SUM_WIDTH+:SUM_WIDTH];
      wire [CHUNK_WIDTH:0] chunk_sum = {1'b0, x[CHUNK_WIDTH-1:0]} + {1'b0, y[CHUNK_WIDTH-1:0]} +
          {{CHUNK_WIDTH{1'b0}}, carry_bit[chunk]};
      wire [SUM_WIDTH+CHUNK_WIDTH-1:0] sum_shifted = {chunk_sum[CHUNK_WIDTH-1:0], sum};

      reg [SUM_WIDTH-1:0] sum_reg;

      always @(posedge clk) begin
        sum_reg <= sum_shifted[SUM_WIDTH+CHUNK_WIDTH-1:CHUNK_WIDTH];
      end

      assign carry_sum[(chunk+1)*SUM_WIDTH+:SUM_WIDTH] = sum_reg;

      if (chunk < CHUNKS - 1) begin : next_chunk
        reg [SUM_WIDTH-1:0] x_reg;
        reg [SUM_WIDTH-1:0] y_reg;
        reg                 carry_reg;

        always @(posedge clk) begin
          x_reg     <= {{CHUNK_WIDTH{1'b0}}, x[SUM_WIDTH-1:CHUNK_WIDTH]};
          y_reg     <= {{CHUNK_WIDTH{1'b0}}, y[SUM_WIDTH-1:CHUNK_WIDTH]};
          carry_reg <= chunk_sum[CHUNK_WIDTH];
        end

        assign carry_x[(chunk+1)*SUM_WIDTH+:SUM_WIDTH] = x_reg;
        assign carry_y[(chunk+1)*SUM_WIDTH+:SUM_WIDTH] = y_reg;
        assign carry_bit[chunk+1]                      = carry_reg;

        wire unused_low_sum = ^sum_shifted[CHUNK_WIDTH-1:0];
      end else begin : last_chunk
        wire unused_last = ^{x, y, sum_shifted[CHUNK_WIDTH-1:0], chunk_sum[CHUNK_WIDTH]};
      end
    end
  endgenerate

  // VALID AND TAG PIPELINE
  reg [          LATENCY-1:0] valid_reg;
  reg [LATENCY*TAG_WIDTH-1:0] tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], in_valid};
    end
    tag_reg <= {tag_reg[(LATENCY-1)*TAG_WIDTH-1:0], in_tag};
  end

  assign out_valid   = valid_reg[LATENCY-1];
  assign out_tag     = tag_reg[(LATENCY-1)*TAG_WIDTH+:TAG_WIDTH];
  assign out_product = carry_sum[CHUNKS*SUM_WIDTH+:PRODUCT_WIDTH];

  generate
    if (SUM_WIDTH > PRODUCT_WIDTH) begin : product_sink
      wire unused_product = ^carry_sum[CHUNKS*SUM_WIDTH+PRODUCT_WIDTH+:SUM_WIDTH-PRODUCT_WIDTH];
    end
  endgenerate

endmodule
