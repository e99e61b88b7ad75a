// DBA sequencing: the build and list states, the class share divider and the pulses that start each walk.

`include "dsc_widths.vh"
`include "dsc_dba_widths.vh"

module dsc_dba_control #(
    parameter integer ALLOCS       = 512,
    parameter integer FH_ALLOCS    = 32,
    parameter integer WEIGHT_SUM_W = 17,
    parameter integer WAVELENGTHS  = 4
) (
    input wire clk,
    input wire rst_n,

    output wire init_done,

    // Build
    input wire                                     running,
    input wire                                     build_start,
    input wire [                 `DSC_FRAME_W-1:0] build_frame,
    input wire                                     dba_start,
    input wire [WAVELENGTHS*`DSC_FREE_WORDS_W-1:0] dba_capacity,
    input wire [                  `DSC_WORD_W-1:0] cfg_poll_interval,

    // Progress of the walks
    input wire                                       prep_busy,
    input wire                                       status_busy,
    input wire                                       placed_busy,
    input wire                                       walk_issuing,
    input wire                                       walk_empty,
    input wire                                       list_ready,
    input wire                                       readout_busy,
    input wire [WAVELENGTHS*`DSC_DBA_CAPACITY_W-1:0] capacity_left,
    input wire [     4*WAVELENGTHS*WEIGHT_SUM_W-1:0] weight_sums,
    input wire [ WAVELENGTHS*($clog2(ALLOCS+1))-1:0] entry_counts,
    input wire [                `DSC_DBA_SLOT_W-1:0] history_slot,
    input wire                                       history_any,

    // Clear and preparation walks
    output reg                        clear_go,
    output reg                        prep_go,
    output wire                       clear_start,
    output wire                       prep_start,
    output wire [`DSC_DBA_SLOT_W-1:0] previous_slot,
    output wire                       previous_valid,

    // List walks
    output wire                                       list_begin,
    output wire [WAVELENGTHS*`DSC_DBA_CAPACITY_W-1:0] list_capacity,
    output wire [                    WAVELENGTHS-1:0] list_used,
    output wire                                       walk_start,
    output wire [           `DSC_DBA_WALK_KIND_W-1:0] walk_kind,
    output wire [                   `DSC_CLASS_W-1:0] walk_class,
    output wire [   WAVELENGTHS*`DSC_DBA_SHARE_W-1:0] walk_share,
    output wire [                    WAVELENGTHS-1:0] walk_share_valid,
    output wire [                   `DSC_INDEX_W-1:0] walk_first,
    output wire                                       readout_start,
    output wire                                       end_push,
    output wire [                   `DSC_FRAME_W-1:0] frame
);

  `include "dsc_defs.vh"
  `include "dsc_dba_fields.vh"

  // SIZES
  localparam integer CAPACITY_W = `DSC_DBA_CAPACITY_W;
  localparam integer SHARE_W = `DSC_DBA_SHARE_W;
  localparam integer SLOT_INDEX_W = `DSC_DBA_SLOT_W;
  localparam integer CLASS_COUNT_W = 3;
  localparam integer CAPACITY_IN_W = `DSC_FREE_WORDS_W;
  localparam integer COUNT_W = $clog2(ALLOCS + 1);
  localparam integer WAVELENGTH_SPACE = 1 << WAVELENGTH_W;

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

      // The list is read out once the last item write has landed, then the
      // end beat follows.
      ST_END: begin
        if (walk_empty) begin
          readout_go = 1'b1;
          state_next = ST_GROUPS;
        end
      end

      ST_GROUPS: begin
        if (!readout_busy && list_ready) begin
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

  // PREVIOUS SLOT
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


  // OUTPUTS
  assign init_done = init_done_reg;
  assign clear_start = clear_start_reg;
  assign prep_start = prep_start_reg;
  assign previous_slot = previous_slot_reg;
  assign previous_valid = previous_valid_reg;
  assign list_begin = list_begin_reg;
  assign list_capacity = capacity_reg;
  assign list_used = wavelength_used;
  assign walk_start = walk_start_reg;
  assign walk_kind = walk_kind_reg;
  assign walk_class = class_reg[CLASS_W-1:0];
  assign walk_share = share_reg;
  assign walk_share_valid = share_valid_reg;
  assign walk_first = start_index_reg;
  assign readout_start = readout_start_reg;
  assign end_push = end_push_reg;
  assign frame = frame_reg;

  wire unused = &{1'b0, divide_busy};

endmodule
