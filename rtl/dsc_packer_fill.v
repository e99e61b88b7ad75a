// Gap fill with the best-effort list, and the record list grouped by wavelength in start-word order.

`include "dsc_widths.vh"
`include "dsc_packer_widths.vh"

module dsc_packer_fill #(
    parameter integer FH_ALLOCS   = 32,
    parameter integer MAX_RECORDS = 1024,
    parameter integer STACK_DEPTH = 516,
    parameter integer WAVELENGTHS = 4
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire                                         start,
    input  wire [            $clog2(STACK_DEPTH+1)-1:0] stack_size,
    input  wire [WAVELENGTHS*$clog2(STACK_DEPTH+1)-1:0] section_base,
    input  wire [                     `DSC_FRAME_W-1:0] build_frame,
    output wire                                         done,

    // Active configuration
    input wire [                       `DSC_WORD_W-1:0] cfg_frame_length,
    input wire [                       `DSC_WORD_W-1:0] cfg_min_grant,
    input wire [     `DSC_PROFILES*`DSC_OVERHEAD_W-1:0] cfg_profile_overhead,
    input wire [         FH_ALLOCS*`DSC_ALLOC_ID_W-1:0] cfg_fh_alloc_id,
    input wire [`DSC_QUIET_WINDOWS*`DSC_ALLOC_ID_W-1:0] cfg_quiet_alloc_id,

    // Stack list RAM
    output wire                           stack_read_enable,
    output wire [$clog2(STACK_DEPTH)-1:0] stack_read_address,
    input  wire [`DSC_PACKER_STACK_W-1:0] stack_read_data,

    // Best-effort list
    input  wire                         s_be_valid,
    output wire                         s_be_ready,
    input  wire                         s_be_end,
    input  wire [     `DSC_INDEX_W-1:0] s_be_index,
    input  wire [  `DSC_ALLOC_ID_W-1:0] s_be_alloc_id,
    input  wire [       `DSC_ONU_W-1:0] s_be_onu,
    input  wire [   `DSC_PROFILE_W-1:0] s_be_profile,
    input  wire [      `DSC_WORD_W-1:0] s_be_words,
    input  wire                         s_be_status_request,
    input  wire [`DSC_WAVELENGTH_W-1:0] s_be_wavelength,

    output wire                    unplaced_valid,
    output wire [`DSC_INDEX_W-1:0] unplaced_index,
    output wire [ `DSC_WORD_W-1:0] unplaced_words,
    output wire                    placed_valid,
    output wire [`DSC_INDEX_W-1:0] placed_index,
    output wire [ `DSC_WORD_W-1:0] placed_words,

    output wire                       scheduled_valid,
    output wire [`DSC_FH_INDEX_W-1:0] scheduled_index,
    output wire [    `DSC_SLOT_W-1:0] scheduled_slot,
    output wire [   `DSC_BYTES_W-1:0] scheduled_bytes,

    output wire                     record_write_valid,
    output wire [`DSC_RECORD_W-1:0] record_write_data,
    output wire                     record_write_pinned,
    output wire                     record_cap
);

  `include "dsc_defs.vh"
  `include "dsc_packer_fields.vh"

  localparam integer SIZE_W = $clog2(STACK_DEPTH + 1);
  localparam integer RECORD_COUNT_W = $clog2(MAX_RECORDS + 1);
  localparam integer BE_DEPTH = 5;
  localparam [TAG_SUB_W-1:0] FRAGMENT_LAST = {TAG_SUB_W{1'b1}};

  localparam integer ITEM_W = ITEM_FILL_W;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WAIT_ENTRY = 3'd1;
  localparam [2:0] ST_GAP = 3'd2;
  localparam [2:0] ST_FINISH = 3'd3;
  localparam [2:0] ST_DRAIN = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;
  localparam [2:0] ST_GROUP_END = 3'd6;

  localparam integer RECORD_LIMIT = MAX_RECORDS;
  localparam integer WAVELENGTH_MASK = WAVELENGTHS - 1;

  reg [2:0] state_reg;
  reg [2:0] state_next;

  // BUILD CONFIGURATION
  // The configuration holds through a build, so the values used in the
  // compares are taken once at the start rather than from the ports.
  reg [WORD_W-1:0] frame_length_reg;
  reg [WORD_W-1:0] min_grant_reg;

  always @(posedge clk) begin
    if (start) begin
      frame_length_reg <= cfg_frame_length;
      min_grant_reg    <= cfg_min_grant;
    end
  end

  // STACK READOUT
  wire entry_valid;
  wire entry_take;
  wire entry_last;
  wire entry_final;
  wire [WAVELENGTH_W-1:0] entry_wavelength;
  wire [WORD_W-1:0] entry_position;
  wire [WORD_W-1:0] entry_gap_end;
  wire [WORD_W-1:0] entry_room;
  wire [ITEM_W-1:0] entry_item;

  dsc_packer_readout #(
      .STACK_DEPTH(STACK_DEPTH),
      .WAVELENGTHS(WAVELENGTHS)
  ) readout (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start               (start),
      .stack_size          (stack_size),
      .section_base        (section_base),
      .first_wavelength    (build_frame[WAVELENGTH_W-1:0]),
      .frame_length        (frame_length_reg),
      .cfg_profile_overhead(cfg_profile_overhead),
      .stack_read_enable   (stack_read_enable),
      .stack_read_address  (stack_read_address),
      .stack_read_data     (stack_read_data),
      .m_entry_valid       (entry_valid),
      .m_entry_ready       (entry_take),
      .m_entry_last        (entry_last),
      .m_entry_final       (entry_final),
      .m_entry_wavelength  (entry_wavelength),
      .m_entry_position    (entry_position),
      .m_entry_gap_end     (entry_gap_end),
      .m_entry_room        (entry_room),
      .m_entry_item        (entry_item)
  );

  // BEST-EFFORT INPUT
  wire be_take;
  wire be_stage_load;
  wire be_fifo_valid;
  wire be_fifo_end;
  wire [INDEX_W-1:0] be_fifo_index;
  wire [ALLOC_ID_W-1:0] be_fifo_alloc_id;
  wire [ONU_W-1:0] be_fifo_onu;
  wire [PROFILE_W-1:0] be_fifo_profile;
  wire [WORD_W-1:0] be_fifo_words;
  wire be_fifo_status;
  wire [TAG_SUB_W-1:0] be_fifo_number;
  wire [WAVELENGTH_W-1:0] be_fifo_wavelength;

  reg [INDEX_W-1:0] grant_index_reg;
  wire number_write;
  wire [TAG_SUB_W-1:0] number_write_value;
  wire [TAG_SUB_W-1:0] history_number;
  reg [INDEX_W-1:0] be_index_reg;
  reg [TAG_SUB_W-1:0] be_number_reg;

  dsc_packer_lookup #(
      .BE_DEPTH(BE_DEPTH)
  ) lookup (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (start),
      .s_be_valid         (s_be_valid),
      .s_be_ready         (s_be_ready),
      .s_be_end           (s_be_end),
      .s_be_index         (s_be_index),
      .s_be_alloc_id      (s_be_alloc_id),
      .s_be_onu           (s_be_onu),
      .s_be_profile       (s_be_profile),
      .s_be_words         (s_be_words),
      .s_be_status_request(s_be_status_request),
      .s_be_wavelength    (s_be_wavelength & WAVELENGTH_MASK[WAVELENGTH_W-1:0]),
      .number_write       (number_write),
      .number_index       (grant_index_reg),
      .number_value       (number_write_value),
      .stage_index        (be_index_reg),
      .stage_number       (be_number_reg),
      .stage_latest       (history_number),
      .m_be_valid         (be_fifo_valid),
      .m_be_ready         (be_stage_load),
      .m_be_end           (be_fifo_end),
      .m_be_index         (be_fifo_index),
      .m_be_alloc_id      (be_fifo_alloc_id),
      .m_be_onu           (be_fifo_onu),
      .m_be_profile       (be_fifo_profile),
      .m_be_words         (be_fifo_words),
      .m_be_status_request(be_fifo_status),
      .m_be_wavelength    (be_fifo_wavelength),
      .m_be_number        (be_fifo_number)
  );

  // Next grant, with its overhead and the room it needs with that overhead
  reg                    be_valid_reg;
  reg                    be_end_reg;
  reg [  ALLOC_ID_W-1:0] be_alloc_id_reg;
  reg [       ONU_W-1:0] be_onu_reg;
  reg [   PROFILE_W-1:0] be_profile_reg;
  reg [      WORD_W-1:0] be_words_reg;
  reg                    be_status_reg;
  reg [  OVERHEAD_W-1:0] be_overhead_reg;
  reg [        WORD_W:0] be_need_reg;  // OH + MIN_GRANT
  reg [        WORD_W:0] be_cost_reg;  // words + OH
  reg [WAVELENGTH_W-1:0] be_wavelength_reg;

  assign be_stage_load = ~be_valid_reg | be_take;
  wire [OVERHEAD_W-1:0] be_fifo_overhead = cfg_profile_overhead[be_fifo_profile*OVERHEAD_W+:OVERHEAD_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      be_valid_reg <= 1'b0;
    end else if (be_stage_load) begin
      be_valid_reg <= be_fifo_valid;
    end
  end

  always @(posedge clk) begin
    if (be_stage_load && be_fifo_valid) begin
      be_end_reg <= be_fifo_end;
      be_index_reg <= be_fifo_index;
      be_alloc_id_reg <= be_fifo_alloc_id;
      be_onu_reg <= be_fifo_onu;
      be_profile_reg <= be_fifo_profile;
      be_words_reg <= be_fifo_words;
      be_status_reg <= be_fifo_status;
      be_number_reg <= be_fifo_number;
      be_overhead_reg <= be_fifo_overhead;
      be_wavelength_reg <= be_fifo_wavelength;
      be_need_reg <= {1'b0, min_grant_reg} + {{(WORD_W + 1 - OVERHEAD_W) {1'b0}}, be_fifo_overhead};
      be_cost_reg <= {1'b0, be_fifo_words} + {{(WORD_W + 1 - OVERHEAD_W) {1'b0}}, be_fifo_overhead};
    end
  end

  wire be_grant = be_valid_reg & ~be_end_reg & (be_words_reg != {WORD_W{1'b0}});



  // CURRENT ENTRY
  reg current_last_reg;
  reg current_final_reg;
  reg [WAVELENGTH_W-1:0] current_wavelength_reg;

  // A list item of another wavelength ends the list of the current group.
  wire be_later = be_valid_reg & ~be_end_reg & (be_wavelength_reg != current_wavelength_reg);
  wire be_here = be_grant & ~be_later;
  reg [WORD_W-1:0] current_position_reg;  // p
  reg [WORD_W-1:0] current_gap_end_reg;  // e
  reg [WORD_W-1:0] current_room_reg;  // e - p
  reg [ITEM_W-1:0] current_item_reg;
  reg before_grant_reg;  // the item ending at p is a grant
  reg [ONU_W-1:0] before_onu_reg;

  wire current_quiet = current_item_reg[ITEM_QUIET];
  wire [ONU_W-1:0] current_onu = current_item_reg[ITEM_ONU_LSB+:ONU_W];

  // CURRENT GRANT
  reg grant_valid_reg;
  reg [ALLOC_ID_W-1:0] grant_alloc_id_reg;
  reg [ONU_W-1:0] grant_onu_reg;
  reg [PROFILE_W-1:0] grant_profile_reg;
  reg [WORD_W-1:0] grant_words_reg;  // W, still to place
  reg [WORD_W:0] grant_cost_reg;  // W + OH
  reg [WORD_W-1:0] grant_total_reg;
  reg grant_status_reg;
  reg [OVERHEAD_W-1:0] grant_overhead_reg;
  reg [WORD_W:0] grant_need_reg;
  reg [TAG_SUB_W-1:0] grant_fragment_reg;

  // FILL STATE
  reg list_done_reg;
  reg stop_reg;  // gaps or record budget exhausted
  reg [RECORD_COUNT_W-1:0] fragment_budget_reg;

  // FRAGMENT
  // Both outcomes of the burst membership are worked out from registers and
  // the membership only selects between them, so that a fragment takes one
  // add and can be placed every cycle.
  wire [WORD_W-1:0] overhead_words = {{(WORD_W - OVERHEAD_W) {1'b0}}, grant_overhead_reg};
  wire joins_burst = before_grant_reg & (before_onu_reg == grant_onu_reg);

  wire fits_joined = current_room_reg >= min_grant_reg;
  wire fits_alone = {1'b0, current_room_reg} >= grant_need_reg;
  wire [WORD_W:0] rest_joined = {1'b0, current_room_reg} - {1'b0, grant_words_reg};  // R - W
  wire [WORD_W+1:0] rest_alone = {2'b00, current_room_reg} - {1'b0, grant_cost_reg};  // R - W - OH
  wire [WORD_W-1:0] room_alone = current_room_reg - overhead_words;
  wire [WORD_W-1:0] left_joined = grant_words_reg - current_room_reg;
  wire [WORD_W:0] left_alone = grant_cost_reg - {1'b0, current_room_reg};
  wire [WORD_W-1:0] end_joined = current_position_reg + grant_words_reg;
  wire [WORD_W:0] end_alone = {1'b0, current_position_reg} + grant_cost_reg;
  wire [WORD_W-1:0] start_alone = current_position_reg + overhead_words;

  wire fits = joins_burst ? fits_joined : fits_alone;
  wire take_all = joins_burst ? ~rest_joined[WORD_W] : ~rest_alone[WORD_W+1];
  wire [WORD_W-1:0] fragment_start = joins_burst ? current_position_reg : start_alone;
  wire [WORD_W-1:0] fragment_room = joins_burst ? current_room_reg : room_alone;
  wire [WORD_W-1:0] fragment_words = take_all ? grant_words_reg : fragment_room;
  wire [WORD_W-1:0] room_after = joins_burst ? rest_joined[WORD_W-1:0] : rest_alone[WORD_W-1:0];
  wire [WORD_W-1:0] position_after = joins_burst ? end_joined : end_alone[WORD_W-1:0];
  wire [WORD_W-1:0] words_after = joins_burst ? left_joined : left_alone[WORD_W-1:0];

  wire budget_spent = fragment_budget_reg == {RECORD_COUNT_W{1'b0}};
  wire [TAG_SUB_W-1:0] fragment_following = (grant_fragment_reg == FRAGMENT_LAST) ?
      FRAGMENT_LAST : grant_fragment_reg + 1'b1;

  reg load_grant;
  reg release_grant;  // with placed and unplaced pulses
  reg place_fragment;
  reg finish_entry;
  reg take_entry;
  reg set_stop;
  reg cap_event;
  reg drain_grant;
  reg be_consume;

  // FRAGMENT NUMBERS
  // A released grant writes its next number back to the lookup, which also
  // brings the number of the staged item up to date. A write in the loading
  // cycle itself comes from a fragment that took all its words, so that
  // number is taken straight from the grant.
  wire release_all = place_fragment & take_all;

  assign number_write       = release_grant;
  assign number_write_value = release_all ? fragment_following : grant_fragment_reg;

  wire [TAG_SUB_W-1:0] load_fragment = (grant_valid_reg && grant_index_reg == be_index_reg) ?
      fragment_following : history_number;

  // CONTROL
  always @* begin
    state_next     = state_reg;
    load_grant     = 1'b0;
    release_grant  = 1'b0;
    place_fragment = 1'b0;
    finish_entry   = 1'b0;
    take_entry     = 1'b0;
    set_stop       = 1'b0;
    cap_event      = 1'b0;
    drain_grant    = 1'b0;
    be_consume     = 1'b0;

    // After a stop the rest of the list is returned unplaced, one grant a cycle.
    if (stop_reg && be_valid_reg && !be_end_reg) begin
      drain_grant = be_grant;
      be_consume  = 1'b1;
    end

    case (state_reg)
      ST_IDLE, ST_DONE: begin
        if (start) begin
          state_next = ST_WAIT_ENTRY;
        end
      end

      ST_WAIT_ENTRY: begin
        if (entry_valid) begin
          take_entry = 1'b1;
          state_next = ST_GAP;
        end
      end

      ST_GAP: begin
        if (stop_reg || (list_done_reg && !grant_valid_reg)) begin
          finish_entry = 1'b1;
        end else if (!grant_valid_reg) begin
          if (be_later) begin
            finish_entry = 1'b1;
          end else if (be_valid_reg) begin
            be_consume = 1'b1;
            load_grant = be_grant;
          end
        end else if (!fits) begin
          // Too short for this grant: the gap is abandoned.
          finish_entry = 1'b1;
        end else if (budget_spent) begin
          cap_event     = 1'b1;
          set_stop      = 1'b1;
          release_grant = 1'b1;
        end else begin
          place_fragment = 1'b1;
          if (take_all) begin
            release_grant = 1'b1;
            if (be_here) begin
              be_consume = 1'b1;
              load_grant = 1'b1;
            end
          end else begin
            state_next = ST_FINISH;
          end
        end
      end

      ST_FINISH: begin
        finish_entry = 1'b1;
      end

      ST_DRAIN: begin
        if (list_done_reg && !grant_valid_reg && !be_valid_reg) begin
          state_next = ST_DONE;
        end
      end

      // The rest of the group's list is returned one grant a cycle, and the
      // next group begins at an item of another wavelength or the end beat.
      ST_GROUP_END: begin
        if (!stop_reg && be_valid_reg && !be_end_reg && !be_later) begin
          drain_grant = be_grant;
          be_consume  = 1'b1;
        end else if (stop_reg || be_valid_reg || list_done_reg) begin
          if (entry_valid) begin
            take_entry = 1'b1;
            state_next = ST_GAP;
          end else begin
            state_next = ST_WAIT_ENTRY;
          end
        end
      end

      default: state_next = ST_IDLE;
    endcase

    // Finishing an entry writes its item and moves to the next gap. Past the
    // last gap a grant still open has nowhere to go.
    if (finish_entry) begin
      if (current_final_reg) begin
        state_next = ST_DRAIN;
        if (grant_valid_reg && !stop_reg) begin
          set_stop      = 1'b1;
          release_grant = 1'b1;
        end else if (!stop_reg && !list_done_reg) begin
          set_stop = 1'b1;
        end
      end else if (current_last_reg) begin
        state_next    = ST_GROUP_END;
        release_grant = grant_valid_reg & ~stop_reg;
      end else if (entry_valid) begin
        take_entry = 1'b1;
        state_next = ST_GAP;
      end else begin
        state_next = ST_WAIT_ENTRY;
      end
    end

    // After a stop the end beat is taken in any state.
    if (stop_reg && be_valid_reg && be_end_reg) begin
      be_consume = 1'b1;
    end
  end

  assign entry_take = take_entry;
  assign be_take    = be_consume;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // FILL REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      list_done_reg   <= 1'b0;
      stop_reg        <= 1'b0;
      grant_valid_reg <= 1'b0;
    end else if (start) begin
      list_done_reg   <= 1'b0;
      stop_reg        <= 1'b0;
      grant_valid_reg <= 1'b0;
    end else begin
      if (be_consume && be_end_reg) begin
        list_done_reg <= 1'b1;
      end
      if (set_stop) begin
        stop_reg <= 1'b1;
      end
      if (load_grant) begin
        grant_valid_reg <= 1'b1;
      end else if (release_grant) begin
        grant_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      fragment_budget_reg <= RECORD_LIMIT[RECORD_COUNT_W-1:0] -
          {{(RECORD_COUNT_W - SIZE_W) {1'b0}}, stack_size};
    end else if (place_fragment) begin
      fragment_budget_reg <= fragment_budget_reg - 1'b1;
    end
  end

  // Grant registers. A partial fragment ends the gap, and the cycle that
  // writes the gap's item brings the cost up to date.
  always @(posedge clk) begin
    if (load_grant) begin
      grant_index_reg    <= be_index_reg;
      grant_alloc_id_reg <= be_alloc_id_reg;
      grant_onu_reg      <= be_onu_reg;
      grant_profile_reg  <= be_profile_reg;
      grant_words_reg    <= be_words_reg;
      grant_cost_reg     <= be_cost_reg;
      grant_total_reg    <= be_words_reg;
      grant_status_reg   <= be_status_reg;
      grant_overhead_reg <= be_overhead_reg;
      grant_need_reg     <= be_need_reg;
      grant_fragment_reg <= load_fragment;
    end else begin
      if (place_fragment) begin
        grant_words_reg    <= words_after;
        grant_fragment_reg <= fragment_following;
      end
      if (state_reg == ST_FINISH) begin
        grant_cost_reg <= {1'b0, grant_words_reg} + {1'b0, overhead_words};
      end
    end
  end

  // Entry registers

  always @(posedge clk) begin
    if (take_entry) begin
      current_last_reg       <= entry_last;
      current_final_reg      <= entry_final;
      current_wavelength_reg <= entry_wavelength;
      current_position_reg   <= entry_position;
      current_gap_end_reg    <= entry_gap_end;
      current_room_reg       <= entry_room;
      current_item_reg       <= entry_item;
    end else if (place_fragment) begin
      if (take_all) begin
        current_position_reg <= position_after;
        current_room_reg     <= room_after;
      end else begin
        current_position_reg <= current_gap_end_reg;
        current_room_reg     <= {WORD_W{1'b0}};
      end
    end
  end

  // The item ending at p: none at word 0, then each written item or fragment.
  always @(posedge clk) begin
    if (start) begin
      before_grant_reg <= 1'b0;
      before_onu_reg   <= {ONU_W{1'b0}};
    end else if (place_fragment) begin
      before_grant_reg <= 1'b1;
      before_onu_reg   <= grant_onu_reg;
    end else if (finish_entry && !current_last_reg) begin
      before_grant_reg <= ~current_quiet;
      before_onu_reg   <= current_onu;
    end else if (finish_entry) begin
      before_grant_reg <= 1'b0;
    end
  end

  // RECORDS
  dsc_packer_records #(
      .FH_ALLOCS(FH_ALLOCS)
  ) records (
      .clk                (clk),
      .rst_n              (rst_n),
      .build_frame        (build_frame),
      .cfg_fh_alloc_id    (cfg_fh_alloc_id),
      .cfg_quiet_alloc_id (cfg_quiet_alloc_id),
      .current_item       (current_item_reg),
      .current_wavelength (current_wavelength_reg),
      .item_written       (finish_entry & ~current_last_reg),
      .place_fragment     (place_fragment),
      .joins_burst        (joins_burst),
      .fragment_start     (fragment_start),
      .fragment_words     (fragment_words),
      .grant_index        (grant_index_reg),
      .grant_alloc_id     (grant_alloc_id_reg),
      .grant_onu          (grant_onu_reg),
      .grant_profile      (grant_profile_reg),
      .grant_status       (grant_status_reg),
      .grant_fragment     (grant_fragment_reg),
      .grant_words        (grant_words_reg),
      .grant_total        (grant_total_reg),
      .release_grant      (release_grant),
      .release_all        (release_all),
      .drain_grant        (drain_grant),
      .be_index           (be_index_reg),
      .be_words           (be_words_reg),
      .cap_event          (cap_event),
      .record_write_valid (record_write_valid),
      .record_write_data  (record_write_data),
      .record_write_pinned(record_write_pinned),
      .scheduled_valid    (scheduled_valid),
      .scheduled_index    (scheduled_index),
      .scheduled_slot     (scheduled_slot),
      .scheduled_bytes    (scheduled_bytes),
      .placed_valid       (placed_valid),
      .placed_index       (placed_index),
      .placed_words       (placed_words),
      .unplaced_valid     (unplaced_valid),
      .unplaced_index     (unplaced_index),
      .unplaced_words     (unplaced_words),
      .record_cap         (record_cap)
  );

  assign done = state_reg == ST_DONE;

  wire unused_fill = ^{rest_alone[WORD_W], left_alone[WORD_W], end_alone[WORD_W]};

endmodule
