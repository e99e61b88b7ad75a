module test_reset;

  import dsc_tb_pkg::*;

  // Identification registers against the build's own parameters
  task automatic check_identity();
    bit [31:0] value;
    tb_dsc_top.read(REG_ID, value);
    if (value != ID_VALUE) tb_dsc_top.tb_fail($sformatf("ID reads 0x%08h", value));
    tb_dsc_top.read(REG_PARAM0, value);
    if (value != {16'(tb_dsc_top.ALLOCS), 16'(tb_dsc_top.ONUS)})
      tb_dsc_top.tb_fail($sformatf("PARAM0 reads 0x%08h", value));
    tb_dsc_top.read(REG_PARAM1, value);
    if (value != {8'(tb_dsc_top.OUTCOME_FRAMES), 8'(tb_dsc_top.LOOKAHEAD),
                  8'(tb_dsc_top.MAX_SPLITS), 8'(tb_dsc_top.FH_ALLOCS)})
      tb_dsc_top.tb_fail($sformatf("PARAM1 reads 0x%08h", value));
    tb_dsc_top.read(REG_PARAM2, value);
    if (value != {16'(tb_dsc_top.REPORT_DEPTH), 16'(tb_dsc_top.MAX_RECORDS)})
      tb_dsc_top.tb_fail($sformatf("PARAM2 reads 0x%08h", value));
  endtask

  // Reset ends while every port starts a transfer: an APB read in the first
  // cycle, a message on each stream, a strobe and a ready record sink
  task automatic reset_with_accesses();
    bit [31:0] data;
    bit err;
    longint released, done;
    bit [63:0] beats[$];
    bit lasts[$];
    tb_dsc_top.rst_n <= 1'b0;
    tb_dsc_top.wait_cycles(5);
    tb_dsc_top.framer.ready_mode = dsc_tb_pkg::READY_RANDOM;
    tb_dsc_top.framer.ready_percent = 100;
    tb_dsc_top.rst_n <= 1'b1;
    released = tb_dsc_top.now();
    tb_dsc_top.clear_schedule();
    tb_dsc_top.cfg = tb_dsc_top.zero_config;
    tb_dsc_top.written = tb_dsc_top.zero_config;
    tb_dsc_top.stimulus_history.delete();
    // Requests are placed after the edge that still sees the reset, so the
    // models do not flush them
    @(negedge tb_dsc_top.clk);
    fork
      tb_dsc_top.apb.access(0, REG_ID, 32'h0, 4'h0, data, err, 1);
      tb_dsc_top.du.send_report(8'd0, 14'd1, 64'd12345, 16'd100);
      begin
        beats = '{{TYPE_OUTCOME, 60'd0}, 64'd0};
        lasts = '{0, 1};
        tb_dsc_top.receiver.send_beats(beats, lasts);
      end
      tb_dsc_top.framer.strobe($urandom(), 16'd0);
    join
    done = tb_dsc_top.now();
    if (data != ID_VALUE) tb_dsc_top.tb_fail($sformatf("first read after reset gave 0x%08h", data));
    if (done - released > INIT_BOUND + 8)
      tb_dsc_top.tb_fail($sformatf("first access after reset took %0d cycles", done - released));
    tb_dsc_top.quiet_inputs();
    tb_dsc_top.expect_counter(CNT_IDLE_DROP, 32'd2);
    tb_dsc_top.framer.ready_percent = 50;
  endtask

  initial if (tb_dsc_top.selected("reset")) begin
    int entries;
    entries = tb_dsc_top.FH_ALLOCS;
    tb_dsc_top.framer.ready_percent = 50;

    // Reset alone, and a reset again during the initialization walk
    tb_dsc_top.reset_dut(3);
    tb_dsc_top.wait_cycles($urandom_range(INIT_BOUND / 2));
    tb_dsc_top.reset_dut(1);
    tb_dsc_top.wait_init();
    check_identity();
    tb_dsc_top.check_counters();

    reset_with_accesses();
    check_identity();

    // Reset in the middle of traffic and of a list, with a table access in flight
    for (int round = 0; round < 3; round++) begin
      tb_dsc_top.bring_up(entries, 4, $urandom());
      tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 2, 4 * entries);
      tb_dsc_top.next_frame();
      tb_dsc_top.random_reports(4 * entries);
      tb_dsc_top.receiver.send_status_report(16'h0100, tb_dsc_top.current_frame, 24'd5);
      if (round == 0) while (!tb_dsc_top.rec_tvalid) @(posedge tb_dsc_top.clk);
      else tb_dsc_top.wait_cycles($urandom_range(3000));
      fork
        begin
          bit [31:0] value;
          bit err;
          tb_dsc_top.apb.read(TABLE_ALLOC + 16'(16 * (tb_dsc_top.ALLOCS - 1)), value, err);
        end
        begin
          tb_dsc_top.wait_cycles(1);
          tb_dsc_top.reset_dut($urandom_range(20, 1));
        end
      join
      while (tb_dsc_top.apb.busy) @(posedge tb_dsc_top.clk);
      tb_dsc_top.check_counters();
    end
    tb_dsc_top.bring_up(entries, 4, $urandom());
    tb_dsc_top.run_frames(tb_dsc_top.LOOKAHEAD + 2, 4 * entries);
    tb_dsc_top.finish_test();
  end

endmodule
