// Error counters, fronthaul wait histogram and per-Alloc-ID word counters with their readout.

`include "dsc_widths.vh"

module dsc_stats #(
    parameter integer ALLOCS = 512,
    parameter integer WAVELENGTHS = 4
) (
    input wire clk,
    input wire rst_n,

    output wire init_done_stats,

    // Error counter events
    input wire                        ctrl_clear_counters,
    input wire [`DSC_EVENT_COUNT-1:0] event_pulse,

    // Records sent
    input wire                    sent_valid,
    input wire [  `DSC_TAG_W-1:0] sent_tag,
    input wire [ `DSC_WORD_W-1:0] sent_words,
    input wire [`DSC_FLAGS_W-1:0] sent_flags,

    // Burst outcomes
    input wire                    outcome_valid,
    input wire [`DSC_INDEX_W-1:0] outcome_index,
    input wire [ `DSC_WORD_W-1:0] outcome_granted,
    input wire [ `DSC_WORD_W-1:0] outcome_used,

    // Wait histogram
    input wire                              wait_valid,
    input wire [$clog2(`DSC_HIST_BINS)-1:0] wait_bin,
    input wire [   `DSC_REPORT_BYTES_W-1:0] wait_bytes,

    // Load of each wavelength
    input wire [            WAVELENGTHS-1:0] build_done,    // copies, one per wavelength
    input wire [           `DSC_FRAME_W-1:0] build_frame,
    input wire [WAVELENGTHS*`DSC_LOAD_W-1:0] load_pinned,
    input wire [WAVELENGTHS*`DSC_LOAD_W-1:0] load_be,
    input wire [WAVELENGTHS*`DSC_LOAD_W-1:0] load_idle,
    input wire [WAVELENGTHS*`DSC_LOAD_W-1:0] load_unserved,

    // Counter readout
    input  wire                       readout_request,
    input  wire [`DSC_APB_ADDR_W-1:0] readout_address,
    output wire                       readout_ack,
    output wire [`DSC_APB_DATA_W-1:0] readout_data
);

  `include "dsc_defs.vh"

  // SIZES
  localparam integer COUNTER_W = `DSC_COUNTER_W;
  localparam integer WIDE_W = 48;
  localparam integer ADDR_W = `DSC_APB_ADDR_W;
  localparam integer DATA_W = `DSC_APB_DATA_W;
  localparam integer BIN_W = $clog2(HIST_BINS);
  localparam integer WIDE_HIGH_W = WIDE_W - COUNTER_W;
  localparam integer ALLOC_INDEX_W = (ALLOCS > 1) ? $clog2(ALLOCS) : 1;
  localparam [COUNTER_W-1:0] COUNTER_MAX = {COUNTER_W{1'b1}};

  // ADDRESS MAP
  localparam [7:0] COUNTER_PAGE = 8'h01;  // 0x0100 to 0x01FF
  localparam [9:0] HISTOGRAM_PAGE = 10'h038;  // 0x0E00 to 0x0E3F
  localparam [1:0] STATISTICS_PAGE = 2'b10;  // 0x8000 to 0xBFFF
  localparam [9:0] LOAD_PAGE = 10'h048;  // 0x1200 to 0x123F
  localparam [13:0] LOAD_FRAME_WORD = 14'h0490;  // 0x1240
  localparam integer UNSERVED_DELAY = 4;

  // STATISTICS WORDS
  localparam [1:0] KIND_GRANTED = 2'd0;
  localparam [1:0] KIND_USED = 2'd1;
  localparam [1:0] KIND_UNUSED = 2'd2;
  localparam [1:0] KIND_NONE = 2'd3;

  localparam [INDEX_W:0] ALLOCS_LIMIT = ALLOCS[INDEX_W:0];

  // ERROR COUNTERS
  reg [EVENT_COUNT-1:0] event_reg;
  // One clear per counter, so that no single flop drives every counter bit.
  // The copies are equal, so they are kept from being joined again.
  (* keep *) reg [EVENT_COUNT-1:0] clear_reg;
  reg [COUNTER_W-1:0] error_count_reg[0:EVENT_COUNT-1];

  // WAIT HISTOGRAM
  // Each bin has its own adder, enabled by a registered one-hot bin, so no
  // read mux or bin decode lies in front of the adders.
  reg [HIST_BINS-1:0] wait_hit_reg;
  reg [REPORT_BYTES_W-1:0] wait_bytes_reg;
  reg [COUNTER_W-1:0] histogram_reg[0:HIST_BINS-1];
  (* keep *) reg [HIST_BINS-1:0] histogram_clear_reg;
  reg [COUNTER_W:0] histogram_sum[0:HIST_BINS-1];

  // LOAD REPORT
  reg [WAVELENGTHS*LOAD_W-1:0] load_pinned_reg;
  reg [WAVELENGTHS*LOAD_W-1:0] load_be_reg;
  reg [WAVELENGTHS*LOAD_W-1:0] load_idle_reg;
  reg [WAVELENGTHS*LOAD_W-1:0] load_unserved_reg;
  reg [FRAME_W-1:0] load_frame_reg;
  reg [UNSERVED_DELAY-1:0] unserved_delay_reg;  // build_done, one bit per cycle since

  // READOUT
  reg request_reg;
  reg [ADDR_W-1:2] address_reg;  // byte offset ignored
  reg waiting_reg;
  reg [1:0] waiting_kind_reg;
  reg waiting_high_reg;
  reg [INDEX_W-1:0] waiting_index_reg;
  reg ack_reg;
  reg [DATA_W-1:0] data_reg;

  // HIGH-WORD LATCH
  reg latch_valid_reg;
  reg [1:0] latch_kind_reg;
  reg [INDEX_W-1:0] latch_index_reg;
  reg [WIDE_HIGH_W-1:0] latch_high_reg;

  // COUNTER BANKS
  wire granted_init_done;
  wire granted_read_valid;
  wire [WIDE_W-1:0] granted_read_value;
  wire used_init_done;
  wire used_read_valid;
  wire [2*WIDE_W-1:0] used_read_value;

  integer index;
  integer wavelength;

  always @* begin
    for (index = 0; index < HIST_BINS; index = index + 1) begin
      histogram_sum[index] = {1'b0, histogram_reg[index]} +
          {{(COUNTER_W + 1 - REPORT_BYTES_W) {1'b0}}, wait_bytes_reg};
    end
  end

  // UPDATES
  wire [INDEX_W-1:0] sent_index = sent_tag[TAG_W-1:TAG_SUB_W];
  wire [TAG_SUB_W-1:0] unused_sent_slot = sent_tag[TAG_SUB_W-1:0];
  wire [1:0] unused_byte_offset = readout_address[1:0];
  wire granted_update = sent_valid & ~sent_flags[FLAG_QUIET] & ~sent_flags[FLAG_EMPTY] &
      ({1'b0, sent_index} < ALLOCS_LIMIT);
  wire used_update = outcome_valid & ({1'b0, outcome_index} < ALLOCS_LIMIT);
  wire [WORD_W-1:0] words_not_used = outcome_granted - outcome_used;

  // READOUT DECODE
  wire [5:0] counter_number = address_reg[7:2];
  wire [BIN_W-1:0] histogram_number = address_reg[5:2];
  wire [INDEX_W-1:0] statistics_index = address_reg[13:5];
  wire [2:0] statistics_word = address_reg[4:2];
  wire in_counters = (address_reg[15:8] == COUNTER_PAGE);
  wire in_histogram = (address_reg[15:6] == HISTOGRAM_PAGE);
  wire in_statistics = (address_reg[15:14] == STATISTICS_PAGE);
  wire in_load = (address_reg[15:6] == LOAD_PAGE);
  wire in_load_frame = (address_reg[15:2] == LOAD_FRAME_WORD);
  wire [1:0] load_wavelength = address_reg[5:4];
  wire [1:0] load_word = address_reg[3:2];
  wire [1:0] statistics_kind = (statistics_word[2:1] == KIND_NONE ||
                                {1'b0, statistics_index} >= ALLOCS_LIMIT) ?
      KIND_NONE : statistics_word[2:1];
  wire statistics_high = statistics_word[0];
  wire latch_hit = latch_valid_reg && (latch_kind_reg == statistics_kind) &&
      (latch_index_reg == statistics_index);

  wire request_flop = request_reg & (in_counters | in_histogram | in_load | in_load_frame |
                                     (in_statistics & (statistics_kind == KIND_NONE)));
  wire request_latch = request_reg & in_statistics & (statistics_kind != KIND_NONE) &
      statistics_high & latch_hit;
  wire request_ram = request_reg & in_statistics & (statistics_kind != KIND_NONE) &
      ~(statistics_high & latch_hit);
  wire granted_read_request = request_ram & (statistics_kind == KIND_GRANTED);
  wire used_read_request = request_ram & (statistics_kind != KIND_GRANTED);

  reg [DATA_W-1:0] flop_data;
  always @* begin
    flop_data = 32'd0;
    if (in_counters) begin
      for (index = 0; index < EVENT_COUNT; index = index + 1) begin
        if (counter_number == index[5:0]) begin
          flop_data = error_count_reg[index];
        end
      end
    end else if (in_histogram) begin
      flop_data = histogram_reg[histogram_number];
    end else if (in_load_frame) begin
      flop_data = load_frame_reg;
    end else if (in_load) begin
      for (index = 0; index < WAVELENGTHS; index = index + 1) begin
        if (load_wavelength == index[1:0]) begin
          case (load_word)
            2'd0: flop_data = load_pinned_reg[index*LOAD_W+:LOAD_W];
            2'd1: flop_data = load_be_reg[index*LOAD_W+:LOAD_W];
            2'd2: flop_data = load_idle_reg[index*LOAD_W+:LOAD_W];
            default: flop_data = load_unserved_reg[index*LOAD_W+:LOAD_W];
          endcase
        end
      end
    end
  end

  // Counter value of the RAM read answered this cycle
  wire ram_answer = waiting_reg & ((waiting_kind_reg == KIND_GRANTED) ? granted_read_valid :
                                   used_read_valid);
  reg [WIDE_W-1:0] ram_value;
  always @* begin
    case (waiting_kind_reg)
      KIND_USED: ram_value = used_read_value[WIDE_W-1:0];
      KIND_UNUSED: ram_value = used_read_value[2*WIDE_W-1:WIDE_W];
      default: ram_value = granted_read_value;
    endcase
  end

  dsc_stats_bank #(
      .LANES   (1),
      .DEPTH   (ALLOCS),
      .INDEX_W (ALLOC_INDEX_W),
      .ADDEND_W(WORD_W),
      .COUNT_W (WIDE_W)
  ) u_granted (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (granted_init_done),
      .update_valid (granted_update),
      .update_index (sent_index[ALLOC_INDEX_W-1:0]),
      .update_addend(sent_words),
      .read_request (granted_read_request),
      .read_index   (statistics_index[ALLOC_INDEX_W-1:0]),
      .read_valid   (granted_read_valid),
      .read_value   (granted_read_value)
  );

  // lane 0 used, lane 1 unused
  dsc_stats_bank #(
      .LANES   (2),
      .DEPTH   (ALLOCS),
      .INDEX_W (ALLOC_INDEX_W),
      .ADDEND_W(WORD_W),
      .COUNT_W (WIDE_W)
  ) u_used (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (used_init_done),
      .update_valid (used_update),
      .update_index (outcome_index[ALLOC_INDEX_W-1:0]),
      .update_addend({words_not_used, outcome_used}),
      .read_request (used_read_request),
      .read_index   (statistics_index[ALLOC_INDEX_W-1:0]),
      .read_valid   (used_read_valid),
      .read_value   (used_read_value)
  );

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      event_reg           <= {EVENT_COUNT{1'b0}};
      clear_reg           <= {EVENT_COUNT{1'b0}};
      histogram_clear_reg <= {HIST_BINS{1'b0}};
      wait_hit_reg        <= {HIST_BINS{1'b0}};
      wait_bytes_reg      <= {REPORT_BYTES_W{1'b0}};
      request_reg         <= 1'b0;
      address_reg         <= {(ADDR_W - 2) {1'b0}};
      waiting_reg         <= 1'b0;
      waiting_kind_reg    <= KIND_GRANTED;
      waiting_high_reg    <= 1'b0;
      waiting_index_reg   <= {INDEX_W{1'b0}};
      ack_reg             <= 1'b0;
      data_reg            <= {DATA_W{1'b0}};
      latch_valid_reg     <= 1'b0;
      latch_kind_reg      <= KIND_GRANTED;
      latch_index_reg     <= {INDEX_W{1'b0}};
      latch_high_reg      <= {WIDE_HIGH_W{1'b0}};
      for (index = 0; index < EVENT_COUNT; index = index + 1) begin
        error_count_reg[index] <= {COUNTER_W{1'b0}};
      end
      for (index = 0; index < HIST_BINS; index = index + 1) begin
        histogram_reg[index] <= {COUNTER_W{1'b0}};
      end
    end else begin
      // error counters
      event_reg <= event_pulse;
      clear_reg <= {EVENT_COUNT{ctrl_clear_counters}};
      for (index = 0; index < EVENT_COUNT; index = index + 1) begin
        if (clear_reg[index]) begin
          error_count_reg[index] <= {COUNTER_W{1'b0}};
        end else if (event_reg[index] && error_count_reg[index] != COUNTER_MAX) begin
          error_count_reg[index] <= error_count_reg[index] + 1'b1;
        end
      end

      // histogram
      // Bins saturate like the error counters and clear with them.
      wait_bytes_reg <= wait_bytes;
      histogram_clear_reg <= {HIST_BINS{ctrl_clear_counters}};
      for (index = 0; index < HIST_BINS; index = index + 1) begin
        wait_hit_reg[index] <= wait_valid && (wait_bin == index[BIN_W-1:0]);
        if (histogram_clear_reg[index]) begin
          histogram_reg[index] <= {COUNTER_W{1'b0}};
        end else if (wait_hit_reg[index]) begin
          histogram_reg[index] <= histogram_sum[index][COUNTER_W] ? COUNTER_MAX :
              histogram_sum[index][COUNTER_W-1:0];
        end
      end

      // readout
      request_reg <= readout_request;
      if (readout_request) begin
        address_reg <= readout_address[ADDR_W-1:2];
      end

      ack_reg <= request_flop | request_latch | ram_answer;
      if (request_flop) begin
        data_reg <= flop_data;
      end else if (request_latch) begin
        data_reg <= {{(DATA_W - WIDE_HIGH_W) {1'b0}}, latch_high_reg};
      end else if (ram_answer) begin
        data_reg <= waiting_high_reg ?
            {{(DATA_W - WIDE_HIGH_W) {1'b0}}, ram_value[WIDE_W-1:COUNTER_W]} :
            ram_value[COUNTER_W-1:0];
      end

      if (request_ram) begin
        waiting_reg       <= 1'b1;
        waiting_kind_reg  <= statistics_kind;
        waiting_high_reg  <= statistics_high;
        waiting_index_reg <= statistics_index;
      end else if (ram_answer) begin
        waiting_reg <= 1'b0;
      end

      // A low-word read latches its high word, and the next read of that
      // high word takes it. The latch holds one counter.
      if (request_latch) begin
        latch_valid_reg <= 1'b0;
      end else if (ram_answer && !waiting_high_reg) begin
        latch_valid_reg <= 1'b1;
        latch_kind_reg  <= waiting_kind_reg;
        latch_index_reg <= waiting_index_reg;
        latch_high_reg  <= ram_value[WIDE_W-1:COUNTER_W];
      end
    end
  end

  // LOAD LATCHES
  // The packer's sums are final in the build_done cycle, the DBA's unserved
  // demand four cycles later. CTRL.CLEAR_COUNTERS leaves them alone.
  always @(posedge clk) begin
    if (!rst_n) begin
      load_pinned_reg <= {(WAVELENGTHS * LOAD_W) {1'b0}};
      load_be_reg <= {(WAVELENGTHS * LOAD_W) {1'b0}};
      load_idle_reg <= {(WAVELENGTHS * LOAD_W) {1'b0}};
      load_unserved_reg <= {(WAVELENGTHS * LOAD_W) {1'b0}};
      load_frame_reg <= {FRAME_W{1'b0}};
      unserved_delay_reg <= {UNSERVED_DELAY{1'b0}};
    end else begin
      unserved_delay_reg <= {unserved_delay_reg[UNSERVED_DELAY-2:0], build_done[0]};
      for (wavelength = 0; wavelength < WAVELENGTHS; wavelength = wavelength + 1) begin
        if (build_done[wavelength]) begin
          load_pinned_reg[wavelength*LOAD_W+:LOAD_W] <= load_pinned[wavelength*LOAD_W+:LOAD_W];
          load_be_reg[wavelength*LOAD_W+:LOAD_W] <= load_be[wavelength*LOAD_W+:LOAD_W];
          load_idle_reg[wavelength*LOAD_W+:LOAD_W] <= load_idle[wavelength*LOAD_W+:LOAD_W];
        end
      end
      if (build_done[0]) begin
        load_frame_reg <= build_frame;
      end
      if (unserved_delay_reg[UNSERVED_DELAY-1]) begin
        load_unserved_reg <= load_unserved;
      end
    end
  end

  assign init_done_stats = granted_init_done & used_init_done;
  assign readout_ack     = ack_reg;
  assign readout_data    = data_reg;

endmodule
