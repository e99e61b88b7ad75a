module test_wavelengths;

  import dsc_tb_pkg::*;

  int fl;

  // LIST CHECKS
  // Also called by the other wavelength tests.
  function automatic bit is_fill(tb_record_t record);
    bit [7:0] flags;
    flags = rec_flags(record);
    return !flags[FLAG_PINNED] && !flags[FLAG_QUIET] && !flags[FLAG_EMPTY];
  endfunction

  // Groups of one wavelength each, contiguous, in the order that starts at
  // the frame number modulo WAVELENGTHS, each in start-word order
  function automatic void check_groups(bit [31:0] frame);
    tb_record_t records[$];
    int rank, previous_rank, previous_start;
    if (!tb_dsc_top.sent_records(frame, records) || records.size() == 0) return;
    if (rec_flags(records[0])[FLAG_EMPTY] || rec_flags(records[0])[FLAG_REPEAT]) return;
    previous_rank = -1;
    previous_start = -1;
    foreach (records[r]) begin
      rank = (rec_wavelength(records[r]) - int'(frame % tb_dsc_top.WAVELENGTHS) +
              tb_dsc_top.WAVELENGTHS) % tb_dsc_top.WAVELENGTHS;
      if (rank < previous_rank || (rank == previous_rank && int'(rec_start(records[r])) < previous_start))
        tb_dsc_top.tb_fail($sformatf("frame %0d record %0d out of wavelength group order: %s",
                                     frame, r, record_text(records[r])));
      if (rank != previous_rank) previous_start = -1;
      previous_rank = rank;
      previous_start = int'(rec_start(records[r]));
    end
  endfunction

  // No two spans of one wavelength overlap, overhead included
  function automatic void check_spans(bit [31:0] frame);
    tb_record_t records[$];
    int span_end[4];
    if (!tb_dsc_top.sent_records(frame, records)) return;
    foreach (span_end[w]) span_end[w] = 0;
    foreach (records[r]) begin
      int w, low;
      if (rec_flags(records[r])[FLAG_EMPTY] || rec_flags(records[r])[FLAG_REPEAT]) return;
      w = rec_wavelength(records[r]);
      low = int'(rec_start(records[r]));
      if (rec_flags(records[r])[FLAG_FIRST])
        low -= profile_overhead(tb_dsc_top.cfg, rec_profile(records[r]));
      if (low < span_end[w])
        tb_dsc_top.tb_fail($sformatf("frame %0d record %0d overlaps its wavelength's span ending at %0d: %s",
                                     frame, r, span_end[w], record_text(records[r])));
      if (int'(rec_start(records[r])) + int'(rec_size(records[r])) > span_end[w])
        span_end[w] = int'(rec_start(records[r])) + int'(rec_size(records[r]));
    end
  endfunction

  // SET-UP
  task automatic set_up(int entries, int splits);
    entries = (entries < tb_dsc_top.FH_ALLOCS) ? entries : tb_dsc_top.FH_ALLOCS;
    splits = (splits < tb_dsc_top.MAX_SPLITS) ? splits : tb_dsc_top.MAX_SPLITS;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, splits, $urandom());
    fl = int'(tb_dsc_top.cfg.timing.fl);
    for (int i = 0; i < entries; i++) tb_dsc_top.cfg.fh_fixed[i] = 16'd40;
    for (int o = 0; o < tb_dsc_top.ONUS; o++)
      tb_dsc_top.cfg.onu_wavelength[o] = 2'(o % tb_dsc_top.WAVELENGTHS);
  endtask

  task automatic start();
    tb_dsc_top.commit_at_start();
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
  endtask

  // Best-effort entries from FH_ALLOCS on, each ONU's own wavelength, with
  // a backlog and a status report once the block runs
  task automatic best_effort(int count, int assured, int maximum);
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.FH_ALLOCS + count && a < tb_dsc_top.ALLOCS;
         a++) begin
      tb_dsc_top.write_alloc(a, 14'(3000 + a), 8'(a % tb_dsc_top.ONUS), 2'(a % 4), 2'(a % 3), 1,
                             16'(assured), 16'(maximum), 8'($urandom_range(8, 1)));
      tb_dsc_top.receiver.onus.arrive_best_effort(a, 1000000);
    end
  endtask

  task automatic report_backlogs(int count);
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.FH_ALLOCS + count && a < tb_dsc_top.ALLOCS;
         a++)
      tb_dsc_top.receiver.send_status_report(16'(a << 7), tb_dsc_top.current_frame,
                                             24'(tb_dsc_top.receiver.onus.backlog[a]));
  endtask

  task automatic check_frame(bit [31:0] frame);
    check_groups(frame);
    check_spans(frame);
  endtask

  // CASES
  // A quiet window on the wavelength next to entry 0's sits on the words of
  // entry 0's first grant and collides with nothing. A second window on
  // entry 0's own wavelength, inside the same grant, cuts it.
  task automatic quiet_beside_grant();
    int own, other, slot_start;
    bit [31:0] frame;
    tb_record_t records[$];
    tb_record_t grant;
    set_up(4, 4);
    tb_dsc_top.cfg.fh_phase[0] = 16'd1000;
    best_effort(64, 8, 400);
    start();
    tb_dsc_top.run_frames(2, 0);
    report_backlogs(64);
    tb_dsc_top.run_frames(2, 0);

    own = tb_dsc_top.cfg.onu_wavelength[tb_dsc_top.cfg.fh_onu[0]];
    other = (own + 1) % tb_dsc_top.WAVELENGTHS;
    slot_start = tb_dsc_top.cfg.fh_phase[0];
    tb_dsc_top.cfg.quiet_enable[0] = 1;
    tb_dsc_top.cfg.quiet_start[0] = 16'(slot_start - 30);
    tb_dsc_top.cfg.quiet_length[0] = 16'd100;
    tb_dsc_top.cfg.quiet_alloc_id[0] = 14'd77;
    tb_dsc_top.cfg.quiet_wavelength[0] = 2'(other);
    frame = tb_dsc_top.current_frame + 2;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(frame);
    tb_dsc_top.run_frames(3, 0);
    tb_dsc_top.settle();
    check_frame(frame);
    if (!tb_dsc_top.find_pinned(frame, 0, 0, grant) || rec_size(grant) != 40 ||
        rec_flags(grant)[FLAG_COLLISION] || rec_wavelength(grant) != own)
      tb_dsc_top.tb_fail($sformatf("frame %0d: entry 0's grant beside the window on wavelength %0d changed",
                                   frame, other));
    void'(tb_dsc_top.sent_records(frame, records));
    foreach (records[r])
      if (rec_flags(records[r])[FLAG_QUIET] &&
          (rec_wavelength(records[r]) != other || rec_flags(records[r])[FLAG_COLLISION] ||
           int'(rec_start(records[r])) != slot_start - 30 || rec_size(records[r]) != 100))
        tb_dsc_top.tb_fail($sformatf("frame %0d: quiet record %s", frame, record_text(records[r])));

    // Same words, own wavelength
    tb_dsc_top.cfg.quiet_enable[1] = 1;
    tb_dsc_top.cfg.quiet_start[1] = 16'(slot_start + 20);
    tb_dsc_top.cfg.quiet_length[1] = 16'd10;
    tb_dsc_top.cfg.quiet_alloc_id[1] = 14'd78;
    tb_dsc_top.cfg.quiet_wavelength[1] = 2'(own);
    frame = tb_dsc_top.current_frame + 2;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(frame);
    tb_dsc_top.run_frames(3, 0);
    tb_dsc_top.settle();
    check_frame(frame);
    if (!tb_dsc_top.find_pinned(frame, 0, 0, grant) || rec_size(grant) != 20 ||
        !rec_flags(grant)[FLAG_COLLISION])
      tb_dsc_top.tb_fail($sformatf("frame %0d: entry 0's grant not cut by the window on its wavelength",
                                   frame));
  endtask

  // Pinned fixed words in every slot and best-effort grants larger than the
  // gaps, so the fill passes MAX_RECORDS in every frame. The cap falls in a
  // group after the first, and on another wavelength in the next frame.
  task automatic record_cap_rotation();
    int entries, splits, width, capped[2];
    bit [31:0] caps_before, caps_after;
    set_up(tb_dsc_top.FH_ALLOCS, tb_dsc_top.MAX_SPLITS);
    entries = tb_dsc_top.FH_ALLOCS;
    splits = tb_dsc_top.MAX_SPLITS;
    width = (fl / splits) / entries;
    for (int i = 0; i < entries; i++) begin
      tb_dsc_top.cfg.fh_profile[i] = 2'd0;
      tb_dsc_top.cfg.fh_phase[i] = 16'(profile_overhead(tb_dsc_top.cfg, 0) + i * width);
      tb_dsc_top.cfg.fh_fixed[i] = 16'(width / 4);
    end
    tb_dsc_top.receiver.status_percent = 100;
    best_effort(tb_dsc_top.ALLOCS - tb_dsc_top.FH_ALLOCS, 4, 2000);
    start();
    tb_dsc_top.run_frames(2, 0);
    report_backlogs(tb_dsc_top.ALLOCS - tb_dsc_top.FH_ALLOCS);
    tb_dsc_top.run_frames(3, 0);
    tb_dsc_top.settle();
    tb_dsc_top.read_counter(CNT_RECORD_CAP, caps_before);

    for (int n = 0; n < 2; n++) begin
      tb_record_t records[$];
      bit [31:0] frame;
      tb_dsc_top.next_frame();
      tb_dsc_top.settle();
      frame = tb_dsc_top.current_frame;
      check_frame(frame);
      void'(tb_dsc_top.sent_records(frame, records));
      if (records.size() != tb_dsc_top.MAX_RECORDS)
        tb_dsc_top.tb_fail($sformatf("frame %0d: %0d records, the fill should stop at MAX_RECORDS",
                                     frame, records.size()));
      capped[n] = -1;
      foreach (records[r]) if (is_fill(records[r])) capped[n] = rec_wavelength(records[r]);
      if (capped[n] == int'(frame % tb_dsc_top.WAVELENGTHS))
        tb_dsc_top.tb_fail($sformatf("frame %0d: the cap falls in the first group", frame));
      $display("record cap: frame %0d, groups from wavelength %0d, fill stops on wavelength %0d",
               frame, frame % tb_dsc_top.WAVELENGTHS, capped[n]);
    end
    if (capped[0] == capped[1])
      tb_dsc_top.tb_fail($sformatf("the cap falls on wavelength %0d in two frames in a row",
                                   capped[0]));
    tb_dsc_top.read_counter(CNT_RECORD_CAP, caps_after);
    if (caps_after - caps_before < 2)
      tb_dsc_top.tb_fail($sformatf("RECORD_CAP rose by %0d over two capped frames",
                                   caps_after - caps_before));
  endtask

  // Refused and accepted commits for the wavelength rules
  task automatic refused(bit [31:0] first, int reason_bit, string reason);
    bit [31:0] status;
    tb_dsc_top.write_config();
    tb_dsc_top.commit(first, 1);
    tb_dsc_top.read(REG_COMMIT_STATUS, status);
    if (!status[reason_bit])
      tb_dsc_top.tb_fail($sformatf("%s: refused without its reason bit, status 0x%08h", reason,
                                   status));
  endtask

  task automatic accepted(bit [31:0] first);
    tb_dsc_top.write_config();
    tb_dsc_top.commit(first);
    tb_dsc_top.next_frame();
  endtask

  task automatic commit_checks();
    tb_config_t good;
    int onu;
    onu = tb_dsc_top.ONUS - 1;
    set_up(4, 4);
    tb_dsc_top.cfg.onu_eqd[onu] = 16'd1000;
    start();
    tb_dsc_top.run_frames(3, 0);
    good = tb_dsc_top.cfg;

    if (tb_dsc_top.WAVELENGTHS == 1) begin
      // Wavelength fields out of range, on an active and an inactive ONU
      tb_dsc_top.cfg.onu_wavelength[onu] = 2'd1;
      refused(tb_dsc_top.current_frame + 2, COMMIT_REASON_ONU, "active ONU on wavelength 1");
      tb_dsc_top.cfg.onu_active[onu] = 0;
      tb_dsc_top.cfg.onu_wavelength[onu] = 2'd2;
      refused(tb_dsc_top.current_frame + 2, COMMIT_REASON_ONU, "inactive ONU on wavelength 2");
      tb_dsc_top.cfg = good;
      tb_dsc_top.cfg.quiet_enable[0] = 1;
      tb_dsc_top.cfg.quiet_start[0] = 16'd5000;
      tb_dsc_top.cfg.quiet_length[0] = 16'd20;
      tb_dsc_top.cfg.quiet_wavelength[0] = 2'd1;
      refused(tb_dsc_top.current_frame + 2, COMMIT_REASON_QUIET, "quiet window on wavelength 1");
      tb_dsc_top.cfg = good;
    end else begin
      // Overlapping windows, on one wavelength and on two
      tb_dsc_top.cfg.quiet_enable[0] = 1;
      tb_dsc_top.cfg.quiet_start[0] = 16'd5000;
      tb_dsc_top.cfg.quiet_length[0] = 16'd100;
      tb_dsc_top.cfg.quiet_wavelength[0] = 2'd2;
      tb_dsc_top.cfg.quiet_enable[1] = 1;
      tb_dsc_top.cfg.quiet_start[1] = 16'd5050;
      tb_dsc_top.cfg.quiet_length[1] = 16'd100;
      tb_dsc_top.cfg.quiet_wavelength[1] = 2'd2;
      refused(tb_dsc_top.current_frame + 2, COMMIT_REASON_QUIET, "overlapping windows on one wavelength");
      tb_dsc_top.cfg.quiet_wavelength[1] = 2'd3;
      accepted(tb_dsc_top.current_frame + 2);

      // Out of start order in the table: on one wavelength, then across two
      tb_dsc_top.cfg.quiet_start[1] = 16'd1000;
      tb_dsc_top.cfg.quiet_wavelength[1] = 2'd2;
      refused(tb_dsc_top.current_frame + 2, COMMIT_REASON_QUIET, "windows of one wavelength out of order");
      tb_dsc_top.cfg.quiet_wavelength[1] = 2'd1;
      accepted(tb_dsc_top.current_frame + 2);

      // TUNE_WORDS plus a rise of 300 words at the smaller FL, then one above
      good = tb_dsc_top.cfg;
      tb_dsc_top.cfg.onu_wavelength[onu] = 2'((good.onu_wavelength[onu] + 1) % 4);
      tb_dsc_top.cfg.onu_eqd[onu] = 16'(good.onu_eqd[onu] + 300);
      tb_dsc_top.cfg.onu_tune[onu] = 16'(fl - 299);
      refused(tb_dsc_top.current_frame + 2, COMMIT_REASON_TUNING, "TUNE_WORDS one above the limit");
      tb_dsc_top.cfg.onu_tune[onu] = 16'(fl - 300);
      accepted(tb_dsc_top.current_frame + 2);

      // A fall of the delay is not credited
      good = tb_dsc_top.cfg;
      tb_dsc_top.cfg.onu_wavelength[onu] = 2'((good.onu_wavelength[onu] + 1) % 4);
      tb_dsc_top.cfg.onu_eqd[onu] = 16'(good.onu_eqd[onu] - 300);
      tb_dsc_top.cfg.onu_tune[onu] = 16'(fl + 1);
      refused(tb_dsc_top.current_frame + 2, COMMIT_REASON_TUNING, "TUNE_WORDS above FL with a fall");
      tb_dsc_top.cfg.onu_tune[onu] = 16'(fl);
      accepted(tb_dsc_top.current_frame + 2);
    end

    // TUNE_WORDS above FL is checked only for an ONU that moves
    tb_dsc_top.cfg.onu_tune[0] = 16'(fl + 1000);
    accepted(tb_dsc_top.current_frame + 2);
    tb_dsc_top.run_frames(3, 0);
  endtask

  // Load report registers against the records of the frame they name
  task automatic load_report();
    bit [31:0] load[4][4];
    bit [31:0] load_frame;
    bit have_load;
    set_up(8, 4);
    for (int q = 0; q < 2; q++) begin
      tb_dsc_top.cfg.quiet_enable[q] = 1;
      tb_dsc_top.cfg.quiet_start[q] = 16'(20000 + 200 * q);
      tb_dsc_top.cfg.quiet_length[q] = 16'd64;
      tb_dsc_top.cfg.quiet_alloc_id[q] = 14'(90 + q);
      tb_dsc_top.cfg.quiet_wavelength[q] = 2'((1 + 2 * q) % tb_dsc_top.WAVELENGTHS);
    end
    tb_dsc_top.receiver.status_percent = 60;
    best_effort(96, 16, 600);
    start();
    tb_dsc_top.run_frames(2, 8);
    report_backlogs(96);
    have_load = 0;
    for (int n = 0; n < 6; n++) begin
      tb_dsc_top.next_frame();
      tb_dsc_top.random_reports(16, 800);
      tb_dsc_top.settle();
      if (have_load) check_load(load_frame, load);
      tb_dsc_top.read(REG_LOAD_FRAME, load_frame);
      if (load_frame != tb_dsc_top.current_frame + 1)
        tb_dsc_top.tb_fail($sformatf("LOAD_FRAME %0d after the build of frame %0d", load_frame,
                                     tb_dsc_top.current_frame + 1));
      for (int w = 0; w < tb_dsc_top.WAVELENGTHS; w++)
        for (int k = 0; k < 4; k++) tb_dsc_top.read(TABLE_LOAD + 16'(16 * w + 4 * k), load[w][k]);
      have_load = 1;
    end
  endtask

  // Load report read during the build after each strobe and right after the
  // status hold, which ends only once that build has ended. Every
  // best-effort Alloc-ID is backlogged, so the builds outlast the access
  // guard after their strobe.
  task automatic load_report_during_build();
    bit [31:0] load[4][4], latest[4][4];
    bit [31:0] word, frame, load_frame;
    bit have_load, started, newer;
    int w, in_build, in_hold;
    set_up(8, 4);
    tb_dsc_top.deadline_mode = 1;
    tb_dsc_top.fixed_deadline = 16'd0;
    tb_dsc_top.post_strobe_guard = 16;
    tb_dsc_top.backlog_best_effort();
    start();
    tb_dsc_top.run_frames(2, 8);
    report_backlogs(tb_dsc_top.ALLOCS - tb_dsc_top.FH_ALLOCS);
    tb_dsc_top.run_frames(1, 8);
    tb_dsc_top.settle();
    have_load = 0;
    in_build = 0;
    in_hold = 0;
    for (int n = 0; n < 4; n++) begin
      tb_dsc_top.next_frame();
      while (tb_dsc_top.scoreboard.strobes_seen != tb_dsc_top.framer.strobes)
        @(posedge tb_dsc_top.clk);

      // During the hold LOAD_FRAME moves from n to n + 1 once only
      newer = 0;
      for (int r = 0; !tb_dsc_top.scoreboard.latest_info.status_released; r++) begin
        started = tb_dsc_top.scoreboard.adv_released;
        tb_dsc_top.read(REG_LOAD_FRAME, frame);
        if (tb_dsc_top.scoreboard.latest_info.status_released) break;
        if (started) in_build++;
        else in_hold++;
        if (frame == tb_dsc_top.current_frame + 1) newer = 1;
        else if (frame != tb_dsc_top.current_frame || newer)
          tb_dsc_top.tb_fail($sformatf("LOAD_FRAME %0d during the build of frame %0d%s", frame,
                                       tb_dsc_top.current_frame + 1,
                                       newer ? ", after it read the new frame" : ""));
        if (frame != tb_dsc_top.current_frame && !tb_dsc_top.scoreboard.adv_released)
          tb_dsc_top.tb_fail($sformatf("LOAD_FRAME %0d before the build of frame %0d started",
                                       frame, tb_dsc_top.current_frame + 1));
        w = r % tb_dsc_top.WAVELENGTHS;
        for (int k = 0; k < 4; k++) tb_dsc_top.read(TABLE_LOAD + 16'(16 * w + 4 * k), word);
      end

      // Right after the hold the report is that of n + 1, checked against
      // its list once the next strobe has sent it
      tb_dsc_top.read_load_frame(frame, 0);
      for (w = 0; w < tb_dsc_top.WAVELENGTHS; w++) tb_dsc_top.read_load_report(w, latest[w], 0);
      if (frame != tb_dsc_top.current_frame + 1)
        tb_dsc_top.tb_fail($sformatf("LOAD_FRAME %0d after the build of frame %0d ended", frame,
                                     tb_dsc_top.current_frame + 1));
      tb_dsc_top.random_reports(8, 800);
      tb_dsc_top.settle();
      if (have_load) check_load(load_frame, load);
      load_frame = frame;
      load = latest;
      have_load = 1;
    end
    $display("load report reads during the advance hold: %0d, during the build: %0d", in_hold,
             in_build);
    if (in_build == 0) tb_dsc_top.tb_fail("no load report read fell inside a build");
  endtask

  function automatic void check_load(bit [31:0] frame, bit [31:0] load[4][4]);
    tb_record_t records[$];
    longint pinned[4], fill[4], idle[4];
    if (!tb_dsc_top.sent_records(frame, records)) begin
      tb_dsc_top.tb_fail($sformatf("no list for frame %0d of the load report", frame));
      return;
    end
    for (int w = 0; w < 4; w++) begin
      pinned[w] = 0;
      fill[w] = 0;
      idle[w] = fl;
    end
    foreach (records[r]) begin
      int w;
      bit [7:0] flags;
      flags = rec_flags(records[r]);
      if (flags[FLAG_EMPTY]) continue;
      w = rec_wavelength(records[r]);
      if (flags[FLAG_PINNED]) pinned[w] += rec_size(records[r]);
      else if (!flags[FLAG_QUIET]) fill[w] += rec_size(records[r]);
      idle[w] -= rec_size(records[r]);
      if (flags[FLAG_FIRST]) idle[w] -= profile_overhead(tb_dsc_top.cfg, rec_profile(records[r]));
    end
    for (int w = 0; w < tb_dsc_top.WAVELENGTHS; w++)
      if (load[w][0] != 32'(pinned[w]) || load[w][1] != 32'(fill[w]) || load[w][2] != 32'(idle[w]))
        tb_dsc_top.tb_fail($sformatf("frame %0d wavelength %0d: load report pinned %0d, best effort %0d, idle %0d; the list gives %0d, %0d, %0d",
                                     frame, w, load[w][0], load[w][1], load[w][2], pinned[w],
                                     fill[w], idle[w]));
  endfunction

  initial if (tb_dsc_top.selected("wavelengths")) begin
    case (tb_dsc_top.variant)
      0: quiet_beside_grant();
      1: record_cap_rotation();
      2: commit_checks();
      4: load_report_during_build();
      default: load_report();
    endcase
    tb_dsc_top.run_frames(2, 0);
    tb_dsc_top.finish_test();
  end

endmodule
