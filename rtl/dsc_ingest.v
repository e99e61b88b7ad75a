// Report ingest: both input streams, validation, drop counting and hand-off.

`include "dsc_widths.vh"

module dsc_ingest #(
    parameter integer ONUS = 128,
    parameter integer ALLOCS = 512,
    parameter integer FH_ALLOCS = 32,
    parameter integer OUTCOME_FRAMES = 4,
    parameter integer STROBE_COPIES = 1,  // copies of strobe_event for the port records
    parameter integer IDLE_PENDING_W = 16
) (
    input wire clk,
    input wire rst_n,

    // Advance reports
    input  wire                   s_axis_adv_tvalid,
    output wire                   s_axis_adv_tready,
    input  wire [`DSC_AXIS_W-1:0] s_axis_adv_tdata,
    input  wire                   s_axis_adv_tlast,

    // Status reports and outcomes
    input  wire                   s_axis_sts_tvalid,
    output wire                   s_axis_sts_tready,
    input  wire [`DSC_AXIS_W-1:0] s_axis_sts_tdata,
    input  wire                   s_axis_sts_tlast,

    // Frame state
    input  wire init_done,
    input  wire running,
    input  wire adv_hold,
    input  wire sts_hold,
    output wire ingest_drained,

    // Accepted strobes and the active port
    input wire                     strobe_event,
    input wire [STROBE_COPIES-1:0] strobe_copies,
    input wire [ `DSC_FRAME_W-1:0] strobe_frame,
    input wire                     active_port,

    // Active configuration
    input wire [                  FH_ALLOCS-1:0] cfg_fh_enable,
    input wire [  FH_ALLOCS*`DSC_ALLOC_ID_W-1:0] cfg_fh_alloc_id,
    input wire [       FH_ALLOCS*`DSC_ONU_W-1:0] cfg_fh_onu,
    input wire [FH_ALLOCS*`DSC_GENERATION_W-1:0] cfg_fh_generation,
    input wire [                       ONUS-1:0] cfg_onu_active,

    // Exact time conversion
    output wire                         conv_in_valid,
    output wire [      `DSC_TIME_W-1:0] conv_in_arrival,
    output wire [       `DSC_ONU_W-1:0] conv_in_onu,
    output wire [ `DSC_CONV_META_W-1:0] conv_in_meta,
    input  wire                         conv_out_valid,
    input  wire [`DSC_CONV_CLASS_W-1:0] conv_out_class,
    input  wire [     `DSC_FRAME_W-1:0] conv_out_frame,
    input  wire [      `DSC_WORD_W-1:0] conv_out_word,
    input  wire [ `DSC_CONV_META_W-1:0] conv_out_meta,

    // Report store writes
    output wire                           store_write_valid,
    output wire [       `DSC_FRAME_W-1:0] store_write_frame,
    output wire [    `DSC_FH_INDEX_W-1:0] store_write_index,
    output wire [        `DSC_WORD_W-1:0] store_write_word,
    output wire [`DSC_REPORT_BYTES_W-1:0] store_write_bytes,
    output wire                           store_write_late,
    output wire [  `DSC_GENERATION_W-1:0] store_write_generation,

    // Status reports to the DBA
    output wire                        status_valid,
    output wire [    `DSC_INDEX_W-1:0] status_index,
    output wire [    `DSC_FRAME_W-1:0] status_frame,
    output wire [`DSC_OCCUPANCY_W-1:0] status_occupancy,

    // Outcomes to the ledger and statistics
    output wire                      outcome_valid,
    output wire [  `DSC_INDEX_W-1:0] outcome_index,
    output wire [`DSC_TAG_SUB_W-1:0] outcome_slot,
    output wire [  `DSC_FRAME_W-1:0] outcome_frame,
    output wire                      outcome_received,
    output wire [   `DSC_WORD_W-1:0] outcome_granted,
    output wire [   `DSC_WORD_W-1:0] outcome_used,

    output wire [`DSC_EVENT_COUNT-1:0] event_ingest
);

  `include "dsc_defs.vh"

  localparam [IDLE_PENDING_W-1:0] PENDING_ONE = 1;
  localparam [IDLE_PENDING_W-1:0] PENDING_FULL = {IDLE_PENDING_W{1'b1}};

  wire adv_idle_drop;
  wire adv_malformed_drop;
  wire adv_unknown_drop;
  wire adv_mismatch_drop;
  wire adv_inactive_drop;
  wire adv_window_drop;
  wire adv_late;
  wire sts_idle_drop;
  wire sts_malformed_drop;
  wire sts_wrong_port_drop;

  // ADVANCE REPORTS
  dsc_ingest_adv #(
      .ONUS(ONUS),
      .FH_ALLOCS(FH_ALLOCS)
  ) u_adv (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_adv_tvalid),
      .s_axis_tready(s_axis_adv_tready),
      .s_axis_tdata(s_axis_adv_tdata),
      .s_axis_tlast(s_axis_adv_tlast),
      .init_done(init_done),
      .running(running),
      .adv_hold(adv_hold),
      .drained(ingest_drained),
      .cfg_fh_enable(cfg_fh_enable),
      .cfg_fh_alloc_id(cfg_fh_alloc_id),
      .cfg_fh_onu(cfg_fh_onu),
      .cfg_fh_generation(cfg_fh_generation),
      .cfg_onu_active(cfg_onu_active),
      .conv_in_valid(conv_in_valid),
      .conv_in_arrival(conv_in_arrival),
      .conv_in_onu(conv_in_onu),
      .conv_in_meta(conv_in_meta),
      .conv_out_valid(conv_out_valid),
      .conv_out_class(conv_out_class),
      .conv_out_frame(conv_out_frame),
      .conv_out_word(conv_out_word),
      .conv_out_meta(conv_out_meta),
      .store_write_valid(store_write_valid),
      .store_write_frame(store_write_frame),
      .store_write_index(store_write_index),
      .store_write_word(store_write_word),
      .store_write_bytes(store_write_bytes),
      .store_write_late(store_write_late),
      .store_write_generation(store_write_generation),
      .idle_drop(adv_idle_drop),
      .malformed_drop(adv_malformed_drop),
      .unknown_drop(adv_unknown_drop),
      .mismatch_drop(adv_mismatch_drop),
      .inactive_drop(adv_inactive_drop),
      .window_drop(adv_window_drop),
      .late_count(adv_late)
  );

  // STATUS REPORTS AND OUTCOMES
  dsc_ingest_sts #(
      .OUTCOME_FRAMES(OUTCOME_FRAMES),
      .STROBE_COPIES (STROBE_COPIES)
  ) u_sts (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_sts_tvalid),
      .s_axis_tready(s_axis_sts_tready),
      .s_axis_tdata(s_axis_sts_tdata),
      .s_axis_tlast(s_axis_sts_tlast),
      .init_done(init_done),
      .running(running),
      .sts_hold(sts_hold),
      .strobe_event(strobe_event),
      .strobe_copies(strobe_copies),
      .strobe_frame(strobe_frame),
      .active_port(active_port),
      .status_valid(status_valid),
      .status_index(status_index),
      .status_frame(status_frame),
      .status_occupancy(status_occupancy),
      .outcome_valid(outcome_valid),
      .outcome_index(outcome_index),
      .outcome_slot(outcome_slot),
      .outcome_frame(outcome_frame),
      .outcome_received(outcome_received),
      .outcome_granted(outcome_granted),
      .outcome_used(outcome_used),
      .idle_drop(sts_idle_drop),
      .malformed_drop(sts_malformed_drop),
      .wrong_port_drop(sts_wrong_port_drop)
  );

  // IDLE DROPS
  // Both streams can end a message in one cycle while the counter takes one
  // event per cycle, so the second drop waits in a pending count.
  reg [IDLE_PENDING_W-1:0] idle_pending_reg;
  reg [IDLE_PENDING_W-1:0] idle_pending_next;
  reg                      idle_event_next;
  reg                      idle_event_reg;

  always @* begin
    idle_pending_next = idle_pending_reg;
    idle_event_next   = 1'b1;
    case ({
      adv_idle_drop, sts_idle_drop
    })
      2'b11: begin
        if (idle_pending_reg != PENDING_FULL) begin
          idle_pending_next = idle_pending_reg + PENDING_ONE;
        end
      end
      2'b10, 2'b01: begin
      end
      default: begin
        if (idle_pending_reg != {IDLE_PENDING_W{1'b0}}) begin
          idle_pending_next = idle_pending_reg - PENDING_ONE;
        end else begin
          idle_event_next = 1'b0;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_pending_reg <= {IDLE_PENDING_W{1'b0}};
      idle_event_reg   <= 1'b0;
    end else begin
      idle_pending_reg <= idle_pending_next;
      idle_event_reg   <= idle_event_next;
    end
  end

  // EVENTS
  reg [EVENT_COUNT-1:0] events;

  always @* begin
    events                       = {EVENT_COUNT{1'b0}};
    events[EV_ADV_MALFORMED]     = adv_malformed_drop;
    events[EV_ADV_UNKNOWN]       = adv_unknown_drop;
    events[EV_ADV_ONU_MISMATCH]  = adv_mismatch_drop;
    events[EV_ADV_ONU_INACTIVE]  = adv_inactive_drop;
    events[EV_ADV_OUT_OF_WINDOW] = adv_window_drop;
    events[EV_ADV_LATE]          = adv_late;
    events[EV_STS_MALFORMED]     = sts_malformed_drop;
    events[EV_STS_WRONG_PORT]    = sts_wrong_port_drop;
    events[EV_IDLE_DROP]         = idle_event_reg;
  end

  assign event_ingest = events;

endmodule
