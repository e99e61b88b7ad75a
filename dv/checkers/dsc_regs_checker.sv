// APB, commit switch, readout and copy checks for dsc_regs.
`include "dsc_widths.vh"

module dsc_regs_checker #(
    parameter integer ALLOCS      = 512,
    parameter integer ONUS        = 128,
    parameter integer WAVELENGTHS = 4,
    parameter integer CONFIG_W    = 32,
    parameter integer IRQ_BITS    = 12
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            s_apb_psel,
    input logic                                            s_apb_penable,
    input logic                                            s_apb_pwrite,
    input logic [                     `DSC_APB_ADDR_W-1:0] s_apb_paddr,
    input logic                                            s_apb_pready,
    input logic                                            s_apb_pslverr,
    input logic                                            init_done,
    input logic                                            running,
    input logic                                            switch_request,
    input logic [                        `DSC_FRAME_W-1:0] switch_frame,
    input logic                                            switch_grant,
    input logic                                            strobe_event,
    input logic [                        `DSC_FRAME_W-1:0] strobe_frame,
    input logic                                            readout_request,
    input logic [                     `DSC_APB_ADDR_W-1:0] readout_address,
    input logic                                            readout_waiting,
    input logic                                            stats_readout_ack,
    input logic                                            ledger_readout_ack,
    input logic                                            alloc_rd_enable,
    input logic                                            copy_write,
    input logic                                            switch_prepare,
    input logic                                            switch_apply,
    input logic                                            unrequested_apply,
    input logic                                            decide,
    input logic                                            start_hold,
    input logic                                            active_port,
    input logic [                        `DSC_EPOCH_W-1:0] epoch,
    input logic [                         `DSC_WORD_W-1:0] frame_length,
    input logic                                            pending,
    input logic                                            refused,
    input logic [                            CONFIG_W-1:0] active_config,
    input logic [                            IRQ_BITS-1:0] irq_set,
    input logic [                            IRQ_BITS-1:0] irq_status,
    input logic [              ONUS*`DSC_WAVELENGTH_W-1:0] onu_wavelength,
    input logic [                                ONUS-1:0] onu_moving,
    input logic [                    ONUS*`DSC_WORD_W-1:0] onu_tune_need,
    input logic [                  `DSC_QUIET_WINDOWS-1:0] quiet_enable,
    input logic [`DSC_QUIET_WINDOWS*`DSC_WAVELENGTH_W-1:0] quiet_wavelength
);

  localparam logic [15:0] COMMIT_ADDRESS = 16'h0018;
  localparam integer WAIT_BOUND = 64;
  localparam integer SWITCH_BOUND = ALLOCS + 64;

  `include "dsc_checker_reset.svh"

  default disable iff (!rst_n || reset_edge);

  // APB
  assert_ready_in_access :
  assert property (s_apb_pready |-> s_apb_psel)
  else $error("regs PREADY outside an access");

  assert_error_with_ready :
  assert property (s_apb_pslverr |-> s_apb_pready)
  else $error("regs PSLVERR without PREADY");

  assert_ready_after_init :
  assert property (!init_done |-> !s_apb_pready)
  else $error("regs PREADY before the initialization walk ended");

  assert_ready_single :
  assert property (s_apb_pready |=> !s_apb_pready)
  else $error("regs PREADY held for two cycles");

  // A read is sampled in its first access-phase cycle, so PREADY is low there
  assert_read_wait_state :
  assert property (s_apb_psel && !s_apb_penable && !s_apb_pwrite |=> !s_apb_pready)
  else $error("regs read completed without a wait state");

  // The master counts wait states from its first access-phase cycle.
  assert_wait_bound :
  assert property ($rose(
      s_apb_psel && s_apb_penable && init_done
  ) |-> ##[0:WAIT_BOUND] s_apb_pready)
  else $error("regs access took more than %0d wait states", WAIT_BOUND);

  assert_request_stable :
  assert property (s_apb_psel && s_apb_penable && !s_apb_pready |=> $stable(
      {s_apb_pwrite, s_apb_paddr}
  ))
  else $error("regs APB address changed inside an access");

  // COMMIT SWITCH
  assert_grant_answers_request :
  assert property (switch_grant |-> switch_request)
  else $error("regs switch_grant without switch_request");

  assert_grant_pulse :
  assert property (switch_grant |=> !switch_grant)
  else $error("regs switch_grant longer than one cycle");

  // A build starts at its port decision, never inside a COMMIT or FORCE access
  assert_no_decide_in_commit_wait :
  assert property (s_apb_psel && s_apb_penable && !s_apb_pready && s_apb_pwrite &&
                   ({s_apb_paddr[15:2], 2'b00} == COMMIT_ADDRESS) |-> !decide)
  else $error("regs build decided inside the wait states of a COMMIT access");

  assert_no_decide_in_hold :
  assert property (decide |-> !start_hold)
  else $error("regs build decided while a COMMIT or FORCE access holds it");

  // Reset clears EPOCH at the edge that samples it, which the guard leaves out
  assert_epoch_once_per_switch :
  assert property ($past(
      rst_n
  ) && epoch != $past(
      epoch
  ) |-> $past(
      switch_apply
  ) && epoch == $past(
      epoch
  ) + 1'b1)
  else $error("regs EPOCH moved other than by one at a switch");

  // PORT
  // The port of the latest build started moves only in the cycle after a build's
  // decision, while running.
  assert_port_with_decide :
  assert property (running && $past(running) && active_port != $past(active_port) |-> $past(decide))
  else $error("regs active_port changed without a build decision");

  // The latest accepted strobe, whose frame is the current frame
  logic strobe_seen;
  logic [`DSC_FRAME_W-1:0] latest_strobe_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe_seen <= 1'b0;
    end else if (strobe_event) begin
      strobe_seen <= 1'b1;
      latest_strobe_frame <= strobe_frame;
    end
  end

  // A build of the current frame started after its own strobe, whose port is
  // already sampled
  wire late_decide = decide && strobe_seen && switch_frame == latest_strobe_frame;

  assert_no_switch_after_own_strobe :
  assert property (late_decide |=> $stable(active_port))
  else $error("regs port switched by a build that started after the strobe of its frame");

  assert_switch_bound :
  assert property (switch_prepare |-> ##[1:SWITCH_BOUND] switch_apply)
  else $error("regs switch took more than %0d cycles", SWITCH_BOUND);

  // While running, the active copy moves only with switch_grant, except for a switch
  // that began while the block was not running and had no request to answer.
  assert_config_moves_with_grant :
  assert property (running && !switch_grant && !$past(unrequested_apply) |-> $stable(active_config))
  else $error("regs active configuration changed without switch_grant");

  assert_pending_or_refused :
  assert property (!(pending && refused))
  else $error("regs commit both pending and refused");

  assert_no_read_during_copy :
  assert property (copy_write |-> !alloc_rd_enable)
  else $error("regs Alloc-ID read port used during the switch copy");

  // MOVES
  // The moves of a build change only with its switch_grant, or at a switch made
  // while not running, which clears them.
  assert_moves_with_grant :
  assert property (!switch_grant && !$past(switch_apply) |-> $stable(onu_moving))
  else $error("regs cfg_onu_moving changed without switch_grant");

  assert_moves_cleared_without_request :
  assert property ($past(unrequested_apply) |-> onu_moving == '0)
  else $error("regs cfg_onu_moving set by a switch that served no build");

  genvar onu_index;
  generate
    for (onu_index = 0; onu_index < ONUS; onu_index = onu_index + 1) begin : onu_lane
      assert_need_within_frame :
      assert property (onu_tune_need[onu_index*`DSC_WORD_W+:`DSC_WORD_W] <= frame_length)
      else $error("regs tuning need of ONU %0d above FL", onu_index);

      assert_need_only_when_moving :
      assert property (!onu_moving[onu_index] |->
                       onu_tune_need[onu_index*`DSC_WORD_W+:`DSC_WORD_W] == '0)
      else $error("regs tuning need of ONU %0d without a move", onu_index);

      assert_onu_wavelength_range :
      assert property (32'(onu_wavelength[onu_index*`DSC_WAVELENGTH_W+:`DSC_WAVELENGTH_W]) <
                       WAVELENGTHS)
      else $error("regs active wavelength of ONU %0d out of range", onu_index);
    end
  endgenerate

  genvar window;
  generate
    for (window = 0; window < `DSC_QUIET_WINDOWS; window = window + 1) begin : quiet_lane
      assert_quiet_wavelength_range :
      assert property (quiet_enable[window] |->
                       32'(quiet_wavelength[window*`DSC_WAVELENGTH_W+:`DSC_WAVELENGTH_W]) <
                       WAVELENGTHS)
      else $error("regs active wavelength of quiet window %0d out of range", window);
    end
  endgenerate

  // READOUT
  assert_readout_pulse :
  assert property (readout_request |=> !readout_request)
  else $error("regs readout_request longer than one cycle");

  assert_readout_answered :
  assert property (readout_request |-> ##[0:WAIT_BOUND] (stats_readout_ack || ledger_readout_ack))
  else $error("regs readout not answered within %0d cycles", WAIT_BOUND);

  assert_readout_address_held :
  assert property (readout_waiting && $past(readout_waiting) |-> $stable(readout_address))
  else $error("regs readout address changed before the answer");

  // INTERRUPT STATUS
  // A write-one-to-clear never wins over an event of the same cycle.
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < IRQ_BITS; bit_index = bit_index + 1) begin : irq_bit
      assert_event_sets_status :
      assert property (irq_set[bit_index] |=> irq_status[bit_index])
      else $error("regs IRQ_STATUS bit %0d lost an event", bit_index);
    end
  endgenerate

  assert_known_outputs :
  assert property (!$isunknown({s_apb_pready, s_apb_pslverr, switch_grant, readout_request}))
  else $error("regs control output unknown");

endmodule
