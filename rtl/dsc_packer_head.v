// Pinned item preparation: the sums of each item a stage at a time, merged with the quiet windows in start order.

`include "dsc_widths.vh"
`include "dsc_packer_widths.vh"

module dsc_packer_head #(
    parameter integer FH_ALLOCS   = 32,
    parameter integer ONUS        = 128,
    parameter integer WAVELENGTHS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire start,

    // Active configuration
    input wire [FH_ALLOCS*`DSC_WORD_W-1:0] cfg_fh_fixed_words,
    input wire [`DSC_PROFILES*`DSC_OVERHEAD_W-1:0] cfg_profile_overhead,
    input wire [`DSC_QUIET_WINDOWS-1:0] cfg_quiet_enable,
    input wire [`DSC_QUIET_WINDOWS*`DSC_WORD_W-1:0] cfg_quiet_start,
    input wire [`DSC_QUIET_WINDOWS*`DSC_WORD_W-1:0] cfg_quiet_length,
    input wire [`DSC_QUIET_WINDOWS*`DSC_WAVELENGTH_W-1:0] cfg_quiet_wavelength,
    input wire [ONUS-1:0] cfg_onu_moving,

    // Blackout end of each ONU, final while pin_hold is low
    input wire                        pin_hold,
    input wire [ONUS*`DSC_WORD_W-1:0] blackout_end,

    // Pinned items in start-word order
    input  wire                         s_pin_valid,
    output wire                         s_pin_ready,
    input  wire                         s_pin_end,
    input  wire [  `DSC_FH_INDEX_W-1:0] s_pin_index,
    input  wire [      `DSC_SLOT_W-1:0] s_pin_slot,
    input  wire [      `DSC_WORD_W-1:0] s_pin_start,
    input  wire [      `DSC_WORD_W-1:0] s_pin_words,
    input  wire [      `DSC_WORD_W-1:0] s_pin_cap,
    input  wire [     `DSC_BYTES_W-1:0] s_pin_bytes,
    input  wire [       `DSC_ONU_W-1:0] s_pin_onu,
    input  wire [   `DSC_PROFILE_W-1:0] s_pin_profile,
    input  wire [`DSC_WAVELENGTH_W-1:0] s_pin_wavelength,

    // Quiet windows and pinned items in placement order
    output wire m_head_valid,
    input wire m_head_ready,
    output wire m_head_end,
    output wire m_head_quiet,
    output wire [`DSC_FH_INDEX_W-1:0] m_head_index,  // entry, or window of a quiet window
    output wire [`DSC_SLOT_W-1:0] m_head_slot,
    output wire [`DSC_ONU_W-1:0] m_head_onu,
    output wire [`DSC_PROFILE_W-1:0] m_head_profile,
    output wire [`DSC_WAVELENGTH_W-1:0] m_head_wavelength,
    output wire m_head_blackout,  // a pinned item of a moving ONU before its blackout end
    output wire [`DSC_WORD_W-1:0] m_head_start,
    output wire [`DSC_WORD_W-1:0] m_head_span_start,  // start - OH
    output wire [`DSC_WORD_W-1:0] m_head_words,
    output wire [`DSC_PACKER_ITEM_BYTES_W-1:0] m_head_bytes,
    output wire [`DSC_WORD_W-1:0] m_head_end_word,  // start + words
    output wire [`DSC_PACKER_FIXED_START_W-1:0] m_head_fixed_start,  // start + F
    output wire [`DSC_PACKER_BYTES_FIXED_W-1:0] m_head_bytes_fixed,  // bytes + 4 * (start + F)
    output wire [`DSC_OVERHEAD_W-1:0] m_head_overhead,
    output wire [`DSC_WORD_W-1:0] m_head_cap,
    output wire m_head_covers,  // F >= cap
    output wire [`DSC_PACKER_ITEM_BYTES_W-1:0] m_head_limit,  // 4 * (cap - F), 0 when covered
    output wire [`DSC_PACKER_ITEM_BYTES_W:0] m_head_over,  // bytes - limit, signed
    output wire [`DSC_PACKER_ITEM_BYTES_W+1:0] m_head_round,  // bytes + 4F + 3

    // Pinned item, also while a window is offered
    output wire [`DSC_FH_INDEX_W-1:0] m_head_pin_index,
    output wire [`DSC_PACKER_ITEM_BYTES_W-1:0] m_head_pin_bytes,
    output wire [`DSC_PACKER_ITEM_BYTES_W:0] m_head_pin_over,
    output wire [`DSC_PACKER_ITEM_BYTES_W+1:0] m_head_pin_round,

    // Item moving up behind the pinned item
    output wire                       m_head_pin_load,
    output wire [`DSC_FH_INDEX_W-1:0] m_head_pin_next_index
);

  `include "dsc_defs.vh"
  `include "dsc_packer_fields.vh"


  // Per-entry tables padded to every index value, so that no read passes the end
  localparam integer INDEX_SLOTS = 1 << FH_INDEX_W;

  localparam integer ONU_SLOTS = 1 << ONU_W;
  localparam integer WAVELENGTH_MASK = WAVELENGTHS - 1;

  wire [INDEX_SLOTS*WORD_W-1:0] fixed_table;
  wire [ONU_SLOTS-1:0] moving_table;
  wire [ONU_SLOTS*WORD_W-1:0] blackout_table;

  generate
    if (FH_ALLOCS < INDEX_SLOTS) begin : pad_tables
      assign fixed_table = {{((INDEX_SLOTS - FH_ALLOCS) * WORD_W) {1'b0}}, cfg_fh_fixed_words};
    end else begin : full_tables
      assign fixed_table = cfg_fh_fixed_words;
    end

    if (ONUS < ONU_SLOTS) begin : pad_onus
      assign moving_table   = {{(ONU_SLOTS - ONUS) {1'b0}}, cfg_onu_moving};
      assign blackout_table = {{((ONU_SLOTS - ONUS) * WORD_W) {1'b0}}, blackout_end};
    end else begin : full_onus
      assign moving_table   = cfg_onu_moving;
      assign blackout_table = blackout_end;
    end
  endgenerate

  // INPUT FIFO
  localparam integer PIN_W = 1 + FH_INDEX_W + SLOT_W + 3 * WORD_W + ITEM_BYTES_W + ONU_W + PROFILE_W +
      WAVELENGTH_W;
  localparam integer PIN_DEPTH = 2;
  localparam integer PIN_COUNT_W = $clog2(PIN_DEPTH + 1);

  reg accept_reg;  // open from start to the end beat
  wire pin_fifo_room;
  wire pin_fifo_ready = pin_fifo_room & ~pin_hold;
  wire pin_fifo_valid;
  wire [PIN_W-1:0] pin_fifo_data;
  wire [PIN_COUNT_W-1:0] pin_fifo_count;
  wire pipe_advance;

  wire [PIN_W-1:0] pin_in_data = {
    s_pin_end,
    s_pin_index,
    s_pin_slot,
    s_pin_start,
    s_pin_words,
    s_pin_cap,
    s_pin_bytes[ITEM_BYTES_W-1:0],
    s_pin_onu,
    s_pin_profile,
    s_pin_wavelength & WAVELENGTH_MASK[WAVELENGTH_W-1:0]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      accept_reg <= 1'b0;
    end else if (start) begin
      accept_reg <= 1'b1;
    end else if (s_pin_valid & s_pin_ready & s_pin_end) begin
      accept_reg <= 1'b0;
    end
  end

  assign s_pin_ready = pin_fifo_ready & accept_reg;

  dsc_fifo #(
      .WIDTH(PIN_W),
      .DEPTH(PIN_DEPTH)
  ) pin_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_pin_valid & accept_reg & ~pin_hold),
      .s_ready(pin_fifo_room),
      .s_data (pin_in_data),
      .m_valid(pin_fifo_valid),
      .m_ready(pipe_advance),
      .m_data (pin_fifo_data),
      .count  (pin_fifo_count)
  );

  // HEAD PIPELINE
  // Three stages prepare every sum the engine needs, one add deep each. The
  // stages move together whenever the last one is empty or taken.
  reg                     p1_valid_reg;
  reg  [       PIN_W-1:0] p1_item_reg;
  reg  [  OVERHEAD_W-1:0] p1_overhead_reg;
  reg  [      WORD_W-1:0] p1_fixed_reg;
  reg                     p1_moving_reg;
  reg  [      WORD_W-1:0] p1_blackout_end_reg;

  wire [  FH_INDEX_W-1:0] fifo_index = pin_fifo_data[PIN_W-2-:FH_INDEX_W];
  wire [   PROFILE_W-1:0] fifo_profile = pin_fifo_data[WAVELENGTH_W+:PROFILE_W];
  wire [       ONU_W-1:0] fifo_onu = pin_fifo_data[WAVELENGTH_W+PROFILE_W+:ONU_W];

  wire                    p1_end = p1_item_reg[PIN_W-1];
  wire [  FH_INDEX_W-1:0] p1_index = p1_item_reg[PIN_W-2-:FH_INDEX_W];
  wire [      SLOT_W-1:0] p1_slot = p1_item_reg[PIN_W-2-FH_INDEX_W-:SLOT_W];
  wire [      WORD_W-1:0] p1_start = p1_item_reg[PIN_W-2-FH_INDEX_W-SLOT_W-:WORD_W];
  wire [      WORD_W-1:0] p1_words = p1_item_reg[PIN_W-2-FH_INDEX_W-SLOT_W-WORD_W-:WORD_W];
  wire [      WORD_W-1:0] p1_cap = p1_item_reg[PIN_W-2-FH_INDEX_W-SLOT_W-2*WORD_W-:WORD_W];
  wire [ITEM_BYTES_W-1:0] p1_bytes = p1_item_reg[WAVELENGTH_W+ONU_W+PROFILE_W+:ITEM_BYTES_W];
  wire [       ONU_W-1:0] p1_onu = p1_item_reg[WAVELENGTH_W+PROFILE_W+:ONU_W];
  wire [   PROFILE_W-1:0] p1_profile = p1_item_reg[WAVELENGTH_W+:PROFILE_W];
  wire [WAVELENGTH_W-1:0] p1_wavelength = p1_item_reg[WAVELENGTH_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
    end else if (pipe_advance) begin
      p1_valid_reg <= pin_fifo_valid;
    end
  end

  always @(posedge clk) begin
    if (pipe_advance && pin_fifo_valid) begin
      p1_item_reg     <= pin_fifo_data;
      p1_overhead_reg <= cfg_profile_overhead[fifo_profile*OVERHEAD_W+:OVERHEAD_W];
      p1_fixed_reg    <= fixed_table[fifo_index*WORD_W+:WORD_W];
    end
  end

  reg                     p2_valid_reg;
  reg                     p2_end_reg;
  reg [   FH_INDEX_W-1:0] p2_index_reg;
  reg [       SLOT_W-1:0] p2_slot_reg;
  reg [       WORD_W-1:0] p2_start_reg;
  reg [       WORD_W-1:0] p2_words_reg;
  reg [       WORD_W-1:0] p2_cap_reg;
  reg [ ITEM_BYTES_W-1:0] p2_bytes_reg;
  reg [        ONU_W-1:0] p2_onu_reg;
  reg [    PROFILE_W-1:0] p2_profile_reg;
  reg [   OVERHEAD_W-1:0] p2_overhead_reg;
  reg [       WORD_W-1:0] p2_fixed_reg;
  reg [       WORD_W-1:0] p2_span_start_reg;  // start - OH
  reg [FIXED_START_W-1:0] p2_fixed_start_reg;  // start + F
  reg [       WORD_W-1:0] p2_end_word_reg;  // start + words
  reg [         WORD_W:0] p2_room_reg;  // cap - F
  reg                     p2_covers_reg;  // F >= cap
  reg [ ITEM_BYTES_W+1:0] p2_round_reg;  // bytes + 4F + 3
  reg [ WAVELENGTH_W-1:0] p2_wavelength_reg;
  reg                     p2_moving_reg;
  reg [       WORD_W-1:0] p2_blackout_end_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_reg <= 1'b0;
    end else if (pipe_advance) begin
      p2_valid_reg <= p1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (pipe_advance && p1_valid_reg) begin
      p2_end_reg         <= p1_end;
      p2_index_reg       <= p1_index;
      p2_slot_reg        <= p1_slot;
      p2_start_reg       <= p1_start;
      p2_words_reg       <= p1_words;
      p2_cap_reg         <= p1_cap;
      p2_bytes_reg       <= p1_bytes;
      p2_onu_reg         <= p1_onu;
      p2_profile_reg     <= p1_profile;
      p2_overhead_reg    <= p1_overhead_reg;
      p2_fixed_reg       <= p1_fixed_reg;
      p2_span_start_reg  <= p1_start - {{(WORD_W - OVERHEAD_W) {1'b0}}, p1_overhead_reg};
      p2_fixed_start_reg <= {1'b0, p1_start} + {1'b0, p1_fixed_reg};
      p2_end_word_reg    <= p1_start + p1_words;
      p2_room_reg        <= {1'b0, p1_cap} - {1'b0, p1_fixed_reg};
      p2_covers_reg      <= p1_fixed_reg >= p1_cap;
      p2_round_reg       <= {2'b00, p1_bytes} + {2'b00, p1_fixed_reg, 2'b11};
    end
  end

  reg p3_valid_reg;
  reg p3_end_reg;
  reg [FH_INDEX_W-1:0] p3_index_reg;
  reg [SLOT_W-1:0] p3_slot_reg;
  reg [WORD_W-1:0] p3_start_reg;
  reg [WORD_W-1:0] p3_words_reg;
  reg [WORD_W-1:0] p3_cap_reg;
  reg [ITEM_BYTES_W-1:0] p3_bytes_reg;
  reg [ONU_W-1:0] p3_onu_reg;
  reg [PROFILE_W-1:0] p3_profile_reg;
  reg [OVERHEAD_W-1:0] p3_overhead_reg;
  reg [WORD_W-1:0] p3_span_start_reg;
  reg [FIXED_START_W-1:0] p3_fixed_start_reg;
  reg [WORD_W-1:0] p3_end_word_reg;
  reg p3_covers_reg;
  reg [ITEM_BYTES_W+1:0] p3_round_reg;
  reg [ITEM_BYTES_W-1:0] p3_limit_reg;  // 4 * (cap - F), 0 when covered
  reg [ITEM_BYTES_W:0] p3_over_reg;  // bytes - limit, signed
  reg [BYTES_FIXED_W-1:0] p3_bytes_fixed_reg;
  reg [WAVELENGTH_W-1:0] p3_wavelength_reg;
  reg p3_blackout_reg;

  wire [  ITEM_BYTES_W-1:0] p2_limit = p2_covers_reg ? {ITEM_BYTES_W{1'b0}} : {p2_room_reg[WORD_W-1:0], 2'b00};

  always @(posedge clk) begin
    if (!rst_n) begin
      p3_valid_reg <= 1'b0;
    end else if (pipe_advance) begin
      p3_valid_reg <= p2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (pipe_advance && p2_valid_reg) begin
      p3_end_reg         <= p2_end_reg;
      p3_index_reg       <= p2_index_reg;
      p3_slot_reg        <= p2_slot_reg;
      p3_start_reg       <= p2_start_reg;
      p3_words_reg       <= p2_words_reg;
      p3_cap_reg         <= p2_cap_reg;
      p3_bytes_reg       <= p2_bytes_reg;
      p3_onu_reg         <= p2_onu_reg;
      p3_profile_reg     <= p2_profile_reg;
      p3_overhead_reg    <= p2_overhead_reg;
      p3_span_start_reg  <= p2_span_start_reg;
      p3_fixed_start_reg <= p2_fixed_start_reg;
      p3_end_word_reg    <= p2_end_word_reg;
      p3_covers_reg      <= p2_covers_reg;
      p3_round_reg       <= p2_round_reg;
      p3_limit_reg       <= p2_limit;
      p3_over_reg        <= {1'b0, p2_bytes_reg} - {1'b0, p2_limit};
      p3_bytes_fixed_reg <= {2'b00, p2_bytes_reg} + {1'b0, p2_fixed_start_reg, 2'b00};
    end
  end

  // WAVELENGTH AND BLACKOUT
  // The ONU's blackout end is read in the first stage and compared with
  // start - OH in the third.
  always @(posedge clk) begin
    if (pipe_advance && pin_fifo_valid) begin
      p1_moving_reg       <= moving_table[fifo_onu];
      p1_blackout_end_reg <= blackout_table[fifo_onu*WORD_W+:WORD_W];
    end
    if (pipe_advance && p1_valid_reg) begin
      p2_wavelength_reg   <= p1_wavelength;
      p2_moving_reg       <= p1_moving_reg;
      p2_blackout_end_reg <= p1_blackout_end_reg;
    end
    if (pipe_advance && p2_valid_reg) begin
      p3_wavelength_reg <= p2_wavelength_reg;
      p3_blackout_reg   <= p2_moving_reg & (p2_span_start_reg < p2_blackout_end_reg);
    end
  end

  // QUIET WINDOWS
  // Windows are in start order only within a wavelength, so the order of
  // every pair by (wavelength, start, index) is kept in flops and the next
  // window is the pending one that comes before every other pending one.
  localparam integer QUIET_SELECT_W = $clog2(QUIET_WINDOWS);
  localparam integer QUIET_KEY_W = WAVELENGTH_W + WORD_W;

  reg [QUIET_WINDOWS-1:0] quiet_pending_reg;
  reg [QUIET_WINDOWS*WORD_W-1:0] quiet_end_reg;
  reg [QUIET_WINDOWS*WORD_W-1:0] quiet_start_reg;
  reg [QUIET_WINDOWS*WORD_W-1:0] quiet_length_reg;
  reg [QUIET_WINDOWS*WAVELENGTH_W-1:0] quiet_wavelength_reg;
  reg [QUIET_WINDOWS*QUIET_WINDOWS-1:0] quiet_before_reg;  // [a*N+b]: a goes before b
  reg [QUIET_WINDOWS-1:0] quiet_next;
  reg [QUIET_SELECT_W-1:0] quiet_select;

  integer first;
  integer second;
  always @* begin
    quiet_next = quiet_pending_reg;
    for (first = 0; first < QUIET_WINDOWS; first = first + 1) begin
      for (second = 0; second < QUIET_WINDOWS; second = second + 1) begin
        if (first != second && quiet_pending_reg[second] &&
            !quiet_before_reg[first*QUIET_WINDOWS+second]) begin
          quiet_next[first] = 1'b0;
        end
      end
    end
  end

  always @* begin
    casez (quiet_next)
      4'b???1: quiet_select = 2'd0;
      4'b??10: quiet_select = 2'd1;
      4'b?100: quiet_select = 2'd2;
      default: quiet_select = 2'd3;
    endcase
  end

  wire quiet_any = |quiet_pending_reg;
  wire [WORD_W-1:0] quiet_start = quiet_start_reg[quiet_select*WORD_W+:WORD_W];
  wire [WORD_W-1:0] quiet_length = quiet_length_reg[quiet_select*WORD_W+:WORD_W];
  wire [WORD_W-1:0] quiet_end = quiet_end_reg[quiet_select*WORD_W+:WORD_W];
  wire [WAVELENGTH_W-1:0] quiet_wavelength = quiet_wavelength_reg[quiet_select*WAVELENGTH_W+:WAVELENGTH_W];

  // The windows are copied every cycle. The copy lags the configuration by
  // one cycle, which the first pinned item never sees.
  wire [QUIET_WINDOWS*QUIET_WINDOWS-1:0] quiet_before;
  integer window;
  always @(posedge clk) begin
    quiet_start_reg  <= cfg_quiet_start;
    quiet_length_reg <= cfg_quiet_length;
    for (window = 0; window < QUIET_WINDOWS; window = window + 1) begin
      quiet_end_reg[window*WORD_W+:WORD_W] <= cfg_quiet_start[window*WORD_W+:WORD_W] +
          cfg_quiet_length[window*WORD_W+:WORD_W];
      quiet_wavelength_reg[window*WAVELENGTH_W+:WAVELENGTH_W] <=
          cfg_quiet_wavelength[window*WAVELENGTH_W+:WAVELENGTH_W] & WAVELENGTH_MASK[WAVELENGTH_W-1:0];
    end
    quiet_before_reg <= quiet_before;
  end

  genvar first_window;
  genvar second_window;
  generate
    for (
        first_window = 0; first_window < QUIET_WINDOWS; first_window = first_window + 1
    ) begin : pairs
      for (
          second_window = 0; second_window < QUIET_WINDOWS; second_window = second_window + 1
      ) begin : against
        wire [QUIET_KEY_W-1:0] first_key = {
          cfg_quiet_wavelength[first_window*WAVELENGTH_W+:WAVELENGTH_W] & WAVELENGTH_MASK[WAVELENGTH_W-1:0],
          cfg_quiet_start[first_window*WORD_W+:WORD_W]
        };
        wire [QUIET_KEY_W-1:0] second_key = {
          cfg_quiet_wavelength[second_window*WAVELENGTH_W+:WAVELENGTH_W] & WAVELENGTH_MASK[WAVELENGTH_W-1:0],
          cfg_quiet_start[second_window*WORD_W+:WORD_W]
        };
        assign quiet_before[first_window*QUIET_WINDOWS+second_window] = (first_key < second_key) ||
            ((first_key == second_key) && (first_window < second_window));
      end
    end
  endgenerate

  // MERGE
  // At an equal wavelength and start the window goes first.
  wire [QUIET_KEY_W-1:0] quiet_key = {quiet_wavelength, quiet_start};
  wire [QUIET_KEY_W-1:0] p3_key = {p3_wavelength_reg, p3_start_reg};
  wire choose_quiet = quiet_any & p3_valid_reg & (p3_end_reg | (quiet_key <= p3_key));
  wire p3_take = m_head_ready & p3_valid_reg & ~choose_quiet;
  wire quiet_take = m_head_ready & choose_quiet;

  assign pipe_advance = ~p3_valid_reg | p3_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_pending_reg <= {QUIET_WINDOWS{1'b0}};
    end else if (start) begin
      quiet_pending_reg <= cfg_quiet_enable;
    end else if (quiet_take) begin
      quiet_pending_reg[quiet_select] <= 1'b0;
    end
  end

  assign m_head_valid = p3_valid_reg;
  assign m_head_end = ~choose_quiet & p3_end_reg;
  assign m_head_quiet = choose_quiet;
  assign m_head_index = choose_quiet ? {{(FH_INDEX_W - QUIET_SELECT_W) {1'b0}}, quiet_select} : p3_index_reg;
  assign m_head_slot = choose_quiet ? {SLOT_W{1'b0}} : p3_slot_reg;
  assign m_head_onu = choose_quiet ? {ONU_W{1'b1}} : p3_onu_reg;
  assign m_head_profile = choose_quiet ? {PROFILE_W{1'b0}} : p3_profile_reg;
  assign m_head_wavelength = choose_quiet ? quiet_wavelength : p3_wavelength_reg;
  assign m_head_blackout = ~choose_quiet & p3_blackout_reg;
  assign m_head_start = choose_quiet ? quiet_start : p3_start_reg;
  assign m_head_span_start = choose_quiet ? quiet_start : p3_span_start_reg;
  assign m_head_words = choose_quiet ? quiet_length : p3_words_reg;
  assign m_head_bytes = choose_quiet ? {ITEM_BYTES_W{1'b0}} : p3_bytes_reg;
  assign m_head_end_word = choose_quiet ? quiet_end : p3_end_word_reg;
  assign m_head_fixed_start = choose_quiet ? {1'b0, quiet_start} : p3_fixed_start_reg;
  assign m_head_bytes_fixed = choose_quiet ? {BYTES_FIXED_W{1'b0}} : p3_bytes_fixed_reg;
  assign m_head_overhead = choose_quiet ? {OVERHEAD_W{1'b0}} : p3_overhead_reg;
  assign m_head_cap = choose_quiet ? quiet_length : p3_cap_reg;
  assign m_head_covers = ~choose_quiet & p3_covers_reg;
  assign m_head_limit = choose_quiet ? {ITEM_BYTES_W{1'b0}} : p3_limit_reg;
  assign m_head_over = choose_quiet ? {(ITEM_BYTES_W + 1) {1'b0}} : p3_over_reg;
  assign m_head_pin_index = p3_index_reg;
  assign m_head_pin_bytes = p3_bytes_reg;
  assign m_head_pin_over = p3_over_reg;
  assign m_head_pin_round = p3_round_reg;
  assign m_head_pin_load = pipe_advance & p2_valid_reg;
  assign m_head_pin_next_index = p2_index_reg;
  assign m_head_round = choose_quiet ? {(ITEM_BYTES_W + 2) {1'b0}} : p3_round_reg;

  wire unused_head = ^{s_pin_bytes[BYTES_W-1:ITEM_BYTES_W], pin_fifo_count, p2_fixed_reg, p2_room_reg[WORD_W]};

endmodule
