// Readout and counter checks for dsc_stats.
`include "dsc_widths.vh"

module dsc_stats_checker #(
    parameter int EVENT_COUNT = 26,
    parameter int LOAD_W      = 32,
    parameter int UNSERVED_W  = 32,
    parameter int WAVELENGTHS = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       init_done_stats,
    input logic                       clear,
    input logic [ `DSC_COUNTER_W-1:0] error_count    [EVENT_COUNT],
    input logic                       readout_request,
    input logic [`DSC_APB_ADDR_W-1:0] readout_address,
    input logic                       readout_ack,
    input logic [`DSC_APB_DATA_W-1:0] readout_data,
    input logic [    WAVELENGTHS-1:0] build_done_copy,
    input logic                       unserved_latch,
    input logic [         LOAD_W-1:0] load_report,
    input logic [     UNSERVED_W-1:0] unserved_report
);

  localparam int READOUT_BOUND = 64;

  `include "dsc_checker_reset.svh"

  default disable iff (!rst_n || reset_edge);

  logic build_done;

  assign build_done = build_done_copy[0];

  // COPIES
  assert_build_done_copies :
  assert property (build_done_copy == {WAVELENGTHS{build_done}})
  else $error("copies of build_done disagree");

  function automatic bit owned(logic [15:0] address);
    return address[15:8] == 8'h01 || address[15:6] == 10'h038 || address[15:14] == 2'b10 ||
        address[15:6] == 10'h048 || address[15:2] == 14'h0490;
  endfunction

  logic outstanding;
  logic mine;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
      mine <= 1'b0;
    end else if (readout_request) begin
      outstanding <= 1'b1;
      mine <= owned(readout_address);
    end else if (readout_ack || (outstanding && !mine)) begin
      outstanding <= 1'b0;
    end
  end

  // READOUT
  assert_answer_bound :
  assert property (readout_request && owned(
      readout_address
  ) && init_done_stats |-> ##[1:READOUT_BOUND] readout_ack)
  else $error("statistics readout not answered within %0d cycles", READOUT_BOUND);

  assert_answer_after_init :
  assert property (readout_request && owned(readout_address) |-> s_eventually readout_ack)
  else $error("statistics readout never answered");

  assert_no_stray_ack :
  assert property (readout_ack |-> outstanding && mine)
  else $error("statistics readout answered with no request of its own");

  assert_one_request :
  assert property (readout_request |-> !outstanding || (readout_ack))
  else $error("readout request while one is outstanding");

  assert_known_answer :
  assert property (readout_ack |-> !$isunknown(readout_data))
  else $error("statistics readout data unknown");

  assert_init_stays :
  assert property (init_done_stats |=> init_done_stats)
  else $error("init_done_stats fell without a reset");

  // LOAD REPORT
  // Held from one build end to the next, whatever the counter clears do
  assert_load_held :
  assert property (!build_done |=> $stable(load_report))
  else $error("statistics load report changed outside a build end");

  assert_unserved_held :
  assert property (!unserved_latch |=> $stable(unserved_report))
  else $error("statistics unserved demand changed outside its latch cycle");

  // ERROR COUNTERS
  // The previous values are kept here rather than taken with $past, which
  // some tools do not take on an element of an unpacked array.
  logic [31:0] previous_count[EVENT_COUNT];
  logic        checked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked <= 1'b0;
    end else begin
      checked <= !clear;
    end
    previous_count <= error_count;
  end

  for (genvar k = 0; k < EVENT_COUNT; k++) begin : counter
    assert_saturate :
    assert property (checked && previous_count[k] == 32'hFFFF_FFFF |-> error_count[k] == 32'hFFFF_FFFF)
    else $error("error counter %0d wrapped", k);

    assert_step :
    assert property (checked |-> error_count[k] == previous_count[k] ||
                     error_count[k] == previous_count[k] + 32'd1)
    else $error("error counter %0d moved by other than one without a clear", k);
  end

endmodule
