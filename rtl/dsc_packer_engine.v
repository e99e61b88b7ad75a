// Placement state and head actions of the pinned engine, with its results.

`include "dsc_widths.vh"
`include "dsc_packer_widths.vh"

module dsc_packer_engine #(
    parameter integer STACK_DEPTH = 516,
    parameter integer WAVELENGTHS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire start,

    // Head item
    input wire                                head_valid,
    input wire                                head_end,
    input wire                                head_quiet,
    input wire                                head_item,
    input wire                                head_skip,
    input wire                                head_blacked_out,
    input wire                                head_spill_hit,
    input wire [         `DSC_FH_INDEX_W-1:0] head_index,
    input wire [`DSC_PACKER_ITEM_BYTES_W-1:0] head_bytes,
    input wire [       `DSC_WAVELENGTH_W-1:0] head_wavelength,
    input wire                                split_ready,

    // Head against the stack
    input wire                                top_valid,
    input wire                                top_missing,
    input wire [         `DSC_FH_INDEX_W-1:0] top_index,
    input wire [`DSC_PACKER_ITEM_BYTES_W-1:0] top_bytes,
    input wire                                stack_empty,
    input wire                                run_join,
    input wire                                run_collide,
    input wire                                run_higher,
    input wire                                top_keep,
    input wire                                loop_valid,
    input wire                                loop_collide,
    input wire                                loop_higher,
    input wire                                loop_keep,
    input wire [`DSC_PACKER_ITEM_BYTES_W-1:0] cut_removed,

    // Units that must settle before the placement ends
    input wire refill_busy,
    input wire write_pending,
    input wire occupancy_idle,
    input wire spill_idle,
    input wire carry_last,

    // Engine phase
    output wire refill_allowed,
    output wire in_loop,
    output wire carry_run,
    output wire carry_done,

    // Head actions
    output reg                                take_head,
    output reg                                resplit,
    output reg                                head_collision_set,
    output reg                                push,
    output reg                                push_first,
    output reg                                pop,
    output reg                                cut,
    output reg                                flag_top,
    output reg                                flush,
    output reg                                loop_load,
    output reg                                loop_from_second,
    output reg                                spill_add,
    output reg [         `DSC_FH_INDEX_W-1:0] spill_add_index,
    output reg [`DSC_PACKER_ITEM_BYTES_W-1:0] spill_add_bytes,
    output reg                                occupancy_event,
    output reg [                         1:0] occupancy_kind,

    // Results
    input  wire [            $clog2(STACK_DEPTH+1)-1:0] base,
    output wire                                         placed,
    output wire                                         placed_fill,
    output wire [            $clog2(STACK_DEPTH+1)-1:0] stack_size,
    output wire [WAVELENGTHS*$clog2(STACK_DEPTH+1)-1:0] section_base,
    output wire                                         collision,
    output wire                                         blackout_drop
);

  `include "dsc_defs.vh"
  `include "dsc_packer_fields.vh"

  localparam integer SIZE_W = $clog2(STACK_DEPTH + 1);

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_RUN = 4'd1;
  localparam [3:0] ST_LOOP = 4'd2;
  localparam [3:0] ST_DRAIN = 4'd3;
  localparam [3:0] ST_CARRY = 4'd4;
  localparam [3:0] ST_DONE = 4'd5;

  localparam [1:0] OCC_PUSH = 2'd0;
  localparam [1:0] OCC_POP = 2'd1;
  localparam [1:0] OCC_CUT_PUSH = 2'd2;

  // ENGINE CONTROL
  // The state logic picks one action for the head each cycle, and the action
  // decode below turns it into the stack, spill and occupancy controls, which
  // are the same in the run and loop states.
  localparam [2:0] ACT_NONE = 3'd0;
  localparam [2:0] ACT_SKIP = 3'd1;
  localparam [2:0] ACT_DROP = 3'd2;
  localparam [2:0] ACT_PUSH = 3'd3;
  localparam [2:0] ACT_CUT_PUSH = 3'd4;
  localparam [2:0] ACT_POP = 3'd5;
  localparam [2:0] ACT_BLACKOUT = 3'd6;

  reg [3:0] state_reg;
  reg [3:0] state_next;
  reg [2:0] action;
  reg action_join;  // the push joins the top's burst
  reg collide_event;
  reg blackout_event;
  reg finish_placement;

  always @* begin
    state_next         = state_reg;
    action             = ACT_NONE;
    action_join        = 1'b0;
    resplit            = 1'b0;
    push               = 1'b0;
    push_first         = 1'b0;
    pop                = 1'b0;
    cut                = 1'b0;
    flag_top           = 1'b0;
    take_head          = 1'b0;
    collide_event      = 1'b0;
    blackout_event     = 1'b0;
    spill_add          = 1'b0;
    spill_add_index    = head_index;
    spill_add_bytes    = head_bytes;
    occupancy_event    = 1'b0;
    occupancy_kind     = OCC_PUSH;
    loop_load          = 1'b0;
    loop_from_second   = 1'b0;
    head_collision_set = 1'b0;
    flush              = 1'b0;
    finish_placement   = 1'b0;

    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          state_next = ST_RUN;
        end
      end

      // The loop terms are always taken against the item below the top,
      // because the loop is entered only with the top popped.
      ST_RUN: begin
        loop_load        = 1'b1;
        loop_from_second = 1'b1;
        if (head_valid && head_end) begin
          state_next = ST_DRAIN;
        end else if (head_item && head_skip) begin
          action = ACT_SKIP;
        end else if (head_item && head_blacked_out) begin
          action = ACT_BLACKOUT;
        end else if (head_item && !top_missing) begin
          if (run_collide && run_higher) begin
            // Dropped at once. The bytes go to the spill, which is what the
            // re-split and the drop together would leave there.
            action = ACT_DROP;
          end else if (head_spill_hit && !split_ready) begin
            // Wait for the sums to take in the spill add in flight.
          end else if (run_collide && top_keep) begin
            // The top is cut short and nothing below it can reach a.
            action  = ACT_CUT_PUSH;
            resplit = head_spill_hit;
          end else if (run_collide) begin
            action     = ACT_POP;
            resplit    = head_spill_hit;
            state_next = ST_LOOP;
          end else begin
            action      = ACT_PUSH;
            action_join = run_join;
            resplit     = head_spill_hit;
          end
        end
      end

      ST_LOOP: begin
        if (!loop_valid) begin
          if (top_valid) begin
            loop_load = 1'b1;
          end else if (stack_empty) begin
            action     = ACT_PUSH;
            state_next = ST_RUN;
          end
        end else if (!loop_collide) begin
          action     = ACT_PUSH;
          state_next = ST_RUN;
        end else if (loop_higher) begin
          // The head is dropped and its bytes wait for the entry's next slot.
          action     = ACT_DROP;
          state_next = ST_RUN;
        end else if (!loop_keep) begin
          action = ACT_POP;
        end else begin
          action     = ACT_CUT_PUSH;
          state_next = ST_RUN;
        end
      end

      ST_DRAIN: begin
        if (!refill_busy) begin
          if (top_valid) begin
            flush = 1'b1;
          end else if (occupancy_idle && spill_idle && !write_pending) begin
            take_head        = 1'b1;
            finish_placement = 1'b1;
            state_next       = ST_CARRY;
          end
        end
      end

      ST_CARRY: begin
        if (carry_last) begin
          state_next = ST_DONE;
        end
      end

      default: begin
        if (start) begin
          state_next = ST_RUN;
        end
      end
    endcase

    // ACTION DECODE
    case (action)
      ACT_SKIP: begin
        take_head = 1'b1;
      end

      ACT_DROP: begin
        flag_top      = 1'b1;
        take_head     = 1'b1;
        collide_event = 1'b1;
        spill_add     = ~head_quiet;
      end

      // Not placed: every byte waits in the spill, and nothing is cut or flagged.
      ACT_BLACKOUT: begin
        take_head      = 1'b1;
        blackout_event = 1'b1;
        spill_add      = 1'b1;
      end

      ACT_PUSH: begin
        push            = 1'b1;
        push_first      = ~action_join & ~head_quiet;
        take_head       = 1'b1;
        occupancy_event = 1'b1;
      end

      ACT_CUT_PUSH: begin
        cut             = 1'b1;
        push            = 1'b1;
        push_first      = ~head_quiet;
        take_head       = 1'b1;
        collide_event   = 1'b1;
        spill_add       = 1'b1;
        spill_add_index = top_index;
        spill_add_bytes = cut_removed;
        occupancy_event = 1'b1;
        occupancy_kind  = OCC_CUT_PUSH;
      end

      ACT_POP: begin
        pop                = 1'b1;
        collide_event      = 1'b1;
        head_collision_set = 1'b1;
        spill_add          = 1'b1;
        spill_add_index    = top_index;
        spill_add_bytes    = top_bytes;
        occupancy_event    = 1'b1;
        occupancy_kind     = OCC_POP;
        loop_load          = 1'b1;
        loop_from_second   = 1'b1;
      end

      default: begin
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  assign refill_allowed = (state_reg == ST_RUN) | (state_reg == ST_LOOP);
  assign in_loop        = state_reg == ST_LOOP;
  assign carry_run      = state_reg == ST_CARRY;
  assign carry_done     = state_reg == ST_DONE;

  // RESULTS
  // One copy of placed starts the fill and the other the build sequence and
  // the capacity, so that neither drives every flop loaded at the fill start.
  (* keep *)reg [       1:0] placed_reg;
  reg              collision_reg;
  reg              blackout_reg;
  reg [SIZE_W-1:0] stack_size_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      placed_reg    <= 2'b00;
      collision_reg <= 1'b0;
      blackout_reg  <= 1'b0;
    end else begin
      placed_reg    <= {2{finish_placement}};
      collision_reg <= collide_event;
      blackout_reg  <= blackout_event;
    end
  end

  always @(posedge clk) begin
    if (finish_placement) begin
      stack_size_reg <= base;
    end
  end

  assign placed        = placed_reg[0];
  assign placed_fill   = placed_reg[1];
  assign stack_size    = stack_size_reg;
  assign collision     = collision_reg;
  assign blackout_drop = blackout_reg;

  // SECTIONS
  // Items of one wavelength are contiguous on the stack, and a pop only
  // takes an item of the head's wavelength, so a count per wavelength gives
  // where each section begins.
  reg [SIZE_W-1:0] section_count_reg[0:WAVELENGTHS-1];
  reg [WAVELENGTHS*SIZE_W-1:0] section_start;
  reg [SIZE_W-1:0] section_sum;
  integer wavelength;

  always @(posedge clk) begin
    for (wavelength = 0; wavelength < WAVELENGTHS; wavelength = wavelength + 1) begin
      if (!rst_n || start) begin
        section_count_reg[wavelength] <= {SIZE_W{1'b0}};
      end else if (head_wavelength == wavelength[WAVELENGTH_W-1:0]) begin
        if (push) begin
          section_count_reg[wavelength] <= section_count_reg[wavelength] + 1'b1;
        end else if (pop) begin
          section_count_reg[wavelength] <= section_count_reg[wavelength] - 1'b1;
        end
      end
    end
  end

  always @* begin
    section_sum = {SIZE_W{1'b0}};
    for (wavelength = 0; wavelength < WAVELENGTHS; wavelength = wavelength + 1) begin
      section_start[wavelength*SIZE_W+:SIZE_W] = section_sum;
      section_sum = section_sum + section_count_reg[wavelength];
    end
  end

  reg [WAVELENGTHS*SIZE_W-1:0] section_base_reg;

  always @(posedge clk) begin
    if (finish_placement) begin
      section_base_reg <= section_start;
    end
  end

  assign section_base = section_base_reg;

endmodule
