// Banked advance report store: frame tags, writes, bank rotation at strobes, flushes and the drain.

`include "dsc_widths.vh"

module dsc_predictor_store #(
    parameter integer LOOKAHEAD = 8,
    parameter integer REPORT_DEPTH = 1024
) (
    input wire clk,
    input wire rst_n,

    // Frame sequence
    input  wire                          strobe_event,
    input  wire [`DSC_STROBE_KIND_W-1:0] strobe_kind,
    input  wire [      `DSC_FRAME_W-1:0] strobe_frame,
    output wire                          store_ready,
    input  wire                          flush_request,
    output wire                          flush_busy,

    // Report writes from the ingest
    input wire                           store_write_valid,
    input wire [       `DSC_FRAME_W-1:0] store_write_frame,
    input wire [    `DSC_FH_INDEX_W-1:0] store_write_index,
    input wire [        `DSC_WORD_W-1:0] store_write_word,
    input wire [`DSC_REPORT_BYTES_W-1:0] store_write_bytes,
    input wire                           store_write_late,
    input wire [  `DSC_GENERATION_W-1:0] store_write_generation,

    // Drain of the bank being built
    input  wire                           build_start,
    input  wire [       `DSC_FRAME_W-1:0] build_frame,
    input  wire                           drain_enable,
    output wire                           drain_busy,
    output wire                           drain_valid,
    output wire [    `DSC_FH_INDEX_W-1:0] drain_index,
    output wire [        `DSC_WORD_W-1:0] drain_word,
    output wire [`DSC_REPORT_BYTES_W-1:0] drain_bytes,
    output wire [  `DSC_GENERATION_W-1:0] drain_generation,

    // Reports flushed from a bank
    output wire                           flush_valid,
    output wire [    `DSC_FH_INDEX_W-1:0] flush_index,
    output wire [`DSC_REPORT_BYTES_W-1:0] flush_bytes,

    // Reports stored, and drops on a full bank
    output wire                           report_valid,
    output wire [    `DSC_FH_INDEX_W-1:0] report_index,
    output wire [`DSC_REPORT_BYTES_W-1:0] report_bytes,
    output wire                           bank_full
);

  `include "dsc_defs.vh"

  // SIZES
  localparam integer BANKS = LOOKAHEAD + 1;
  localparam integer BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam integer ADDRESS_W = $clog2(REPORT_DEPTH);
  localparam integer COUNT_W = $clog2(REPORT_DEPTH + 1);

  // Stored report: generation, late mark, bytes, word, index
  localparam integer ENTRY_INDEX_LSB = 0;
  localparam integer ENTRY_WORD_LSB = ENTRY_INDEX_LSB + FH_INDEX_W;
  localparam integer ENTRY_BYTES_LSB = ENTRY_WORD_LSB + WORD_W;
  localparam integer ENTRY_LATE_BIT = ENTRY_BYTES_LSB + REPORT_BYTES_W;
  localparam integer ENTRY_GENERATION_LSB = ENTRY_LATE_BIT + 1;
  localparam integer ENTRY_W = ENTRY_GENERATION_LSB + GENERATION_W;

  localparam [COUNT_W-1:0] COUNT_FULL = REPORT_DEPTH[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [FRAME_W-1:0] FRAME_ONE = 1;
  localparam integer HALF_W = FRAME_W / 2;  // the frame distance is taken in two halves
  localparam [HALF_W-1:0] BANKS_VALUE = BANKS[HALF_W-1:0];

  // Bank rotation states
  localparam [2:0] ROTATE_IDLE = 3'd0;
  localparam [2:0] ROTATE_DISTANCE = 3'd1;
  localparam [2:0] ROTATE_RETIRE = 3'd2;
  localparam [2:0] ROTATE_ASSIGN = 3'd3;
  localparam [2:0] ROTATE_FLUSH_ALL = 3'd4;
  localparam [2:0] ROTATE_DISTANCE_HIGH = 3'd5;

  integer                     bank;

  // BANK STATE
  reg     [BANKS*FRAME_W-1:0] tag_reg;
  reg     [        BANKS-1:0] tag_valid_reg;
  reg     [BANKS*COUNT_W-1:0] count_reg;
  reg     [BANKS*FRAME_W-1:0] old_tag_reg;  // frame a bank held before the latest rotation
  reg     [        BANKS-1:0] old_valid_reg;
  reg     [BANKS*COUNT_W-1:0] old_count_reg;
  reg     [BANKS*COUNT_W-1:0] flush_count_reg;  // stored reports still to be flushed
  reg     [        BANKS-1:0] flush_left_reg;  // flush count not zero

  // WRITE COMPARE STAGE
  reg     [        BANKS-1:0] write_hit;
  reg     [        BANKS-1:0] write_old_hit;

  always @* begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      write_hit[bank] = tag_valid_reg[bank] & (tag_reg[bank*FRAME_W+:FRAME_W] == store_write_frame);
      write_old_hit[bank] = old_valid_reg[bank] &
          (old_tag_reg[bank*FRAME_W+:FRAME_W] == store_write_frame);
    end
  end

  reg                      hit_valid_reg;
  reg [         BANKS-1:0] hit_bank_reg;
  reg [         BANKS-1:0] hit_old_bank_reg;
  reg [    FH_INDEX_W-1:0] hit_index_reg;
  reg [REPORT_BYTES_W-1:0] hit_bytes_reg;
  reg [ BANKS*ENTRY_W-1:0] bank_entry_reg;  // write data, one copy per bank
  reg [         BANKS-1:0] retired_last_reg;  // banks retired after the compare

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_valid_reg <= 1'b0;
    end else begin
      hit_valid_reg <= store_write_valid;
    end
  end

  wire [ENTRY_W-1:0] write_entry = {
    store_write_generation, store_write_late, store_write_bytes, store_write_word, store_write_index
  };

  // Each bank takes its write data from a copy of its own, loaded only for its
  // own frame, so no single register drives the data pins of every bank.
  always @(posedge clk) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (store_write_valid && write_hit[bank]) begin
        bank_entry_reg[bank*ENTRY_W+:ENTRY_W] <= write_entry;
      end
    end
  end

  always @(posedge clk) begin
    if (store_write_valid) begin
      hit_bank_reg <= write_hit;
      hit_old_bank_reg <= write_old_hit;
      hit_index_reg <= store_write_index;
      hit_bytes_reg <= store_write_bytes;
    end
  end

  // WRITE ACTION STAGE
  // A bank retired between the compare and this stage is treated as an old
  // hit, so its report is flushed with the rest of the bank.
  wire [BANKS-1:0] store_bank = {BANKS{hit_valid_reg}} & hit_bank_reg & ~retired_last_reg;
  wire [BANKS-1:0] old_bank = {BANKS{hit_valid_reg}} & (hit_old_bank_reg | (hit_bank_reg & retired_last_reg));
  wire store_any = |store_bank;
  wire old_any = ~store_any & (|old_bank);
  wire orphan = hit_valid_reg & ~store_any & ~(|old_bank);

  reg [COUNT_W-1:0] store_count;
  reg [COUNT_W-1:0] old_count;

  always @* begin
    store_count = {COUNT_W{1'b0}};
    old_count   = {COUNT_W{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (store_bank[bank]) begin
        store_count = store_count | count_reg[bank*COUNT_W+:COUNT_W];
      end
      if (old_bank[bank]) begin
        old_count = old_count | old_count_reg[bank*COUNT_W+:COUNT_W];
      end
    end
  end

  wire store_accept = store_any & (store_count != COUNT_FULL);
  wire old_accept = old_any & (old_count != COUNT_FULL);
  wire write_full = (store_any & ~store_accept) | (old_any & ~old_accept);
  wire write_reported = store_accept | old_accept | orphan;

  // Reports whose bank has left the window are counted and flushed at once.
  wire write_flushed = old_accept | orphan;

  reg [BANKS*COUNT_W-1:0] count_stored;  // counts after this cycle's write

  always @* begin
    count_stored = count_reg;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (store_accept && store_bank[bank]) begin
        count_stored[bank*COUNT_W+:COUNT_W] = count_reg[bank*COUNT_W+:COUNT_W] + COUNT_ONE;
      end
    end
  end

  reg                      report_valid_reg;
  reg                      bank_full_reg;
  reg [    FH_INDEX_W-1:0] report_index_reg;
  reg [REPORT_BYTES_W-1:0] report_bytes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      report_valid_reg <= 1'b0;
      bank_full_reg    <= 1'b0;
    end else begin
      report_valid_reg <= write_reported;
      bank_full_reg    <= write_full;
    end
  end

  always @(posedge clk) begin
    if (write_reported) begin
      report_index_reg <= hit_index_reg;
      report_bytes_reg <= hit_bytes_reg;
    end
  end

  assign report_valid = report_valid_reg;
  assign report_index = report_index_reg;
  assign report_bytes = report_bytes_reg;
  assign bank_full    = bank_full_reg;

  // Immediate flushes wait two cycles, so that they reach the flush lane in
  // the slot of the bank read that this stage suppressed.
  reg                      late_flush_valid_reg;
  reg                      late_flush_delay_valid_reg;
  reg [    FH_INDEX_W-1:0] late_flush_index_reg;
  reg [    FH_INDEX_W-1:0] late_flush_delay_index_reg;
  reg [REPORT_BYTES_W-1:0] late_flush_bytes_reg;
  reg [REPORT_BYTES_W-1:0] late_flush_delay_bytes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      late_flush_valid_reg       <= 1'b0;
      late_flush_delay_valid_reg <= 1'b0;
    end else begin
      late_flush_valid_reg       <= write_flushed;
      late_flush_delay_valid_reg <= late_flush_valid_reg;
    end
  end

  always @(posedge clk) begin
    late_flush_index_reg       <= hit_index_reg;
    late_flush_bytes_reg       <= hit_bytes_reg;
    late_flush_delay_index_reg <= late_flush_index_reg;
    late_flush_delay_bytes_reg <= late_flush_bytes_reg;
  end

  // BANK ROTATION
  reg [2:0] rotate_state_reg;
  reg [2:0] rotate_state_next;
  reg [FRAME_W-1:0] base_frame_reg;  // first frame of the new window
  reg [FRAME_W-1:0] assign_frame_reg;
  reg [BANK_W-1:0] assign_offset_reg;
  reg [BANKS*HALF_W-1:0] distance_reg;  // low half of tag - base
  reg [BANKS-1:0] borrow_reg;
  reg [BANKS-1:0] far_reg;  // high half of tag - base not zero
  reg [BANKS-1:0] held_reg;  // window offsets already held by a kept bank
  reg [BANKS-1:0] free_reg;  // banks waiting for a new frame
  reg start_kind_reg;
  reg flush_pending_reg;

  reg [BANKS-1:0] keep;
  reg [BANKS-1:0] held;
  reg [BANKS-1:0] retire_now;

  always @* begin
    keep = {BANKS{1'b0}};
    held = {BANKS{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      keep[bank] = tag_valid_reg[bank] & ~start_kind_reg & ~far_reg[bank] &
          (distance_reg[bank*HALF_W+:HALF_W] < BANKS_VALUE);
    end
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (keep[bank]) begin
        held = held | ({{(BANKS - 1) {1'b0}}, 1'b1} << distance_reg[bank*HALF_W+:BANK_W]);
      end
    end
    retire_now = {BANKS{1'b0}};
    if (rotate_state_reg == ROTATE_RETIRE) begin
      retire_now = tag_valid_reg & ~keep;
    end else if (rotate_state_reg == ROTATE_FLUSH_ALL) begin
      retire_now = tag_valid_reg;
    end
  end

  // Lowest free bank for the next missing frame
  reg [BANKS-1:0] assign_bank;
  reg             assign_found;

  always @* begin
    assign_bank  = {BANKS{1'b0}};
    assign_found = 1'b0;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (free_reg[bank] && !assign_found) begin
        assign_bank[bank] = 1'b1;
        assign_found = 1'b1;
      end
    end
  end

  reg assign_held;

  always @* begin
    assign_held = 1'b0;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (assign_offset_reg == bank[BANK_W-1:0]) begin
        assign_held = held_reg[bank];
      end
    end
  end

  wire assign_now = (rotate_state_reg == ROTATE_ASSIGN) & ~assign_held & assign_found;
  wire [BANK_W-1:0] last_offset = LOOKAHEAD[BANK_W-1:0];
  wire rotate_begin = strobe_event;
  wire flush_all_begin = (flush_request | flush_pending_reg) & ~strobe_event &
      (rotate_state_reg == ROTATE_IDLE);

  always @* begin
    rotate_state_next = rotate_state_reg;
    case (rotate_state_reg)
      ROTATE_IDLE: begin
        if (rotate_begin) begin
          rotate_state_next = ROTATE_DISTANCE;
        end else if (flush_all_begin) begin
          rotate_state_next = ROTATE_FLUSH_ALL;
        end
      end
      ROTATE_DISTANCE: rotate_state_next = ROTATE_DISTANCE_HIGH;
      ROTATE_DISTANCE_HIGH: rotate_state_next = ROTATE_RETIRE;
      ROTATE_RETIRE: rotate_state_next = ROTATE_ASSIGN;
      ROTATE_ASSIGN: begin
        if (assign_offset_reg == last_offset) begin
          rotate_state_next = ROTATE_IDLE;
        end
      end
      default: rotate_state_next = ROTATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rotate_state_reg  <= ROTATE_IDLE;
      flush_pending_reg <= 1'b0;
      retired_last_reg  <= {BANKS{1'b0}};
    end else begin
      rotate_state_reg  <= rotate_state_next;
      flush_pending_reg <= (flush_request | flush_pending_reg) & ~flush_all_begin;
      retired_last_reg  <= retire_now;
    end
  end

  always @(posedge clk) begin
    if (rotate_begin) begin
      base_frame_reg <= strobe_frame + FRAME_ONE;
      start_kind_reg <= (strobe_kind == STROBE_START);
    end
    if (rotate_state_reg == ROTATE_DISTANCE) begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        {borrow_reg[bank], distance_reg[bank*HALF_W+:HALF_W]} <=
            {1'b0, tag_reg[bank*FRAME_W+:HALF_W]} - {1'b0, base_frame_reg[HALF_W-1:0]};
      end
    end
    if (rotate_state_reg == ROTATE_DISTANCE_HIGH) begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        far_reg[bank] <= (tag_reg[bank*FRAME_W+HALF_W+:HALF_W] - base_frame_reg[FRAME_W-1:HALF_W] -
            {{(HALF_W - 1) {1'b0}}, borrow_reg[bank]}) != {HALF_W{1'b0}};
      end
    end
    if (rotate_state_reg == ROTATE_RETIRE) begin
      held_reg          <= held;
      free_reg          <= ~keep;
      assign_offset_reg <= {BANK_W{1'b0}};
      assign_frame_reg  <= base_frame_reg;
    end
    if (rotate_state_reg == ROTATE_ASSIGN) begin
      if (assign_now) begin
        free_reg <= free_reg & ~assign_bank;
      end
      assign_offset_reg <= assign_offset_reg + {{(BANK_W - 1) {1'b0}}, 1'b1};
      assign_frame_reg  <= assign_frame_reg + FRAME_ONE;
    end
  end

  // DRAIN
  reg [BANKS-1:0] drain_match;

  always @* begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      drain_match[bank] = build_start & tag_valid_reg[bank] &
          (tag_reg[bank*FRAME_W+:FRAME_W] == build_frame);
    end
  end

  reg [COUNT_W-1:0] drain_take;

  always @* begin
    drain_take = {COUNT_W{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (drain_match[bank]) begin
        drain_take = drain_take | count_stored[bank*COUNT_W+:COUNT_W];
      end
    end
  end

  // BANK COUNTS AND TAGS
  reg [BANKS*COUNT_W-1:0] count_drained;  // counts after the drain takes its bank

  always @* begin
    count_drained = count_stored;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (drain_match[bank]) begin
        count_drained[bank*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      end
    end
  end

  // Bank reads: the drain has priority, flushes take the other cycles
  reg drain_pending_reg;  // bank taken, waiting for the drain to be enabled
  reg [BANK_W-1:0] drain_bank_reg;
  reg [COUNT_W-1:0] drain_end_reg;
  reg [COUNT_W-1:0] drain_address_reg;

  // A write that is not stored may flush at once, so it takes the lane slot of
  // this cycle's bank read. The bank-full check is left out of this term to
  // keep it short; a full bank only costs a spare cycle.
  wire read_blocked = hit_valid_reg & ~store_any;
  wire drain_wants = drain_pending_reg & drain_enable & (drain_address_reg != drain_end_reg);
  wire drain_issue = drain_wants & ~read_blocked;

  reg [BANKS-1:0] flush_bank;
  reg flush_found;

  always @* begin
    flush_bank  = {BANKS{1'b0}};
    flush_found = 1'b0;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (flush_left_reg[bank] && !flush_found) begin
        flush_bank[bank] = 1'b1;
        flush_found = 1'b1;
      end
    end
  end

  wire flush_issue = flush_found & ~drain_wants & ~read_blocked;

  reg [COUNT_W-1:0] flush_address;

  always @* begin
    flush_address = {COUNT_W{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (flush_bank[bank]) begin
        flush_address = flush_address | (flush_count_reg[bank*COUNT_W+:COUNT_W] - COUNT_ONE);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_reg   <= {BANKS{1'b0}};
      count_reg       <= {(BANKS * COUNT_W) {1'b0}};
      old_valid_reg   <= {BANKS{1'b0}};
      flush_count_reg <= {(BANKS * COUNT_W) {1'b0}};
      flush_left_reg  <= {BANKS{1'b0}};
    end else begin
      count_reg <= count_drained;

      // Old hits after the rotation
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (old_accept && old_bank[bank]) begin
          old_count_reg[bank*COUNT_W+:COUNT_W] <= old_count + COUNT_ONE;
        end
      end

      // Flush reads
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (flush_issue && flush_bank[bank]) begin
          flush_count_reg[bank*COUNT_W+:COUNT_W] <= flush_address;
          flush_left_reg[bank] <= (flush_address != {COUNT_W{1'b0}});
        end
      end

      // Retirement: the bank's reports move to the flush count
      if (rotate_state_reg == ROTATE_RETIRE || rotate_state_reg == ROTATE_FLUSH_ALL) begin
        old_valid_reg <= retire_now;
      end
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (retire_now[bank]) begin
          tag_valid_reg[bank] <= 1'b0;
          old_tag_reg[bank*FRAME_W+:FRAME_W] <= tag_reg[bank*FRAME_W+:FRAME_W];
          old_count_reg[bank*COUNT_W+:COUNT_W] <= count_drained[bank*COUNT_W+:COUNT_W];
          count_reg[bank*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          if (count_drained[bank*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}}) begin
            flush_count_reg[bank*COUNT_W+:COUNT_W] <= count_drained[bank*COUNT_W+:COUNT_W];
            flush_left_reg[bank] <= 1'b1;
          end
        end
      end

      // New frames for free banks
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (assign_now && assign_bank[bank]) begin
          tag_valid_reg[bank] <= 1'b1;
          tag_reg[bank*FRAME_W+:FRAME_W] <= assign_frame_reg;
        end
      end
    end
  end

  // DRAIN SEQUENCE
  always @(posedge clk) begin
    if (!rst_n) begin
      drain_pending_reg <= 1'b0;
      drain_address_reg <= {COUNT_W{1'b0}};
      drain_end_reg     <= {COUNT_W{1'b0}};
    end else begin
      if (build_start) begin
        drain_pending_reg <= 1'b1;
        drain_address_reg <= {COUNT_W{1'b0}};
        drain_end_reg     <= drain_take;
      end else if (drain_pending_reg && drain_address_reg == drain_end_reg) begin
        drain_pending_reg <= 1'b0;
      end else if (drain_issue) begin
        drain_address_reg <= drain_address_reg + COUNT_ONE;
      end
    end
  end

  always @(posedge clk) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (drain_match[bank]) begin
        drain_bank_reg <= bank[BANK_W-1:0];
      end
    end
  end

  // BANK ARRAYS
  // The arrays have no reset, so their enables are gated with it and known
  // from the first clock on.
  reg [BANKS-1:0] ram_write;
  reg [BANKS-1:0] ram_read;
  wire [BANKS*ENTRY_W-1:0] ram_read_data;
  wire [    ADDRESS_W-1:0] read_address = drain_issue ? drain_address_reg[ADDRESS_W-1:0] :
      flush_address[ADDRESS_W-1:0];

  always @* begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      ram_write[bank] = store_accept & store_bank[bank];
      ram_read[bank] = (drain_issue & (drain_bank_reg == bank[BANK_W-1:0])) |
          (flush_issue & flush_bank[bank]);
    end
  end

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : bank_array
      dsc_ram_1p #(
          .WIDTH(ENTRY_W),
          .DEPTH(REPORT_DEPTH)
      ) array (
          .clk(clk),
          .enable(rst_n & (ram_write[bank_index] | ram_read[bank_index])),
          .write_enable(rst_n & ram_write[bank_index]),
          .address(store_bank[bank_index] ? store_count[ADDRESS_W-1:0] : read_address),
          .write_data(bank_entry_reg[bank_index*ENTRY_W+:ENTRY_W]),
          .read_data(ram_read_data[bank_index*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // READ PIPELINE
  reg              read1_valid_reg;
  reg              read1_drain_reg;
  reg [BANK_W-1:0] read1_bank_reg;
  reg              read2_valid_reg;
  reg              read2_drain_reg;
  reg [BANK_W-1:0] read2_bank_reg;

  reg [BANK_W-1:0] flush_bank_number;

  always @* begin
    flush_bank_number = {BANK_W{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (flush_bank[bank]) begin
        flush_bank_number = bank[BANK_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read1_valid_reg <= 1'b0;
      read2_valid_reg <= 1'b0;
    end else begin
      read1_valid_reg <= drain_issue | flush_issue;
      read2_valid_reg <= read1_valid_reg;
    end
  end

  always @(posedge clk) begin
    read1_drain_reg <= drain_issue;
    read1_bank_reg  <= drain_issue ? drain_bank_reg : flush_bank_number;
    read2_drain_reg <= read1_drain_reg;
    read2_bank_reg  <= read1_bank_reg;
  end

  reg [ENTRY_W-1:0] read_entry;

  always @* begin
    read_entry = ram_read_data[ENTRY_W-1:0];
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (read2_bank_reg == bank[BANK_W-1:0]) begin
        read_entry = ram_read_data[bank*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // OUTPUT STAGE
  reg out_drain_reg;
  reg out_flush_reg;
  reg [ENTRY_W-1:0] out_entry_reg;

  wire out_drain_next = read2_valid_reg & read2_drain_reg;
  wire out_flush_next = (read2_valid_reg & ~read2_drain_reg) | late_flush_delay_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_drain_reg <= 1'b0;
      out_flush_reg <= 1'b0;
    end else begin
      out_drain_reg <= out_drain_next;
      out_flush_reg <= out_flush_next;
    end
  end

  always @(posedge clk) begin
    if (read2_valid_reg) begin
      out_entry_reg <= read_entry;
    end else if (late_flush_delay_valid_reg) begin
      out_entry_reg <= {
        {(ENTRY_W - ENTRY_LATE_BIT) {1'b0}},
        late_flush_delay_bytes_reg,
        {WORD_W{1'b0}},
        late_flush_delay_index_reg
      };
    end
  end

  assign drain_valid      = out_drain_reg;
  assign drain_index      = out_entry_reg[ENTRY_INDEX_LSB+:FH_INDEX_W];
  assign drain_word       = out_entry_reg[ENTRY_WORD_LSB+:WORD_W];
  assign drain_bytes      = out_entry_reg[ENTRY_BYTES_LSB+:REPORT_BYTES_W];
  assign drain_generation = out_entry_reg[ENTRY_GENERATION_LSB+:GENERATION_W];

  assign flush_valid      = out_flush_reg;
  assign flush_index      = out_entry_reg[ENTRY_INDEX_LSB+:FH_INDEX_W];
  assign flush_bytes      = out_entry_reg[ENTRY_BYTES_LSB+:REPORT_BYTES_W];

  wire unused_late_mark = out_entry_reg[ENTRY_LATE_BIT];

  // READINESS
  wire flush_reads = flush_found | (read1_valid_reg & ~read1_drain_reg) |
      (read2_valid_reg & ~read2_drain_reg) | late_flush_valid_reg | late_flush_delay_valid_reg;

  assign drain_busy = drain_pending_reg | (read1_valid_reg & read1_drain_reg) |
      (read2_valid_reg & read2_drain_reg) | out_drain_reg;

  // Registered for the port. The inputs that start new bank work also gate it
  // directly, so it falls in the cycle they arrive.
  reg ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= (rotate_state_reg == ROTATE_IDLE) & ~flush_reads & ~flush_pending_reg &
          ~hit_valid_reg & ~store_write_valid & ~strobe_event & ~flush_request;
    end
  end

  assign store_ready = ready_reg & ~strobe_event & ~store_write_valid & ~flush_request;

  assign flush_busy = flush_request | flush_pending_reg | (rotate_state_reg != ROTATE_IDLE) |
      flush_reads | out_flush_reg;

endmodule
