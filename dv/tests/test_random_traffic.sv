module test_random_traffic;

  import dsc_tb_pkg::*;

  initial if (tb_dsc_top.selected("random_traffic")) begin
    int entries, frames, next_commit, commits;
    frames = tb_dsc_top.frame_count(200);
    entries = tb_dsc_top.FH_ALLOCS;
    commits = 0;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.du.stream.gap_percent = 30;
    tb_dsc_top.receiver.stream.gap_percent = 20;
    tb_dsc_top.receiver.outcome_delay_max = 3;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    tb_dsc_top.default_config(entries, tb_dsc_top.MAX_SPLITS, $urandom());
    tb_dsc_top.random_layout(entries, 0);
    tb_dsc_top.write_config(1);
    tb_dsc_top.commit(tb_dsc_top.cfg.timing.f0);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;

    next_commit = $urandom_range(12, 4);
    for (int n = 0; n < frames; n++) begin
      tb_dsc_top.next_frame();
      tb_dsc_top.random_reports($urandom_range(3 * entries + 2), $urandom_range(1500, 1));
      if ($urandom_range(9) == 0) tb_dsc_top.framer.ready_percent = $urandom_range(100, 20);

      // Ratio, spacing and equalization changes with reports in every bank
      if (n == next_commit && n + tb_dsc_top.LOOKAHEAD + 2 < frames) begin
        bit [31:0] first;
        tb_dsc_top.wait_reports_sent();
        first = tb_dsc_top.current_frame + $urandom_range(tb_dsc_top.LOOKAHEAD, 2);
        case ($urandom_range(3))
          0: tb_dsc_top.random_ratio(first);
          1: tb_dsc_top.random_layout(entries, $urandom_range(3) == 0);
          2: tb_dsc_top.random_delays(tb_dsc_top.ONUS / 4 + 1);
          default: begin
            tb_dsc_top.random_ratio(first);
            tb_dsc_top.random_layout(entries, 0);
            tb_dsc_top.random_delays(tb_dsc_top.ONUS / 4 + 1);
            tb_dsc_top.random_quiet_windows();
          end
        endcase
        tb_dsc_top.write_config();
        tb_dsc_top.commit(first);
        commits++;
        next_commit = n + frame_diff(first, tb_dsc_top.current_frame) + $urandom_range(12, 1);
      end
    end
    $display("random run: %0d frames, %0d commits in flight", frames, commits);
    if (commits == 0) tb_dsc_top.tb_fail("no commit in flight");
    tb_dsc_top.finish_test();
  end

endmodule
