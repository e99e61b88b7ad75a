// Handshake and pipeline checks for dsc_ingest.
`include "dsc_widths.vh"

module dsc_ingest_checker #(
    parameter int IN_FLIGHT_W = 8,
    parameter int IDLE_PENDING_W = 16,
    parameter int OUTCOME_FRAMES = 4,
    parameter int STROBE_COPIES = 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        init_done,
    input logic                        adv_hold,
    input logic                        sts_hold,
    input logic                        adv_tvalid,
    input logic                        adv_tready,
    input logic                        adv_tlast,
    input logic                        sts_tvalid,
    input logic                        sts_tready,
    input logic [     `DSC_AXIS_W-1:0] sts_tdata,
    input logic                        sts_tlast,
    input logic                        running,
    input logic                        strobe_event,
    input logic [   STROBE_COPIES-1:0] strobe_copies,
    input logic [    `DSC_FRAME_W-1:0] strobe_frame,
    input logic                        active_port,
    input logic                        ingest_drained,
    input logic                        conv_in_valid,
    input logic                        conv_out_valid,
    input logic [     IN_FLIGHT_W-1:0] in_flight,
    input logic                        store_write_valid,
    input logic                        store_write_late,
    input logic [     `DSC_WORD_W-1:0] store_write_word,
    input logic                        status_valid,
    input logic                        outcome_valid,
    input logic [  IDLE_PENDING_W-1:0] idle_pending,
    input logic [`DSC_EVENT_COUNT-1:0] event_ingest
);

  `include "dsc_checker_reset.svh"

  default disable iff (!rst_n || reset_edge);

  // READY
  // No register sits between the holds and TREADY.
  assert_adv_ready :
  assert property (adv_tready == (init_done & ~adv_hold))
  else $error("advance TREADY %0b with init %0b hold %0b", adv_tready, init_done, adv_hold);

  assert_sts_ready :
  assert property (sts_tready == (init_done & ~sts_hold))
  else $error("status TREADY %0b with init %0b hold %0b", sts_tready, init_done, sts_hold);

  assert_ready_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !adv_tready && !sts_tready)
  else $error("TREADY high in reset");

  // STROBE COPIES
  // The port records shift on the copies and the checks use strobe_event.
  assert_strobe_copies :
  assert property (strobe_copies == {STROBE_COPIES{strobe_event}})
  else $error("strobe copies %b with strobe_event %0b", strobe_copies, strobe_event);

  // PIPELINE
  assert_drain_low_after_report :
  assert property (adv_tvalid && adv_tready && adv_tlast |=> !ingest_drained)
  else $error("drained in the cycle after a report was accepted");

  assert_conversion_in_flight :
  assert property (conv_out_valid |-> in_flight != 0)
  else $error("conversion result with no report in the time base");

  assert_in_flight_range :
  assert property (in_flight != {IN_FLIGHT_W{1'b1}})
  else $error("in-flight count at its limit");

  assert_late_word :
  assert property (store_write_valid && store_write_late |-> store_write_word == 16'd0)
  else $error("late report stored at word %0d", store_write_word);

  assert_one_status_output :
  assert property (!(status_valid && outcome_valid))
  else $error("status report and outcome in one cycle");

  assert_idle_pending_range :
  assert property (idle_pending != {IDLE_PENDING_W{1'b1}})
  else $error("idle drop count saturated");

  assert_known_outputs :
  assert property (!$isunknown(
      {ingest_drained, conv_in_valid, store_write_valid, status_valid, outcome_valid, event_ingest}
  ))
  else $error("ingest control output unknown");

  // PORT RECORDS
  // Frame and port of the last OUTCOME_FRAMES + 1 strobes, newest first. A
  // message ending with strobe_event is checked with that strobe's record.
  localparam int RECORDS = OUTCOME_FRAMES + 1;
  localparam int EV_STS_MALFORMED = 7;
  localparam int EV_STS_WRONG_PORT = 24;
  localparam logic [3:0] TYPE_STATUS = 4'd2;
  localparam logic [3:0] TYPE_OUTCOME = 4'd3;

  logic [`DSC_FRAME_W-1:0] record_frame [RECORDS];
  logic                    record_port  [RECORDS];
  logic [     RECORDS-1:0] record_valid;
  logic [             1:0] sts_beats;
  logic [ `DSC_AXIS_W-1:0] sts_header;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid <= '0;
      sts_beats <= 2'd0;
    end else begin
      if (strobe_event) begin
        record_valid <= {record_valid[RECORDS-2:0], 1'b1};
        record_frame[0] <= strobe_frame;
        record_port[0] <= active_port;
        for (int k = 1; k < RECORDS; k++) begin
          record_frame[k] <= record_frame[k-1];
          record_port[k]  <= record_port[k-1];
        end
      end else if (!running) begin
        record_valid <= '0;
      end
      if (sts_tvalid && sts_tready) begin
        if (sts_beats == 2'd0) sts_header <= sts_tdata;
        sts_beats <= sts_tlast ? 2'd0 : (sts_beats == 2'd3 ? 2'd3 : sts_beats + 2'd1);
      end
    end
  end

  logic sts_port_found;
  logic sts_wrong_port;

  always_comb begin
    logic [`DSC_FRAME_W-1:0] frame;
    sts_port_found = 1'b0;
    sts_wrong_port = 1'b0;
    frame = sts_header[`DSC_FRAME_W-1:0];
    if (strobe_event && strobe_frame == frame) begin
      sts_port_found = 1'b1;
      sts_wrong_port = active_port != sts_header[48];
    end
    for (int k = 0; k < RECORDS - int'(strobe_event); k++) begin
      if (!sts_port_found && record_valid[k] && record_frame[k] == frame) begin
        sts_port_found = 1'b1;
        sts_wrong_port = record_port[k] != sts_header[48];
      end
    end
  end

  // Format rules of a two-beat message, read on its last beat
  wire [15:0] sts_granted = sts_tdata[31:16];
  wire [15:0] sts_used = sts_tdata[15:0];
  wire sts_header_clean = sts_header[59:49] == '0;
  wire sts_status_formed = sts_header[63:60] == TYPE_STATUS && sts_tdata[63:24] == '0;
  wire sts_outcome_formed = sts_header[63:60] == TYPE_OUTCOME && sts_tdata[63:33] == '0 &&
      sts_used <= sts_granted && (sts_tdata[32] || sts_used == '0);
  wire sts_formed = sts_header_clean && (sts_status_formed || sts_outcome_formed);

  wire sts_two_beat_end = sts_tvalid && sts_tready && sts_tlast && sts_beats == 2'd1;

  assert_wrong_port_dropped :
  assert property (sts_two_beat_end && sts_wrong_port |=> !status_valid && !outcome_valid)
  else $error("message naming the wrong port for frame %0d passed", $past(sts_header[31:0]));

  // The malformed check comes first, so a malformed message is counted as
  // such whatever its port.
  assert_wrong_port_counted :
  assert property (sts_two_beat_end && sts_wrong_port && running && sts_formed |=>
                   event_ingest[EV_STS_WRONG_PORT] && !event_ingest[EV_STS_MALFORMED])
  else $error("wrong-port message for frame %0d not counted", $past(sts_header[31:0]));

  assert_wrong_port_malformed :
  assert property (sts_two_beat_end && sts_wrong_port && running && !sts_formed |=>
                   event_ingest[EV_STS_MALFORMED] && !event_ingest[EV_STS_WRONG_PORT])
  else $error("malformed message for frame %0d not counted as malformed", $past(sts_header[31:0]));

  assert_wrong_port_cause :
  assert property (event_ingest[EV_STS_WRONG_PORT] |-> $past(
      sts_two_beat_end && sts_wrong_port && running
  ))
  else $error("STS_WRONG_PORT without a wrong-port message");

  // A status report or outcome leaves only in the cycle after the last beat
  // of its own message, so no part of a dropped one can follow later.
  assert_output_after_message :
  assert property (status_valid || outcome_valid |-> $past(sts_two_beat_end && running))
  else $error("status or outcome output without a message ending in the cycle before");

  cover_wrong_port_with_strobe :
  cover property (sts_two_beat_end && sts_wrong_port && strobe_event);

  cover_wrong_port_dropped :
  cover property (sts_two_beat_end && sts_wrong_port && running && sts_formed);

  cover_right_port_passed :
  cover property (sts_two_beat_end && sts_port_found && !sts_wrong_port && running && sts_formed
                  ##1 (status_valid || outcome_valid));

  // Hits of the cover points, for the cover log
  longint unsigned cp_ingest_wrong_port_status_hits = 0;
  longint unsigned cp_ingest_wrong_port_outcome_hits = 0;

  cp_ingest_wrong_port_status :
  cover property (sts_two_beat_end && sts_wrong_port && running && sts_header[63:60] == TYPE_STATUS)
    cp_ingest_wrong_port_status_hits++;

  cp_ingest_wrong_port_outcome :
  cover property (sts_two_beat_end && sts_wrong_port && running &&
                  sts_header[63:60] == TYPE_OUTCOME)
    cp_ingest_wrong_port_outcome_hits++;

  // LEDGER HAND-OFF
  // An outcome is a two-beat message, so the ledger takes one every other
  // cycle at most.
  assert_outcome_apart :
  assert property (outcome_valid |=> !outcome_valid)
  else $error("outcome_valid in two cycles in a row");

  // COVER LOG
  `include "dsc_cover_log.svh"

  final begin
    cover_log("cp_ingest_wrong_port_status", cp_ingest_wrong_port_status_hits);
    cover_log("cp_ingest_wrong_port_outcome", cp_ingest_wrong_port_outcome_hits);
  end

endmodule
