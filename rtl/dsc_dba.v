// Best-effort DBA: status demand, assured, poll and class walks, and the list to the packer.

`include "dsc_widths.vh"
`include "dsc_dba_widths.vh"

module dsc_dba #(
    parameter integer ONUS           = 128,
    parameter integer ALLOCS         = 512,
    parameter integer FH_ALLOCS      = 32,
    parameter integer OUTCOME_FRAMES = 4,
    parameter integer LIST_DEPTH     = 16,
    parameter integer WAVELENGTHS    = 4
) (
    input wire clk,
    input wire rst_n,

    output wire init_done_dba,

    // Build
    input wire                    running,
    input wire                    build_start,
    input wire [`DSC_FRAME_W-1:0] build_frame,

    // Configuration
    input wire [ONUS-1:0] cfg_onu_active,
    input wire [ONUS*`DSC_WAVELENGTH_W-1:0] cfg_onu_wavelength,
    input wire [ONUS-1:0] cfg_onu_moving,
    input wire [`DSC_WORD_W-1:0] cfg_poll_words,
    input wire [`DSC_WORD_W-1:0] cfg_poll_interval,
    input wire [`DSC_PROFILES*`DSC_OVERHEAD_W-1:0] cfg_profile_overhead,

    // Alloc-ID table
    output wire                          alloc_rd_enable,
    output wire [      `DSC_INDEX_W-1:0] alloc_rd_index,
    input  wire [`DSC_ALLOC_ENTRY_W-1:0] alloc_rd_data,

    // Status reports
    input wire                        status_valid,
    input wire [    `DSC_INDEX_W-1:0] status_index,
    input wire [    `DSC_FRAME_W-1:0] status_frame,
    input wire [`DSC_OCCUPANCY_W-1:0] status_occupancy,

    // Best-effort list
    input  wire                                     dba_start,
    input  wire [WAVELENGTHS*`DSC_FREE_WORDS_W-1:0] dba_capacity,
    output wire                                     m_be_valid,
    input  wire                                     m_be_ready,
    output wire                                     m_be_end,
    output wire [                 `DSC_INDEX_W-1:0] m_be_index,
    output wire [              `DSC_ALLOC_ID_W-1:0] m_be_alloc_id,
    output wire [                   `DSC_ONU_W-1:0] m_be_onu,
    output wire [               `DSC_PROFILE_W-1:0] m_be_profile,
    output wire [                  `DSC_WORD_W-1:0] m_be_words,
    output wire                                     m_be_status_request,
    output wire [            `DSC_WAVELENGTH_W-1:0] m_be_wavelength,

    // Placement results
    input wire                    unplaced_valid,
    input wire [`DSC_INDEX_W-1:0] unplaced_index,
    input wire [ `DSC_WORD_W-1:0] unplaced_words,
    input wire                    placed_valid,
    input wire [`DSC_INDEX_W-1:0] placed_index,
    input wire [ `DSC_WORD_W-1:0] placed_words,

    // Demand left on each wavelength
    output wire [WAVELENGTHS*`DSC_LOAD_W-1:0] load_unserved,

    output wire [`DSC_EVENT_COUNT-1:0] event_dba
);

  `include "dsc_defs.vh"
  `include "dsc_dba_fields.vh"

  // SIZES
  localparam integer ENTRIES = ALLOCS - FH_ALLOCS;
  localparam integer WEIGHT_SUM_W = $clog2(ENTRIES * 255 + 1);
  localparam integer SLOTS = OUTCOME_FRAMES + 1;
  localparam integer HISTORY_W = WORD_W * SLOTS;
  localparam integer ADDRESS_W = $clog2(ALLOCS);
  localparam integer CAPACITY_W = `DSC_DBA_CAPACITY_W;
  localparam integer SHARE_W = `DSC_DBA_SHARE_W;
  localparam integer SLOT_INDEX_W = `DSC_DBA_SLOT_W;
  localparam integer CLASS_COUNT_W = 3;
  localparam integer CAPACITY_IN_W = `DSC_FREE_WORDS_W;
  localparam integer COUNT_W = $clog2(ALLOCS + 1);
  localparam integer WAVELENGTH_SPACE = 1 << WAVELENGTH_W;
  localparam integer TAKEN_W = TAKEN_WORD_W;

  localparam integer FIRST_VALUE = FH_ALLOCS;
  localparam integer LAST_VALUE = ALLOCS - 1;
  localparam [INDEX_W-1:0] FIRST_INDEX = FIRST_VALUE[INDEX_W-1:0];
  localparam [INDEX_W-1:0] LAST_INDEX = LAST_VALUE[INDEX_W-1:0];
  localparam [SHARE_W-1:0] SHARE_LIMIT = {SHARE_W{1'b1}};

  // States
  localparam [3:0] ST_INIT = 4'd0;
  localparam [3:0] ST_IDLE = 4'd1;
  localparam [3:0] ST_CLEAR = 4'd2;
  localparam [3:0] ST_PREP = 4'd3;
  localparam [3:0] ST_READY = 4'd4;
  localparam [3:0] ST_ASSURED = 4'd5;
  localparam [3:0] ST_POLL = 4'd6;
  localparam [3:0] ST_DRAIN = 4'd7;
  localparam [3:0] ST_CLASS = 4'd8;
  localparam [3:0] ST_DIVIDE = 4'd9;
  localparam [3:0] ST_SHARE = 4'd10;
  localparam [3:0] ST_REST = 4'd11;
  localparam [3:0] ST_END = 4'd12;
  localparam [3:0] ST_GROUPS = 4'd13;

  localparam [CLASS_COUNT_W-1:0] CLASSES_DONE = 3'd4;

  // SUBMODULE WIRES
  wire prep_busy;
  wire prep_alloc_enable;
  wire [WAVELENGTHS*COUNT_W-1:0] entry_counts;
  wire [WAVELENGTHS*LOAD_W-1:0] demand_sums;
  wire prep_read_enable;
  wire [INDEX_W-1:0] prep_read_index;
  wire prep_write_enable;
  wire [INDEX_W-1:0] prep_write_index;
  wire [DEMAND_WORD_W-1:0] prep_demand_data;
  wire [STATE_WORD_W-1:0] prep_state_data;
  wire [HISTORY_W-1:0] prep_history_data;
  wire [WORD_W-1:0] prep_unplaced_data;

  wire walk_issuing;
  wire walk_empty;
  wire [WAVELENGTHS*CAPACITY_W-1:0] capacity_left;
  wire [4*WAVELENGTHS*WEIGHT_SUM_W-1:0] weight_sums;
  wire end_room;
  wire item_push;
  wire item_stream;
  wire [WAVELENGTH_W-1:0] stream_wavelength;
  wire [ITEM_W-2:0] item_fields;
  wire list_ready;
  wire [$clog2(LIST_DEPTH+1)-1:0] list_count;
  wire readout_busy;
  wire taken_write_enable;
  wire [INDEX_W-1:0] taken_write_index;
  wire [TAKEN_W-1:0] taken_write_data;
  wire [TAKEN_W-1:0] taken_read_data;
  wire taken_valid;
  wire [WAVELENGTH_W-1:0] taken_wavelength;
  wire [WORD_W-1:0] taken_words;
  wire returned_valid;
  wire [WAVELENGTH_W-1:0] returned_wavelength;
  wire [WORD_W-1:0] returned_words;
  wire walk_alloc_enable;
  wire [INDEX_W-1:0] walk_alloc_index;
  wire walk_demand_read_enable;
  wire [INDEX_W-1:0] walk_demand_read_index;
  wire walk_demand_write_enable;
  wire [INDEX_W-1:0] walk_demand_write_index;
  wire [DEMAND_WORD_W-1:0] walk_demand_write_data;
  wire walk_state_read_enable;
  wire [INDEX_W-1:0] walk_state_read_index;
  wire walk_state_write_enable;
  wire [INDEX_W-1:0] walk_state_write_index;
  wire [STATE_WORD_W-1:0] walk_state_write_data;

  wire [SLOT_INDEX_W-1:0] history_slot;
  wire history_any;
  wire status_busy;
  wire placed_busy;
  wire status_alloc_enable;
  wire [INDEX_W-1:0] status_alloc_index;
  wire status_history_enable;
  wire [INDEX_W-1:0] status_history_index;
  wire status_demand_enable;
  wire [INDEX_W-1:0] status_demand_index;
  wire [DEMAND_WORD_W-1:0] status_demand_data;

  wire placed_history_read_enable;
  wire [INDEX_W-1:0] placed_history_read_index;
  wire placed_history_write_enable;
  wire [INDEX_W-1:0] placed_history_write_index;
  wire [HISTORY_W-1:0] placed_history_write_data;
  wire placed_unplaced_read_enable;
  wire [INDEX_W-1:0] placed_unplaced_read_index;
  wire placed_unplaced_write_enable;
  wire [INDEX_W-1:0] placed_unplaced_write_index;
  wire [WORD_W-1:0] placed_unplaced_write_data;

  wire [DEMAND_WORD_W-1:0] demand_read_data;
  wire [STATE_WORD_W-1:0] state_read_data;
  wire [HISTORY_W-1:0] history_read_data;
  wire [WORD_W-1:0] unplaced_read_data;

  // CONTROL
  reg [3:0] state_reg;
  reg [3:0] state_next;
  reg init_done_reg;
  reg running_reg;
  reg clear_pending_reg;
  reg build_pending_reg;
  reg list_pending_reg;
  reg [FRAME_W-1:0] frame_reg;
  reg [WAVELENGTHS*CAPACITY_W-1:0] capacity_reg;
  reg [INDEX_W-1:0] start_index_reg;
  reg [CLASS_COUNT_W-1:0] class_reg;
  reg [WAVELENGTHS*SHARE_W-1:0] share_reg;
  reg [WAVELENGTHS-1:0] share_valid_reg;  // the wavelength has an r in this class
  reg [WAVELENGTHS-1:0] divide_pending_reg;  // wavelengths still to divide
  reg [WAVELENGTH_W-1:0] divide_wavelength_reg;

  // Pulses to the submodules, one cycle after the state change
  reg clear_start_reg;
  reg prep_start_reg;
  reg list_begin_reg;
  reg walk_start_reg;
  reg [1:0] walk_kind_reg;
  reg divide_start_reg;
  reg readout_start_reg;
  reg end_push_reg;

  reg clear_go;
  reg prep_go;
  reg list_go;
  reg walk_go;
  reg [1:0] walk_go_kind;
  reg divide_go;
  reg class_step;
  reg readout_go;
  reg end_go;

  wire running_fall = running_reg & ~running;

  wire divide_done;
  wire [CAPACITY_W-1:0] quotient;
  wire [WEIGHT_SUM_W-1:0] remainder;
  wire divide_busy;

  // CLASS SUMS AND CAPACITY PER WAVELENGTH
  // Padded to every wavelength value, so that the divider selects never pass
  // the end. A class divides for each wavelength whose sum and capacity are
  // not 0, lowest wavelength first.
  reg [WEIGHT_SUM_W-1:0] class_sums[0:WAVELENGTH_SPACE-1];
  reg [CAPACITY_W-1:0] capacities[0:WAVELENGTH_SPACE-1];
  reg [WAVELENGTHS-1:0] class_dividing;
  reg [WAVELENGTHS-1:0] capacity_present;
  integer wavelength;

  always @* begin
    for (wavelength = 0; wavelength < WAVELENGTH_SPACE; wavelength = wavelength + 1) begin
      class_sums[wavelength] = {WEIGHT_SUM_W{1'b0}};
      capacities[wavelength] = {CAPACITY_W{1'b0}};
    end
    for (wavelength = 0; wavelength < WAVELENGTHS; wavelength = wavelength + 1) begin
      class_sums[wavelength] = weight_sums[(class_reg[CLASS_W-1:0]*WAVELENGTHS+wavelength)*
          WEIGHT_SUM_W+:WEIGHT_SUM_W];
      capacities[wavelength] = capacity_left[wavelength*CAPACITY_W+:CAPACITY_W];
      capacity_present[wavelength] = capacities[wavelength] != {CAPACITY_W{1'b0}};
      class_dividing[wavelength] = capacity_present[wavelength] &
          (class_sums[wavelength] != {WEIGHT_SUM_W{1'b0}});
    end
  end

  // Lowest wavelength of a set
  function [WAVELENGTH_W-1:0] lowest;
    input [WAVELENGTHS-1:0] set;
    integer bit_index;
    begin
      lowest = {WAVELENGTH_W{1'b0}};
      for (bit_index = WAVELENGTHS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (set[bit_index]) begin
          lowest = bit_index[WAVELENGTH_W-1:0];
        end
      end
    end
  endfunction

  // Wavelengths still to divide after the current one, and wavelengths with
  // an entry in the walks from the preparation
  reg [WAVELENGTHS-1:0] divide_left;
  reg [WAVELENGTHS-1:0] wavelength_used;

  always @* begin
    for (wavelength = 0; wavelength < WAVELENGTHS; wavelength = wavelength + 1) begin
      divide_left[wavelength] = divide_pending_reg[wavelength] &
          (divide_wavelength_reg != wavelength[WAVELENGTH_W-1:0]);
      wavelength_used[wavelength] = entry_counts[wavelength*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}};
    end
  end

  wire [WEIGHT_SUM_W-1:0] class_sum = class_sums[divide_wavelength_reg];

  wire polls_on = cfg_poll_interval != {WORD_W{1'b0}};
  wire capacity_spent = (capacity_present & wavelength_used) == {WAVELENGTHS{1'b0}};
  wire class_empty = class_dividing == {WAVELENGTHS{1'b0}};

  always @* begin
    state_next   = state_reg;
    clear_go     = 1'b0;
    prep_go      = 1'b0;
    list_go      = 1'b0;
    walk_go      = 1'b0;
    walk_go_kind = WALK_ASSURED;
    divide_go    = 1'b0;
    class_step   = 1'b0;
    readout_go   = 1'b0;
    end_go       = 1'b0;

    case (state_reg)
      ST_INIT: begin
        if (!clear_start_reg && !prep_busy) begin
          state_next = ST_IDLE;
        end
      end

      // A build whose preparation has not started waits behind a clear, so
      // a disable always empties the state before the next build reads it.
      // The preparation also waits for status reports and placement results
      // still in their pipelines, whose writes it must read.
      ST_IDLE, ST_READY: begin
        if (clear_pending_reg) begin
          clear_go   = 1'b1;
          state_next = ST_CLEAR;
        end else if (build_pending_reg && !status_busy && !placed_busy) begin
          prep_go    = 1'b1;
          state_next = ST_PREP;
        end else if (state_reg == ST_READY && list_pending_reg) begin
          list_go    = 1'b1;
          walk_go    = 1'b1;
          state_next = ST_ASSURED;
        end
      end

      ST_CLEAR, ST_PREP: begin
        if (!prep_busy) begin
          state_next = (state_reg == ST_PREP) ? ST_READY : ST_IDLE;
        end
      end

      ST_ASSURED: begin
        if (!walk_issuing) begin
          if (polls_on) begin
            walk_go      = 1'b1;
            walk_go_kind = WALK_POLL;
            state_next   = ST_POLL;
          end else begin
            state_next = ST_DRAIN;
          end
        end
      end

      ST_POLL: begin
        if (!walk_issuing) begin
          state_next = ST_DRAIN;
        end
      end

      ST_DRAIN: begin
        if (walk_empty) begin
          state_next = ST_CLASS;
        end
      end

      // One class per visit: skipped when it has no weight, divided otherwise
      ST_CLASS: begin
        if (class_reg == CLASSES_DONE || capacity_spent) begin
          state_next = ST_END;
        end else if (class_empty) begin
          class_step = 1'b1;
        end else begin
          divide_go  = 1'b1;
          state_next = ST_DIVIDE;
        end
      end

      // One divider run per wavelength of the class
      ST_DIVIDE: begin
        if (divide_done && divide_left != {WAVELENGTHS{1'b0}}) begin
          divide_go = 1'b1;
        end else if (divide_done) begin
          walk_go      = 1'b1;
          walk_go_kind = WALK_SHARE;
          state_next   = ST_SHARE;
        end
      end

      ST_SHARE: begin
        if (!walk_issuing) begin
          walk_go      = 1'b1;
          walk_go_kind = WALK_REST;
          state_next   = ST_REST;
        end
      end

      ST_REST: begin
        if (!walk_issuing) begin
          class_step = 1'b1;
          state_next = ST_DRAIN;
        end
      end

      // The stored groups follow the streamed one, then the end beat.
      ST_END: begin
        if (walk_empty && WAVELENGTHS > 1) begin
          readout_go = 1'b1;
          state_next = ST_GROUPS;
        end else if (walk_empty && end_room) begin
          end_go     = 1'b1;
          state_next = ST_IDLE;
        end
      end

      ST_GROUPS: begin
        if (!readout_busy && end_room) begin
          end_go     = 1'b1;
          state_next = ST_IDLE;
        end
      end

      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= ST_INIT;
      init_done_reg     <= 1'b0;
      running_reg       <= 1'b0;
      clear_pending_reg <= 1'b0;
      build_pending_reg <= 1'b0;
      list_pending_reg  <= 1'b0;
      start_index_reg   <= FIRST_INDEX;
      class_reg         <= {CLASS_COUNT_W{1'b0}};
      clear_start_reg   <= 1'b1;
      prep_start_reg    <= 1'b0;
      list_begin_reg    <= 1'b0;
      walk_start_reg    <= 1'b0;
      divide_start_reg  <= 1'b0;
      readout_start_reg <= 1'b0;
      end_push_reg      <= 1'b0;
    end else begin
      state_reg         <= state_next;
      running_reg       <= running;
      clear_start_reg   <= clear_go;
      prep_start_reg    <= prep_go;
      list_begin_reg    <= list_go;
      walk_start_reg    <= walk_go;
      divide_start_reg  <= divide_go;
      readout_start_reg <= readout_go;
      end_push_reg      <= end_go;

      if (state_reg == ST_INIT && state_next == ST_IDLE) begin
        init_done_reg <= 1'b1;
      end

      if (running_fall) begin
        clear_pending_reg <= 1'b1;
      end else if (clear_go) begin
        clear_pending_reg <= 1'b0;
      end

      if (build_start) begin
        build_pending_reg <= 1'b1;
      end else if (prep_go) begin
        build_pending_reg <= 1'b0;
      end

      if (dba_start) begin
        list_pending_reg <= 1'b1;
      end else if (list_go) begin
        list_pending_reg <= 1'b0;
      end

      if (list_go) begin
        class_reg <= {CLASS_COUNT_W{1'b0}};
      end else if (class_step) begin
        class_reg <= class_reg + 1'b1;
      end

      if (end_go) begin
        start_index_reg <= (start_index_reg == LAST_INDEX) ? FIRST_INDEX : start_index_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (build_start) begin
      frame_reg <= build_frame;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < WAVELENGTHS; lane = lane + 1) begin : capacity_lanes
      always @(posedge clk) begin
        if (dba_start) begin
          capacity_reg[lane*CAPACITY_W+:CAPACITY_W] <= dba_capacity[lane*CAPACITY_IN_W+:CAPACITY_W];
        end
      end
      // The gaps lie inside one frame, so the capacity offered is below
      // 2**16 and its high bits are zero.
      wire unused_capacity = &{
        1'b0, dba_capacity[lane*CAPACITY_IN_W+CAPACITY_W+:CAPACITY_IN_W-CAPACITY_W]
      };
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_kind_reg <= WALK_ASSURED;
    end else if (walk_go) begin
      walk_kind_reg <= walk_go_kind;
    end
  end

  // CLASS SHARE
  // r = ceil(C / S), clamped to 16 bits: a larger r saturates any deficit
  // with a nonzero weight, because a maximum is at most 65,535 words.
  dsc_divider #(
      .NUMERATOR_WIDTH  (CAPACITY_W),
      .DENOMINATOR_WIDTH(WEIGHT_SUM_W)
  ) share_divider (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (divide_start_reg),
      .numerator  (capacities[divide_wavelength_reg]),
      .denominator(class_sum),
      .busy       (divide_busy),
      .done       (divide_done),
      .quotient   (quotient),
      .remainder  (remainder)
  );

  wire quotient_large = quotient >= {{(CAPACITY_W - SHARE_W) {1'b0}}, SHARE_LIMIT};
  wire [SHARE_W-1:0] share_value = quotient_large ? SHARE_LIMIT :
      quotient[SHARE_W-1:0] + {{(SHARE_W - 1) {1'b0}}, remainder != {WEIGHT_SUM_W{1'b0}}};

  // The first divide of a class takes the lowest wavelength of the set, each
  // later one the lowest still pending.
  always @(posedge clk) begin
    if (!rst_n) begin
      divide_pending_reg    <= {WAVELENGTHS{1'b0}};
      divide_wavelength_reg <= {WAVELENGTH_W{1'b0}};
      share_valid_reg       <= {WAVELENGTHS{1'b0}};
    end else if (divide_go && state_reg == ST_CLASS) begin
      divide_pending_reg    <= class_dividing;
      divide_wavelength_reg <= lowest(class_dividing);
      share_valid_reg       <= class_dividing;
    end else if (divide_go) begin
      divide_pending_reg    <= divide_left;
      divide_wavelength_reg <= lowest(divide_left);
    end
  end

  always @(posedge clk) begin
    if (divide_done) begin
      share_reg[divide_wavelength_reg*SHARE_W+:SHARE_W] <= share_value;
    end
  end

  // PREPARATION AND CLEAR WALKS
  // The slot ring moves on in the cycle of prep_go, so the preparation sees
  // the new build's slot and remembers the previous one here.
  reg [SLOT_INDEX_W-1:0] previous_slot_reg;
  reg                    previous_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      previous_slot_reg  <= {SLOT_INDEX_W{1'b0}};
      previous_valid_reg <= 1'b0;
    end else if (prep_go) begin
      previous_slot_reg  <= history_slot;
      previous_valid_reg <= history_any;
    end
  end

  dsc_dba_prep #(
      .ONUS          (ONUS),
      .ALLOCS        (ALLOCS),
      .FH_ALLOCS     (FH_ALLOCS),
      .OUTCOME_FRAMES(OUTCOME_FRAMES),
      .WAVELENGTHS   (WAVELENGTHS)
  ) prep (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_onu_active     (cfg_onu_active),
      .cfg_onu_wavelength (cfg_onu_wavelength),
      .cfg_onu_moving     (cfg_onu_moving),
      .clear_start        (clear_start_reg),
      .prep_start         (prep_start_reg),
      .prep_slot          (history_slot),
      .prep_previous_slot (previous_slot_reg),
      .prep_previous_valid(previous_valid_reg),
      .busy               (prep_busy),
      .read_enable        (prep_read_enable),
      .read_index         (prep_read_index),
      .demand_read_data   (demand_read_data),
      .state_read_data    (state_read_data),
      .history_read_data  (history_read_data),
      .unplaced_read_data (unplaced_read_data),
      .write_enable       (prep_write_enable),
      .write_index        (prep_write_index),
      .demand_write_data  (prep_demand_data),
      .state_write_data   (prep_state_data),
      .history_write_data (prep_history_data),
      .unplaced_write_data(prep_unplaced_data),
      .alloc_rd_enable    (prep_alloc_enable),
      .alloc_rd_data      (alloc_rd_data),
      .entry_counts       (entry_counts),
      .demand_sums        (demand_sums)
  );

  // WALKS
  dsc_dba_walk #(
      .ONUS        (ONUS),
      .ALLOCS      (ALLOCS),
      .FH_ALLOCS   (FH_ALLOCS),
      .WEIGHT_SUM_W(WEIGHT_SUM_W),
      .LIST_DEPTH  (LIST_DEPTH),
      .WAVELENGTHS (WAVELENGTHS)
  ) walk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .list_begin          (list_begin_reg),
      .list_capacity       (capacity_reg),
      .walk_start          (walk_start_reg),
      .walk_kind           (walk_kind_reg),
      .walk_class          (class_reg[CLASS_W-1:0]),
      .walk_share          (share_reg),
      .walk_share_valid    (share_valid_reg),
      .list_used           (wavelength_used),
      .walk_first          (start_index_reg),
      .walk_issuing        (walk_issuing),
      .walk_empty          (walk_empty),
      .capacity_left       (capacity_left),
      .weight_sums         (weight_sums),
      .end_room            (end_room),
      .cfg_onu_active      (cfg_onu_active),
      .cfg_poll_words      (cfg_poll_words),
      .cfg_poll_interval   (cfg_poll_interval),
      .cfg_profile_overhead(cfg_profile_overhead),
      .alloc_rd_enable     (walk_alloc_enable),
      .alloc_rd_index      (walk_alloc_index),
      .alloc_rd_data       (alloc_rd_data),
      .demand_read_enable  (walk_demand_read_enable),
      .demand_read_index   (walk_demand_read_index),
      .demand_read_data    (demand_read_data),
      .demand_write_enable (walk_demand_write_enable),
      .demand_write_index  (walk_demand_write_index),
      .demand_write_data   (walk_demand_write_data),
      .state_read_enable   (walk_state_read_enable),
      .state_read_index    (walk_state_read_index),
      .state_read_data     (state_read_data),
      .state_write_enable  (walk_state_write_enable),
      .state_write_index   (walk_state_write_index),
      .state_write_data    (walk_state_write_data),
      .taken_write_enable  (taken_write_enable),
      .taken_write_index   (taken_write_index),
      .taken_write_data    (taken_write_data),
      .taken_valid         (taken_valid),
      .taken_wavelength    (taken_wavelength),
      .taken_words         (taken_words),
      .stream_wavelength   (stream_wavelength),
      .item_push           (item_push),
      .item_stream         (item_stream),
      .item_fields         (item_fields),
      .list_ready          (list_ready),
      .list_count          (list_count)
  );

  // LIST OUTPUT
  // Groups follow from wavelength build_frame mod WAVELENGTHS.
  dsc_dba_list #(
      .ALLOCS     (ALLOCS),
      .FH_ALLOCS  (FH_ALLOCS),
      .LIST_DEPTH (LIST_DEPTH),
      .WAVELENGTHS(WAVELENGTHS)
  ) list (
      .clk                (clk),
      .rst_n              (rst_n),
      .list_begin         (list_begin_reg),
      .group_first        (frame_reg[WAVELENGTH_W-1:0]),
      .entry_counts       (entry_counts),
      .item_push          (item_push),
      .item_stream        (item_stream),
      .item_fields        (item_fields),
      .stream_wavelength  (stream_wavelength),
      .list_ready         (list_ready),
      .list_count         (list_count),
      .readout_start      (readout_start_reg),
      .readout_busy       (readout_busy),
      .end_push           (end_push_reg),
      .m_be_valid         (m_be_valid),
      .m_be_ready         (m_be_ready),
      .m_be_end           (m_be_end),
      .m_be_index         (m_be_index),
      .m_be_alloc_id      (m_be_alloc_id),
      .m_be_onu           (m_be_onu),
      .m_be_profile       (m_be_profile),
      .m_be_words         (m_be_words),
      .m_be_status_request(m_be_status_request),
      .m_be_wavelength    (m_be_wavelength)
  );

  // STATUS REPORTS
  dsc_dba_status #(
      .ONUS          (ONUS),
      .ALLOCS        (ALLOCS),
      .FH_ALLOCS     (FH_ALLOCS),
      .OUTCOME_FRAMES(OUTCOME_FRAMES)
  ) status (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_onu_active     (cfg_onu_active),
      .history_clear      (clear_go),
      .history_begin      (prep_go),
      .history_frame      (frame_reg),
      .history_slot       (history_slot),
      .history_any        (history_any),
      .busy               (status_busy),
      .status_valid       (status_valid),
      .status_index       (status_index),
      .status_frame       (status_frame),
      .status_occupancy   (status_occupancy),
      .alloc_rd_enable    (status_alloc_enable),
      .alloc_rd_index     (status_alloc_index),
      .alloc_rd_data      (alloc_rd_data),
      .history_read_enable(status_history_enable),
      .history_read_index (status_history_index),
      .history_read_data  (history_read_data),
      .demand_write_enable(status_demand_enable),
      .demand_write_index (status_demand_index),
      .demand_write_data  (status_demand_data),
      .event_dba          (event_dba)
  );

  // PLACEMENT RESULTS
  dsc_dba_placed #(
      .ALLOCS        (ALLOCS),
      .OUTCOME_FRAMES(OUTCOME_FRAMES)
  ) placed (
      .clk                  (clk),
      .rst_n                (rst_n),
      .slot                 (history_slot),
      .busy                 (placed_busy),
      .placed_valid         (placed_valid),
      .placed_index         (placed_index),
      .placed_words         (placed_words),
      .unplaced_valid       (unplaced_valid),
      .unplaced_index       (unplaced_index),
      .unplaced_words       (unplaced_words),
      .history_read_enable  (placed_history_read_enable),
      .history_read_index   (placed_history_read_index),
      .history_read_data    (history_read_data),
      .history_write_enable (placed_history_write_enable),
      .history_write_index  (placed_history_write_index),
      .history_write_data   (placed_history_write_data),
      .unplaced_read_enable (placed_unplaced_read_enable),
      .unplaced_read_index  (placed_unplaced_read_index),
      .unplaced_read_data   (unplaced_read_data),
      .unplaced_write_enable(placed_unplaced_write_enable),
      .unplaced_write_index (placed_unplaced_write_index),
      .unplaced_write_data  (placed_unplaced_write_data),
      .taken_read_data      (taken_read_data),
      .returned_valid       (returned_valid),
      .returned_wavelength  (returned_wavelength),
      .returned_words       (returned_words)
  );

  // LOAD REPORT
  dsc_dba_load #(
      .WAVELENGTHS(WAVELENGTHS)
  ) load (
      .clk                (clk),
      .rst_n              (rst_n),
      .list_begin         (list_begin_reg),
      .demand_sums        (demand_sums),
      .taken_valid        (taken_valid),
      .taken_wavelength   (taken_wavelength),
      .taken_words        (taken_words),
      .returned_valid     (returned_valid),
      .returned_wavelength(returned_wavelength),
      .returned_words     (returned_words),
      .load_unserved      (load_unserved)
  );

  // RAM PORTS
  // The users of each port are active in separate phases: the clear and
  // preparation walks before the list, the walks during it, placement results
  // during and after the fill, status reports between builds.
  wire demand_read_enable = rst_n & (prep_read_enable | walk_demand_read_enable);
  wire [INDEX_W-1:0] demand_read_index = prep_read_enable ? prep_read_index :
      walk_demand_read_index;
  wire demand_write_enable = rst_n & (prep_write_enable | walk_demand_write_enable |
      status_demand_enable);
  wire [INDEX_W-1:0] demand_write_index = prep_write_enable ? prep_write_index :
      walk_demand_write_enable ? walk_demand_write_index : status_demand_index;
  wire [DEMAND_WORD_W-1:0] demand_write_data = prep_write_enable ? prep_demand_data :
      walk_demand_write_enable ? walk_demand_write_data : status_demand_data;

  wire state_read_enable = rst_n & (prep_read_enable | walk_state_read_enable);
  wire [INDEX_W-1:0] state_read_index = prep_read_enable ? prep_read_index : walk_state_read_index;
  wire state_write_enable = rst_n & (prep_write_enable | walk_state_write_enable);
  wire [INDEX_W-1:0] state_write_index = prep_write_enable ? prep_write_index :
      walk_state_write_index;
  wire [STATE_WORD_W-1:0] state_write_data = prep_write_enable ? prep_state_data :
      walk_state_write_data;

  wire history_read_enable = rst_n & (prep_read_enable | status_history_enable |
      placed_history_read_enable);
  wire [INDEX_W-1:0] history_read_index = prep_read_enable ? prep_read_index :
      status_history_enable ? status_history_index : placed_history_read_index;
  wire history_write_enable = rst_n & (prep_write_enable | placed_history_write_enable);
  wire [INDEX_W-1:0] history_write_index = prep_write_enable ? prep_write_index :
      placed_history_write_index;
  wire [HISTORY_W-1:0] history_write_data = prep_write_enable ? prep_history_data :
      placed_history_write_data;

  wire unplaced_read_enable = rst_n & (prep_read_enable | placed_unplaced_read_enable);
  wire [INDEX_W-1:0] unplaced_read_index = prep_read_enable ? prep_read_index :
      placed_unplaced_read_index;
  wire unplaced_write_enable = rst_n & (prep_write_enable | placed_unplaced_write_enable);
  wire [INDEX_W-1:0] unplaced_write_index = prep_write_enable ? prep_write_index :
      placed_unplaced_write_index;
  wire [WORD_W-1:0] unplaced_write_data = prep_write_enable ? prep_unplaced_data :
      placed_unplaced_write_data;

  dsc_ram_1r1w #(
      .WIDTH(DEMAND_WORD_W),
      .DEPTH(ALLOCS)
  ) demand_ram (
      .clk          (clk),
      .read_enable  (demand_read_enable),
      .read_address (demand_read_index[ADDRESS_W-1:0]),
      .read_data    (demand_read_data),
      .write_enable (demand_write_enable),
      .write_address(demand_write_index[ADDRESS_W-1:0]),
      .write_data   (demand_write_data)
  );

  dsc_ram_1r1w #(
      .WIDTH(STATE_WORD_W),
      .DEPTH(ALLOCS)
  ) state_ram (
      .clk          (clk),
      .read_enable  (state_read_enable),
      .read_address (state_read_index[ADDRESS_W-1:0]),
      .read_data    (state_read_data),
      .write_enable (state_write_enable),
      .write_address(state_write_index[ADDRESS_W-1:0]),
      .write_data   (state_write_data)
  );

  dsc_ram_1r1w #(
      .WIDTH(HISTORY_W),
      .DEPTH(ALLOCS)
  ) history_ram (
      .clk          (clk),
      .read_enable  (history_read_enable),
      .read_address (history_read_index[ADDRESS_W-1:0]),
      .read_data    (history_read_data),
      .write_enable (history_write_enable),
      .write_address(history_write_index[ADDRESS_W-1:0]),
      .write_data   (history_write_data)
  );

  // Written by the walks only; read by the unplaced results, which come only
  // for entries granted in the same build.
  dsc_ram_1r1w #(
      .WIDTH(TAKEN_W),
      .DEPTH(ALLOCS)
  ) taken_ram (
      .clk          (clk),
      .read_enable  (rst_n & placed_unplaced_read_enable),
      .read_address (placed_unplaced_read_index[ADDRESS_W-1:0]),
      .read_data    (taken_read_data),
      .write_enable (rst_n & taken_write_enable),
      .write_address(taken_write_index[ADDRESS_W-1:0]),
      .write_data   (taken_write_data)
  );

  dsc_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(ALLOCS)
  ) unplaced_ram (
      .clk          (clk),
      .read_enable  (unplaced_read_enable),
      .read_address (unplaced_read_index[ADDRESS_W-1:0]),
      .read_data    (unplaced_read_data),
      .write_enable (unplaced_write_enable),
      .write_address(unplaced_write_index[ADDRESS_W-1:0]),
      .write_data   (unplaced_write_data)
  );

  // ALLOC-ID TABLE PORT
  assign alloc_rd_enable = rst_n & (prep_alloc_enable | walk_alloc_enable | status_alloc_enable);
  assign alloc_rd_index = prep_alloc_enable ? prep_read_index :
      walk_alloc_enable ? walk_alloc_index : status_alloc_index;

  assign init_done_dba = init_done_reg;

  wire unused = &{1'b0, divide_busy, frame_reg[FRAME_W-1:WAVELENGTH_W]};

  generate
    if (ADDRESS_W < INDEX_W) begin : narrow
      wire unused_high = &{
        1'b0,
        demand_read_index[INDEX_W-1:ADDRESS_W],
        demand_write_index[INDEX_W-1:ADDRESS_W],
        state_read_index[INDEX_W-1:ADDRESS_W],
        state_write_index[INDEX_W-1:ADDRESS_W],
        history_read_index[INDEX_W-1:ADDRESS_W],
        history_write_index[INDEX_W-1:ADDRESS_W],
        unplaced_read_index[INDEX_W-1:ADDRESS_W],
        unplaced_write_index[INDEX_W-1:ADDRESS_W],
        taken_write_index[INDEX_W-1:ADDRESS_W],
        placed_unplaced_read_index[INDEX_W-1:ADDRESS_W]
      };
    end
  endgenerate

endmodule
