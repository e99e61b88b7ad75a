// Handshake, flush lane and bank invariants for dsc_predictor.
`include "dsc_widths.vh"

module dsc_predictor_checker #(
    parameter int FH_ALLOCS = 32,
    parameter int BANKS = 9,
    parameter int COUNT_W = 11,
    parameter int REPORT_DEPTH = 1024,
    parameter int ROTATE_STATE_W = 3,
    parameter int BUILD_STATE_W = 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                strobe_event,
    input logic                                store_ready,
    input logic                                flush_request,
    input logic                                flush_done,
    input logic                                build_start,
    input logic                                m_slot_valid,
    input logic                                m_slot_ready,
    input logic                                m_slot_end,
    input logic [         `DSC_FH_INDEX_W-1:0] m_slot_index,
    input logic [             `DSC_SLOT_W-1:0] m_slot_number,
    input logic [            `DSC_BYTES_W-1:0] m_slot_bytes,
    input logic                                ledger_flush_valid,
    input logic [        `DSC_EVENT_COUNT-1:0] event_predictor,
    input logic                                ledger_report_valid,
    input logic                                wait_valid,
    // Report store
    input logic [          ROTATE_STATE_W-1:0] rotate_state,
    input logic [                   BANKS-1:0] ram_write,
    input logic [                   BANKS-1:0] ram_read,
    input logic [           BANKS*COUNT_W-1:0] count,
    input logic [           BANKS*COUNT_W-1:0] flush_count,
    input logic [                   BANKS-1:0] retire_now,
    input logic [           BANKS*COUNT_W-1:0] count_drained,
    input logic                                read2_valid,
    input logic                                late_flush_valid,
    // Flush lane
    input logic                                store_flush_valid,
    input logic                                drain_flush_valid,
    input logic                                carry_flush_accept,
    // Carries
    input logic                                drain_add_valid,
    input logic                                splitter_carry_valid,
    input logic [2*FH_ALLOCS*`DSC_BYTES_W-1:0] carry,
    input logic                                next_bank,
    input logic                                carry_walking,
    // Slot demand
    input logic                                bin_read,
    input logic                                walk_read,
    input logic                                acc_write,
    input logic                                init_clear,
    input logic [           BUILD_STATE_W-1:0] build_state,
    // Ledger hand-off
    input logic [             `DSC_FH_INDEX_W-1:0] ledger_report_index,
    input logic [             `DSC_FH_INDEX_W-1:0] ledger_flush_index
);

  `include "dsc_checker_reset.svh"

  default disable iff (!rst_n || reset_edge);

  // SLOT STREAM
  assert_slot_held :
  assert property (m_slot_valid && !m_slot_ready |=> m_slot_valid && $stable(
      {m_slot_end, m_slot_index, m_slot_number, m_slot_bytes}
  ))
  else $error("slot beat changed before it was taken");

  assert_build_start_idle :
  assert property (build_start |-> build_state == 2'd0)
  else $error("build start while the previous walk runs");

  // PULSES
  assert_flush_done_pulse :
  assert property (flush_done |=> !flush_done)
  else $error("flush done longer than one cycle");

  assert_store_busy_at_strobe :
  assert property (strobe_event |-> !store_ready)
  else $error("store ready in a strobe event cycle");

  assert_strobe_rotation_idle :
  assert property (strobe_event |-> rotate_state == 3'd0)
  else $error("strobe while the banks are still rotating");

  assert_flushed_reports :
  assert property (event_predictor[22] |-> ledger_flush_valid)
  else $error("FLUSHED_REPORTS without a flush pulse");

  assert_known_outputs :
  assert property (!$isunknown(
      {
        m_slot_valid,
        ledger_report_valid,
        ledger_flush_valid,
        wait_valid,
        store_ready,
        flush_done,
        event_predictor
      }
  ))
  else $error("predictor control output unknown");

  // FLUSH LANE
  // Each bank read owns the lane slot three cycles later; an immediate flush
  // takes the slot of a read it suppressed.
  assert_lane_store_drain :
  assert property (!(store_flush_valid && drain_flush_valid))
  else $error("store and drain flush in one cycle");

  assert_lane_read_immediate :
  assert property (!(read2_valid && late_flush_valid))
  else $error("bank read and immediate flush meet on the lane");

  assert_lane_carry :
  assert property (carry_flush_accept |-> !store_flush_valid && !drain_flush_valid)
  else $error("carry flush accepted in a report flush cycle");

  // BANKS
  assert_bank_port :
  assert property ((ram_write & ram_read) == '0)
  else $error("bank written and read in one cycle");

  generate
    for (genvar b = 0; b < BANKS; b++) begin : bank_checks
      assert_count_range :
      assert property (count[b*COUNT_W+:COUNT_W] <= REPORT_DEPTH)
      else $error("bank %0d count %0d", b, count[b*COUNT_W+:COUNT_W]);

      assert_write_after_flush :
      assert property (ram_write[b] |-> flush_count[b*COUNT_W+:COUNT_W] == '0)
      else $error("bank %0d written with reports still to flush", b);

      assert_retire_once :
      assert property (retire_now[b] |->
                       flush_count[b*COUNT_W+:COUNT_W] == '0 || count_drained[b*COUNT_W+:COUNT_W] == '0)
      else $error("bank %0d retired twice with reports", b);
    end
  endgenerate

  // CARRIES
  assert_drain_splitter_apart :
  assert property (!(drain_add_valid && splitter_carry_valid))
  else $error("drain carry and splitter carry in one cycle");

  // The bank a build hands back for filling must have been taken in full.
  assert_bank_returned_empty :
  assert property (build_start |->
                   (next_bank ? carry[0+:FH_ALLOCS*32] : carry[FH_ALLOCS*32+:FH_ALLOCS*32]) == '0)
  else $error("carry left in the bank returned for filling");

  // SLOT DEMAND
  assert_demand_read_port :
  assert property (!(bin_read && walk_read))
  else $error("binning and walk read the slot demand together");

  assert_demand_write_port :
  assert property ($onehot0({acc_write, walk_read, init_clear}))
  else $error("two slot demand writes in one cycle");

  // LEDGER HAND-OFF
  // The ledger writes regrant_bytes in the third cycle after build_start.
  assert_walk_after_regrant :
  assert property (build_start |-> ##1 (!walk_read) [* 2])
  else $error("walk reads regrant_bytes before the ledger writes it");

  assert_report_entry :
  assert property (ledger_report_valid |-> ledger_report_index < FH_ALLOCS)
  else $error("report for entry %0d, not a fronthaul entry", ledger_report_index);

  assert_bank_flush_entry :
  assert property (ledger_flush_valid |-> ledger_flush_index < FH_ALLOCS)
  else $error("bank flush for entry %0d, not a fronthaul entry", ledger_flush_index);

endmodule
