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
    input  wire                          discard_passed,  // a strobe came first
    output wire                          sent_ready,
    output wire                          ledger_settled,  // every list event taken is applied

    // List chosen for each strobe
    input wire                          list_choice_valid,
    input wire [      `DSC_FRAME_W-1:0] list_choice_frame,
    input wire [`DSC_LIST_SOURCE_W-1:0] list_choice_source,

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
  localparam integer STATE_W = `DSC_LEDGER_STATE_W;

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
    scheduled_bytes[BYTES_W-1:FRAME_BYTES_W]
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
  wire                                        close_quiet;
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
  wire                                        link_valid;
  wire [                       CONTEXT_W-1:0] link_context;
  wire [                       FH_ALLOCS-1:0] link_select;
  wire [                    SLOT_INDEX_W-1:0] link_exposure;
  wire [                CONTEXTS*STATE_W-1:0] context_state;
  wire [                CONTEXTS*FRAME_W-1:0] context_frame;
  wire [           CONTEXTS*SLOT_INDEX_W-1:0] context_exposure;
  wire [               CONTEXTS*CONTEXTS-1:0] context_older;
  wire                                        last_valid;
  wire                                        read_last;
  wire                                        keep_enable;
  wire                                        last_clear;
  wire                                        building_valid;
  wire [                       CONTEXT_W-1:0] building_context;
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
      .link_valid             (link_valid),
      .link_context           (link_context),
      .link_select            (link_select),
      .link_exposure          (link_exposure),
      .timeout_valid          (close_valid),
      .timeout_slot           (close_slot),
      .timeout_entries        (timeout_mask),
      .context_state          (context_state),
      .context_frame          (context_frame),
      .context_exposure       (context_exposure),
      .context_older          (context_older),
      .building_valid         (building_valid),
      .building_context       (building_context),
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
      .close_quiet      (close_quiet),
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

  // EVENT INTAKE
  wire                     head_valid;
  wire                     head_pop;
  wire                     head_sent;
  wire                     head_repeat;
  wire [   FH_INDEX_W-1:0] head_index;
  wire [    FH_ALLOCS-1:0] head_entry;
  wire [       SLOT_W-1:0] head_tag;
  wire [      FRAME_W-1:0] head_sent_frame;
  wire                     head_done;
  wire                     head_discard;
  wire                     head_discard_passed;
  wire [LIST_SOURCE_W-1:0] head_source;
  wire [      FRAME_W-1:0] head_list_frame;
  wire                     head_strobe;
  wire [      FRAME_W-1:0] head_strobe_frame;
  wire                     head_stop;
  wire                     head_choice;
  wire [LIST_SOURCE_W-1:0] head_choice_source;
  wire                     head_choice_late;
  wire                     head_choice_found;
  wire [    CONTEXT_W-1:0] head_choice_build;
  wire                     head_late;
  wire [    CONTEXT_W-1:0] head_late_build;
  wire                     queue_empty;
  wire                     queue_overflow;

  dsc_ledger_intake #(
      .FH_ALLOCS  (FH_ALLOCS),
      .MAX_SPLITS (MAX_SPLITS),
      .CONTEXTS   (CONTEXTS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_intake (
      .clk              (clk),
      .rst_n            (rst_n),
      .sent_valid       (sent_valid),
      .sent_frame       (sent_frame),
      .sent_tag         (sent_tag),
      .sent_flags       (sent_flags),
      .list_done        (list_done),
      .list_frame       (list_frame),
      .list_source      (list_source),
      .build_discard    (build_discard),
      .discard_passed   (discard_passed),
      .sent_ready       (sent_ready),
      .strobe_event     (strobe_event),
      .strobe_frame     (strobe_frame),
      .running          (running[0]),
      .choice_valid     (list_choice_valid),
      .choice_frame     (list_choice_frame),
      .choice_source    (list_choice_source),
      .build_start      (build_start[0]),
      .build_frame      (build_frame),
      .building_valid   (building_valid),
      .building_context (building_context),
      .context_state    (context_state),
      .context_frame    (context_frame),
      .context_older    (context_older),
      .head_valid       (head_valid),
      .head_pop         (head_pop),
      .head_sent        (head_sent),
      .head_repeat      (head_repeat),
      .head_index       (head_index),
      .head_entry       (head_entry),
      .head_tag         (head_tag),
      .head_sent_frame  (head_sent_frame),
      .head_done        (head_done),
      .head_discard     (head_discard),
      .head_discard_passed(head_discard_passed),
      .head_source      (head_source),
      .head_list_frame  (head_list_frame),
      .head_strobe      (head_strobe),
      .head_strobe_frame(head_strobe_frame),
      .head_stop        (head_stop),
      .head_choice      (head_choice),
      .head_choice_source(head_choice_source),
      .head_choice_late (head_choice_late),
      .head_choice_found(head_choice_found),
      .head_choice_build(head_choice_build),
      .head_late        (head_late),
      .head_late_build  (head_late_build),
      .queue_empty      (queue_empty),
      .queue_overflow   (queue_overflow)
  );

  // LIST SEQUENCING
  wire [FH_ALLOCS*FRAME_BYTES_W-1:0] control_backlog;
  wire [FH_ALLOCS*FRAME_BYTES_W-1:0] control_flush;
  wire                               copy_record;
  wire                               copy_source_valid;
  wire                               copy_busy;

  dsc_ledger_control #(
      .FH_ALLOCS     (FH_ALLOCS),
      .OUTCOME_FRAMES(OUTCOME_FRAMES),
      .CONTEXTS      (CONTEXTS)
  ) u_control (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .head_valid             (head_valid),
      .head_pop               (head_pop),
      .head_sent              (head_sent),
      .head_repeat            (head_repeat),
      .head_index             (head_index),
      .head_entry             (head_entry),
      .head_tag               (head_tag),
      .head_sent_frame        (head_sent_frame),
      .head_done              (head_done),
      .head_discard           (head_discard),
      .head_discard_passed    (head_discard_passed),
      .head_source            (head_source),
      .head_list_frame        (head_list_frame),
      .head_strobe            (head_strobe),
      .head_strobe_frame      (head_strobe_frame),
      .head_stop              (head_stop),
      .head_choice            (head_choice),
      .head_choice_source     (head_choice_source),
      .head_choice_late       (head_choice_late),
      .head_choice_found      (head_choice_found),
      .head_choice_build      (head_choice_build),
      .head_late              (head_late),
      .head_late_build        (head_late_build),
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
      .link_valid             (link_valid),
      .link_context           (link_context),
      .link_select            (link_select),
      .link_exposure          (link_exposure),
      .read_enable            (read_enable),
      .read_last              (read_last),
      .read_context           (read_context),
      .read_index             (read_index),
      .read_slot              (read_slot),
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
      .close_quiet            (close_quiet),
      .copy_record            (copy_record),
      .copy_source_valid      (copy_source_valid),
      .copy_busy              (copy_busy),
      .move_backlog           (control_backlog),
      .move_flush             (control_flush)
  );

  // RECORD COPY
  dsc_ledger_copy #(
      .OUTCOME_FRAMES(OUTCOME_FRAMES)
  ) u_copy (
      .clk         (clk),
      .rst_n       (rst_n),
      .record_valid(copy_record),
      .source_valid(copy_source_valid),
      .record_slot (list_slot),
      .record_index(head_index),
      .record_tag  (head_tag),
      .read_data   (read_data),
      .copy_busy   (copy_busy),
      .copy_valid  (copy_valid),
      .copy_slot   (copy_slot),
      .copy_index  (copy_index),
      .copy_tag    (copy_tag),
      .copy_bytes  (copy_bytes)
  );

  // TIMEOUT EVENTS
  wire event_timeout;

  dsc_ledger_timeouts #(
      .FH_ALLOCS     (FH_ALLOCS),
      .OUTCOME_FRAMES(OUTCOME_FRAMES)
  ) u_timeouts (
      .clk          (clk),
      .rst_n        (rst_n),
      .close_valid  (close_valid),
      .close_quiet  (close_quiet),
      .timeout_mask (timeout_mask),
      .event_timeout(event_timeout)
  );

  // ACCOUNTS PER ENTRY
  wire [FH_ALLOCS*BYTES_W-1:0] reported_flat;
  wire [FH_ALLOCS*BYTES_W-1:0] delivered_flat;
  wire [FH_ALLOCS*BYTES_W-1:0] flushed_bank_flat;
  wire [FH_ALLOCS*BYTES_W-1:0] flushed_own_flat;
  wire [FH_ALLOCS*BYTES_W-1:0] backlog_flat;
  wire [FH_ALLOCS*2*FRAME_BYTES_W-1:0] moving_flat;
  wire [FH_ALLOCS*2*FRAME_BYTES_W-1:0] closing_flat;

  dsc_ledger_accounts #(
      .FH_ALLOCS (FH_ALLOCS),
      .RUN_COPIES(RUN_COPIES)
  ) u_accounts (
      .clk                 (clk),
      .rst_n               (rst_n),
      .running             (running),
      .build_start         (build_start[0]),
      .generation_flush    (generation_flush),
      .backlog_flush       (backlog_flush),
      .accounts_busy       (accounts_busy),
      .cfg_fh_regrant_bound(cfg_fh_regrant_bound),
      .report_select       (report_select_reg),
      .report_bytes        (report_bytes_reg),
      .bank_flush_select   (bank_flush_select_reg),
      .bank_flush_bytes    (bank_flush_bytes_reg),
      .delivered_valid     (delivered_valid),
      .delivered_select    (delivered_select),
      .delivered_bytes     (delivered_bytes),
      .closed_valid        (closed_valid),
      .closed_bytes        (closed_bytes),
      .closed_flush        (closed_flush),
      .exposure_backlog    (exposure_backlog),
      .exposure_flush      (exposure_flush),
      .control_backlog     (control_backlog),
      .control_flush       (control_flush),
      .regrant_bytes       (regrant_bytes),
      .reported_flat       (reported_flat),
      .delivered_flat      (delivered_flat),
      .flushed_bank_flat   (flushed_bank_flat),
      .flushed_own_flat    (flushed_own_flat),
      .backlog_flat        (backlog_flat),
      .moving_flat         (moving_flat),
      .closing_flat        (closing_flat)
  );

  // COUNTER READOUT
  dsc_ledger_readout #(
      .FH_ALLOCS(FH_ALLOCS)
  ) u_readout (
      .clk              (clk),
      .rst_n            (rst_n),
      .readout_request  (readout_request),
      .readout_address  (readout_address),
      .readout_ack      (readout_ack),
      .readout_data     (readout_data),
      .reported_flat    (reported_flat),
      .delivered_flat   (delivered_flat),
      .flushed_bank_flat(flushed_bank_flat),
      .flushed_own_flat (flushed_own_flat)
  );

  // Places and flags that only the bound checker watches
  wire unused_checker_views = &{
    1'b0,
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
  assign event_ledger     = event_bits;
  assign ledger_settled   = queue_empty;

endmodule
