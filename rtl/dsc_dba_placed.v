// Placed words into the granted history slot of the build, unplaced words into their count and the demand returned.

`include "dsc_widths.vh"
`include "dsc_dba_widths.vh"

module dsc_dba_placed #(
    parameter integer ALLOCS         = 512,
    parameter integer OUTCOME_FRAMES = 4,
    parameter integer WAVELENGTHS    = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire [`DSC_DBA_SLOT_W-1:0] slot,  // history slot of the build
    output wire                       busy,  // a result not yet written

    // Placement results
    input wire                    placed_valid,
    input wire [`DSC_INDEX_W-1:0] placed_index,
    input wire [ `DSC_WORD_W-1:0] placed_words,
    input wire                    unplaced_valid,
    input wire [`DSC_INDEX_W-1:0] unplaced_index,
    input wire [ `DSC_WORD_W-1:0] unplaced_words,

    // Granted history RAM
    output wire                                      history_read_enable,
    output wire [                  `DSC_INDEX_W-1:0] history_read_index,
    input  wire [`DSC_WORD_W*(OUTCOME_FRAMES+1)-1:0] history_read_data,
    output wire                                      history_write_enable,
    output wire [                  `DSC_INDEX_W-1:0] history_write_index,
    output wire [`DSC_WORD_W*(OUTCOME_FRAMES+1)-1:0] history_write_data,

    // Unplaced count RAM
    output wire                    unplaced_read_enable,
    output wire [`DSC_INDEX_W-1:0] unplaced_read_index,
    input  wire [ `DSC_WORD_W-1:0] unplaced_read_data,
    output wire                    unplaced_write_enable,
    output wire [`DSC_INDEX_W-1:0] unplaced_write_index,
    output wire [ `DSC_WORD_W-1:0] unplaced_write_data,

    // Words taken from demand, read beside the unplaced count
    input wire [`DSC_WORD_W+`DSC_WAVELENGTH_W-1:0] taken_read_data,

    // Words returned to demand by each unplaced result
    output wire [WAVELENGTHS*`DSC_WORD_W-1:0] returned_words  // zero on every other wavelength
);

  `include "dsc_defs.vh"
  `include "dsc_dba_fields.vh"

  localparam integer SLOTS = OUTCOME_FRAMES + 1;
  localparam integer HISTORY_W = WORD_W * SLOTS;
  localparam integer SLOT_INDEX_W = `DSC_DBA_SLOT_W;
  localparam integer LIMIT_VALUE = ALLOCS;
  localparam [INDEX_W:0] INDEX_LIMIT = LIMIT_VALUE[INDEX_W:0];

  integer position;
  integer wavelength;

  // FORWARDING SOURCES
  localparam integer FORWARD_W = 2;
  localparam [FORWARD_W-1:0] FORWARD_READ = 2'd0;
  localparam [FORWARD_W-1:0] FORWARD_WRITE = 2'd1;
  localparam [FORWARD_W-1:0] FORWARD_OLDER1 = 2'd2;
  localparam [FORWARD_W-1:0] FORWARD_OLDER2 = 2'd3;

  // PLACED LANE
  // Stage 2 adds to the read word and stage 3 writes it. The read data of
  // stage 2 misses the writes of its own cycle and the two before, so those
  // three are forwarded, the newest first. Stage 1 decides the forwarding
  // and registers it once per slot, because one select drives every bit of
  // the history word.
  wire placed_take = placed_valid & ({1'b0, placed_index} < INDEX_LIMIT);

  reg [SLOTS-1:0] slot_select_reg;  // one-hot copy, held for the build
  always @(posedge clk) begin
    for (position = 0; position < SLOTS; position = position + 1) begin
      slot_select_reg[position] <= slot == position[SLOT_INDEX_W-1:0];
    end
  end

  reg placed1_valid_reg;
  reg placed2_valid_reg;
  reg [INDEX_W-1:0] placed1_index_reg;
  reg [INDEX_W-1:0] placed2_index_reg;
  reg [WORD_W-1:0] placed1_words_reg;
  reg [WORD_W-1:0] placed2_words_reg;

  reg history_write_reg;
  reg history_older1_reg;
  reg [INDEX_W-1:0] history_write_index_reg;
  reg [INDEX_W-1:0] history_older1_index_reg;
  reg [HISTORY_W-1:0] history_write_data_reg;
  reg [HISTORY_W-1:0] history_older1_data_reg;
  reg [HISTORY_W-1:0] history_older2_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      placed1_valid_reg  <= 1'b0;
      placed2_valid_reg  <= 1'b0;
      history_write_reg  <= 1'b0;
      history_older1_reg <= 1'b0;
    end else begin
      placed1_valid_reg  <= placed_take;
      placed2_valid_reg  <= placed1_valid_reg;
      history_write_reg  <= placed2_valid_reg;
      history_older1_reg <= history_write_reg;
    end
  end

  // Where the word of the entry in stage 1 will come from one cycle later:
  // the entry now in stage 2 becomes the write, the write becomes the older.
  wire [FORWARD_W-1:0] placed_forward_next =
      (placed2_valid_reg && placed2_index_reg == placed1_index_reg) ? FORWARD_WRITE :
      (history_write_reg && history_write_index_reg == placed1_index_reg) ? FORWARD_OLDER1 :
      (history_older1_reg && history_older1_index_reg == placed1_index_reg) ? FORWARD_OLDER2 :
      FORWARD_READ;

  (* keep *) reg [SLOTS*FORWARD_W-1:0] placed_forward_reg;  // one copy per slot

  always @(posedge clk) begin
    placed_forward_reg <= {SLOTS{placed_forward_next}};
  end

  reg [HISTORY_W-1:0] history_current;
  reg [HISTORY_W-1:0] history_next;
  reg [FORWARD_W-1:0] forward;
  always @* begin
    for (position = 0; position < SLOTS; position = position + 1) begin
      forward = placed_forward_reg[position*FORWARD_W+:FORWARD_W];
      history_current[position*WORD_W+:WORD_W] =
          (forward == FORWARD_WRITE) ? history_write_data_reg[position*WORD_W+:WORD_W] :
          (forward == FORWARD_OLDER1) ? history_older1_data_reg[position*WORD_W+:WORD_W] :
          (forward == FORWARD_OLDER2) ? history_older2_data_reg[position*WORD_W+:WORD_W] :
          history_read_data[position*WORD_W+:WORD_W];
      history_next[position*WORD_W+:WORD_W] = history_current[position*WORD_W+:WORD_W] +
          (slot_select_reg[position] ? placed2_words_reg : {WORD_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    placed1_index_reg        <= placed_index;
    placed1_words_reg        <= placed_words;
    placed2_index_reg        <= placed1_index_reg;
    placed2_words_reg        <= placed1_words_reg;
    history_write_index_reg  <= placed2_index_reg;
    history_write_data_reg   <= history_next;
    history_older1_index_reg <= history_write_index_reg;
    history_older1_data_reg  <= history_write_data_reg;
    history_older2_data_reg  <= history_older1_data_reg;
  end

  // UNPLACED LANE
  wire unplaced_take = unplaced_valid & ({1'b0, unplaced_index} < INDEX_LIMIT);

  reg unplaced1_valid_reg;
  reg unplaced2_valid_reg;
  reg [INDEX_W-1:0] unplaced1_index_reg;
  reg [INDEX_W-1:0] unplaced2_index_reg;
  reg [WORD_W-1:0] unplaced1_words_reg;
  reg [WORD_W-1:0] unplaced2_words_reg;

  reg unplaced_write_reg;
  reg unplaced_older1_reg;
  reg [INDEX_W-1:0] unplaced_write_index_reg;
  reg [INDEX_W-1:0] unplaced_older1_index_reg;
  reg [WORD_W-1:0] unplaced_write_data_reg;
  reg [WORD_W-1:0] unplaced_older1_data_reg;
  reg [WORD_W-1:0] unplaced_older2_data_reg;
  reg [WORD_W-1:0] unplaced_words_in_reg;  // words of the result in the write stage

  always @(posedge clk) begin
    if (!rst_n) begin
      unplaced1_valid_reg <= 1'b0;
      unplaced2_valid_reg <= 1'b0;
      unplaced_write_reg  <= 1'b0;
      unplaced_older1_reg <= 1'b0;
    end else begin
      unplaced1_valid_reg <= unplaced_take;
      unplaced2_valid_reg <= unplaced1_valid_reg;
      unplaced_write_reg  <= unplaced2_valid_reg;
      unplaced_older1_reg <= unplaced_write_reg;
    end
  end

  // The forwarding is decided in stage 1 as in the placed lane, with one
  // copy for the count and one for the returned demand.
  wire [FORWARD_W-1:0] unplaced_forward_next =
      (unplaced2_valid_reg && unplaced2_index_reg == unplaced1_index_reg) ? FORWARD_WRITE :
      (unplaced_write_reg && unplaced_write_index_reg == unplaced1_index_reg) ? FORWARD_OLDER1 :
      (unplaced_older1_reg && unplaced_older1_index_reg == unplaced1_index_reg) ? FORWARD_OLDER2 :
      FORWARD_READ;

  (* keep *) reg [FORWARD_W-1:0] count_forward_reg;
  (* keep *) reg [FORWARD_W-1:0] return_forward_reg;

  always @(posedge clk) begin
    count_forward_reg  <= unplaced_forward_next;
    return_forward_reg <= unplaced_forward_next;
  end

  wire [WORD_W-1:0] unplaced_current =
      (count_forward_reg == FORWARD_WRITE) ? unplaced_write_data_reg :
      (count_forward_reg == FORWARD_OLDER1) ? unplaced_older1_data_reg :
      (count_forward_reg == FORWARD_OLDER2) ? unplaced_older2_data_reg : unplaced_read_data;
  wire [WORD_W-1:0] unplaced_for_return =
      (return_forward_reg == FORWARD_WRITE) ? unplaced_write_data_reg :
      (return_forward_reg == FORWARD_OLDER1) ? unplaced_older1_data_reg :
      (return_forward_reg == FORWARD_OLDER2) ? unplaced_older2_data_reg : unplaced_read_data;

  always @(posedge clk) begin
    unplaced1_index_reg       <= unplaced_index;
    unplaced1_words_reg       <= unplaced_words;
    unplaced2_index_reg       <= unplaced1_index_reg;
    unplaced2_words_reg       <= unplaced1_words_reg;
    unplaced_write_index_reg  <= unplaced2_index_reg;
    unplaced_write_data_reg   <= unplaced_current + unplaced2_words_reg;
    unplaced_words_in_reg     <= unplaced2_words_reg;
    unplaced_older1_index_reg <= unplaced_write_index_reg;
    unplaced_older1_data_reg  <= unplaced_write_data_reg;
    unplaced_older2_data_reg  <= unplaced_older1_data_reg;
  end

  // RETURNED DEMAND
  // An entry gets back min(U, T) of its demand, U its unplaced count and T
  // its words taken from demand, so a result adds min(U + n, T) - min(U, T)
  // for its n words. The first stage compares T with U and the second with
  // U + n. Results come only once the list is read out after the walks, so
  // T is final when it is read.
  wire [WORD_W-1:0] taken_now = taken_read_data[WORD_W-1:0];
  wire [WAVELENGTH_W-1:0] taken_wavelength = taken_read_data[TAKEN_WAVELENGTH_LSB+:WAVELENGTH_W];

  reg return1_valid_reg;
  reg return1_none_reg;  // T <= U: nothing more returns
  reg [WORD_W-1:0] return1_part_reg;  // T - U
  reg [WORD_W-1:0] return1_taken_reg;
  reg [WAVELENGTH_W-1:0] return1_wavelength_reg;
  reg [WORD_W-1:0] returned_words_reg[0:WAVELENGTHS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      return1_valid_reg <= 1'b0;
    end else begin
      return1_valid_reg <= unplaced2_valid_reg;
    end
  end

  always @(posedge clk) begin
    return1_none_reg <= taken_now <= unplaced_for_return;
    return1_part_reg <= taken_now - unplaced_for_return;
    return1_taken_reg <= taken_now;
    return1_wavelength_reg <= taken_wavelength;
  end

  // One lane per wavelength, zero in the others
  wire [WORD_W-1:0] returned_now = return1_none_reg ? {WORD_W{1'b0}} :
      (return1_taken_reg >= unplaced_write_data_reg) ? unplaced_words_in_reg : return1_part_reg;

  always @(posedge clk) begin
    for (wavelength = 0; wavelength < WAVELENGTHS; wavelength = wavelength + 1) begin
      if (!rst_n) begin
        returned_words_reg[wavelength] <= {WORD_W{1'b0}};
      end else if (return1_valid_reg && return1_wavelength_reg == wavelength[WAVELENGTH_W-1:0]) begin
        returned_words_reg[wavelength] <= returned_now;
      end else begin
        returned_words_reg[wavelength] <= {WORD_W{1'b0}};
      end
    end
  end

  // OUTPUTS
  assign busy = placed_valid | placed1_valid_reg | placed2_valid_reg | history_write_reg |
      unplaced_valid | unplaced1_valid_reg | unplaced2_valid_reg | unplaced_write_reg;

  assign history_read_enable = placed_take;
  assign history_read_index = placed_index;
  assign history_write_enable = history_write_reg;
  assign history_write_index = history_write_index_reg;
  assign history_write_data = history_write_data_reg;

  assign unplaced_read_enable = unplaced_take;
  assign unplaced_read_index = unplaced_index;
  assign unplaced_write_enable = unplaced_write_reg;
  assign unplaced_write_index = unplaced_write_index_reg;
  assign unplaced_write_data = unplaced_write_data_reg;

  genvar lane;
  generate
    for (lane = 0; lane < WAVELENGTHS; lane = lane + 1) begin : lanes
      assign returned_words[lane*WORD_W+:WORD_W] = returned_words_reg[lane];
    end
  endgenerate

endmodule
