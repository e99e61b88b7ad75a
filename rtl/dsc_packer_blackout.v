// Blackout ends of moving ONUs, from the end distance of the list chosen for the frame before.

`include "dsc_widths.vh"

module dsc_packer_blackout #(
    parameter integer ONUS = 128,
    parameter integer CLEAR_COPIES = 4
) (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire [CLEAR_COPIES-1:0] clear_start,  // copies of start, one per group of ONUs
    input wire [`DSC_FRAME_W-1:0] build_frame,

    // Active configuration
    input wire [`DSC_WORD_W-1:0] cfg_frame_length,
    input wire [ONUS-1:0] cfg_onu_moving,
    input wire [ONUS*`DSC_WORD_W-1:0] cfg_onu_tune_need,

    // List chosen for each strobe
    input wire                          list_choice_valid,
    input wire [      `DSC_FRAME_W-1:0] list_choice_frame,
    input wire [`DSC_LIST_SOURCE_W-1:0] list_choice_source,

    // Records of the build
    input wire                     record_valid,
    input wire [`DSC_RECORD_W-1:0] record_data,

    output wire                        pin_hold,     // blackout ends not yet final
    output wire [ONUS*`DSC_WORD_W-1:0] blackout_end
);

  `include "dsc_defs.vh"

  localparam integer ONU_INDEX_W = (ONUS > 1) ? $clog2(ONUS) : 1;
  localparam integer ONU_LAST = ONUS - 1;

  localparam [LIST_SOURCE_W-1:0] SOURCE_BUILD = 2'd0;
  localparam [LIST_SOURCE_W-1:0] SOURCE_REPEAT = 2'd1;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_WALK = 2'd2;
  localparam [1:0] ST_FLUSH = 2'd3;

  localparam integer FLAGS_W = 8;

  reg [1:0] state_reg;

  // BUILD HISTORY
  // The frame and FL of the latest build and of the one before it, so that
  // FL(X) is known when the choice for X comes after the next build started.
  reg latest_valid_reg;
  reg [FRAME_W-1:0] latest_frame_reg;
  reg [WORD_W-1:0] latest_length_reg;
  reg earlier_valid_reg;
  reg [FRAME_W-1:0] earlier_frame_reg;
  reg [WORD_W-1:0] earlier_length_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      latest_valid_reg  <= 1'b0;
      earlier_valid_reg <= 1'b0;
    end else if (start) begin
      latest_valid_reg  <= 1'b1;
      earlier_valid_reg <= latest_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      latest_frame_reg   <= build_frame;
      latest_length_reg  <= cfg_frame_length;
      earlier_frame_reg  <= latest_frame_reg;
      earlier_length_reg <= latest_length_reg;
    end
  end

  // LIST CHOICE
  // A choice is registered as it comes and compared with the build history
  // in the next cycle, so a build that starts in the choice's own cycle
  // counts as started before it. The specification counts a build from its
  // switch request, which comes earlier still.
  reg choice_arrive_reg;
  reg [FRAME_W-1:0] choice_arrive_frame_reg;
  reg [LIST_SOURCE_W-1:0] choice_arrive_source_reg;
  reg choice_valid_reg;
  reg [FRAME_W-1:0] choice_next_frame_reg;  // X + 1, the build that uses it
  reg [LIST_SOURCE_W-1:0] choice_source_reg;
  reg choice_match_reg;  // the latest build is of the chosen frame
  reg [WORD_W-1:0] choice_length_reg;  // FL(X)

  wire latest_match = latest_valid_reg & (latest_frame_reg == choice_arrive_frame_reg);
  wire earlier_match = earlier_valid_reg & (earlier_frame_reg == choice_arrive_frame_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      choice_arrive_reg <= 1'b0;
      choice_valid_reg  <= 1'b0;
    end else begin
      choice_arrive_reg <= list_choice_valid;
      if (choice_arrive_reg) begin
        choice_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (list_choice_valid) begin
      choice_arrive_frame_reg  <= list_choice_frame;
      choice_arrive_source_reg <= list_choice_source;
    end
    if (choice_arrive_reg) begin
      choice_next_frame_reg <= choice_arrive_frame_reg + 1'b1;
      choice_source_reg <= choice_arrive_source_reg;
      choice_match_reg <= latest_match;
      choice_length_reg     <= latest_match ? latest_length_reg :
          (earlier_match ? earlier_length_reg : cfg_frame_length);
    end
  end

  wire choice_known = choice_valid_reg & (choice_next_frame_reg == latest_frame_reg);

  // CONTROL
  reg [ONU_INDEX_W-1:0] walk_onu_reg;
  reg [2:0] walk_valid_reg;  // one bit per walk stage

  wire walk_issue = state_reg == ST_WALK;
  wire walk_end = walk_issue & (walk_onu_reg == ONU_LAST[ONU_INDEX_W-1:0]);
  wire walk_drained = ~|walk_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start && (|cfg_onu_moving)) begin
            state_reg <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (choice_known) begin
            state_reg <= ST_WALK;
          end
        end

        ST_WALK: begin
          if (walk_end) begin
            state_reg <= ST_FLUSH;
          end
        end

        default: begin
          if (walk_drained) begin
            state_reg <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_WAIT) begin
      walk_onu_reg <= {ONU_INDEX_W{1'b0}};
    end else if (walk_issue) begin
      walk_onu_reg <= walk_onu_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_valid_reg <= 3'b000;
    end else begin
      walk_valid_reg <= {walk_valid_reg[1:0], walk_issue};
    end
  end

  // TABLES
  // Blackout end and busy end of each ONU in the latest build. The busy end
  // is the end of the ONU's last record, which is also its largest because
  // an ONU's records are on one wavelength and in start order there.
  reg [WORD_W-1:0] blackout_reg[0:ONUS-1];
  reg [WORD_W-1:0] busy_reg[0:ONUS-1];

  // WALK
  // Four stages: read, END by the choice, END + need - FL(X) in one
  // three-input add, and the blackout end written back.
  reg [ONU_INDEX_W-1:0] walk1_onu_reg;
  reg walk1_moving_reg;
  reg [WORD_W-1:0] walk1_need_reg;
  reg [WORD_W-1:0] walk1_blackout_reg;
  reg [WORD_W-1:0] walk1_busy_reg;
  reg [ONU_INDEX_W-1:0] walk2_onu_reg;
  reg walk2_moving_reg;
  reg [WORD_W-1:0] walk2_need_reg;
  reg [WORD_W-1:0] walk2_end_reg;
  reg [ONU_INDEX_W-1:0] walk3_onu_reg;
  reg walk3_take_reg;  // moving, with a positive excess
  reg [WORD_W-1:0] walk3_excess_reg;

  reg [WORD_W-1:0] walk_end_word;

  always @* begin
    if (choice_source_reg == SOURCE_BUILD) begin
      walk_end_word = (walk1_busy_reg > walk1_blackout_reg) ? walk1_busy_reg : walk1_blackout_reg;
    end else if (choice_source_reg == SOURCE_REPEAT) begin
      walk_end_word = choice_length_reg;
    end else begin
      walk_end_word = choice_match_reg ? walk1_blackout_reg : {WORD_W{1'b0}};
    end
  end

  // B = max(0, need - (FL(X) - END)) = max(0, END + need - FL(X))
  // The excess and its sign are registered in the third stage, because the
  // written value reaches the rows of every ONU and a subtract ahead of that
  // broadcast left 101 ps with ideal clocks. FL(X) is read one stage earlier
  // than before, which is safe because the next choice comes with the next
  // strobe, long after the walk has ended.
  wire [WORD_W+1:0] walk_excess = {2'b00, walk2_end_reg} + {2'b00, walk2_need_reg} -
      {2'b00, choice_length_reg};
  wire walk_positive = ~walk_excess[WORD_W+1] & (walk_excess[WORD_W:0] != {(WORD_W + 1) {1'b0}});
  wire [WORD_W-1:0] walk_blackout = walk3_take_reg ? walk3_excess_reg : {WORD_W{1'b0}};

  always @(posedge clk) begin
    walk1_onu_reg      <= walk_onu_reg;
    walk1_moving_reg   <= cfg_onu_moving[walk_onu_reg];
    walk1_need_reg     <= cfg_onu_tune_need[walk_onu_reg*WORD_W+:WORD_W];
    walk1_blackout_reg <= blackout_reg[walk_onu_reg];
    walk1_busy_reg     <= busy_reg[walk_onu_reg];
    walk2_onu_reg      <= walk1_onu_reg;
    walk2_moving_reg   <= walk1_moving_reg;
    walk2_need_reg     <= walk1_need_reg;
    walk2_end_reg      <= walk_end_word;
    walk3_onu_reg      <= walk2_onu_reg;
    walk3_take_reg     <= walk2_moving_reg & walk_positive;
    walk3_excess_reg   <= walk_excess[WORD_W-1:0];
  end

  // BUSY ENDS
  reg record1_valid_reg;
  reg [ONU_INDEX_W-1:0] record1_onu_reg;
  reg [WORD_W-1:0] record1_end_reg;

  wire [FLAGS_W-1:0] record_flags = record_data[REC_FLAGS_LSB+:FLAGS_W];
  wire [ONU_W-1:0] record_onu = record_data[REC_ONU_LSB+:ONU_W];
  wire record_counts = record_valid & ~record_flags[FLAG_QUIET] & ~record_flags[FLAG_EMPTY] &
      ({1'b0, record_onu} < ONUS[ONU_W:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      record1_valid_reg <= 1'b0;
    end else begin
      record1_valid_reg <= record_counts;
    end
  end

  always @(posedge clk) begin
    record1_onu_reg <= record_onu[ONU_INDEX_W-1:0];
    record1_end_reg <= record_data[REC_START_LSB+:WORD_W] + record_data[REC_SIZE_LSB+:WORD_W];
  end

  // A build with no moving ONU clears both tables at its start. A walk
  // rewrites every blackout end, and the busy ends it has read are cleared
  // as it ends, before the build writes a record.
  wire any_moving = |cfg_onu_moving;
  wire clear_busy = (state_reg == ST_FLUSH) & walk_drained;
  reg [ONUS-1:0] clear_all;
  integer onu;

  always @* begin
    for (onu = 0; onu < ONUS; onu = onu + 1) begin
      clear_all[onu] = !rst_n || (clear_start[onu*CLEAR_COPIES/ONUS] && !any_moving);
    end
  end

  always @(posedge clk) begin
    for (onu = 0; onu < ONUS; onu = onu + 1) begin
      if (clear_all[onu]) begin
        blackout_reg[onu] <= {WORD_W{1'b0}};
      end else if (walk_valid_reg[2] && walk3_onu_reg == onu[ONU_INDEX_W-1:0]) begin
        blackout_reg[onu] <= walk_blackout;
      end

      if (clear_all[onu] || clear_busy) begin
        busy_reg[onu] <= {WORD_W{1'b0}};
      end else if (record1_valid_reg && record1_onu_reg == onu[ONU_INDEX_W-1:0]) begin
        busy_reg[onu] <= record1_end_reg;
      end
    end
  end

  genvar output_onu;
  generate
    for (output_onu = 0; output_onu < ONUS; output_onu = output_onu + 1) begin : ends
      assign blackout_end[output_onu*WORD_W+:WORD_W] = blackout_reg[output_onu];
    end
  endgenerate

  assign pin_hold = state_reg != ST_IDLE;

  wire unused_blackout = ^{record_data[REC_FRAME_LSB+:FRAME_W], record_data[REC_ONU_LSB-1:0]};

endmodule
