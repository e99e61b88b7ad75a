// Regrant ledger counter readout: the four counts of an entry and the sums formed from them.

`include "dsc_widths.vh"

module dsc_ledger_readout #(
    parameter integer FH_ALLOCS = 32
) (
    input wire clk,
    input wire rst_n,

    input  wire                       readout_request,
    input  wire [`DSC_APB_ADDR_W-1:0] readout_address,
    output wire                       readout_ack,
    output wire [`DSC_APB_DATA_W-1:0] readout_data,

    // Counts, entry 0 in the low bits
    input wire [FH_ALLOCS*`DSC_BYTES_W-1:0] reported_flat,
    input wire [FH_ALLOCS*`DSC_BYTES_W-1:0] delivered_flat,
    input wire [FH_ALLOCS*`DSC_BYTES_W-1:0] flushed_bank_flat,
    input wire [FH_ALLOCS*`DSC_BYTES_W-1:0] flushed_own_flat
);

  `include "dsc_defs.vh"

  // SIZES
  localparam integer HALF_W = BYTES_W / 2;
  localparam integer READOUT_ENTRIES = 32;
  localparam integer PAGE_W = 7;
  localparam integer PAGE_LSB = 9;
  localparam integer ENTRY_LSB = 4;
  localparam integer FIELD_W = 2;
  localparam integer FIELD_LSB = 2;
  localparam [PAGE_W-1:0] LEDGER_PAGE = 7'h06;  // 0x0C00 to 0x0DFF

  // READOUT FIELDS
  localparam [FIELD_W-1:0] FIELD_REPORTED = 2'd0;
  localparam [FIELD_W-1:0] FIELD_DELIVERED = 2'd1;
  localparam [FIELD_W-1:0] FIELD_FLUSHED = 2'd2;

  wire unused_byte_offset = &{1'b0, readout_address[FIELD_LSB-1:0]};

  genvar gi;

  // COUNTER READOUT
  // The four counts of an entry are taken in one cycle. FLUSHED and
  // OUTSTANDING are then formed in halves over three more stages, so each
  // stage holds 16-bit additions only.
  reg                                  request_reg;
  reg  [               FH_INDEX_W-1:0] request_entry_reg;
  reg  [                  FIELD_W-1:0] request_field_reg;
  reg                                  sample_valid_reg;
  reg  [                  FIELD_W-1:0] sample_field_reg;
  reg  [                  BYTES_W-1:0] sample_reported_reg;
  reg  [                  BYTES_W-1:0] sample_delivered_reg;
  reg  [                  BYTES_W-1:0] sample_flushed_bank_reg;
  reg  [                  BYTES_W-1:0] sample_flushed_own_reg;
  reg                                  low_valid_reg;
  reg  [                  FIELD_W-1:0] low_field_reg;
  reg  [                  BYTES_W-1:0] low_reported_reg;
  reg  [                  BYTES_W-1:0] low_delivered_reg;
  reg  [                   HALF_W-1:0] low_bank_high_reg;
  reg  [                   HALF_W-1:0] low_own_high_reg;
  reg  [                     HALF_W:0] low_flushed_reg;  // carry on top
  reg  [                     HALF_W:0] low_left_reg;  // borrow on top
  reg                                  high_valid_reg;
  reg  [                  FIELD_W-1:0] high_field_reg;
  reg  [                  BYTES_W-1:0] high_reported_reg;
  reg  [                  BYTES_W-1:0] high_delivered_reg;
  reg  [                  BYTES_W-1:0] high_flushed_reg;
  reg  [                   HALF_W-1:0] high_left_reg;  // high half
  reg  [                     HALF_W:0] high_outstanding_reg;  // low half, borrow on top
  reg                                  ack_reg;
  reg  [                  BYTES_W-1:0] data_reg;

  // every readout address names one of 32 entries, those past FH_ALLOCS read 0
  wire [READOUT_ENTRIES*4*BYTES_W-1:0] counts;

  generate
    for (gi = 0; gi < READOUT_ENTRIES; gi = gi + 1) begin : readout_entry
      if (gi < FH_ALLOCS) begin : held
        assign counts[gi*4*BYTES_W+:4*BYTES_W] = {
          flushed_own_flat[gi*BYTES_W+:BYTES_W],
          flushed_bank_flat[gi*BYTES_W+:BYTES_W],
          delivered_flat[gi*BYTES_W+:BYTES_W],
          reported_flat[gi*BYTES_W+:BYTES_W]
        };
      end else begin : empty
        assign counts[gi*4*BYTES_W+:4*BYTES_W] = {(4 * BYTES_W) {1'b0}};
      end
    end
  endgenerate

  wire [4*BYTES_W-1:0] entry_counts = counts[request_entry_reg*4*BYTES_W+:4*BYTES_W];
  wire [BYTES_W-1:0] entry_reported = entry_counts[0+:BYTES_W];
  wire [BYTES_W-1:0] entry_delivered = entry_counts[BYTES_W+:BYTES_W];
  wire [BYTES_W-1:0] entry_flushed_bank = entry_counts[2*BYTES_W+:BYTES_W];
  wire [BYTES_W-1:0] entry_flushed_own = entry_counts[3*BYTES_W+:BYTES_W];

  // low halves
  wire [HALF_W:0] flushed_low = {1'b0, sample_flushed_bank_reg[HALF_W-1:0]} +
      {1'b0, sample_flushed_own_reg[HALF_W-1:0]};
  wire [HALF_W:0] left_low = {1'b0, sample_reported_reg[HALF_W-1:0]} -
      {1'b0, sample_delivered_reg[HALF_W-1:0]};

  // high halves of FLUSHED and REPORTED less DELIVERED, low half of OUTSTANDING
  wire [HALF_W-1:0] flushed_high = low_bank_high_reg + low_own_high_reg +
      {{(HALF_W - 1) {1'b0}}, low_flushed_reg[HALF_W]};
  wire [HALF_W-1:0] left_high = low_reported_reg[BYTES_W-1:HALF_W] -
      low_delivered_reg[BYTES_W-1:HALF_W] - {{(HALF_W - 1) {1'b0}}, low_left_reg[HALF_W]};
  wire [HALF_W:0] outstanding_low = {1'b0, low_left_reg[HALF_W-1:0]} -
      {1'b0, low_flushed_reg[HALF_W-1:0]};

  // high half of OUTSTANDING
  wire [HALF_W-1:0] outstanding_high = high_left_reg -
      high_flushed_reg[BYTES_W-1:HALF_W] - {{(HALF_W - 1) {1'b0}}, high_outstanding_reg[HALF_W]};

  reg [BYTES_W-1:0] answer;

  always @* begin
    case (high_field_reg)
      FIELD_REPORTED:  answer = high_reported_reg;
      FIELD_DELIVERED: answer = high_delivered_reg;
      FIELD_FLUSHED:   answer = high_flushed_reg;
      default:         answer = {outstanding_high, high_outstanding_reg[HALF_W-1:0]};
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      request_reg      <= 1'b0;
      sample_valid_reg <= 1'b0;
      low_valid_reg    <= 1'b0;
      high_valid_reg   <= 1'b0;
      ack_reg          <= 1'b0;
      data_reg         <= 32'd0;
    end else begin
      request_reg      <= readout_request && (readout_address[PAGE_LSB+:PAGE_W] == LEDGER_PAGE);
      sample_valid_reg <= request_reg;
      low_valid_reg    <= sample_valid_reg;
      high_valid_reg   <= low_valid_reg;
      ack_reg          <= high_valid_reg;
      if (high_valid_reg) begin
        data_reg <= answer;
      end
    end
  end

  always @(posedge clk) begin
    request_entry_reg       <= readout_address[ENTRY_LSB+:FH_INDEX_W];
    request_field_reg       <= readout_address[FIELD_LSB+:FIELD_W];
    sample_field_reg        <= request_field_reg;
    sample_reported_reg     <= entry_reported;
    sample_delivered_reg    <= entry_delivered;
    sample_flushed_bank_reg <= entry_flushed_bank;
    sample_flushed_own_reg  <= entry_flushed_own;
    low_field_reg           <= sample_field_reg;
    low_reported_reg        <= sample_reported_reg;
    low_delivered_reg       <= sample_delivered_reg;
    low_bank_high_reg       <= sample_flushed_bank_reg[BYTES_W-1:HALF_W];
    low_own_high_reg        <= sample_flushed_own_reg[BYTES_W-1:HALF_W];
    low_flushed_reg         <= flushed_low;
    low_left_reg            <= left_low;
    high_field_reg          <= low_field_reg;
    high_reported_reg       <= low_reported_reg;
    high_delivered_reg      <= low_delivered_reg;
    high_flushed_reg        <= {flushed_high, low_flushed_reg[HALF_W-1:0]};
    high_left_reg           <= left_high;
    high_outstanding_reg    <= outstanding_low;
  end

  // OUTPUTS
  assign readout_ack  = ack_reg;
  assign readout_data = data_reg;

endmodule
