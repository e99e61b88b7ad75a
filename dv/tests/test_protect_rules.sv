module test_protect_rules;

  import dsc_tb_pkg::*;


  int switches;        // switches so far, the expected SWITCH count
  int active;          // the port the test expects active
  int cause;
  longint switch_frame;

  // STATUS CHECKS
  // PROTECT_STATUS fields against the test's own expectation, -1 for a field
  // that the step does not decide
  task automatic expect_status(int pending, int pending_port = -1, int refused = -1,
                               int fault = -1);
    bit [31:0] status;
    tb_dsc_top.read_protect_status(status);
    if (status[PROTECT_ACTIVE_PORT] != active[0] ||
        int'(status[PROTECT_LAST_CAUSE+:2]) != cause)
      tb_dsc_top.tb_fail($sformatf("frame %0d: PROTECT_STATUS 0x%08h, the test expected port %0d and cause %0d",
                                   tb_dsc_top.current_frame, status, active, cause));
    if (pending >= 0 && status[PROTECT_FORCE_PENDING] != pending[0])
      tb_dsc_top.tb_fail($sformatf("frame %0d: PROTECT_STATUS 0x%08h, FORCE_PENDING expected %0d",
                                   tb_dsc_top.current_frame, status, pending));
    if (pending_port >= 0 && status[PROTECT_FORCE_PENDING] && status[PROTECT_FORCE_PORT] != pending_port[0])
      tb_dsc_top.tb_fail($sformatf("frame %0d: PROTECT_STATUS 0x%08h, FORCE_PORT expected %0d",
                                   tb_dsc_top.current_frame, status, pending_port));
    if (refused >= 0 && status[PROTECT_FORCE_REFUSED] != refused[0])
      tb_dsc_top.tb_fail($sformatf("frame %0d: PROTECT_STATUS 0x%08h, FORCE_REFUSED expected %0d",
                                   tb_dsc_top.current_frame, status, refused));
    if (fault >= 0 && int'(status[PROTECT_FAULT+:2]) != fault)
      tb_dsc_top.tb_fail($sformatf("frame %0d: PROTECT_STATUS 0x%08h, FAULT expected %0d",
                                   tb_dsc_top.current_frame, status, fault));
  endtask

  // Active port, cause, SWITCH_FRAME and the SWITCH count
  task automatic expect_switches();
    tb_dsc_top.check_protect(active, cause, switch_frame);
    tb_dsc_top.expect_counter(CNT_SWITCH, 32'(switches));
  endtask

  task automatic expect_port(bit [31:0] frame, int port);
    bit seen;
    if (!tb_dsc_top.sent_port(frame, seen))
      tb_dsc_top.tb_fail($sformatf("no list seen for frame %0d", frame));
    else if (seen != port[0])
      tb_dsc_top.tb_fail($sformatf("the list of frame %0d went to port %0d, the test expected %0d",
                                   frame, seen, port));
  endtask

  // The switch that the build of frame `frame` makes, checked once that build
  // has started and again on the lists either side of it
  task automatic expect_switch_at(bit [31:0] frame, int new_cause);
    if (tb_dsc_top.current_frame + 1 != frame)
      tb_dsc_top.tb_fail($sformatf("switch expected at frame %0d checked after strobe %0d", frame,
                                   tb_dsc_top.current_frame));
    switches++;
    active = 1 - active;
    cause = new_cause;
    switch_frame = frame;
    tb_dsc_top.settle();
    expect_switches();
    step();
    tb_dsc_top.settle();
    expect_port(frame - 1, 1 - active);
    expect_port(frame, active);
  endtask

  task automatic expect_no_switch();
    tb_dsc_top.settle();
    expect_switches();
    expect_port(tb_dsc_top.current_frame, active);
  endtask

  // One frame of light traffic
  task automatic step(int frames = 1);
    tb_dsc_top.run_frames(frames, 4);
  endtask

  // Steps until strobe `frame` has been made
  task automatic step_to(bit [31:0] frame);
    while (frame_diff(frame, tb_dsc_top.current_frame) > 0) step();
  endtask

  // SET-UP
  // Every ONU is ranged on both ports, so either port serves the same ONUs.
  task automatic set_up(bit force_before_enable = 0);
    int entries, splits;
    entries = (tb_dsc_top.FH_ALLOCS < 8) ? tb_dsc_top.FH_ALLOCS : 8;
    splits = (tb_dsc_top.MAX_SPLITS < 4) ? tb_dsc_top.MAX_SPLITS : 4;
    switches = 0;
    active = 0;
    cause = 0;
    switch_frame = 0;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, splits, $urandom());
    tb_dsc_top.range_both_ports(0, 3000);
    tb_dsc_top.write_config(1);
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    if (force_before_enable) not_running_command();
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    if (force_before_enable) begin
      // The start strobe sends the empty record on port 0 and the first build
      // takes the command
      tb_dsc_top.next_frame();
      expect_switch_at(tb_dsc_top.cfg.timing.f0 + 1, CAUSE_FORCED);
      expect_status(0);
    end
    step(2);
  endtask

  // A command written before the block runs is accepted for any frame and
  // stays pending until the first build, here one that is far in the past
  // once the block runs.
  task automatic not_running_command();
    tb_dsc_top.force_switch(1, tb_dsc_top.cfg.timing.f0 - 1000);
    expect_status(1, 1, 0);
    tb_dsc_top.wait_cycles(3000);
    expect_status(1, 1, 0);
  endtask

  // CASES
  // A fault for HOLD_OFF strobes, then twice HOLD_OFF strobes broken by one
  // clear strobe, never switches; HOLD_OFF + 1 strobes do. With HOLD_OFF 0
  // one faulted strobe is enough.
  task automatic short_fault();
    int hold_off;
    bit [31:0] first;
    hold_off = 3;
    tb_dsc_top.set_auto_switch(1, hold_off);
    step();

    tb_dsc_top.set_fault(0, 1);
    step(hold_off);
    expect_status(0, -1, -1, 1);
    tb_dsc_top.set_fault(0, 0);
    step(3);
    expect_no_switch();

    tb_dsc_top.set_fault(0, 1);
    step(hold_off);
    tb_dsc_top.set_fault(0, 0);
    step();
    tb_dsc_top.set_fault(0, 1);
    step(hold_off);
    tb_dsc_top.set_fault(0, 0);
    step(2);
    expect_no_switch();

    first = tb_dsc_top.current_frame + 1;
    tb_dsc_top.set_fault(0, 1);
    step(hold_off + 1);
    tb_dsc_top.set_fault(0, 0);
    expect_switch_at(first + hold_off + 1, CAUSE_AUTOMATIC);
    $display("short fault: %0d faulted strobes did not switch, %0d did, at frame %0d; the first list on port 1 came %0d frames after the first faulted strobe",
             hold_off, hold_off + 1, switch_frame, switch_frame - first);

    tb_dsc_top.set_auto_switch(1, 0);
    step();
    first = tb_dsc_top.current_frame + 1;
    tb_dsc_top.set_fault(1, 1);
    step();
    tb_dsc_top.set_fault(1, 0);
    expect_switch_at(first + 1, CAUSE_AUTOMATIC);
    $display("short fault: with HOLD_OFF 0 one faulted strobe at frame %0d switched back at frame %0d",
             first, switch_frame);

    // A resync and a repeated number count as any strobe
    tb_dsc_top.set_auto_switch(1, 2);
    step();
    first = tb_dsc_top.current_frame + 1;
    tb_dsc_top.set_fault(0, 1);
    step();
    tb_dsc_top.strobe_frame(first + 4);
    tb_dsc_top.settle();
    expect_switches();
    tb_dsc_top.strobe_frame(first + 4);
    tb_dsc_top.set_fault(0, 0);
    expect_switch_at(first + 5, CAUSE_AUTOMATIC);
    $display("short fault: a normal strobe, a resync and a repeated number, all faulted, switched at frame %0d",
             switch_frame);
  endtask

  // The standby port is faulted first, then the active one for long past the
  // hold-off: nothing switches until the standby port clears. From the other
  // side, with the old port still faulted, a fault of the new port does not
  // switch either.
  task automatic both_faulted();
    int hold_off;
    hold_off = 1;
    tb_dsc_top.set_auto_switch(1, hold_off);
    tb_dsc_top.set_fault(1, 1);
    step();
    tb_dsc_top.set_fault(0, 1);
    step(hold_off + 4);
    expect_status(0, -1, -1, 3);
    expect_no_switch();

    tb_dsc_top.set_fault(1, 0);
    step();
    expect_switch_at(tb_dsc_top.current_frame + 1, CAUSE_AUTOMATIC);
    $display("both faulted: %0d strobes with both faults set did not switch; port 1 cleared and the block switched at frame %0d",
             hold_off + 4, switch_frame);

    tb_dsc_top.set_fault(1, 1);
    step(hold_off + 4);
    expect_status(0, -1, -1, 3);
    expect_no_switch();
    tb_dsc_top.set_fault(0, 0);
    tb_dsc_top.set_fault(1, 0);
    step(2);
    expect_no_switch();
  endtask

  // The counts run while automatic switching is off. Enabling it with the
  // count past the hold-off switches at the next strobe.
  task automatic auto_disabled();
    int hold_off;
    hold_off = 2;
    tb_dsc_top.set_auto_switch(0, hold_off);
    tb_dsc_top.set_fault(0, 1);
    step(hold_off + 4);
    expect_no_switch();
    tb_dsc_top.set_auto_switch(1, hold_off);
    step();
    expect_switch_at(tb_dsc_top.current_frame + 1, CAUSE_AUTOMATIC);
    $display("automatic switching off: %0d faulted strobes did not switch; enabled, it switched at frame %0d",
             hold_off + 4, switch_frame);

    // The same from port 1, whose count also ran while it was active and
    // switching was off
    tb_dsc_top.set_fault(0, 0);
    tb_dsc_top.set_auto_switch(0, hold_off);
    tb_dsc_top.set_fault(1, 1);
    step(hold_off + 2);
    expect_no_switch();
    tb_dsc_top.set_auto_switch(1, hold_off);
    step();
    tb_dsc_top.set_fault(1, 0);
    expect_switch_at(tb_dsc_top.current_frame + 1, CAUSE_AUTOMATIC);

    // A disabled rule with the count below the hold-off does nothing when
    // enabled until the count passes it
    tb_dsc_top.set_auto_switch(0, 3);
    tb_dsc_top.set_fault(0, 1);
    step(2);
    tb_dsc_top.set_auto_switch(1, 3);
    step();
    expect_no_switch();
    step();
    tb_dsc_top.set_fault(0, 0);
    expect_switch_at(tb_dsc_top.current_frame + 1, CAUSE_AUTOMATIC);
  endtask

  // A command for the active port taken at the same build start as an
  // automatic switch: one switch, cause automatic. Then a command for the
  // other port with an automatic request: one switch, cause both.
  task automatic force_active_port();
    bit [31:0] frame;
    tb_dsc_top.set_auto_switch(1, 1);
    frame = tb_dsc_top.current_frame + 4;
    tb_dsc_top.force_switch(0, frame);
    expect_status(1, 0, 0);
    step_to(frame - 3);
    tb_dsc_top.set_fault(0, 1);
    step(2);
    tb_dsc_top.set_fault(0, 0);
    expect_switch_at(frame, CAUSE_AUTOMATIC);
    expect_status(0);
    $display("forced command for the active port with an automatic switch at frame %0d: cause %0d, %0d switch",
             frame, cause, switches);

    frame = tb_dsc_top.current_frame + 4;
    tb_dsc_top.force_switch(0, frame);
    expect_status(1, 0, 0);
    step_to(frame - 3);
    tb_dsc_top.set_fault(1, 1);
    step(2);
    tb_dsc_top.set_fault(1, 0);
    expect_switch_at(frame, CAUSE_BOTH);
    expect_status(0);
    $display("forced command for the other port with an automatic switch at frame %0d: cause %0d, %0d switches",
             frame, cause, switches);
  endtask

  // A pending command replaced by one for a later frame, by one naming the
  // active port and by one for an earlier frame
  task automatic force_replaced();
    bit [31:0] first, second;
    first = tb_dsc_top.current_frame + 3;
    second = tb_dsc_top.current_frame + 6;
    tb_dsc_top.force_switch(1, first);
    expect_status(1, 1, 0);
    tb_dsc_top.force_switch(1, second);
    expect_status(1, 1, 0);
    step_to(first);
    expect_no_switch();
    expect_status(1, 1, 0);
    step_to(second - 1);
    expect_switch_at(second, CAUSE_FORCED);
    expect_status(0);
    $display("replaced command: no switch at frame %0d, switch at frame %0d", first, second);

    first = tb_dsc_top.current_frame + 3;
    tb_dsc_top.force_switch(0, first);
    tb_dsc_top.force_switch(1, first);
    expect_status(1, 1, 0);
    step_to(first);
    expect_no_switch();
    expect_status(0);

    first = tb_dsc_top.current_frame + 6;
    second = tb_dsc_top.current_frame + 3;
    tb_dsc_top.force_switch(0, first);
    tb_dsc_top.force_switch(0, second);
    expect_status(1, 0, 0);
    step_to(second - 1);
    expect_switch_at(second, CAUSE_FORCED);
    expect_status(0);
    step_to(first + 1);
    expect_no_switch();
    $display("replaced command: a command for the active port did nothing, an earlier one switched at frame %0d and nothing happened at frame %0d",
             second, first);
  endtask

  // Port 0 fails and the block moves to port 1. With port 0 still faulted a
  // fault of port 1 does nothing. Port 0 recovers, and the fault of port 1,
  // already past the hold-off, takes the block back at the next strobe. Port
  // 1 recovering does not bring it back; a new fault of port 0 does.
  task automatic recover();
    bit [31:0] first;
    tb_dsc_top.set_auto_switch(1, 1);
    first = tb_dsc_top.current_frame + 1;
    tb_dsc_top.set_fault(0, 1);
    step(2);
    expect_switch_at(first + 2, CAUSE_AUTOMATIC);

    tb_dsc_top.set_fault(1, 1);
    step(4);
    expect_no_switch();

    tb_dsc_top.set_fault(0, 0);
    step();
    expect_switch_at(tb_dsc_top.current_frame + 1, CAUSE_AUTOMATIC);

    tb_dsc_top.set_fault(1, 0);
    step(4);
    expect_no_switch();

    first = tb_dsc_top.current_frame + 1;
    tb_dsc_top.set_fault(0, 1);
    step(2);
    tb_dsc_top.set_fault(0, 0);
    expect_switch_at(first + 2, CAUSE_AUTOMATIC);
    $display("recovery: %0d switches, the last at frame %0d after a fault of the port that had recovered",
             switches, switch_frame);
  endtask

  // Commands for the frame of the latest build started, for an older frame
  // and for one half the frame space back are refused, count COMMIT_REFUSED
  // and leave a pending command as it was.
  task automatic force_late();
    bit [31:0] built, refused_before, refused_after;
    int refusals;
    tb_dsc_top.settle();
    tb_dsc_top.read_counter(CNT_COMMIT_REFUSED, refused_before);
    built = tb_dsc_top.current_frame + 1;
    refusals = 0;

    tb_dsc_top.force_switch(0, built, 1);
    refusals++;
    expect_status(0, -1, 1);
    tb_dsc_top.force_switch(0, built - 5, 1);
    refusals++;
    tb_dsc_top.force_switch(0, built - 32'h8000_0000, 1);
    refusals++;
    expect_status(0, -1, 1);

    tb_dsc_top.force_switch(0, built + 1);
    expect_status(1, 0, 0);
    tb_dsc_top.force_switch(1, built, 1);
    refusals++;
    expect_status(1, 0, 1);
    tb_dsc_top.read_counter(CNT_COMMIT_REFUSED, refused_after);
    if (refused_after - refused_before != 32'(refusals))
      tb_dsc_top.tb_fail($sformatf("COMMIT_REFUSED went from %0d to %0d after %0d late commands",
                                   refused_before, refused_after, refusals));
    step();
    expect_switch_at(built + 1, CAUSE_FORCED);
    expect_status(0, -1, 1);
    tb_dsc_top.force_switch(1, tb_dsc_top.current_frame + 3);
    expect_status(1, 1, 0);
    step_to(tb_dsc_top.current_frame + 2);
    expect_switch_at(tb_dsc_top.current_frame + 1, CAUSE_FORCED);
    $display("late commands: %0d refused after the build of frame %0d had started, the pending command switched at frame %0d",
             refusals, built, built + 1);
  endtask

  initial if (tb_dsc_top.selected("protect_rules")) begin
    case (tb_dsc_top.variant)
      0: begin
        set_up();
        short_fault();
      end
      1: begin
        set_up();
        both_faulted();
      end
      2: begin
        set_up();
        auto_disabled();
      end
      3: begin
        set_up();
        force_active_port();
      end
      4: begin
        set_up();
        force_replaced();
      end
      5: begin
        set_up();
        recover();
      end
      default: begin
        set_up(1);
        force_late();
      end
    endcase
    step(2);
    tb_dsc_top.finish_test();
  end

endmodule
