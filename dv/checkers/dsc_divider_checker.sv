// Handshake checks for dsc_divider.
`include "dsc_widths.vh"

module dsc_divider_checker #(
    parameter NUMERATOR_WIDTH   = 32,
    parameter DENOMINATOR_WIDTH = 16
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         start,
    input logic                         busy,
    input logic                         done,
    input logic [  NUMERATOR_WIDTH-1:0] quotient,
    input logic [DENOMINATOR_WIDTH-1:0] remainder
);

  `include "dsc_checker_reset.svh"

  default disable iff (!rst_n || reset_edge);

  // Users must wait for the divider, since a start while busy is dropped.
  assert_start_when_idle :
  assert property (start |-> !busy)
  else $error("divider started while busy");

  assert_known_control :
  assert property (!$isunknown({start, busy, done}))
  else $error("divider control unknown");

  assert_busy_length :
  assert property (start && !busy |=> busy [* NUMERATOR_WIDTH] ##1 !busy && done)
  else $error("divider did not finish in %0d cycles", NUMERATOR_WIDTH);

  assert_done_pulse :
  assert property (done |-> !busy ##1 !done)
  else $error("divider done longer than one cycle");

  assert_result_known :
  assert property (done |-> !$isunknown({quotient, remainder}))
  else $error("divider result unknown");

endmodule
