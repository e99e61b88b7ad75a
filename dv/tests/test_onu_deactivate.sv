module test_onu_deactivate;

  import dsc_tb_pkg::*;

  // No grant reaches the ONU from frame `first` on
  task automatic expect_no_grant(int onu, bit [31:0] first, bit [31:0] last);
    tb_record_t records[$];
    for (bit [31:0] frame = first; frame_diff(last, frame) >= 0; frame++) begin
      void'(tb_dsc_top.sent_records(frame, records));
      foreach (records[r])
        if (!rec_flags(records[r])[FLAG_EMPTY] && !rec_flags(records[r])[FLAG_QUIET] &&
            rec_onu(records[r]) == onu)
          tb_dsc_top.tb_fail($sformatf("inactive ONU %0d granted: %s", onu,
                                       record_text(records[r])));
    end
  endtask

  initial if (tb_dsc_top.selected("onu_deactivate")) begin
    int entries, onu, inactive_reports;
    bit [31:0] switch_frame;
    entries = (tb_dsc_top.FH_ALLOCS < 4) ? tb_dsc_top.FH_ALLOCS : 4;
    inactive_reports = 0;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, 4, $urandom());

    // Entry 0's ONU sits at the largest equalization delay, and the entry has
    // fixed words, which need no report
    onu = tb_dsc_top.cfg.fh_onu[0];
    tb_dsc_top.cfg.fh_fixed[0] = 16'd6;
    tb_dsc_top.cfg.onu_eqd[onu] = tb_dsc_top.cfg.timing.fl;
    tb_dsc_top.write_config(1);
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 2, 4 * entries);

    // Deactivated halfway through a frame, with reports in every bank
    tb_dsc_top.next_frame();
    tb_dsc_top.random_reports(4 * entries);
    tb_dsc_top.wait_cycles(BUILD_BOUND / 2);
    switch_frame = tb_dsc_top.current_frame + 2;
    tb_dsc_top.cfg.onu_active[onu] = 0;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(switch_frame);
    for (int n = 0; n < tb_dsc_top.LOOKAHEAD + 3; n++) begin
      tb_dsc_top.next_frame();
      tb_dsc_top.random_reports(4 * entries);
      // Reports of the inactive ONU once the switch is through
      if (frame_diff(tb_dsc_top.current_frame + 1, switch_frame) >= 0) begin
        tb_dsc_top.report_at(0, tb_dsc_top.current_frame + 3, 100, 500, 0);
        inactive_reports++;
      end
    end
    tb_dsc_top.settle();
    expect_no_grant(onu, switch_frame, tb_dsc_top.current_frame);
    tb_dsc_top.expect_counter(CNT_ADV_ONU_INACTIVE, 32'(inactive_reports));

    // Back again: the reports made before are never granted
    tb_dsc_top.cfg.onu_active[onu] = 1;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(tb_dsc_top.current_frame + 2);
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 3, 4 * entries);
    tb_dsc_top.finish_test();
  end

endmodule
