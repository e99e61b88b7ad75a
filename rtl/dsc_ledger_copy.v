// Ledger record copy: carries a sent record to the exposure alongside the read of its bytes.

`include "dsc_widths.vh"
`include "dsc_ledger_widths.vh"

module dsc_ledger_copy #(
    parameter integer OUTCOME_FRAMES = 4
) (
    input wire clk,
    input wire rst_n,

    // Record of a list with an exposure slot
    input wire                                record_valid,
    input wire                                source_valid,  // a build context holds its bytes
    input wire [$clog2(OUTCOME_FRAMES+1)-1:0] record_slot,
    input wire [         `DSC_FH_INDEX_W-1:0] record_index,
    input wire [             `DSC_SLOT_W-1:0] record_tag,

    // Bytes from the build contexts, two cycles after the record
    input wire [`DSC_LEDGER_FRAME_BYTES_W-1:0] read_data,

    output wire                                 copy_busy,
    output wire                                 copy_valid,
    output wire [ $clog2(OUTCOME_FRAMES+1)-1:0] copy_slot,
    output wire [          `DSC_FH_INDEX_W-1:0] copy_index,
    output wire [              `DSC_SLOT_W-1:0] copy_tag,
    output wire [`DSC_LEDGER_FRAME_BYTES_W-1:0] copy_bytes
);

  `include "dsc_defs.vh"

  // SIZES
  localparam integer SLOT_INDEX_W = $clog2(OUTCOME_FRAMES + 1);
  localparam integer FRAME_BYTES_W = `DSC_LEDGER_FRAME_BYTES_W;

  // COPY PIPE
  // A sent tag is marked two cycles after its record, when its bytes arrive
  // from the build context, so an outcome never sees the mark before the bytes.
  reg                    copy1_valid_reg;
  reg                    copy1_zero_reg;
  reg [SLOT_INDEX_W-1:0] copy1_slot_reg;
  reg [  FH_INDEX_W-1:0] copy1_index_reg;
  reg [      SLOT_W-1:0] copy1_tag_reg;
  reg                    copy2_valid_reg;
  reg                    copy2_zero_reg;
  reg [SLOT_INDEX_W-1:0] copy2_slot_reg;
  reg [  FH_INDEX_W-1:0] copy2_index_reg;
  reg [      SLOT_W-1:0] copy2_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy1_valid_reg <= 1'b0;
      copy2_valid_reg <= 1'b0;
    end else begin
      copy1_valid_reg <= record_valid;
      copy2_valid_reg <= copy1_valid_reg;
    end
  end

  always @(posedge clk) begin
    copy1_zero_reg  <= ~source_valid;
    copy1_slot_reg  <= record_slot;
    copy1_index_reg <= record_index;
    copy1_tag_reg   <= record_tag;
    copy2_zero_reg  <= copy1_zero_reg;
    copy2_slot_reg  <= copy1_slot_reg;
    copy2_index_reg <= copy1_index_reg;
    copy2_tag_reg   <= copy1_tag_reg;
  end

  // OUTPUTS
  assign copy_busy  = copy1_valid_reg | copy2_valid_reg;
  assign copy_valid = copy2_valid_reg;
  assign copy_slot  = copy2_slot_reg;
  assign copy_index = copy2_index_reg;
  assign copy_tag   = copy2_tag_reg;
  assign copy_bytes = copy2_zero_reg ? {FRAME_BYTES_W{1'b0}} : read_data;

endmodule
