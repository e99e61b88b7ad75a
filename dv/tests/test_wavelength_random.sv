module test_wavelength_random;

  import dsc_tb_pkg::*;

  localparam int BEST_EFFORT = 48;

  // Wavelength groups in rotating order, each in start-word order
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
      if (rank < previous_rank ||
          (rank == previous_rank && int'(rec_start(records[r])) < previous_start))
        tb_dsc_top.tb_fail($sformatf("frame %0d record %0d out of wavelength group order: %s",
                                     frame, r, record_text(records[r])));
      if (rank != previous_rank) previous_start = -1;
      previous_rank = rank;
      previous_start = int'(rec_start(records[r]));
    end
  endfunction

  function automatic void random_windows();
    tb_dsc_top.random_quiet_windows();
    for (int q = 0; q < 4; q++)
      tb_dsc_top.set_quiet_wavelength(q, $urandom_range(tb_dsc_top.WAVELENGTHS - 1));
  endfunction

  // ONUs spread over the wavelengths, random reports, outcomes and status,
  // with ratio, layout, delay and quiet window commits in flight. Variant 1
  // also moves random ONUs with random TUNE_WORDS up to FL in those commits.
  initial if (tb_dsc_top.selected("wavelength_random")) begin
    int entries, frames, next_commit, commits, moves;
    bit with_moves;
    with_moves = (tb_dsc_top.variant == 1);
    frames = tb_dsc_top.frame_count(40);
    entries = tb_dsc_top.FH_ALLOCS;
    commits = 0;
    moves = 0;
    tb_dsc_top.framer.ready_percent = 60;
    tb_dsc_top.du.stream.gap_percent = 30;
    tb_dsc_top.receiver.stream.gap_percent = 20;
    tb_dsc_top.receiver.outcome_delay_max = 3;
    tb_dsc_top.receiver.onus.dropout_percent = 5;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, tb_dsc_top.MAX_SPLITS, $urandom());
    tb_dsc_top.random_layout(entries, 0);
    tb_dsc_top.spread_onus($urandom_range(tb_dsc_top.WAVELENGTHS - 1));
    random_windows();
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.FH_ALLOCS + BEST_EFFORT; a++) begin
      tb_dsc_top.write_alloc(a, 14'(3000 + a), 8'($urandom_range(tb_dsc_top.ONUS - 1)),
                             2'($urandom_range(3)), 2'($urandom_range(3)), 1,
                             16'($urandom_range(40)), 16'($urandom_range(3000, 100)),
                             8'($urandom_range(8, 1)));
      tb_dsc_top.receiver.onus.arrive_best_effort(a, $urandom_range(200000));
    end
    tb_dsc_top.commit_at_start();
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;

    next_commit = $urandom_range(6, 3);
    for (int n = 0; n < frames; n++) begin
      tb_dsc_top.next_frame();
      tb_dsc_top.random_reports($urandom_range(3 * entries + 2), $urandom_range(1500, 1));
      if (n == 2)
        for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.FH_ALLOCS + BEST_EFFORT; a++)
          tb_dsc_top.receiver.send_status_report(16'(a << 7), tb_dsc_top.current_frame,
                                                 24'(tb_dsc_top.receiver.onus.backlog[a]));
      if ($urandom_range(9) == 0) tb_dsc_top.framer.ready_percent = $urandom_range(100, 40);
      if (n > 3) check_groups(tb_dsc_top.current_frame - 2);

      if (n == next_commit && n + tb_dsc_top.LOOKAHEAD + 2 < frames) begin
        bit [31:0] first;
        tb_config_t previous;
        tb_dsc_top.wait_reports_sent();
        first = tb_dsc_top.current_frame + $urandom_range(tb_dsc_top.LOOKAHEAD, 2);
        previous = tb_dsc_top.cfg;
        case ($urandom_range(3))
          0: tb_dsc_top.random_ratio(first);
          1: tb_dsc_top.random_layout(entries, $urandom_range(3) == 0);
          2: tb_dsc_top.random_delays(tb_dsc_top.ONUS / 4 + 1);
          default: begin
            tb_dsc_top.random_ratio(first);
            tb_dsc_top.random_layout(entries, 0);
            tb_dsc_top.random_delays(tb_dsc_top.ONUS / 4 + 1);
            random_windows();
          end
        endcase
        if (with_moves) begin
          tb_dsc_top.random_moves($urandom_range(tb_dsc_top.ONUS / 8 + 1, 1));
          for (int o = 0; o < tb_dsc_top.ONUS; o++)
            if (tb_dsc_top.cfg.onu_wavelength[o] != previous.onu_wavelength[o]) moves++;
        end
        tb_dsc_top.write_config();
        tb_dsc_top.commit(first);
        commits++;
        next_commit = n + frame_diff(first, tb_dsc_top.current_frame) + $urandom_range(6, 1);
      end
    end
    $display("wavelength random run (make %s): %0d frames, %0d commits in flight, %0d ONU moves",
             tb_dsc_top.make_target(!with_moves ? "wavelength_random" :
                                    (frames > 100) ? "wavelength_random_moves_long" : "wavelength_random_moves"),
             frames, commits, moves);
    if (with_moves && tb_dsc_top.WAVELENGTHS > 1 && moves == 0)
      tb_dsc_top.tb_fail("no ONU moved");
    tb_dsc_top.finish_test();
  end

endmodule
