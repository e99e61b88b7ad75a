// Ledger build contexts: scheduled bytes per entry and per slot tag of every build in flight.

`include "dsc_widths.vh"
`include "dsc_ledger_widths.vh"

module dsc_ledger_builds #(
    parameter integer FH_ALLOCS = 32,
    parameter integer MAX_SPLITS = 16,
    parameter integer CONTEXTS = 6,
    parameter integer EXPOSURE_SLOTS = 5
) (
    input wire clk,
    input wire rst_n,

    // Build sequence
    input wire [CONTEXTS:0] build_start,  // copies, the first for the build and one per context
    input wire [`DSC_FRAME_W-1:0] build_frame,
    input wire build_done,
    input wire [FH_ALLOCS-1:0] generation_flush,

    // Scheduled bytes, registered by the caller, with the entry also one-hot
    input wire                                 scheduled_valid,
    input wire [          `DSC_FH_INDEX_W-1:0] scheduled_index,
    input wire [                FH_ALLOCS-1:0] scheduled_select,
    input wire [              `DSC_SLOT_W-1:0] scheduled_slot,
    input wire [`DSC_LEDGER_FRAME_BYTES_W-1:0] scheduled_bytes,

    // First tag of an entry in a list
    input  wire                                 take_valid,
    input  wire [         $clog2(CONTEXTS)-1:0] take_context,
    input  wire [                FH_ALLOCS-1:0] take_select,
    input  wire                                 take_link,
    input  wire [   $clog2(EXPOSURE_SLOTS)-1:0] take_exposure,
    output reg  [`DSC_LEDGER_FRAME_BYTES_W-1:0] take_bytes,
    output reg                                  take_stale,

    // Release of a whole context. Its scheduled totals are picked a cycle
    // ahead by release_pick, the context to be released in the next cycle.
    input wire release_valid,
    input wire [$clog2(CONTEXTS)-1:0] release_context,
    input wire [$clog2(CONTEXTS)-1:0] release_pick,
    output wire release_wait,  // the picked views are behind
    output wire [FH_ALLOCS*`DSC_LEDGER_FRAME_BYTES_W-1:0] release_bytes,
    output reg [FH_ALLOCS-1:0] release_stale,  // flush instead of backlog
    output reg [FH_ALLOCS-1:0] release_linked,
    output reg [$clog2(EXPOSURE_SLOTS)-1:0] release_exposure,
    output wire [EXPOSURE_SLOTS*FH_ALLOCS-1:0] release_exposure_select,  // slot s entry i at s * FH_ALLOCS + i

    input wire                        defer_valid,
    input wire [$clog2(CONTEXTS)-1:0] defer_context,

    // Entries of a repeated list that a build started after its strobe joins
    input wire                              link_valid,
    input wire [    $clog2(CONTEXTS)-1:0]   link_context,
    input wire [           FH_ALLOCS-1:0]   link_select,
    input wire [$clog2(EXPOSURE_SLOTS)-1:0] link_exposure,

    // Exposure slot closed by a timeout, with the entries it flushed
    input wire                              timeout_valid,
    input wire [$clog2(EXPOSURE_SLOTS)-1:0] timeout_slot,
    input wire [             FH_ALLOCS-1:0] timeout_entries,

    // Context table
    output wire [CONTEXTS*`DSC_LEDGER_STATE_W-1:0] context_state,
    output wire [CONTEXTS*`DSC_FRAME_W-1:0] context_frame,
    output wire [CONTEXTS*$clog2(EXPOSURE_SLOTS)-1:0] context_exposure,
    output wire [CONTEXTS*CONTEXTS-1:0] context_older,  // c*CONTEXTS+d: c came before d
    output wire building_valid,
    output wire [$clog2(CONTEXTS)-1:0] building_context,

    // Tag bytes of a context, or with read_last of the last list from a
    // build, two cycles of read latency
    input  wire                                 read_enable,
    input  wire                                 read_last,
    input  wire [         $clog2(CONTEXTS)-1:0] read_context,
    input  wire [          `DSC_FH_INDEX_W-1:0] read_index,
    input  wire [              `DSC_SLOT_W-1:0] read_slot,
    output wire [`DSC_LEDGER_FRAME_BYTES_W-1:0] read_data,

    // Record of a list from a build, whose tag bytes as read (zero with no
    // read) cap that tag in later repeated lists
    input  wire keep_enable,
    input  wire last_clear,
    output wire last_valid,

    // Scheduled totals, context c entry i at (c * FH_ALLOCS + i) * 18
    output wire [CONTEXTS*FH_ALLOCS*`DSC_LEDGER_FRAME_BYTES_W-1:0] scheduled_totals
);

  `include "dsc_defs.vh"

  // SIZES
  localparam integer ENTRY_W = (FH_ALLOCS > 1) ? $clog2(FH_ALLOCS) : 1;
  localparam integer TAG_SLOT_W = (MAX_SPLITS > 1) ? $clog2(MAX_SPLITS) : 1;
  localparam integer CONTEXT_W = $clog2(CONTEXTS);
  localparam integer EXPOSURE_W = $clog2(EXPOSURE_SLOTS);
  localparam integer FRAME_BYTES_W = `DSC_LEDGER_FRAME_BYTES_W;  // at most 4 * 65535
  localparam integer STATE_W = `DSC_LEDGER_STATE_W;
  localparam integer TABLE_DEPTH = CONTEXTS << (ENTRY_W + TAG_SLOT_W);
  localparam integer TAG_ADDRESS_W = ENTRY_W + TAG_SLOT_W;
  localparam integer LAST_DEPTH = 1 << TAG_ADDRESS_W;
  localparam integer TABLE_ADDRESS_W = $clog2(TABLE_DEPTH);
  localparam integer CONTEXT_SPAN = 1 << CONTEXT_W;
  localparam integer ROW_W = FH_ALLOCS * FRAME_BYTES_W;

  // CONTEXT STATES
  localparam [STATE_W-1:0] CONTEXT_FREE = 2'd0;
  localparam [STATE_W-1:0] CONTEXT_BUILDING = 2'd1;
  localparam [STATE_W-1:0] CONTEXT_ENDED = 2'd2;
  localparam [STATE_W-1:0] CONTEXT_DEFERRED = 2'd3;

  integer c;
  integer i;
  integer s;

  // index and slot bits beyond the table, present only in the small build
  wire unused_address_bits = &{1'b0, scheduled_index, scheduled_slot, read_index, read_slot};

  // STATE
  reg [STATE_W-1:0] state_reg[0:CONTEXTS-1];
  reg [FRAME_W-1:0] frame_reg[0:CONTEXTS-1];
  reg [FH_ALLOCS-1:0] stale_reg[0:CONTEXTS-1];
  reg [FH_ALLOCS-1:0] linked_reg[0:CONTEXTS-1];
  reg [FH_ALLOCS-1:0] timed_out_reg[0:CONTEXTS-1];
  reg [CONTEXTS-1:0] older_reg[0:CONTEXTS-1];
  reg [EXPOSURE_W-1:0] exposure_reg[0:CONTEXTS-1];
  reg [STATE_W-1:0] state_next[0:CONTEXTS-1];

  reg building_valid_reg;
  reg [CONTEXT_W-1:0] building_context_reg;

  // ALLOCATION
  // The lowest free context takes the build. None is free only past the
  // builds that the emitter can hold, and the bound checker reports it.
  reg free_found;
  reg [CONTEXT_W-1:0] free_context;

  always @* begin
    free_found   = 1'b0;
    free_context = {CONTEXT_W{1'b0}};
    for (c = CONTEXTS - 1; c >= 0; c = c - 1) begin
      if (state_reg[c] == CONTEXT_FREE) begin
        free_found   = 1'b1;
        free_context = c[CONTEXT_W-1:0];
      end
    end
  end

  wire [CONTEXTS-1:0] context_start = build_start[CONTEXTS:1];
  wire allocate = build_start[0] & free_found;
  wire [CONTEXT_W-1:0] allocate_context = free_context;
  wire [CONTEXTS-1:0] allocate_at = context_start & {CONTEXTS{free_found}};

  // CONTEXT STATE
  always @* begin
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      state_next[c] = state_reg[c];

      if (build_done && building_valid_reg && building_context_reg == c[CONTEXT_W-1:0] &&
          state_reg[c] == CONTEXT_BUILDING) begin
        state_next[c] = CONTEXT_ENDED;
      end

      if (defer_valid && defer_context == c[CONTEXT_W-1:0]) begin
        state_next[c] = CONTEXT_DEFERRED;
      end

      if (release_valid && release_context == c[CONTEXT_W-1:0]) begin
        state_next[c] = CONTEXT_FREE;
      end

      // a build that never saw build_done ends when the next one starts
      if (context_start[c] && state_reg[c] == CONTEXT_BUILDING) begin
        state_next[c] = CONTEXT_ENDED;
      end

      if (allocate_at[c] && allocate_context == c[CONTEXT_W-1:0]) begin
        state_next[c] = CONTEXT_BUILDING;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        state_reg[c]    <= CONTEXT_FREE;
        frame_reg[c]    <= 32'd0;
        stale_reg[c]    <= {FH_ALLOCS{1'b0}};
        linked_reg[c]   <= {FH_ALLOCS{1'b0}};
        timed_out_reg[c] <= {FH_ALLOCS{1'b0}};
        older_reg[c]    <= {CONTEXTS{1'b0}};
        exposure_reg[c] <= {EXPOSURE_W{1'b0}};
      end
      building_valid_reg   <= 1'b0;
      building_context_reg <= {CONTEXT_W{1'b0}};
    end else begin
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        state_reg[c] <= state_next[c];

        if (allocate_at[c] && allocate_context == c[CONTEXT_W-1:0]) begin
          frame_reg[c]     <= build_frame;
          stale_reg[c]     <= {FH_ALLOCS{1'b0}};
          linked_reg[c]    <= {FH_ALLOCS{1'b0}};
          timed_out_reg[c] <= {FH_ALLOCS{1'b0}};
        end else begin
          if (timeout_valid && exposure_reg[c] == timeout_slot) begin
            timed_out_reg[c] <= timed_out_reg[c] | (linked_reg[c] & timeout_entries);
          end
          stale_reg[c] <= stale_reg[c] | generation_flush;
          for (i = 0; i < FH_ALLOCS; i = i + 1) begin
            if (take_valid && take_link && take_context == c[CONTEXT_W-1:0] && take_select[i]) begin
              linked_reg[c][i] <= 1'b1;
            end
          end
          if (link_valid && link_context == c[CONTEXT_W-1:0]) begin
            linked_reg[c] <= linked_reg[c] | link_select;
          end
        end

        if (take_valid && take_link && take_context == c[CONTEXT_W-1:0]) begin
          exposure_reg[c] <= take_exposure;
        end else if (link_valid && link_context == c[CONTEXT_W-1:0]) begin
          exposure_reg[c] <= link_exposure;
        end

        // allocation order, so that two builds of one frame after a resync
        // can be told apart
        if (allocate_at[c] && allocate_context == c[CONTEXT_W-1:0]) begin
          older_reg[c] <= {CONTEXTS{1'b0}};
        end else if (allocate_at[c]) begin
          older_reg[c][allocate_context] <= 1'b1;
        end
      end

      if (build_start[0]) begin
        building_valid_reg   <= allocate;
        building_context_reg <= allocate_context;
      end else if (build_done) begin
        building_valid_reg <= 1'b0;
      end
    end
  end

  // SCHEDULED TOTALS
  // Only the building context takes scheduled bytes, so each context has one
  // adder, fed through the entry's one-hot select. The sum is written back in
  // the cycle it is read, so pulses of one entry can come back to back. A take
  // or a release empties a total while a scheduled pulse of the same cycle
  // still lands, so no byte is lost when a repeated list links an entry of a
  // build in progress.
  reg [CONTEXTS-1:0] building_select_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      building_select_reg <= {CONTEXTS{1'b0}};
    end else begin
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        if (context_start[c]) begin
          building_select_reg[c] <= allocate_at[c] && allocate_context == c[CONTEXT_W-1:0];
        end else if (build_done) begin
          building_select_reg[c] <= 1'b0;
        end
      end
    end
  end

  genvar gc, gi;
  generate
    for (gc = 0; gc < CONTEXTS; gc = gc + 1) begin : context_totals
      localparam [CONTEXT_W-1:0] CONTEXT_ID = gc;

      wire [FH_ALLOCS-1:0] add_select = scheduled_select & {FH_ALLOCS{building_select_reg[gc]}};
      wire release_here = release_valid && release_context == CONTEXT_ID;
      wire [ROW_W-1:0] row;
      reg [FRAME_BYTES_W-1:0] picked;

      always @* begin
        picked = {FRAME_BYTES_W{1'b0}};
        for (i = 0; i < FH_ALLOCS; i = i + 1) begin
          picked = picked | (row[i*FRAME_BYTES_W+:FRAME_BYTES_W] & {FRAME_BYTES_W{add_select[i]}});
        end
      end

      wire [FRAME_BYTES_W-1:0] sum = picked + scheduled_bytes;

      for (gi = 0; gi < FH_ALLOCS; gi = gi + 1) begin : entry_total
        reg [FRAME_BYTES_W-1:0] total_reg;

        wire empty = (take_valid && take_context == CONTEXT_ID && take_select[gi]) || release_here;

        always @(posedge clk) begin
          if (!rst_n) begin
            total_reg <= {FRAME_BYTES_W{1'b0}};
          end else if (add_select[gi]) begin
            total_reg <= empty ? scheduled_bytes : sum;
          end else if (empty) begin
            total_reg <= {FRAME_BYTES_W{1'b0}};
          end
        end

        assign row[gi*FRAME_BYTES_W+:FRAME_BYTES_W] = total_reg;
      end

      assign scheduled_totals[gc*ROW_W+:ROW_W] = row;
    end
  endgenerate

  // TAKE AND RELEASE VIEWS
  // Context rows at power-of-two strides, so that a take and the release
  // pick read them through plain multiplexers.
  wire [CONTEXT_SPAN*ROW_W-1:0] total_rows;
  wire [CONTEXT_SPAN*FH_ALLOCS-1:0] stale_rows;

  generate
    for (gc = 0; gc < CONTEXT_SPAN; gc = gc + 1) begin : padded_context
      if (gc < CONTEXTS) begin : held
        assign total_rows[gc*ROW_W+:ROW_W] = scheduled_totals[gc*ROW_W+:ROW_W];
        assign stale_rows[gc*FH_ALLOCS+:FH_ALLOCS] = stale_reg[gc];
      end else begin : empty
        assign total_rows[gc*ROW_W+:ROW_W] = {ROW_W{1'b0}};
        assign stale_rows[gc*FH_ALLOCS+:FH_ALLOCS] = {FH_ALLOCS{1'b0}};
      end
    end
  endgenerate

  wire [ROW_W-1:0] take_row = total_rows[take_context*ROW_W+:ROW_W];
  wire [FH_ALLOCS-1:0] take_stale_row = stale_rows[take_context*FH_ALLOCS+:FH_ALLOCS];

  always @* begin
    take_bytes = {FRAME_BYTES_W{1'b0}};
    for (i = 0; i < FH_ALLOCS; i = i + 1) begin
      take_bytes = take_bytes | (take_row[i*FRAME_BYTES_W+:FRAME_BYTES_W] &
          {FRAME_BYTES_W{take_select[i]}});
    end
    take_stale = |(take_stale_row & take_select);
  end

  // RELEASE VIEWS
  // Every view of the context to release is registered a cycle ahead, so the
  // release acts on registers alone. release_pick is first decoded into a
  // registered one-hot select, with one copy per entry, and the views are
  // taken through it in the next cycle. A release therefore waits a cycle
  // after the pick moves to another context, and a cycle after any change
  // to the picked context while the pick is taken again. Of the scheduled
  // pulses, only the last one of a build that has just ended can reach a
  // context held for a release.
  (* keep *)
  reg [CONTEXTS*FH_ALLOCS-1:0] pick_select_reg;  // context c entry i at c * FH_ALLOCS + i
  (* keep *) reg [CONTEXTS-1:0] pick_exposure_select_reg;
  reg pick_moved_reg;
  reg [ROW_W-1:0] pick_bytes_reg;
  reg [FH_ALLOCS-1:0] pick_stale_reg;
  reg [FH_ALLOCS-1:0] pick_linked_reg;
  reg [EXPOSURE_W-1:0] pick_exposure_reg;
  (* keep *) reg [EXPOSURE_SLOTS*FH_ALLOCS-1:0] pick_slot_select_reg;
  reg pick_behind_reg;

  wire pick_changed = (scheduled_valid && building_valid_reg && building_context_reg == release_pick) ||
      (take_valid && take_context == release_pick) || (|generation_flush) || timeout_valid ||
      build_start[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_behind_reg <= 1'b0;
      pick_moved_reg  <= 1'b0;
    end else begin
      pick_behind_reg <= pick_changed;
      pick_moved_reg  <= release_pick != release_context;
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      for (i = 0; i < FH_ALLOCS; i = i + 1) begin
        pick_select_reg[c*FH_ALLOCS+i] <= release_pick == c[CONTEXT_W-1:0];
      end
      pick_exposure_select_reg[c] <= release_pick == c[CONTEXT_W-1:0];
    end
  end

  reg [ROW_W-1:0] pick_bytes_next;
  reg [FH_ALLOCS-1:0] pick_stale_next;
  reg [FH_ALLOCS-1:0] pick_linked_next;
  reg [EXPOSURE_W-1:0] pick_exposure_next;
  reg [EXPOSURE_SLOTS*FH_ALLOCS-1:0] pick_slot_select_next;

  always @* begin
    pick_bytes_next    = {ROW_W{1'b0}};
    pick_stale_next    = {FH_ALLOCS{1'b0}};
    pick_linked_next   = {FH_ALLOCS{1'b0}};
    pick_exposure_next = {EXPOSURE_W{1'b0}};
    pick_slot_select_next = {(EXPOSURE_SLOTS * FH_ALLOCS) {1'b0}};
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      for (i = 0; i < FH_ALLOCS; i = i + 1) begin
        if (pick_select_reg[c*FH_ALLOCS+i]) begin
          pick_bytes_next[i*FRAME_BYTES_W+:FRAME_BYTES_W] =
              pick_bytes_next[i*FRAME_BYTES_W+:FRAME_BYTES_W] |
              scheduled_totals[(c*FH_ALLOCS+i)*FRAME_BYTES_W+:FRAME_BYTES_W];
          pick_stale_next[i] = pick_stale_next[i] | stale_reg[c][i] | timed_out_reg[c][i];
          pick_linked_next[i] = pick_linked_next[i] | linked_reg[c][i];
          for (s = 0; s < EXPOSURE_SLOTS; s = s + 1) begin
            if (exposure_reg[c] == s[EXPOSURE_W-1:0]) begin
              pick_slot_select_next[s*FH_ALLOCS+i] = 1'b1;
            end
          end
        end
      end
      if (pick_exposure_select_reg[c]) begin
        pick_exposure_next = pick_exposure_next | exposure_reg[c];
      end
    end
  end

  always @(posedge clk) begin
    pick_bytes_reg    <= pick_bytes_next;
    pick_stale_reg    <= pick_stale_next;
    pick_linked_reg   <= pick_linked_next;
    pick_exposure_reg <= pick_exposure_next;
    pick_slot_select_reg <= pick_slot_select_next;
  end

  assign release_bytes = pick_bytes_reg;
  assign release_exposure_select = pick_slot_select_reg;
  assign release_wait = pick_behind_reg | pick_moved_reg;

  always @* begin
    release_stale    = pick_stale_reg;
    release_linked   = pick_linked_reg;
    release_exposure = pick_exposure_reg;
  end

  // TAG BYTES
  wire [TAG_ADDRESS_W-1:0] tag_address = {read_index[ENTRY_W-1:0], read_slot[TAG_SLOT_W-1:0]};
  wire [TABLE_ADDRESS_W-1:0] write_address = {
    building_context_reg, scheduled_index[ENTRY_W-1:0], scheduled_slot[TAG_SLOT_W-1:0]
  };
  wire [TABLE_ADDRESS_W-1:0] read_address = {read_context, tag_address};
  wire [FRAME_BYTES_W-1:0] context_data;

  dsc_ram_1r1w #(
      .WIDTH(FRAME_BYTES_W),
      .DEPTH(TABLE_DEPTH)
  ) u_tag_bytes (
      .clk          (clk),
      .read_enable  (rst_n & read_enable & ~read_last),
      .read_address (read_address),
      .read_data    (context_data),
      .write_enable (rst_n & scheduled_valid & building_valid_reg),
      .write_address(write_address),
      .write_data   (scheduled_bytes)
  );

  // LAST LIST CAPS
  // The tag bytes of every record of a list from a build are copied here as
  // they are read, so a repeated list keeps its caps whatever happens to the
  // contexts. The copy is registered once more on its way in, and the list
  // end lies between the last copy and the first read of a repeated list.
  reg [1:0] context_read_pipe_reg;
  reg [1:0] last_read_pipe_reg;
  reg [1:0] keep_pipe_reg;
  reg [TAG_ADDRESS_W-1:0] keep_address_reg[0:1];
  reg keep_write_reg;
  reg [TAG_ADDRESS_W-1:0] keep_write_address_reg;
  reg [FRAME_BYTES_W-1:0] keep_write_data_reg;
  reg last_valid_reg;
  wire [FRAME_BYTES_W-1:0] last_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      context_read_pipe_reg <= 2'b00;
      last_read_pipe_reg    <= 2'b00;
      keep_pipe_reg         <= 2'b00;
      keep_write_reg        <= 1'b0;
      last_valid_reg        <= 1'b0;
    end else begin
      context_read_pipe_reg <= {context_read_pipe_reg[0], read_enable & ~read_last};
      last_read_pipe_reg    <= {last_read_pipe_reg[0], read_enable & read_last};
      keep_pipe_reg         <= {keep_pipe_reg[0], keep_enable};
      keep_write_reg        <= keep_pipe_reg[1];
      if (last_clear) begin
        last_valid_reg <= 1'b0;
      end else if (keep_enable) begin
        last_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    keep_address_reg[0]    <= tag_address;
    keep_address_reg[1]    <= keep_address_reg[0];
    keep_write_address_reg <= keep_address_reg[1];
    keep_write_data_reg    <= context_read_pipe_reg[1] ? context_data : {FRAME_BYTES_W{1'b0}};
  end

  dsc_ram_1r1w #(
      .WIDTH(FRAME_BYTES_W),
      .DEPTH(LAST_DEPTH)
  ) u_last_bytes (
      .clk          (clk),
      .read_enable  (rst_n & read_enable & read_last),
      .read_address (tag_address),
      .read_data    (last_data),
      .write_enable (rst_n & keep_write_reg),
      .write_address(keep_write_address_reg),
      .write_data   (keep_write_data_reg)
  );

  assign read_data = last_read_pipe_reg[1] ? last_data : context_data;

  // OUTPUTS
  generate
    for (gc = 0; gc < CONTEXTS; gc = gc + 1) begin : context_view
      assign context_state[gc*STATE_W+:STATE_W] = state_reg[gc];
      assign context_frame[gc*FRAME_W+:FRAME_W] = frame_reg[gc];
      assign context_exposure[gc*EXPOSURE_W+:EXPOSURE_W] = exposure_reg[gc];
      assign context_older[gc*CONTEXTS+:CONTEXTS] = older_reg[gc];
    end
  endgenerate

  assign last_valid     = last_valid_reg;
  assign building_valid = building_valid_reg;
  assign building_context = building_context_reg;

endmodule
