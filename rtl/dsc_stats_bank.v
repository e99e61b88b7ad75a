// Per-index 48-bit counters in a 1R1W RAM, updated by read-modify-write with readout in free cycles.

`include "dsc_widths.vh"

module dsc_stats_bank #(
    parameter integer LANES = 1,
    parameter integer DEPTH = 512,
    parameter integer INDEX_W = 9,
    parameter integer ADDEND_W = 16,
    parameter integer COUNT_W = 48
) (
    input wire clk,
    input wire rst_n,

    output wire init_done,

    input wire                      update_valid,
    input wire [       INDEX_W-1:0] update_index,
    input wire [LANES*ADDEND_W-1:0] update_addend,

    input  wire                     read_request,
    input  wire [      INDEX_W-1:0] read_index,
    output wire                     read_valid,
    output wire [LANES*COUNT_W-1:0] read_value
);

  // SIZES
  localparam integer LOW_W = 32;
  localparam integer HIGH_W = COUNT_W - LOW_W;
  localparam integer SUM_W = LOW_W + 1;  // low half and its carry
  localparam integer WIDTH = LANES * COUNT_W;
  localparam integer QUEUE_DEPTH = 8;
  localparam integer QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam integer QUEUE_W = INDEX_W + LANES * ADDEND_W;
  localparam integer WAIT_W = 4;

  // A readout waits at most READ_PATIENCE cycles for a cycle without an
  // update, then takes the slot and the update goes to the queue. Every
  // update still queued then arrived after the readout request, because an
  // update stays in the queue at most QUEUE_DEPTH + 1 cycles, so the value
  // read is the counter of one cycle of the access. A readout takes the slot
  // only while two places are free, so the queue never fills.
  localparam [WAIT_W-1:0] READ_PATIENCE = 4'd10;
  localparam integer QUEUE_ROOM_VALUE = QUEUE_DEPTH - 2;
  localparam integer LAST_INDEX_VALUE = DEPTH - 1;
  localparam [QUEUE_COUNT_W-1:0] QUEUE_ROOM = QUEUE_ROOM_VALUE[QUEUE_COUNT_W-1:0];
  localparam [INDEX_W-1:0] LAST_INDEX = LAST_INDEX_VALUE[INDEX_W-1:0];

  // INPUT REGISTER
  reg in_valid_reg;
  reg [INDEX_W-1:0] in_index_reg;
  reg [LANES*ADDEND_W-1:0] in_addend_reg;

  // READOUT REQUEST
  reg read_pending_reg;
  reg [INDEX_W-1:0] read_index_reg;
  reg [WAIT_W-1:0] read_wait_reg;

  // INITIALIZATION WALK
  reg init_active_reg;
  reg init_done_reg;
  reg [INDEX_W-1:0] init_address_reg;

  // PIPELINE
  reg p1_valid_reg;
  reg p1_write_reg;
  reg [INDEX_W-1:0] p1_index_reg;
  reg [LANES*ADDEND_W-1:0] p1_addend_reg;

  reg p2_valid_reg;
  reg p2_write_reg;
  reg [INDEX_W-1:0] p2_index_reg;
  reg [LANES*ADDEND_W-1:0] p2_addend_reg;
  // The forward selects are copied per lane to bound their loads.
  (* keep *) reg [LANES-1:0] p2_match_previous_reg;
  (* keep *) reg [LANES-1:0] p2_match_last_reg;
  (* keep *) reg [LANES-1:0] p2_match_older_reg;

  reg p3_valid_reg;
  reg p3_write_reg;
  reg [INDEX_W-1:0] p3_index_reg;
  reg [LANES*LOW_W-1:0] p3_low_reg;
  reg [LANES-1:0] p3_carry_reg;
  reg [LANES*HIGH_W-1:0] p3_high_base_reg;
  reg p3_match_previous_reg;

  // last two writes, for the reads that missed them
  reg last_valid_reg;
  reg [INDEX_W-1:0] last_index_reg;
  reg [WIDTH-1:0] last_data_reg;
  reg [WIDTH-1:0] older_data_reg;

  reg read_valid_reg;
  reg [WIDTH-1:0] read_value_reg;

  // QUEUE
  wire queue_push;
  wire unused_queue_ready;  // the readout leaves room, so it never fills
  wire queue_m_valid;
  wire queue_pop;
  wire [QUEUE_W-1:0] queue_m_data;
  wire [QUEUE_COUNT_W-1:0] queue_count;

  // RAM
  wire [WIDTH-1:0] ram_read_data;
  wire ram_write_enable;
  wire [INDEX_W-1:0] ram_write_address;
  wire [WIDTH-1:0] ram_write_data;

  reg [LANES*LOW_W-1:0] low_sum;
  reg [LANES-1:0] low_carry;
  reg [LANES*HIGH_W-1:0] high_base;
  reg [WIDTH-1:0] write_value;

  integer lane;

  // SLOT SELECTION
  wire candidate_valid = ~init_active_reg & (queue_m_valid | in_valid_reg);
  wire read_forced = (read_wait_reg == READ_PATIENCE) & (queue_count <= QUEUE_ROOM);
  wire take_read = ~init_active_reg & read_pending_reg & (~candidate_valid | read_forced);
  wire take_update = candidate_valid & ~take_read;

  wire [INDEX_W-1:0] slot_index = take_read ? read_index_reg :
      (queue_m_valid ? queue_m_data[QUEUE_W-1-:INDEX_W] : in_index_reg);
  wire [LANES*ADDEND_W-1:0] slot_addend = queue_m_valid ? queue_m_data[LANES*ADDEND_W-1:0] :
      in_addend_reg;

  assign queue_push = ~init_active_reg & in_valid_reg & (queue_m_valid | take_read);
  assign queue_pop  = queue_m_valid & take_update;

  dsc_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(queue_push),
      .s_ready(unused_queue_ready),
      .s_data ({in_index_reg, in_addend_reg}),
      .m_valid(queue_m_valid),
      .m_ready(queue_pop),
      .m_data (queue_m_data),
      .count  (queue_count)
  );

  // COUNTER RAM
  // The RAM has no reset, so its enables are held low in reset, where the
  // control flops may still be unknown.
  assign ram_write_enable  = rst_n & (init_active_reg | (p3_valid_reg & p3_write_reg));
  assign ram_write_address = init_active_reg ? init_address_reg : p3_index_reg;
  assign ram_write_data    = init_active_reg ? {WIDTH{1'b0}} : write_value;

  dsc_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk          (clk),
      .read_enable  (rst_n & (take_read | take_update)),
      .read_address (slot_index),
      .read_data    (ram_read_data),
      .write_enable (ram_write_enable),
      .write_address(ram_write_address),
      .write_data   (ram_write_data)
  );

  // WRITES THE READ WILL MISS
  wire match_previous = p2_valid_reg & p2_write_reg & (p2_index_reg == p1_index_reg);
  wire match_last = p3_valid_reg & p3_write_reg & (p3_index_reg == p1_index_reg);
  wire match_older = last_valid_reg & (last_index_reg == p1_index_reg);

  // LOW HALF ADD
  // The newest of the entry ahead, the last write and the write before it
  // wins over the RAM word, which misses all three. The addend is added to
  // the low half of each of the four at once and the selects pick a sum after
  // the adders, so no select lies on a carry chain. The sums are kept as nets,
  // or synthesis shares one adder behind the selects again.
  (* keep *) wire [LANES*SUM_W-1:0] forward_sum;
  (* keep *) wire [LANES*SUM_W-1:0] last_sum;
  (* keep *) wire [LANES*SUM_W-1:0] older_sum;
  (* keep *) wire [LANES*SUM_W-1:0] ram_sum;

  genvar sum_lane;
  generate
    for (sum_lane = 0; sum_lane < LANES; sum_lane = sum_lane + 1) begin : low_add
      wire [SUM_W-1:0] addend = {
        {(SUM_W - ADDEND_W) {1'b0}}, p2_addend_reg[sum_lane*ADDEND_W+:ADDEND_W]
      };
      assign forward_sum[sum_lane*SUM_W+:SUM_W] =
          {1'b0, p3_low_reg[sum_lane*LOW_W+:LOW_W]} + addend;
      assign last_sum[sum_lane*SUM_W+:SUM_W] =
          {1'b0, last_data_reg[sum_lane*COUNT_W+:LOW_W]} + addend;
      assign older_sum[sum_lane*SUM_W+:SUM_W] =
          {1'b0, older_data_reg[sum_lane*COUNT_W+:LOW_W]} + addend;
      assign ram_sum[sum_lane*SUM_W+:SUM_W] =
          {1'b0, ram_read_data[sum_lane*COUNT_W+:LOW_W]} + addend;
    end
  endgenerate

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (p2_match_previous_reg[lane]) begin
        {low_carry[lane], low_sum[lane*LOW_W+:LOW_W]} = forward_sum[lane*SUM_W+:SUM_W];
      end else if (p2_match_last_reg[lane]) begin
        {low_carry[lane], low_sum[lane*LOW_W+:LOW_W]} = last_sum[lane*SUM_W+:SUM_W];
      end else if (p2_match_older_reg[lane]) begin
        {low_carry[lane], low_sum[lane*LOW_W+:LOW_W]} = older_sum[lane*SUM_W+:SUM_W];
      end else begin
        {low_carry[lane], low_sum[lane*LOW_W+:LOW_W]} = ram_sum[lane*SUM_W+:SUM_W];
      end

      if (p2_match_last_reg[lane]) begin
        high_base[lane*HIGH_W+:HIGH_W] = last_data_reg[lane*COUNT_W+LOW_W+:HIGH_W];
      end else if (p2_match_older_reg[lane]) begin
        high_base[lane*HIGH_W+:HIGH_W] = older_data_reg[lane*COUNT_W+LOW_W+:HIGH_W];
      end else begin
        high_base[lane*HIGH_W+:HIGH_W] = ram_read_data[lane*COUNT_W+LOW_W+:HIGH_W];
      end
    end
  end

  // HIGH HALF ADD
  // With the entry ahead on the same index, its high half was written in the
  // last cycle and is taken from the last write.
  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin : high_add
      reg [HIGH_W-1:0] base;
      base = p3_match_previous_reg ? last_data_reg[lane*COUNT_W+LOW_W+:HIGH_W] :
          p3_high_base_reg[lane*HIGH_W+:HIGH_W];
      write_value[lane*COUNT_W+LOW_W+:HIGH_W] = base + {{(HIGH_W - 1) {1'b0}}, p3_carry_reg[lane]};
      write_value[lane*COUNT_W+:LOW_W] = p3_low_reg[lane*LOW_W+:LOW_W];
    end
  end

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg          <= 1'b0;
      in_index_reg          <= {INDEX_W{1'b0}};
      in_addend_reg         <= {(LANES * ADDEND_W) {1'b0}};
      read_pending_reg      <= 1'b0;
      read_index_reg        <= {INDEX_W{1'b0}};
      read_wait_reg         <= {WAIT_W{1'b0}};
      init_active_reg       <= 1'b1;
      init_done_reg         <= 1'b0;
      init_address_reg      <= {INDEX_W{1'b0}};
      p1_valid_reg          <= 1'b0;
      p1_write_reg          <= 1'b0;
      p1_index_reg          <= {INDEX_W{1'b0}};
      p1_addend_reg         <= {(LANES * ADDEND_W) {1'b0}};
      p2_valid_reg          <= 1'b0;
      p2_write_reg          <= 1'b0;
      p2_index_reg          <= {INDEX_W{1'b0}};
      p2_addend_reg         <= {(LANES * ADDEND_W) {1'b0}};
      p2_match_previous_reg <= {LANES{1'b0}};
      p2_match_last_reg     <= {LANES{1'b0}};
      p2_match_older_reg    <= {LANES{1'b0}};
      p3_valid_reg          <= 1'b0;
      p3_write_reg          <= 1'b0;
      p3_index_reg          <= {INDEX_W{1'b0}};
      p3_low_reg            <= {(LANES * LOW_W) {1'b0}};
      p3_carry_reg          <= {LANES{1'b0}};
      p3_high_base_reg      <= {(LANES * HIGH_W) {1'b0}};
      p3_match_previous_reg <= 1'b0;
      last_valid_reg        <= 1'b0;
      last_index_reg        <= {INDEX_W{1'b0}};
      last_data_reg         <= {WIDTH{1'b0}};
      older_data_reg        <= {WIDTH{1'b0}};
      read_valid_reg        <= 1'b0;
      read_value_reg        <= {WIDTH{1'b0}};
    end else begin
      // inputs
      in_valid_reg  <= update_valid;
      in_index_reg  <= update_index;
      in_addend_reg <= update_addend;

      // readout request
      if (take_read) begin
        read_pending_reg <= 1'b0;
      end else if (read_request) begin
        read_pending_reg <= 1'b1;
        read_index_reg   <= read_index;
      end
      if (!read_pending_reg || take_read) begin
        read_wait_reg <= {WAIT_W{1'b0}};
      end else if (read_wait_reg != READ_PATIENCE) begin
        read_wait_reg <= read_wait_reg + 1'b1;
      end

      // initialization walk
      if (init_active_reg) begin
        init_address_reg <= init_address_reg + 1'b1;
        if (init_address_reg == LAST_INDEX) begin
          init_active_reg <= 1'b0;
          init_done_reg   <= 1'b1;
        end
      end

      // issue
      p1_valid_reg          <= take_read | take_update;
      p1_write_reg          <= take_update;
      p1_index_reg          <= slot_index;
      p1_addend_reg         <= take_read ? {(LANES * ADDEND_W) {1'b0}} : slot_addend;

      // RAM read in flight; find the writes it will miss
      p2_valid_reg          <= p1_valid_reg;
      p2_write_reg          <= p1_write_reg;
      p2_index_reg          <= p1_index_reg;
      p2_addend_reg         <= p1_addend_reg;
      p2_match_previous_reg <= {LANES{match_previous}};
      p2_match_last_reg     <= {LANES{match_last}};
      p2_match_older_reg    <= {LANES{match_older}};

      // low half
      p3_valid_reg          <= p2_valid_reg;
      p3_write_reg          <= p2_write_reg;
      p3_index_reg          <= p2_index_reg;
      p3_low_reg            <= low_sum;
      p3_carry_reg          <= low_carry;
      p3_high_base_reg      <= high_base;
      p3_match_previous_reg <= p2_match_previous_reg[0];

      // high half and write
      last_valid_reg        <= p3_valid_reg & p3_write_reg;
      last_index_reg        <= p3_index_reg;
      last_data_reg         <= write_value;
      older_data_reg        <= last_data_reg;

      read_valid_reg        <= p3_valid_reg & ~p3_write_reg;
      if (p3_valid_reg && !p3_write_reg) begin
        read_value_reg <= write_value;
      end
    end
  end

  assign init_done  = init_done_reg;
  assign read_valid = read_valid_reg;
  assign read_value = read_value_reg;

endmodule
