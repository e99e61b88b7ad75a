// Handshake and pipeline checks for dsc_ingest.
`include "dsc_widths.vh"

module dsc_ingest_checker #(
    parameter int IN_FLIGHT_W = 8,
    parameter int IDLE_PENDING_W = 16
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

  // LEDGER HAND-OFF
  // An outcome is a two-beat message, so the ledger takes one every other
  // cycle at most.
  assert_outcome_apart :
  assert property (outcome_valid |=> !outcome_valid)
  else $error("outcome_valid in two cycles in a row");

endmodule
