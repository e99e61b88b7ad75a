// Collision terms of the pinned placement: the head's span against a stack item, for the loop and for a cut.

`include "dsc_widths.vh"
`include "dsc_packer_widths.vh"

module dsc_packer_terms (
    input wire clk,
    input wire rst_n,

    // Head
    input wire                         head_quiet,
    input wire [  `DSC_FH_INDEX_W-1:0] head_index,
    input wire [`DSC_WAVELENGTH_W-1:0] head_wavelength,
    input wire [      `DSC_WORD_W-1:0] head_span_start,  // a

    // Top two stack items
    input wire                                 top_valid,
    input wire [      `DSC_PACKER_STACK_W-1:0] top_item,
    input wire [              `DSC_WORD_W-1:0] top_end,
    input wire [`DSC_PACKER_FIXED_START_W-1:0] top_fixed_start,
    input wire                                 second_valid,
    input wire [      `DSC_PACKER_STACK_W-1:0] second_item,
    input wire [              `DSC_WORD_W-1:0] second_end,
    input wire [`DSC_PACKER_FIXED_START_W-1:0] second_fixed_start,

    // Loop terms
    input wire loop_load,
    input wire loop_from_second,
    output wire loop_valid,
    output wire loop_collide,
    output wire loop_higher,  // the stack item wins
    output wire loop_keep,  // the cut leaves at least a word

    // Cut of the top
    input  wire                                cut_in_loop,
    output wire                                top_keep,
    output wire [             `DSC_WORD_W-1:0] cut_words,
    output wire                                cut_limit_positive,
    output wire [             `DSC_WORD_W-1:0] cut_limit_words,
    output wire                                cut_trim,
    output wire [`DSC_PACKER_ITEM_BYTES_W-1:0] cut_trim_bytes
);

  `include "dsc_defs.vh"
  `include "dsc_packer_fields.vh"

  // Loop terms against a chosen stack item: the top, or the one below it when
  // the top is being popped.
  reg loop_valid_reg;
  reg loop_collide_reg;
  reg loop_higher_reg;  // the stack item wins
  reg loop_keep_reg;  // the cut leaves at least a word
  reg [WORD_W-1:0] loop_words_reg;  // a - start
  reg loop_limit_positive_reg;  // a - (start + F) > 0
  reg [WORD_W-1:0] loop_limit_words_reg;
  reg loop_trim_reg;  // bytes above 4 * (a - start - F)
  reg [ITEM_BYTES_W-1:0] loop_trim_bytes_reg;

  wire [STACK_W-1:0] probe_item = loop_from_second ? second_item : top_item;
  wire [WORD_W-1:0] probe_end = loop_from_second ? second_end : top_end;
  wire [FIXED_START_W-1:0] probe_fixed_start = loop_from_second ? second_fixed_start :
      top_fixed_start;
  wire probe_valid = loop_from_second ? second_valid : top_valid;
  wire [FH_INDEX_W-1:0] probe_index = probe_item[ITEM_INDEX_LSB+:FH_INDEX_W];
  wire probe_same = probe_item[ITEM_WAVELENGTH_LSB+:WAVELENGTH_W] == head_wavelength;
  wire [WORD_W-1:0] probe_start = probe_item[ITEM_START_LSB+:WORD_W];
  wire [BYTES_FIXED_W-1:0] probe_bytes_fixed = probe_item[ITEM_BYTES_FIXED_LSB+:BYTES_FIXED_W];
  wire [WORD_W:0] probe_diff = {1'b0, head_span_start} - {1'b0, probe_start};
  wire [FIXED_START_W:0] probe_limit_words = {2'b00, head_span_start} - {1'b0, probe_fixed_start};
  wire [BYTES_FIXED_W:0] probe_trim = {1'b0, probe_bytes_fixed} - {3'b000, head_span_start, 2'b00};

  // The same terms against the top alone, for a cut in the first cycle
  wire [WORD_W-1:0] top_start = top_item[ITEM_START_LSB+:WORD_W];
  wire [BYTES_FIXED_W-1:0] top_bytes_fixed = top_item[ITEM_BYTES_FIXED_LSB+:BYTES_FIXED_W];
  wire [WORD_W:0] top_diff = {1'b0, head_span_start} - {1'b0, top_start};
  wire [FIXED_START_W:0] top_limit_words = {2'b00, head_span_start} - {1'b0, top_fixed_start};
  wire [BYTES_FIXED_W:0] top_trim = {1'b0, top_bytes_fixed} - {3'b000, head_span_start, 2'b00};
  assign top_keep = ~top_diff[WORD_W] & (top_diff[WORD_W-1:0] != {WORD_W{1'b0}});
  wire top_limit_positive = ~top_limit_words[FIXED_START_W] &
      (top_limit_words[FIXED_START_W-1:0] != {FIXED_START_W{1'b0}});
  wire top_trim_any = ~top_trim[BYTES_FIXED_W] & (top_trim[BYTES_FIXED_W-1:0] != {BYTES_FIXED_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      loop_valid_reg <= 1'b0;
    end else if (loop_load) begin
      loop_valid_reg <= probe_valid;
    end
  end

  always @(posedge clk) begin
    if (loop_load) begin
      loop_collide_reg <= probe_valid & probe_same & (probe_end > head_span_start);
      loop_higher_reg <= probe_item[ITEM_QUIET] | (~head_quiet & (probe_index <= head_index));
      loop_keep_reg <= ~probe_diff[WORD_W] & (probe_diff[WORD_W-1:0] != {WORD_W{1'b0}});
      loop_words_reg <= probe_diff[WORD_W-1:0];
      loop_limit_positive_reg <= ~probe_limit_words[FIXED_START_W] &
          (probe_limit_words[FIXED_START_W-1:0] != {FIXED_START_W{1'b0}});
      loop_limit_words_reg <= probe_limit_words[WORD_W-1:0];
      loop_trim_reg <= ~probe_trim[BYTES_FIXED_W] &
          (probe_trim[BYTES_FIXED_W-1:0] != {BYTES_FIXED_W{1'b0}});
      loop_trim_bytes_reg <= probe_trim[ITEM_BYTES_W-1:0];
    end
  end

  // A cut in the first cycle takes its terms straight from the top, and a
  // cut after pops takes them from the loop registers.
  assign cut_words = cut_in_loop ? loop_words_reg : top_diff[WORD_W-1:0];
  assign cut_limit_positive = cut_in_loop ? loop_limit_positive_reg : top_limit_positive;
  assign cut_limit_words = cut_in_loop ? loop_limit_words_reg : top_limit_words[WORD_W-1:0];
  assign cut_trim = cut_in_loop ? loop_trim_reg : top_trim_any;
  assign cut_trim_bytes = cut_in_loop ? loop_trim_bytes_reg : top_trim[ITEM_BYTES_W-1:0];

  assign loop_valid   = loop_valid_reg;
  assign loop_collide = loop_collide_reg;
  assign loop_higher  = loop_higher_reg;
  assign loop_keep    = loop_keep_reg;

  wire unused_terms = ^{
    probe_limit_words[FIXED_START_W-1:WORD_W],
    probe_trim[BYTES_FIXED_W-1:ITEM_BYTES_W],
    top_limit_words[FIXED_START_W-1:WORD_W],
    top_trim[BYTES_FIXED_W-1:ITEM_BYTES_W]
  };

endmodule
