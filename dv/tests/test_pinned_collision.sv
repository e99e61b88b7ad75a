module test_pinned_collision;

  import dsc_tb_pkg::*;

  // Entry 0 reports at a fixed radio time, so the word they land on moves
  // with the equalization delay of its ONU
  task automatic fixed_time_report(bit [31:0] frame, int word, int eqd_then, int bytes);
    bit [63:0] arrival;
    void'(arrival_for(tb_dsc_top.cfg.timing, frame, word, eqd_then, 0.5, arrival));
    tb_dsc_top.du.send_report(tb_dsc_top.cfg.fh_onu[0], tb_dsc_top.cfg.fh_alloc_id[0], arrival,
                              16'(bytes));
  endtask

  task automatic expect_first(bit [31:0] frame, int entry, bit first);
    tb_record_t record;
    if (!tb_dsc_top.find_pinned(frame, entry, 0, record))
      tb_dsc_top.tb_fail($sformatf("frame %0d has no grant of entry %0d", frame, entry));
    else if (rec_flags(record)[FLAG_FIRST] != first)
      tb_dsc_top.tb_fail($sformatf("frame %0d entry %0d FIRST is %b, expected %b: %s", frame,
                                   entry, rec_flags(record)[FLAG_FIRST], first,
                                   record_text(record)));
  endtask

  task automatic two_onus();
    int eqd;
    bit [31:0] frame, switch_frame;
    tb_dsc_top.default_config(3, 1, $urandom());
    tb_dsc_top.cfg.fh_onu[0] = 8'd3;
    tb_dsc_top.cfg.fh_profile[0] = 2'd2;
    tb_dsc_top.cfg.fh_splits[0] = 5'd2;
    tb_dsc_top.cfg.fh_phase[0] = 16'd1060;
    tb_dsc_top.cfg.fh_spacing[0] = 16'd20000;
    for (int i = 1; i < 3; i++) begin
      tb_dsc_top.cfg.fh_onu[i] = 8'd5;
      tb_dsc_top.cfg.fh_profile[i] = 2'd0;
    end
    tb_dsc_top.cfg.fh_phase[1] = 16'd1000;
    tb_dsc_top.cfg.fh_fixed[1] = 16'd100;
    tb_dsc_top.cfg.fh_phase[2] = 16'd1100;
    tb_dsc_top.cfg.fh_fixed[2] = 16'd50;
    eqd = 2000;
    tb_dsc_top.cfg.onu_eqd[3] = 16'(eqd);
    tb_dsc_top.write_config(1);
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;

    // Entry 2 joins the burst of entry 1 while entry 0 lands in its later slot
    for (int n = 0; n < 4; n++) begin
      tb_dsc_top.next_frame();
      fixed_time_report(tb_dsc_top.current_frame + 3, 1200, eqd, 100 + 300 * (n % 2));
    end
    tb_dsc_top.settle();
    expect_first(tb_dsc_top.current_frame, 2, 0);

    // The delay moves the same arrivals 300 words earlier, into entry 0's
    // first slot, which cuts or drops entry 1 and entry 2
    switch_frame = tb_dsc_top.current_frame + 2;
    tb_dsc_top.cfg.onu_eqd[3] = 16'(eqd - 300);
    tb_dsc_top.write_config();
    tb_dsc_top.commit(switch_frame);
    for (int n = 0; n < tb_dsc_top.LOOKAHEAD + 6; n++) begin
      tb_dsc_top.next_frame();
      fixed_time_report(tb_dsc_top.current_frame + 3, 1200, eqd, 100 + 300 * (n % 2));
    end
    tb_dsc_top.settle();

    // A cut entry 1 leaves entry 2 a burst of its own
    frame = tb_dsc_top.current_frame;
    for (int back = 0; back < 4; back++) begin
      tb_record_t first_grant;
      if (tb_dsc_top.find_pinned(frame - back, 1, 0, first_grant) &&
          rec_size(first_grant) < 100 && tb_dsc_top.find_pinned(frame - back, 2, 0, first_grant))
        expect_first(frame - back, 2, 1);
    end

    // Entry 0 before the pair drops its first grant
    tb_dsc_top.cfg.fh_phase[0] = 16'd980;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(tb_dsc_top.current_frame + 2);
    for (int n = 0; n < tb_dsc_top.LOOKAHEAD + 6; n++) begin
      tb_dsc_top.next_frame();
      fixed_time_report(tb_dsc_top.current_frame + 3, 1200, eqd, 20 + 100 * (n % 3));
    end
  endtask

  // With a single entry the collisions are with quiet windows
  task automatic quiet_windows();
    tb_dsc_top.default_config(1, 1, $urandom());
    tb_dsc_top.cfg.fh_phase[0] = 16'd1000;
    tb_dsc_top.cfg.fh_fixed[0] = 16'd100;
    tb_dsc_top.write_config(1);
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    tb_dsc_top.run_frames(3, 1);

    // A window inside the grant cuts it
    tb_dsc_top.cfg.quiet_enable[0] = 1;
    tb_dsc_top.cfg.quiet_start[0] = 16'd1050;
    tb_dsc_top.cfg.quiet_length[0] = 16'd20;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(tb_dsc_top.current_frame + 2);
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 3, 1);

    // A window over the overhead drops it
    tb_dsc_top.cfg.quiet_start[0] = 16'd970;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(tb_dsc_top.current_frame + 2);
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 3, 1);
  endtask

  initial if (tb_dsc_top.selected("pinned_collision")) begin
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    if (tb_dsc_top.FH_ALLOCS >= 3) two_onus();
    else quiet_windows();
    tb_dsc_top.finish_test();
  end

endmodule
