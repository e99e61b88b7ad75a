// Queue, readout and pipeline checks for dsc_stats_bank.
`include "dsc_widths.vh"

module dsc_stats_bank_checker #(
    parameter int INDEX_W = 9
) (
    input logic               clk,
    input logic               rst_n,
    input logic               init_done,
    input logic               read_request,
    input logic               read_pending,
    input logic               read_valid,
    input logic               take_read,
    input logic               take_update,
    input logic               queue_push,
    input logic               queue_ready,
    input logic               update_valid,
    input logic               ram_write_enable,
    input logic [INDEX_W-1:0] ram_write_address
);

  localparam int PIPELINE_CYCLES = 4;

  `include "dsc_checker_reset.svh"

  default disable iff (!rst_n || reset_edge);

  // QUEUE
  assert_queue_room :
  assert property (queue_push |-> queue_ready)
  else $error("update queue pushed while full");

  // READOUT
  assert_single_read :
  assert property (read_request |-> !read_pending)
  else $error("bank readout requested while one is pending");

  assert_read_answer :
  assert property (take_read |-> ##PIPELINE_CYCLES read_valid)
  else $error("bank readout result not %0d cycles after its slot", PIPELINE_CYCLES);

  assert_slot_exclusive :
  assert property (!(take_read && take_update))
  else $error("readout and update in one slot");

  // INITIALIZATION
  assert_no_update_in_walk :
  assert property (!init_done |-> !take_update)
  else $error("update taken during the initialization walk");

  // rst_n is sampled here, because the edge that releases reset also
  // releases the disable
  assert_walk_writes :
  assert property (!init_done && rst_n |-> ram_write_enable)
  else $error("initialization walk skipped a cycle");

  cover_forced_read :
  cover property (take_read && $past(update_valid));

endmodule
