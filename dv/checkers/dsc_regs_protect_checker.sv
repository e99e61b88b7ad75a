// Handshake and state checks for dsc_regs_protect.
`include "dsc_widths.vh"

module dsc_regs_protect_checker (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    running,
    input logic                    strobe_event,
    input logic                    force_write,
    input logic                    decide,
    input logic                    switch_port,
    input logic                    apply_switch,
    input logic                    active_port,
    input logic                    build_port,
    input logic                    force_refused,
    input logic                    switch_event,
    input logic                    force_pending,
    input logic                    force_pending_port,
    input logic [`DSC_FRAME_W-1:0] pending_frame,
    input logic                    force_refused_status,
    input logic [             1:0] last_cause,
    input logic [`DSC_FRAME_W-1:0] switch_frame
);

  `include "dsc_checker_reset.svh"

  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  default disable iff (!rst_n || reset_edge || !reset_done);

  // Switches since the latest decide
  int switches_since_decide;

  always_ff @(posedge clk) begin
    if (!rst_n || decide) begin
      switches_since_decide <= 0;
    end else if (switch_event) begin
      switches_since_decide <= switches_since_decide + 1;
    end
  end

  // ACTIVE PORT
  assert_port_changes_at_switch :
  assert property ($changed(active_port) |-> $past(apply_switch) && switch_event)
  else $error("active port changed without apply_switch and switch_event");

  assert_switch_changes_port :
  assert property (switch_event |-> $changed(active_port) && $past(switch_port))
  else $error("switch_event with no change of the active port");

  assert_one_switch_per_decide :
  assert property (switch_event |-> switches_since_decide == 0)
  else $error("second switch since the latest decide");

  assert_build_port :
  assert property (build_port == (active_port ^ switch_port))
  else $error("build_port is not the port of the latest build started");

  assert_cause_with_switch :
  assert property (switch_event |-> last_cause != 2'd0)
  else $error("switch with no cause");

  assert_status_steady :
  assert property (!switch_event |-> $stable(last_cause) && $stable(switch_frame))
  else $error("switch status changed with no switch");

  // HANDSHAKE
  // The decision is taken a cycle before the register unit may apply it,
  // and a FORCE write never meets a decide.
  assert_apply_after_decide :
  assert property (decide |-> !apply_switch)
  else $error("apply_switch in a decide cycle");

  assert_write_apart_from_decide :
  assert property (force_write |-> !decide)
  else $error("FORCE write in a decide cycle");

  assert_decision_held :
  assert property (!decide && !apply_switch && running |=> $stable(switch_port))
  else $error("switch_port changed between decide and apply_switch");

  // FORCED COMMAND
  assert_refused_after_write :
  assert property (force_refused |-> $past(force_write))
  else $error("force_refused without a FORCE write");

  assert_refused_status :
  assert property (force_refused |-> force_refused_status)
  else $error("refused command without FORCE_REFUSED");

  assert_refused_keeps_pending :
  assert property (force_refused |-> force_pending == $past(
      force_pending
  ) && force_pending_port == $past(
      force_pending_port
  ) && pending_frame == $past(
      pending_frame
  ))
  else $error("refused command changed the pending one");

  assert_accepted_pending :
  assert property ($past(force_write) && !force_refused |-> force_pending && !force_refused_status)
  else $error("accepted command not pending");

  assert_pending_leaves_at_decide :
  assert property ($fell(force_pending) |-> $past(decide))
  else $error("pending command left without a build start");

  // OUTPUTS
  assert_known_outputs :
  assert property (!$isunknown(
      {
        switch_port,
        active_port,
        build_port,
        force_refused,
        switch_event,
        force_pending,
        force_refused_status,
        last_cause
      }
  ))
  else $error("switch control output unknown");

  // COVER
  // Hits of the cover points, for the cover log
  longint unsigned cp_protect_switch_automatic_hits = 0;
  longint unsigned cp_protect_switch_forced_hits = 0;
  longint unsigned cp_protect_switch_both_hits = 0;
  longint unsigned cp_protect_force_refused_hits = 0;
  longint unsigned cp_protect_force_replaced_hits = 0;

  cp_protect_switch_automatic :
  cover property (switch_event && last_cause == 2'd1)
    cp_protect_switch_automatic_hits++;

  cp_protect_switch_forced :
  cover property (switch_event && last_cause == 2'd2)
    cp_protect_switch_forced_hits++;

  cp_protect_switch_both :
  cover property (switch_event && last_cause == 2'd3)
    cp_protect_switch_both_hits++;

  cp_protect_force_refused :
  cover property (force_refused)
    cp_protect_force_refused_hits++;

  cp_protect_force_replaced :
  cover property ($past(force_write && force_pending) && !force_refused)
    cp_protect_force_replaced_hits++;

  cover_strobe_during_switch :
  cover property (strobe_event && build_port != active_port);

  // COVER LOG
  `include "dsc_cover_log.svh"

  final begin
    cover_log("cp_protect_switch_automatic", cp_protect_switch_automatic_hits);
    cover_log("cp_protect_switch_forced", cp_protect_switch_forced_hits);
    cover_log("cp_protect_switch_both", cp_protect_switch_both_hits);
    cover_log("cp_protect_force_refused", cp_protect_force_refused_hits);
    cover_log("cp_protect_force_replaced", cp_protect_force_replaced_hits);
  end

endmodule
