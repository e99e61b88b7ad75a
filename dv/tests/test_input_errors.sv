module test_input_errors;

  import dsc_tb_pkg::*;

  int counts[COUNTERS];

  task automatic adv_beats(bit [63:0] first, bit [63:0] second, int beats_in_message);
    bit [63:0] beats[$];
    bit lasts[$];
    for (int b = 0; b < beats_in_message; b++) begin
      beats.push_back(b == 0 ? first : (b == 1 ? second : 64'($urandom())));
      lasts.push_back(b == beats_in_message - 1);
    end
    tb_dsc_top.du.send_beats(beats, lasts);
  endtask

  task automatic sts_beats(bit [63:0] first, bit [63:0] second, int beats_in_message);
    bit [63:0] beats[$];
    bit lasts[$];
    for (int b = 0; b < beats_in_message; b++) begin
      beats.push_back(b == 0 ? first : (b == 1 ? second : 64'($urandom())));
      lasts.push_back(b == beats_in_message - 1);
    end
    tb_dsc_top.receiver.send_beats(beats, lasts);
  endtask

  // A good advance report of entry 0 for a frame in the window, as beats
  task automatic good_report(output bit [63:0] first, output bit [63:0] second);
    tb_config_t c;
    c = tb_dsc_top.active_config();
    void'(arrival_for(c.timing, tb_dsc_top.current_frame + 3, 1000, c.onu_eqd[c.fh_onu[0]], 0.5,
                      first));
    second = tb_dsc_top.du.report_beat1(c.fh_onu[0], c.fh_alloc_id[0], 16'd64);
  endtask

  task automatic malformed_advance();
    bit [63:0] first, second;
    good_report(first, second);
    adv_beats(first, second, 1);
    adv_beats(first, second, 3);
    adv_beats(first, {4'd2, second[59:0]}, 2);
    adv_beats(first, second | (64'h1 << 57), 2);
    adv_beats(first, second | (64'h1 << 46), 2);
    adv_beats(first, second | (64'h1 << 20), 2);
    adv_beats(first, {second[63:16], 16'd0}, 2);
    adv_beats(first, {second[63:56], 8'(tb_dsc_top.ONUS), second[47:0]}, 2);
    counts[CNT_ADV_MALFORMED] += 8;
  endtask

  task automatic rejected_advance();
    bit [63:0] first, second;
    tb_config_t c;
    c = tb_dsc_top.active_config();
    good_report(first, second);

    // No enabled entry has the Alloc-ID
    adv_beats(first, {second[63:46], 14'(c.fh_alloc_id[0] + 1), second[31:0]}, 2);
    counts[CNT_ADV_UNKNOWN]++;

    // Another ONU than the entry's
    adv_beats(first, {second[63:56], 8'((c.fh_onu[0] + 1) % tb_dsc_top.ONUS), second[47:0]}, 2);
    counts[CNT_ADV_ONU_MISMATCH]++;

    // Past either end of the window, and beyond 32 signed bits of ticks
    tb_dsc_top.report_at(0, tb_dsc_top.current_frame + tb_dsc_top.LOOKAHEAD + 2, 10, 8, 0);
    tb_dsc_top.report_at(0, tb_dsc_top.current_frame - tb_dsc_top.LOOKAHEAD - 1, 10, 8, 0);
    adv_beats(first + 64'h1_0000_0000, second, 2);
    adv_beats(first - 64'h1_0000_0000, second, 2);
    counts[CNT_ADV_OUT_OF_WINDOW] += 4;

    // Late, rebinned
    tb_dsc_top.report_at(0, tb_dsc_top.current_frame + 1, 10, 8, 0);
    tb_dsc_top.report_at(0, tb_dsc_top.current_frame, 10, 8, 0);
    counts[CNT_ADV_LATE] += 2;
  endtask

  task automatic full_bank();
    bit [31:0] frame;
    frame = tb_dsc_top.current_frame + tb_dsc_top.LOOKAHEAD + 1;
    for (int r = 0; r < tb_dsc_top.REPORT_DEPTH + 3; r++)
      tb_dsc_top.report_at(0, frame, $urandom_range(tb_dsc_top.cfg.timing.fl - 1), 4, 0);
    counts[CNT_ADV_BANK_FULL] += 3;
  endtask

  task automatic malformed_status();
    bit [63:0] status0, outcome1;
    status0 = {TYPE_STATUS, 12'd0, 16'h0100, tb_dsc_top.current_frame};
    sts_beats(status0, 64'd10, 1);
    sts_beats(status0, 64'd10, 3);
    sts_beats({TYPE_ADVANCE, status0[59:0]}, 64'd10, 2);
    sts_beats(status0 | (64'h1 << 50), 64'd10, 2);
    sts_beats(status0, 64'd10 | (64'h1 << 30), 2);
    outcome1 = {31'd0, 1'b1, 16'd20, 16'd10};
    sts_beats({TYPE_OUTCOME, status0[59:0]}, outcome1 | (64'h1 << 40), 2);
    sts_beats({TYPE_OUTCOME, status0[59:0]}, {31'd0, 1'b1, 16'd20, 16'd21}, 2);
    sts_beats({TYPE_OUTCOME, status0[59:0]}, {31'd0, 1'b0, 16'd20, 16'd1}, 2);
    counts[CNT_STS_MALFORMED] += 8;
  endtask

  // One refused commit per reason, each put right again
  task automatic refused_commits();
    tb_config_t good;
    bit [31:0] frame;
    good = tb_dsc_top.cfg;
    frame = tb_dsc_top.current_frame;

    tb_dsc_top.commit(frame + 1, 1);
    counts[CNT_COMMIT_REFUSED]++;

    for (int reason = 0; reason < 17; reason++) begin
      tb_dsc_top.cfg = good;
      case (reason)
        0: tb_dsc_top.cfg.timing.num = 0;
        1: tb_dsc_top.cfg.timing.den = 0;
        2: tb_dsc_top.cfg.timing.fl = 0;
        3: tb_dsc_top.cfg.fh_splits[0] = 0;
        4: tb_dsc_top.cfg.fh_splits[0] = 5'(tb_dsc_top.MAX_SPLITS + 1);
        5: tb_dsc_top.cfg.fh_onu[0] = 8'(tb_dsc_top.ONUS);
        6: tb_dsc_top.cfg.fh_phase[0] = 16'(profile_overhead(good, good.fh_profile[0]) - 1);
        7: tb_dsc_top.cfg.fh_phase[0] = good.timing.fl;
        8: begin
          if (tb_dsc_top.MAX_SPLITS < 2) continue;
          tb_dsc_top.cfg.fh_splits[0] = 5'd2;
          tb_dsc_top.cfg.fh_spacing[0] = 16'(profile_overhead(good, good.fh_profile[0]));
        end
        9: begin
          if (tb_dsc_top.FH_ALLOCS < 2) continue;
          tb_dsc_top.cfg.fh_enable[1] = 1;
          tb_dsc_top.cfg.fh_alloc_id[1] = good.fh_alloc_id[0];
        end
        10: tb_dsc_top.cfg.onu_eqd[good.fh_onu[0]] = 16'(good.timing.fl + 1);
        11: begin
          tb_dsc_top.cfg.quiet_enable[0] = 1;
          tb_dsc_top.cfg.quiet_start[0] = 16'd200;
          tb_dsc_top.cfg.quiet_length[0] = 16'd10;
          tb_dsc_top.cfg.quiet_enable[1] = 1;
          tb_dsc_top.cfg.quiet_start[1] = 16'd100;
          tb_dsc_top.cfg.quiet_length[1] = 16'd10;
        end
        12: begin
          tb_dsc_top.cfg.quiet_enable[0] = 1;
          tb_dsc_top.cfg.quiet_start[0] = 16'd100;
          tb_dsc_top.cfg.quiet_length[0] = 16'd50;
          tb_dsc_top.cfg.quiet_enable[1] = 1;
          tb_dsc_top.cfg.quiet_start[1] = 16'd120;
          tb_dsc_top.cfg.quiet_length[1] = 16'd10;
        end
        13: begin
          tb_dsc_top.cfg.quiet_enable[2] = 1;
          tb_dsc_top.cfg.quiet_start[2] = 16'd300;
          tb_dsc_top.cfg.quiet_length[2] = 16'd0;
        end
        14: begin
          tb_dsc_top.cfg.quiet_enable[3] = 1;
          tb_dsc_top.cfg.quiet_start[3] = 16'(good.timing.fl - 5);
          tb_dsc_top.cfg.quiet_length[3] = 16'd6;
        end
        15: tb_dsc_top.cfg.min_grant = 0;
        16: tb_dsc_top.cfg.wait_bin = 0;
        default: ;
      endcase
      tb_dsc_top.write_config();
      tb_dsc_top.commit(frame + 3, 1);
      counts[CNT_COMMIT_REFUSED]++;
    end
    tb_dsc_top.cfg = good;
    tb_dsc_top.write_config();
  endtask

  // Refused accesses change nothing
  task automatic refused_accesses();
    bit [31:0] value;
    tb_dsc_top.write_checked(REG_ID, 32'h1234_5678, 1);
    tb_dsc_top.write_checked(REG_STATUS, 32'h0, 1);
    tb_dsc_top.write_checked(REG_COUNTER_BASE, 32'h0, 1);
    tb_dsc_top.write_checked(TABLE_LEDGER, 32'h0, 1);
    tb_dsc_top.write_checked(TABLE_HISTOGRAM, 32'h0, 1);
    tb_dsc_top.write_checked(TABLE_STATISTICS, 32'h0, 1);
    tb_dsc_top.write_checked(16'h0038, 32'h0, 1);
    tb_dsc_top.write_checked(TABLE_ALLOC + 12, 32'h0, 1);
    tb_dsc_top.read(16'h003C, value);
    tb_dsc_top.read(16'h0064, value);
    tb_dsc_top.read(TABLE_ALLOC + 12, value);
    tb_dsc_top.read(TABLE_STATISTICS + 24, value);
    tb_dsc_top.read(TABLE_FRONTHAUL + 16'(16 * tb_dsc_top.FH_ALLOCS), value);
    tb_dsc_top.read(TABLE_ONU + 16'(4 * tb_dsc_top.ONUS), value);
    tb_dsc_top.read(16'h1400, value);

    // Byte strobes on a shadow register
    tb_dsc_top.write(REG_MIN_GRANT, 32'hFFFF_FFFF, 4'b0010);
    tb_dsc_top.read(REG_MIN_GRANT, value);
    tb_dsc_top.write(REG_MIN_GRANT, 32'(tb_dsc_top.cfg.min_grant), 4'b0011);
    tb_dsc_top.read(REG_MIN_GRANT, value);

    // Shadow writes and a second commit while one is pending
    tb_dsc_top.commit(tb_dsc_top.current_frame + 3);
    tb_dsc_top.write_checked(REG_FRAME_LENGTH, 32'd100, 1);
    tb_dsc_top.write_checked(TABLE_ONU, 32'd0, 1);
    tb_dsc_top.write_checked(TABLE_ALLOC, 32'd0, 1);
    tb_dsc_top.write_checked(REG_COMMIT, tb_dsc_top.current_frame + 4, 1);
    tb_dsc_top.read(REG_FRAME_LENGTH, value);
  endtask

  initial if (tb_dsc_top.selected("input_errors")) begin
    int entries, alarms;
    bit [31:0] value;
    foreach (counts[k]) counts[k] = 0;
    entries = tb_dsc_top.FH_ALLOCS;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);

    // While not running every message is dropped, and strobes are ignored
    tb_dsc_top.du.send_report(8'd0, 14'd5, 64'd1000, 16'd8);
    tb_dsc_top.receiver.send_status_report(16'h0200, 32'd3, 24'd10);
    tb_dsc_top.quiet_inputs();
    counts[CNT_IDLE_DROP] += 2;
    tb_dsc_top.expect_counter(CNT_IDLE_DROP, 32'(counts[CNT_IDLE_DROP]));

    tb_dsc_top.bring_up(entries, 2, $urandom());
    tb_dsc_top.write(REG_TOD_THRESHOLD, 32'd1000);
    tb_dsc_top.tod_jitter = 0;
    tb_dsc_top.run_frames(3, entries);

    tb_dsc_top.next_frame();
    malformed_advance();
    rejected_advance();
    tb_dsc_top.wait_reports_sent();
    tb_dsc_top.next_frame();
    full_bank();
    malformed_status();
    tb_dsc_top.settle();
    foreach (counts[k])
      if (k != CNT_IDLE_DROP && k != CNT_COMMIT_REFUSED && counts[k] != 0)
        tb_dsc_top.expect_counter(k, 32'(counts[k]));

    // Inactive ONU, by a commit and back
    tb_dsc_top.cfg.onu_active[tb_dsc_top.cfg.fh_onu[0]] = 0;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(tb_dsc_top.current_frame + 2);
    tb_dsc_top.run_frames(2, 0);
    tb_dsc_top.report_at(0, tb_dsc_top.current_frame + 3, 50, 8, 0);
    counts[CNT_ADV_ONU_INACTIVE]++;
    tb_dsc_top.cfg.onu_active[tb_dsc_top.cfg.fh_onu[0]] = 1;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(tb_dsc_top.current_frame + 2);
    tb_dsc_top.run_frames(2, 0);
    tb_dsc_top.settle();
    tb_dsc_top.expect_counter(CNT_ADV_ONU_INACTIVE, 32'(counts[CNT_ADV_ONU_INACTIVE]));

    refused_commits();
    tb_dsc_top.expect_counter(CNT_COMMIT_REFUSED, 32'(counts[CNT_COMMIT_REFUSED]));
    refused_accesses();

    // Early strobes, and TOD far off on some frames
    tb_dsc_top.run_frames(2, entries);
    tb_dsc_top.early_strobe(MIN_STROBE_SPACING - 1, tb_dsc_top.current_frame + 1);
    tb_dsc_top.next_frame();
    tb_dsc_top.early_strobe(MIN_STROBE_SPACING / 2, tb_dsc_top.current_frame + 7);
    tb_dsc_top.next_frame();
    alarms = 0;
    tb_dsc_top.settle();
    tb_dsc_top.read_counter(CNT_TOD_ALARM, value);
    for (int n = 0; n < 4; n++) begin
      tb_dsc_top.tod_offset_ticks = (n % 2) ? 64'sd10000 : -64'sd9000;
      tb_dsc_top.next_frame();
      alarms++;
    end
    tb_dsc_top.tod_offset_ticks = 0;
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    tb_dsc_top.expect_counter(CNT_TOD_ALARM, value + 32'(alarms));
    tb_dsc_top.expect_counter(CNT_STROBE_EARLY, 32'd2);

    // Status bits, their interrupt, and clearing
    tb_dsc_top.read(REG_IRQ_STATUS, value);
    tb_dsc_top.write(REG_IRQ_STATUS, 32'h0000_0005);
    tb_dsc_top.read(REG_IRQ_STATUS, value);
    tb_dsc_top.write(REG_IRQ_ENABLE, 32'h0000_0002);
    tb_dsc_top.read(REG_IRQ_STATUS, value);
    tb_dsc_top.check_counters();
    tb_dsc_top.write(REG_CTRL, 32'h3);
    tb_dsc_top.check_counters();
    tb_dsc_top.run_frames(2, entries);
    tb_dsc_top.finish_test();
  end

endmodule
