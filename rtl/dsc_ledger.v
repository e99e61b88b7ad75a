// Regrant ledger: byte accounts per fronthaul entry, exposure matching and regrant within a bound.

`include "dsc_widths.vh"
`include "dsc_ledger_widths.vh"

module dsc_ledger #(
    parameter integer FH_ALLOCS = 32,
    parameter integer MAX_SPLITS = 16,
    parameter integer OUTCOME_FRAMES = 4,
    parameter integer CONTEXTS = 6,
    parameter integer QUEUE_DEPTH = 16,
    parameter integer RUN_COPIES = 4
) (
    input wire clk,
    input wire rst_n,

    output wire init_done_ledger,

    // Build and frame sequence
    input wire [RUN_COPIES-1:0] running,  // copies, one per group of entries
    input wire [CONTEXTS:0] build_start,  // copies, the first for control and one per context
    input wire [`DSC_FRAME_W-1:0] build_frame,
    input wire build_done,
    input wire strobe_event,
    input wire [`DSC_FRAME_W-1:0] strobe_frame,
    input wire switch_grant,

    // Configuration
    input wire [FH_ALLOCS*`DSC_REGRANT_W-1:0] cfg_fh_regrant_bound,
    input wire [               FH_ALLOCS-1:0] cfg_fh_flush,

    // Byte events
    input wire                           ledger_report_valid,
    input wire [    `DSC_FH_INDEX_W-1:0] ledger_report_index,
    input wire [`DSC_REPORT_BYTES_W-1:0] ledger_report_bytes,
    input wire                           ledger_flush_valid,
    input wire [    `DSC_FH_INDEX_W-1:0] ledger_flush_index,
    input wire [       `DSC_BYTES_W-1:0] ledger_flush_bytes,
    input wire                           splitter_carry_valid,
    input wire [    `DSC_FH_INDEX_W-1:0] splitter_carry_index,
    input wire [       `DSC_BYTES_W-1:0] splitter_carry_bytes,
    input wire                           packer_carry_valid,
    input wire [    `DSC_FH_INDEX_W-1:0] packer_carry_index,
    input wire [       `DSC_BYTES_W-1:0] packer_carry_bytes,
    input wire                           scheduled_valid,
    input wire [    `DSC_FH_INDEX_W-1:0] scheduled_index,
    input wire [        `DSC_SLOT_W-1:0] scheduled_slot,
    input wire [       `DSC_BYTES_W-1:0] scheduled_bytes,

    // Lists sent
    input  wire                          sent_valid,
    input  wire [      `DSC_FRAME_W-1:0] sent_frame,
    input  wire [        `DSC_TAG_W-1:0] sent_tag,
    input  wire [      `DSC_FLAGS_W-1:0] sent_flags,
    input  wire                          list_done,
    input  wire [      `DSC_FRAME_W-1:0] list_frame,
    input  wire [`DSC_LIST_SOURCE_W-1:0] list_source,
    input  wire                          build_discard,
    output wire                          sent_ready,

    // Outcomes
    input wire                      outcome_valid,
    input wire [  `DSC_INDEX_W-1:0] outcome_index,
    input wire [`DSC_TAG_SUB_W-1:0] outcome_slot,
    input wire [  `DSC_FRAME_W-1:0] outcome_frame,
    input wire                      outcome_received,
    input wire [   `DSC_WORD_W-1:0] outcome_used,

    output wire [FH_ALLOCS*`DSC_BYTES_W-1:0] regrant_bytes,

    // Counter readout
    input  wire                       readout_request,
    input  wire [`DSC_APB_ADDR_W-1:0] readout_address,
    output wire                       readout_ack,
    output wire [`DSC_APB_DATA_W-1:0] readout_data,

    output wire [`DSC_EVENT_COUNT-1:0] event_ledger
);

  `include "dsc_defs.vh"

  // SIZES
  localparam integer SLOTS = OUTCOME_FRAMES + 1;
  localparam integer SLOT_INDEX_W = $clog2(SLOTS);
  localparam integer CONTEXT_W = $clog2(CONTEXTS);
  localparam integer FRAME_BYTES_W = `DSC_LEDGER_FRAME_BYTES_W;
  localparam integer HALF_W = BYTES_W / 2;
  localparam integer READOUT_ENTRIES = 32;
  localparam integer STATE_W = `DSC_LEDGER_STATE_W;
  localparam integer PAGE_W = 7;
  localparam integer PAGE_LSB = 9;
  localparam integer ENTRY_LSB = 4;
  localparam integer FIELD_W = 2;
  localparam integer FIELD_LSB = 2;
  localparam [PAGE_W-1:0] LEDGER_PAGE = 7'h06;  // 0x0C00 to 0x0DFF

  // READOUT FIELDS
  localparam [FIELD_W-1:0] FIELD_REPORTED = 2'd0;
  localparam [FIELD_W-1:0] FIELD_DELIVERED = 2'd1;
  localparam [FIELD_W-1:0] FIELD_FLUSHED = 2'd2;

  // Bytes in banks, carries and spills are held by the predictor, splitter and
  // packer. The ledger holds only its own places (scheduled, exposed, backlog)
  // and sees the rest as REPORTED less its places, DELIVERED and FLUSHED, so the
  // carry pulses are not needed here.
  wire unused_inputs = &{
    1'b0,
    splitter_carry_valid,
    splitter_carry_index,
    splitter_carry_bytes,
    packer_carry_valid,
    packer_carry_index,
    packer_carry_bytes,
    scheduled_bytes[BYTES_W-1:FRAME_BYTES_W],
    readout_address[FIELD_LSB-1:0]
  };

  // INPUT REGISTERS
  // Entry indexes are decoded to one-hot selects ahead of their registers.
  wire [FH_ALLOCS-1:0] report_entry;
  wire [FH_ALLOCS-1:0] bank_flush_entry;
  wire [FH_ALLOCS-1:0] scheduled_entry;

  genvar gi;
  generate
    for (gi = 0; gi < FH_ALLOCS; gi = gi + 1) begin : entry_decode
      assign report_entry[gi] = ledger_report_valid && ledger_report_index == gi;
      assign bank_flush_entry[gi] = ledger_flush_valid && ledger_flush_index == gi;
      assign scheduled_entry[gi] = scheduled_valid && scheduled_index == gi;
    end
  endgenerate

  reg [FH_ALLOCS-1:0] report_select_reg;
  reg [REPORT_BYTES_W-1:0] report_bytes_reg;
  reg [FH_ALLOCS-1:0] bank_flush_select_reg;
  reg [BYTES_W-1:0] bank_flush_bytes_reg;
  reg scheduled_valid_reg;
  reg [FH_INDEX_W-1:0] scheduled_index_reg;
  reg [FH_ALLOCS-1:0] scheduled_select_reg;
  reg [SLOT_W-1:0] scheduled_slot_reg;
  reg [FRAME_BYTES_W-1:0] scheduled_bytes_reg;
  reg [FRAME_W-1:0] current_frame_reg;
  reg init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      report_select_reg     <= {FH_ALLOCS{1'b0}};
      bank_flush_select_reg <= {FH_ALLOCS{1'b0}};
      scheduled_valid_reg   <= 1'b0;
      scheduled_select_reg  <= {FH_ALLOCS{1'b0}};
      current_frame_reg     <= 32'd0;
      init_done_reg         <= 1'b0;
    end else begin
      report_select_reg     <= report_entry;
      bank_flush_select_reg <= bank_flush_entry;
      scheduled_valid_reg   <= scheduled_valid;
      scheduled_select_reg  <= scheduled_entry;
      init_done_reg         <= 1'b1;
      if (strobe_event) begin
        current_frame_reg <= strobe_frame;
      end
    end
  end

  always @(posedge clk) begin
    report_bytes_reg     <= ledger_report_bytes;
    bank_flush_bytes_reg <= ledger_flush_bytes;
    scheduled_index_reg  <= scheduled_index;
    scheduled_slot_reg   <= scheduled_slot;
    scheduled_bytes_reg  <= scheduled_bytes[FRAME_BYTES_W-1:0];
  end

  // A commit while the block is stopped flushes with no switch_grant, so the
  // flush pulses are taken on their own.
  wire [                       FH_ALLOCS-1:0] generation_flush = cfg_fh_flush;
  wire                                        unused_switch_grant = switch_grant;
  wire                                        backlog_flush;
  wire                                        accounts_busy;

  // EXPOSURE WIRES
  wire                                        list_open;
  wire [                    SLOT_INDEX_W-1:0] list_slot;
  wire                                        allocate_valid;
  wire [                    SLOT_INDEX_W-1:0] allocate_slot;
  wire [                         FRAME_W-1:0] allocate_frame;
  wire                                        closing_valid;
  wire [                    SLOT_INDEX_W-1:0] closing_slot;
  wire                                        first_valid;
  wire [                    SLOT_INDEX_W-1:0] first_slot;
  wire [                       FH_ALLOCS-1:0] first_select;
  wire [                   FRAME_BYTES_W-1:0] first_bytes;
  wire                                        first_stale;
  wire                                        copy_valid;
  wire [                    SLOT_INDEX_W-1:0] copy_slot;
  wire [                      FH_INDEX_W-1:0] copy_index;
  wire [                          SLOT_W-1:0] copy_tag;
  wire [                   FRAME_BYTES_W-1:0] copy_bytes;
  wire                                        add_valid;
  wire [                 SLOTS*FH_ALLOCS-1:0] add_select;
  wire                                        add_live;
  wire [                       FH_ALLOCS-1:0] add_mask;
  wire [         FH_ALLOCS*FRAME_BYTES_W-1:0] add_bytes;
  wire [                       FH_ALLOCS-1:0] add_stale;
  wire                                        check_valid;
  wire [                    SLOT_INDEX_W-1:0] check_slot;
  wire                                        close_valid;
  wire [                    SLOT_INDEX_W-1:0] close_slot;
  wire [                           SLOTS-1:0] slot_valid;
  wire [                   SLOTS*FRAME_W-1:0] slot_frame;
  wire [                           SLOTS-1:0] slot_closing;
  wire [         FH_ALLOCS*FRAME_BYTES_W-1:0] exposure_backlog;
  wire [         FH_ALLOCS*FRAME_BYTES_W-1:0] exposure_flush;
  wire [                       FH_ALLOCS-1:0] timeout_mask;
  wire                                        delivered_valid;
  wire [                       FH_ALLOCS-1:0] delivered_select;
  wire [                      FH_INDEX_W-1:0] delivered_index;
  wire [                   FRAME_BYTES_W-1:0] delivered_bytes;
  wire                                        closed_valid;
  wire [                      FH_INDEX_W-1:0] closed_index;
  wire [                   FRAME_BYTES_W-1:0] closed_bytes;
  wire                                        closed_flush;
  wire                                        event_duplicate;
  wire                                        event_stale;
  wire                                        event_unknown;
  wire                                        outcome_busy;
  wire [                           SLOTS-1:0] outcome_slot_busy;
  wire                                        commit_valid;
  wire [                    SLOT_INDEX_W-1:0] commit_slot;
  wire [                       FH_ALLOCS-1:0] commit_select;
  wire [   SLOTS*FH_ALLOCS*FRAME_BYTES_W-1:0] exposure_remaining;
  wire [                 SLOTS*FH_ALLOCS-1:0] exposure_open;

  // BUILD CONTEXTS
  wire                                        take_valid;
  wire [                       CONTEXT_W-1:0] take_context;
  wire [                       FH_ALLOCS-1:0] take_select;
  wire                                        take_link;
  wire [                    SLOT_INDEX_W-1:0] take_exposure;
  wire [                   FRAME_BYTES_W-1:0] take_bytes;
  wire                                        take_stale;
  wire                                        release_valid;
  wire [                       CONTEXT_W-1:0] release_context;
  wire [                       CONTEXT_W-1:0] release_pick;
  wire                                        release_wait;
  wire [         FH_ALLOCS*FRAME_BYTES_W-1:0] release_bytes;
  wire [                       FH_ALLOCS-1:0] release_stale;
  wire [                       FH_ALLOCS-1:0] release_linked;
  wire [                    SLOT_INDEX_W-1:0] release_exposure;
  wire [                 SLOTS*FH_ALLOCS-1:0] release_exposure_select;
  wire                                        defer_valid;
  wire [                       CONTEXT_W-1:0] defer_context;
  wire [                CONTEXTS*STATE_W-1:0] context_state;
  wire [                CONTEXTS*FRAME_W-1:0] context_frame;
  wire [           CONTEXTS*SLOT_INDEX_W-1:0] context_exposure;
  wire [               CONTEXTS*CONTEXTS-1:0] context_older;
  wire                                        last_valid;
  wire                                        read_last;
  wire                                        keep_enable;
  wire                                        last_clear;
  wire                                        building_valid;
  wire                                        read_enable;
  wire [                       CONTEXT_W-1:0] read_context;
  wire [                      FH_INDEX_W-1:0] read_index;
  wire [                          SLOT_W-1:0] read_slot;
  wire [                   FRAME_BYTES_W-1:0] read_data;
  wire [CONTEXTS*FH_ALLOCS*FRAME_BYTES_W-1:0] scheduled_totals;

  dsc_ledger_builds #(
      .FH_ALLOCS     (FH_ALLOCS),
      .MAX_SPLITS    (MAX_SPLITS),
      .CONTEXTS      (CONTEXTS),
      .EXPOSURE_SLOTS(SLOTS)
  ) u_builds (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .build_start            (build_start),
      .build_frame            (build_frame),
      .build_done             (build_done),
      .generation_flush       (generation_flush),
      .scheduled_valid        (scheduled_valid_reg),
      .scheduled_index        (scheduled_index_reg),
      .scheduled_select       (scheduled_select_reg),
      .scheduled_slot         (scheduled_slot_reg),
      .scheduled_bytes        (scheduled_bytes_reg),
      .take_valid             (take_valid),
      .take_context           (take_context),
      .take_select            (take_select),
      .take_link              (take_link),
      .take_exposure          (take_exposure),
      .take_bytes             (take_bytes),
      .take_stale             (take_stale),
      .release_valid          (release_valid),
      .release_context        (release_context),
      .release_pick           (release_pick),
      .release_wait           (release_wait),
      .release_bytes          (release_bytes),
      .release_stale          (release_stale),
      .release_linked         (release_linked),
      .release_exposure       (release_exposure),
      .release_exposure_select(release_exposure_select),
      .defer_valid            (defer_valid),
      .defer_context          (defer_context),
      .timeout_valid          (close_valid),
      .timeout_slot           (close_slot),
      .timeout_entries        (timeout_mask),
      .context_state          (context_state),
      .context_frame          (context_frame),
      .context_exposure       (context_exposure),
      .context_older          (context_older),
      .building_valid         (building_valid),
      .read_enable            (read_enable),
      .read_last              (read_last),
      .read_context           (read_context),
      .read_index             (read_index),
      .read_slot              (read_slot),
      .read_data              (read_data),
      .keep_enable            (keep_enable),
      .last_clear             (last_clear),
      .last_valid             (last_valid),
      .scheduled_totals       (scheduled_totals)
  );

  // EXPOSURE AND OUTCOMES
  dsc_ledger_exposure #(
      .FH_ALLOCS     (FH_ALLOCS),
      .MAX_SPLITS    (MAX_SPLITS),
      .OUTCOME_FRAMES(OUTCOME_FRAMES)
  ) u_exposure (
      .clk              (clk),
      .rst_n            (rst_n),
      .outcome_valid    (outcome_valid),
      .outcome_index    (outcome_index),
      .outcome_slot     (outcome_slot),
      .outcome_frame    (outcome_frame),
      .outcome_received (outcome_received),
      .outcome_used     (outcome_used),
      .current_frame    (current_frame_reg),
      .generation_flush (generation_flush),
      .list_open        (list_open),
      .list_slot        (list_slot),
      .allocate_valid   (allocate_valid),
      .allocate_slot    (allocate_slot),
      .allocate_frame   (allocate_frame),
      .closing_valid    (closing_valid),
      .closing_slot     (closing_slot),
      .first_valid      (first_valid),
      .first_slot       (first_slot),
      .first_select     (first_select),
      .first_bytes      (first_bytes),
      .first_stale      (first_stale),
      .copy_valid       (copy_valid),
      .copy_slot        (copy_slot),
      .copy_index       (copy_index),
      .copy_tag         (copy_tag),
      .copy_bytes       (copy_bytes),
      .add_valid        (add_valid),
      .add_select       (add_select),
      .add_live         (add_live),
      .add_mask         (add_mask),
      .add_bytes        (add_bytes),
      .add_stale        (add_stale),
      .check_valid      (check_valid),
      .check_slot       (check_slot),
      .close_valid      (close_valid),
      .close_slot       (close_slot),
      .slot_valid       (slot_valid),
      .slot_frame       (slot_frame),
      .slot_closing     (slot_closing),
      .move_backlog     (exposure_backlog),
      .move_flush       (exposure_flush),
      .timeout_mask     (timeout_mask),
      .delivered_valid  (delivered_valid),
      .delivered_index  (delivered_index),
      .delivered_select (delivered_select),
      .delivered_bytes  (delivered_bytes),
      .closed_valid     (closed_valid),
      .closed_index     (closed_index),
      .closed_bytes     (closed_bytes),
      .closed_flush     (closed_flush),
      .event_duplicate  (event_duplicate),
      .event_stale      (event_stale),
      .event_unknown    (event_unknown),
      .outcome_busy     (outcome_busy),
      .outcome_slot_busy(outcome_slot_busy),
      .commit_valid     (commit_valid),
      .commit_slot      (commit_slot),
      .commit_select    (commit_select),
      .remaining        (exposure_remaining),
      .open             (exposure_open)
  );

  // LIST SEQUENCING
  wire [FH_ALLOCS*FRAME_BYTES_W-1:0] control_backlog;
  wire [FH_ALLOCS*FRAME_BYTES_W-1:0] control_flush;
  wire                               event_timeout;
  wire                               queue_overflow;

  dsc_ledger_control #(
      .FH_ALLOCS     (FH_ALLOCS),
      .MAX_SPLITS    (MAX_SPLITS),
      .OUTCOME_FRAMES(OUTCOME_FRAMES),
      .CONTEXTS      (CONTEXTS),
      .QUEUE_DEPTH   (QUEUE_DEPTH)
  ) u_control (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sent_valid             (sent_valid),
      .sent_frame             (sent_frame),
      .sent_tag               (sent_tag),
      .sent_flags             (sent_flags),
      .list_done              (list_done),
      .list_frame             (list_frame),
      .list_source            (list_source),
      .build_discard          (build_discard),
      .sent_ready             (sent_ready),
      .strobe_event           (strobe_event),
      .strobe_frame           (strobe_frame),
      .running                (running[0]),
      .accounts_busy          (accounts_busy),
      .backlog_flush          (backlog_flush),
      .context_state          (context_state),
      .context_frame          (context_frame),
      .context_exposure       (context_exposure),
      .context_older          (context_older),
      .last_valid             (last_valid),
      .take_valid             (take_valid),
      .take_context           (take_context),
      .take_select            (take_select),
      .take_link              (take_link),
      .take_exposure          (take_exposure),
      .take_bytes             (take_bytes),
      .take_stale             (take_stale),
      .release_valid          (release_valid),
      .release_context        (release_context),
      .release_pick           (release_pick),
      .release_wait           (release_wait),
      .release_bytes          (release_bytes),
      .release_stale          (release_stale),
      .release_linked         (release_linked),
      .release_exposure       (release_exposure),
      .release_exposure_select(release_exposure_select),
      .defer_valid            (defer_valid),
      .defer_context          (defer_context),
      .read_enable            (read_enable),
      .read_last              (read_last),
      .read_context           (read_context),
      .read_index             (read_index),
      .read_slot              (read_slot),
      .read_data              (read_data),
      .keep_enable            (keep_enable),
      .last_clear             (last_clear),
      .slot_valid             (slot_valid),
      .slot_frame             (slot_frame),
      .slot_closing           (slot_closing),
      .outcome_busy           (outcome_busy),
      .outcome_slot_busy      (outcome_slot_busy),
      .commit_valid           (commit_valid),
      .commit_slot            (commit_slot),
      .commit_select          (commit_select),
      .timeout_mask           (timeout_mask),
      .list_open              (list_open),
      .list_slot              (list_slot),
      .allocate_valid         (allocate_valid),
      .allocate_slot          (allocate_slot),
      .allocate_frame         (allocate_frame),
      .closing_valid          (closing_valid),
      .closing_slot           (closing_slot),
      .first_valid            (first_valid),
      .first_slot             (first_slot),
      .first_select           (first_select),
      .first_bytes            (first_bytes),
      .first_stale            (first_stale),
      .copy_valid             (copy_valid),
      .copy_slot              (copy_slot),
      .copy_index             (copy_index),
      .copy_tag               (copy_tag),
      .copy_bytes             (copy_bytes),
      .add_valid              (add_valid),
      .add_select             (add_select),
      .add_live               (add_live),
      .add_mask               (add_mask),
      .add_bytes              (add_bytes),
      .add_stale              (add_stale),
      .check_valid            (check_valid),
      .check_slot             (check_slot),
      .close_valid            (close_valid),
      .close_slot             (close_slot),
      .move_backlog           (control_backlog),
      .move_flush             (control_flush),
      .event_timeout          (event_timeout),
      .queue_overflow         (queue_overflow)
  );

  // ACCOUNTS PER ENTRY
  // List steps and outcome closures are registered with their target before
  // the accounts add them, so every account adds registered operands only.
  // A generation flush acts on the backlog two cycles after its pulse, and
  // the backlog flush at the end of a stop one cycle after its pulse. List
  // steps wait in the cycle before the flush acts, and the time base keeps a
  // flush at least five cycles after the last outcome, so nothing is on its
  // way to the backlog when the flush acts. The generation flush is
  // registered once ahead of the wait to keep cfg_fh_flush off the list steps.
  wire [FH_ALLOCS*BYTES_W-1:0] reported_flat;
  wire [FH_ALLOCS*BYTES_W-1:0] delivered_flat;
  wire [FH_ALLOCS*BYTES_W-1:0] flushed_bank_flat;
  wire [FH_ALLOCS*BYTES_W-1:0] flushed_own_flat;
  wire [FH_ALLOCS*BYTES_W-1:0] backlog_flat;
  wire [FH_ALLOCS*2*FRAME_BYTES_W-1:0] moving_flat;  // to the backlog, then to the flushed count
  wire [FH_ALLOCS*2*FRAME_BYTES_W-1:0] closing_flat;

  // REGRANT STAGES
  // A regrant registers the backlog less the bound in the cycle after
  // build_start and writes both in the cycle after that. List steps wait in
  // the build_start cycle and the next, so the backlog does not move between
  // the two. The bound is read from a copy one cycle late, which holds the
  // new bound by then because the buses change only with switch_grant.
  reg [FH_ALLOCS*REGRANT_W-1:0] bound_reg;
  reg regrant_start_reg;
  reg [FH_ALLOCS-1:0] flush_pulse_reg;
  reg flush_wait_reg;

  always @(posedge clk) begin
    bound_reg <= cfg_fh_regrant_bound;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      regrant_start_reg <= 1'b0;
      flush_pulse_reg   <= {FH_ALLOCS{1'b0}};
      flush_wait_reg    <= 1'b0;
    end else begin
      regrant_start_reg <= build_start[0];
      flush_pulse_reg   <= generation_flush;
      flush_wait_reg    <= |generation_flush;
    end
  end

  assign accounts_busy = flush_wait_reg | build_start[0] | regrant_start_reg;

  // Reports, bank flushes and credits each reach one entry a cycle at most,
  // so each of these counts has one adder. The entry's count is read through
  // an AND-OR tree under its one-hot select and the sum is written back in
  // the same cycle.
  reg [BYTES_W-1:0] reported_picked;
  reg [BYTES_W-1:0] flushed_bank_picked;
  reg [BYTES_W-1:0] delivered_picked;
  integer e;

  always @* begin
    reported_picked     = {BYTES_W{1'b0}};
    flushed_bank_picked = {BYTES_W{1'b0}};
    delivered_picked    = {BYTES_W{1'b0}};
    for (e = 0; e < FH_ALLOCS; e = e + 1) begin
      reported_picked = reported_picked |
          (reported_flat[e*BYTES_W+:BYTES_W] & {BYTES_W{report_select_reg[e]}});
      flushed_bank_picked = flushed_bank_picked |
          (flushed_bank_flat[e*BYTES_W+:BYTES_W] & {BYTES_W{bank_flush_select_reg[e]}});
      delivered_picked = delivered_picked |
          (delivered_flat[e*BYTES_W+:BYTES_W] & {BYTES_W{delivered_select[e]}});
    end
  end

  wire [BYTES_W-1:0] reported_sum = reported_picked +
      {{(BYTES_W - REPORT_BYTES_W) {1'b0}}, report_bytes_reg};
  wire [BYTES_W-1:0] flushed_bank_sum = flushed_bank_picked + bank_flush_bytes_reg;
  wire [BYTES_W-1:0] delivered_sum = delivered_picked +
      {{(BYTES_W - FRAME_BYTES_W) {1'b0}}, delivered_bytes};

  generate
    for (gi = 0; gi < FH_ALLOCS; gi = gi + 1) begin : account
      reg [BYTES_W-1:0] reported_reg;
      reg [BYTES_W-1:0] delivered_reg;
      reg [BYTES_W-1:0] flushed_bank_reg;
      reg [BYTES_W-1:0] flushed_own_reg;
      reg [BYTES_W-1:0] backlog_reg;
      reg [BYTES_W-1:0] regrant_reg;

      reg [FRAME_BYTES_W-1:0] move_backlog_reg;
      reg [FRAME_BYTES_W-1:0] move_flush_reg;
      reg [FRAME_BYTES_W-1:0] closure_backlog_reg;
      reg [FRAME_BYTES_W-1:0] closure_flush_reg;
      reg flush_act_reg;
      (* keep *) reg [1:0] flush_own_act_reg;  // copies for the two halves of the flushed count
      (* keep *) reg regrant_write_reg;  // a copy per entry
      reg regrant_go_reg;  // not flushed in the first regrant cycle
      reg [BYTES_W-1:0] beyond_reg;
      (* keep *) reg under_backlog_reg;
      (* keep *) reg under_regrant_reg;

      wire report_hit = report_select_reg[gi];
      wire bank_hit = bank_flush_select_reg[gi];
      wire delivered_hit = delivered_valid && delivered_select[gi];
      wire closed_hit = closed_valid && delivered_select[gi];

      // A list step moves an entry's bytes one way only. While the block is
      // stopped nothing reaches the backlog, so those bytes are flushed.
      wire [FRAME_BYTES_W-1:0] list_backlog =
          exposure_backlog[gi*FRAME_BYTES_W+:FRAME_BYTES_W] |
          control_backlog[gi*FRAME_BYTES_W+:FRAME_BYTES_W];
      wire [FRAME_BYTES_W-1:0] list_flush =
          exposure_flush[gi*FRAME_BYTES_W+:FRAME_BYTES_W] |
          control_flush[gi*FRAME_BYTES_W+:FRAME_BYTES_W];
      wire running_here = running[gi*RUN_COPIES/FH_ALLOCS];
      wire closure_to_flush = closed_flush || !running_here;

      // moves and closures, registered by target
      always @(posedge clk) begin
        if (!rst_n) begin
          move_backlog_reg    <= {FRAME_BYTES_W{1'b0}};
          move_flush_reg      <= {FRAME_BYTES_W{1'b0}};
          closure_backlog_reg <= {FRAME_BYTES_W{1'b0}};
          closure_flush_reg   <= {FRAME_BYTES_W{1'b0}};
          flush_act_reg       <= 1'b0;
          flush_own_act_reg   <= 2'b00;
        end else begin
          move_backlog_reg <= running_here ? list_backlog : {FRAME_BYTES_W{1'b0}};
          move_flush_reg <= list_flush | (running_here ? {FRAME_BYTES_W{1'b0}} : list_backlog);
          closure_backlog_reg <= (closed_hit && !closure_to_flush) ? closed_bytes :
              {FRAME_BYTES_W{1'b0}};
          closure_flush_reg <= (closed_hit && closure_to_flush) ? closed_bytes :
              {FRAME_BYTES_W{1'b0}};
          flush_act_reg <= flush_pulse_reg[gi] | backlog_flush;
          flush_own_act_reg <= {2{flush_pulse_reg[gi] | backlog_flush}};
        end
      end

      // List steps wait in the cycle before a flush acts, so the move to the
      // flushed count is empty while the flush acts and the two can be ORed.
      wire [BYTES_W-1:0] flush_addend = {
        backlog_reg[BYTES_W-1:HALF_W] & {(BYTES_W - HALF_W) {flush_own_act_reg[1]}},
        backlog_reg[HALF_W-1:0] & {HALF_W{flush_own_act_reg[0]}}
      } | {{(BYTES_W - FRAME_BYTES_W) {1'b0}}, move_flush_reg};

      // Regrant difference in halves, with the high half formed for both
      // borrows of the low half, which keeps the carry chain short.
      wire [REGRANT_W-1:0] bound = bound_reg[gi*REGRANT_W+:REGRANT_W];
      wire [HALF_W:0] beyond_low = {1'b0, backlog_reg[HALF_W-1:0]} - {1'b0, bound[HALF_W-1:0]};
      wire [HALF_W:0] beyond_high_clear = {1'b0, backlog_reg[BYTES_W-1:HALF_W]} -
          {{(BYTES_W - REGRANT_W + 1) {1'b0}}, bound[REGRANT_W-1:HALF_W]};
      wire [HALF_W:0] beyond_high_borrow = {1'b0, backlog_reg[BYTES_W-1:HALF_W]} +
          {1'b1, {(BYTES_W - REGRANT_W) {1'b1}}, ~bound[REGRANT_W-1:HALF_W]};
      wire [HALF_W:0] beyond_high = beyond_low[HALF_W] ? beyond_high_borrow : beyond_high_clear;
      wire [BYTES_W:0] beyond_bound = {beyond_high, beyond_low[HALF_W-1:0]};

      always @(posedge clk) begin
        if (!rst_n) begin
          regrant_write_reg <= 1'b0;
          regrant_go_reg    <= 1'b0;
        end else begin
          regrant_write_reg <= regrant_start_reg;
          regrant_go_reg    <= regrant_start_reg & ~flush_act_reg;
        end
      end

      always @(posedge clk) begin
        beyond_reg        <= beyond_bound[BYTES_W-1:0];
        under_backlog_reg <= beyond_bound[BYTES_W];
        under_regrant_reg <= beyond_bound[BYTES_W];
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          reported_reg     <= {BYTES_W{1'b0}};
          delivered_reg    <= {BYTES_W{1'b0}};
          flushed_bank_reg <= {BYTES_W{1'b0}};
          flushed_own_reg  <= {BYTES_W{1'b0}};
          backlog_reg      <= {BYTES_W{1'b0}};
          regrant_reg      <= {BYTES_W{1'b0}};
        end else begin
          if (report_hit) begin
            reported_reg <= reported_sum;
          end
          if (bank_hit) begin
            flushed_bank_reg <= flushed_bank_sum;
          end
          if (delivered_hit) begin
            delivered_reg <= delivered_sum;
          end

          // three inputs, so one carry-save level ahead of the adder
          flushed_own_reg <= flushed_own_reg + flush_addend +
              {{(BYTES_W - FRAME_BYTES_W) {1'b0}}, closure_flush_reg};

          if (flush_act_reg) begin
            backlog_reg <= {BYTES_W{1'b0}};
          end else if (regrant_go_reg) begin
            backlog_reg <= under_backlog_reg ? {BYTES_W{1'b0}} : beyond_reg;
          end else begin
            backlog_reg <= backlog_reg + {{(BYTES_W - FRAME_BYTES_W) {1'b0}}, move_backlog_reg} +
                {{(BYTES_W - FRAME_BYTES_W) {1'b0}}, closure_backlog_reg};
          end

          // A flush that acts in either regrant cycle leaves nothing to regrant.
          if (regrant_write_reg) begin
            if (regrant_go_reg && !flush_act_reg) begin
              regrant_reg <= under_regrant_reg ? backlog_reg :
                  {{(BYTES_W - REGRANT_W) {1'b0}}, bound};
            end else begin
              regrant_reg <= {BYTES_W{1'b0}};
            end
          end
        end
      end

      assign reported_flat[gi*BYTES_W+:BYTES_W] = reported_reg;
      assign delivered_flat[gi*BYTES_W+:BYTES_W] = delivered_reg;
      assign flushed_bank_flat[gi*BYTES_W+:BYTES_W] = flushed_bank_reg;
      assign flushed_own_flat[gi*BYTES_W+:BYTES_W] = flushed_own_reg;
      assign backlog_flat[gi*BYTES_W+:BYTES_W] = backlog_reg;
      assign moving_flat[gi*2*FRAME_BYTES_W+:2*FRAME_BYTES_W] = {move_flush_reg, move_backlog_reg};
      assign closing_flat[gi*2*FRAME_BYTES_W+:2*FRAME_BYTES_W] = {
        closure_flush_reg, closure_backlog_reg
      };
      assign regrant_bytes[gi*BYTES_W+:BYTES_W] = regrant_reg;
    end
  endgenerate

  // COUNTER READOUT
  // The four counts of an entry are taken in one cycle. FLUSHED and
  // OUTSTANDING are then formed in halves over three more stages, so each
  // stage holds 16-bit additions only.
  reg                                  request_reg;
  reg  [               FH_INDEX_W-1:0] request_entry_reg;
  reg  [                  FIELD_W-1:0] request_field_reg;
  reg                                  sample_valid_reg;
  reg  [                  FIELD_W-1:0] sample_field_reg;
  reg  [                  BYTES_W-1:0] sample_reported_reg;
  reg  [                  BYTES_W-1:0] sample_delivered_reg;
  reg  [                  BYTES_W-1:0] sample_flushed_bank_reg;
  reg  [                  BYTES_W-1:0] sample_flushed_own_reg;
  reg                                  low_valid_reg;
  reg  [                  FIELD_W-1:0] low_field_reg;
  reg  [                  BYTES_W-1:0] low_reported_reg;
  reg  [                  BYTES_W-1:0] low_delivered_reg;
  reg  [                   HALF_W-1:0] low_bank_high_reg;
  reg  [                   HALF_W-1:0] low_own_high_reg;
  reg  [                     HALF_W:0] low_flushed_reg;  // carry on top
  reg  [                     HALF_W:0] low_left_reg;  // borrow on top
  reg                                  high_valid_reg;
  reg  [                  FIELD_W-1:0] high_field_reg;
  reg  [                  BYTES_W-1:0] high_reported_reg;
  reg  [                  BYTES_W-1:0] high_delivered_reg;
  reg  [                  BYTES_W-1:0] high_flushed_reg;
  reg  [                   HALF_W-1:0] high_left_reg;  // high half
  reg  [                     HALF_W:0] high_outstanding_reg;  // low half, borrow on top
  reg                                  ack_reg;
  reg  [                  BYTES_W-1:0] data_reg;

  // every readout address names one of 32 entries, those past FH_ALLOCS read 0
  wire [READOUT_ENTRIES*4*BYTES_W-1:0] counts;

  generate
    for (gi = 0; gi < READOUT_ENTRIES; gi = gi + 1) begin : readout_entry
      if (gi < FH_ALLOCS) begin : held
        assign counts[gi*4*BYTES_W+:4*BYTES_W] = {
          flushed_own_flat[gi*BYTES_W+:BYTES_W],
          flushed_bank_flat[gi*BYTES_W+:BYTES_W],
          delivered_flat[gi*BYTES_W+:BYTES_W],
          reported_flat[gi*BYTES_W+:BYTES_W]
        };
      end else begin : empty
        assign counts[gi*4*BYTES_W+:4*BYTES_W] = {(4 * BYTES_W) {1'b0}};
      end
    end
  endgenerate

  wire [4*BYTES_W-1:0] entry_counts = counts[request_entry_reg*4*BYTES_W+:4*BYTES_W];
  wire [BYTES_W-1:0] entry_reported = entry_counts[0+:BYTES_W];
  wire [BYTES_W-1:0] entry_delivered = entry_counts[BYTES_W+:BYTES_W];
  wire [BYTES_W-1:0] entry_flushed_bank = entry_counts[2*BYTES_W+:BYTES_W];
  wire [BYTES_W-1:0] entry_flushed_own = entry_counts[3*BYTES_W+:BYTES_W];

  // low halves
  wire [HALF_W:0] flushed_low = {1'b0, sample_flushed_bank_reg[HALF_W-1:0]} +
      {1'b0, sample_flushed_own_reg[HALF_W-1:0]};
  wire [HALF_W:0] left_low = {1'b0, sample_reported_reg[HALF_W-1:0]} -
      {1'b0, sample_delivered_reg[HALF_W-1:0]};

  // high halves of FLUSHED and REPORTED less DELIVERED, low half of OUTSTANDING
  wire [HALF_W-1:0] flushed_high = low_bank_high_reg + low_own_high_reg +
      {{(HALF_W - 1) {1'b0}}, low_flushed_reg[HALF_W]};
  wire [HALF_W-1:0] left_high = low_reported_reg[BYTES_W-1:HALF_W] -
      low_delivered_reg[BYTES_W-1:HALF_W] - {{(HALF_W - 1) {1'b0}}, low_left_reg[HALF_W]};
  wire [HALF_W:0] outstanding_low = {1'b0, low_left_reg[HALF_W-1:0]} -
      {1'b0, low_flushed_reg[HALF_W-1:0]};

  // high half of OUTSTANDING
  wire [HALF_W-1:0] outstanding_high = high_left_reg -
      high_flushed_reg[BYTES_W-1:HALF_W] - {{(HALF_W - 1) {1'b0}}, high_outstanding_reg[HALF_W]};

  reg [BYTES_W-1:0] answer;

  always @* begin
    case (high_field_reg)
      FIELD_REPORTED:  answer = high_reported_reg;
      FIELD_DELIVERED: answer = high_delivered_reg;
      FIELD_FLUSHED:   answer = high_flushed_reg;
      default:         answer = {outstanding_high, high_outstanding_reg[HALF_W-1:0]};
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      request_reg      <= 1'b0;
      sample_valid_reg <= 1'b0;
      low_valid_reg    <= 1'b0;
      high_valid_reg   <= 1'b0;
      ack_reg          <= 1'b0;
      data_reg         <= 32'd0;
    end else begin
      request_reg      <= readout_request && (readout_address[PAGE_LSB+:PAGE_W] == LEDGER_PAGE);
      sample_valid_reg <= request_reg;
      low_valid_reg    <= sample_valid_reg;
      high_valid_reg   <= low_valid_reg;
      ack_reg          <= high_valid_reg;
      if (high_valid_reg) begin
        data_reg <= answer;
      end
    end
  end

  always @(posedge clk) begin
    request_entry_reg       <= readout_address[ENTRY_LSB+:FH_INDEX_W];
    request_field_reg       <= readout_address[FIELD_LSB+:FIELD_W];
    sample_field_reg        <= request_field_reg;
    sample_reported_reg     <= entry_reported;
    sample_delivered_reg    <= entry_delivered;
    sample_flushed_bank_reg <= entry_flushed_bank;
    sample_flushed_own_reg  <= entry_flushed_own;
    low_field_reg           <= sample_field_reg;
    low_reported_reg        <= sample_reported_reg;
    low_delivered_reg       <= sample_delivered_reg;
    low_bank_high_reg       <= sample_flushed_bank_reg[BYTES_W-1:HALF_W];
    low_own_high_reg        <= sample_flushed_own_reg[BYTES_W-1:HALF_W];
    low_flushed_reg         <= flushed_low;
    low_left_reg            <= left_low;
    high_field_reg          <= low_field_reg;
    high_reported_reg       <= low_reported_reg;
    high_delivered_reg      <= low_delivered_reg;
    high_flushed_reg        <= {flushed_high, low_flushed_reg[HALF_W-1:0]};
    high_left_reg           <= left_high;
    high_outstanding_reg    <= outstanding_low;
  end

  // Places and flags that only the bound checker watches
  wire unused_checker_views = &{
    1'b0,
    building_valid,
    delivered_index,
    closed_index,
    scheduled_totals,
    exposure_remaining,
    exposure_open,
    queue_overflow,
    backlog_flat,
    moving_flat,
    closing_flat
  };

  // EVENTS
  wire [EVENT_COUNT-1:0] event_bits = ({{(EVENT_COUNT - 1) {1'b0}}, event_duplicate} << EV_OUT_DUPLICATE) |
      ({{(EVENT_COUNT - 1) {1'b0}}, event_stale} << EV_OUT_STALE) |
      ({{(EVENT_COUNT - 1) {1'b0}}, event_unknown} << EV_OUT_UNKNOWN) |
      ({{(EVENT_COUNT - 1) {1'b0}}, event_timeout} << EV_OUT_TIMEOUT);

  // OUTPUTS
  assign init_done_ledger = init_done_reg;
  assign readout_ack      = ack_reg;
  assign readout_data     = data_reg;
  assign event_ledger     = event_bits;

endmodule
