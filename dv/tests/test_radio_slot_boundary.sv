module test_radio_slot_boundary;

  import dsc_tb_pkg::*;

  localparam int BINS = 16;

  int phase;

  longint expected_bins[BINS];
  bit [31:0] first_frame;

  // Radio slot boundary k, at tick A0 + k * DEN, lands on absolute word
  // k * NUM + EQD after the anchor. Returns its word inside frame f.
  function automatic longint boundary_word(time_cfg_t t, longint k, int eqd, bit [31:0] frame);
    logic signed [127:0] absolute;
    absolute = 128'(k) * 128'(t.num) + 128'(eqd);
    return longint'(absolute - 128'(frame - t.f0) * 128'(t.fl));
  endfunction

  task automatic boundary_report(int eqd, longint k, int offset_ticks, int bytes,
                                 bit [31:0] frame, int expected_word);
    bit [63:0] arrival;
    time_cfg_t t;
    t = tb_dsc_top.cfg.timing;
    arrival = t.a0 + 64'(k) * 64'(t.den) + 64'(longint'(offset_ticks));
    tb_dsc_top.du.send_report(tb_dsc_top.cfg.fh_onu[0], tb_dsc_top.cfg.fh_alloc_id[0], arrival,
                              16'(bytes));
    // Bytes past the only slot go to the carry, counted in the last bin
    if (expected_word > phase || phase - expected_word > BINS - 1) expected_bins[BINS-1] += bytes;
    else expected_bins[phase-expected_word] += bytes;
  endtask

  // TOD at the boundary nearest the frame start, whose offset is exact
  function automatic longint boundary_near_start(time_cfg_t t, bit [31:0] frame);
    logic signed [127:0] words;
    words = 128'(frame - t.f0) * 128'(t.fl);
    return longint'(ceil_div_wide(words, 128'(t.num)));
  endfunction

  initial if (tb_dsc_top.selected("radio_slot_boundary")) begin
    time_cfg_t t;
    int eqd;
    int k_ahead;
    longint k_single;
    bit [31:0] single_target;
    longint tod_boundary;
    bit [31:0] value;

    foreach (expected_bins[b]) expected_bins[b] = 0;
    tb_dsc_top.framer.ready_percent = 70;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();
    first_frame = $urandom();
    tb_dsc_top.default_config(1, 1, first_frame);
    tb_dsc_top.cfg.wait_bin = 16'd1;
    eqd = $urandom_range(3000);
    tb_dsc_top.cfg.onu_eqd[tb_dsc_top.cfg.fh_onu[0]] = 16'(eqd);
    k_ahead = (tb_dsc_top.LOOKAHEAD + 1 < 3) ? tb_dsc_top.LOOKAHEAD + 1 : 3;
    phase = 5000;

    // The remainder of the frame start repeats every NUM frames. The anchor
    // lies more than one such period before the first frame.
    if (tb_dsc_top.variant == 0) begin
      tb_dsc_top.cfg.timing.num = 24'd7;
      tb_dsc_top.cfg.timing.den = 24'd25;
      tb_dsc_top.cfg.timing.f0 = first_frame - tb_dsc_top.cfg.timing.num - 32'd3;
    end else begin
      // Boundaries are NUM words apart, so the anchor is placed for one of
      // them to fall just below the slot start of a frame in the window
      longint absolute, frames_before;
      int fl;
      fl = int'(tb_dsc_top.cfg.timing.fl);
      tb_dsc_top.cfg.timing.num = 24'd16777213;
      tb_dsc_top.cfg.timing.den = 24'd16777199;
      k_single = fl + 1;
      do begin
        k_single++;
        absolute = k_single * 16777213 + eqd;
        phase = int'(absolute % fl) + 5;
      end while (phase < 64 || phase >= fl);
      frames_before = absolute / fl;
      single_target = first_frame + 2 + k_ahead;
      tb_dsc_top.cfg.timing.f0 = single_target - 32'(frames_before);
    end
    tb_dsc_top.cfg.fh_phase[0] = 16'(phase);
    t = tb_dsc_top.cfg.timing;
    tb_dsc_top.write_config(1);
    tb_dsc_top.write(REG_TOD_THRESHOLD, 32'd0);
    tb_dsc_top.commit(first_frame);
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = first_frame - 1;
    tb_dsc_top.tod_jitter = 0;

    for (int n = 0; n < 12; n++) begin
      bit [31:0] target;
      tb_dsc_top.next_frame();
      target = tb_dsc_top.current_frame + k_ahead;

      // Boundaries just at and below the slot start
      if (tb_dsc_top.variant == 0) begin
        logic signed [127:0] top;
        longint k;
        top = 128'(target - t.f0) * 128'(t.fl) + 128'(phase - eqd);
        k = longint'(floor_div_wide(top, 128'(t.num)));
        for (int step = 0; step < 2; step++) begin
          longint word;
          word = boundary_word(t, k - step, eqd, target);
          boundary_report(eqd, k - step, 0, 40 + n, target, int'(word));
          // One tick early is still the boundary's word, one tick late is the next
          boundary_report(eqd, k - step, -1, 3, target, int'(word));
          boundary_report(eqd, k - step, 1, 5, target, int'(word) + 1);
        end
      end else if (target == single_target) begin
        longint word;
        word = boundary_word(t, k_single, eqd, target);
        boundary_report(eqd, k_single, 0, 100, target, int'(word));
        boundary_report(eqd, k_single, -1, 200, target, int'(word) - 1);
        boundary_report(eqd, k_single, 1, 300, target, int'(word) + 2);
      end
    end

    // Histogram and TOD offset against the testbench's own arithmetic, once
    // every frame with a report has been built
    repeat (k_ahead) tb_dsc_top.next_frame();
    tb_dsc_top.settle();
    for (int b = 0; b < BINS; b++) begin
      tb_dsc_top.read(TABLE_HISTOGRAM + 16'(4 * b), value);
      if (longint'(value) != expected_bins[b])
        tb_dsc_top.tb_fail($sformatf("wait histogram bin %0d holds %0d bytes, expected %0d", b,
                                     value, expected_bins[b]));
    end

    tod_boundary = boundary_near_start(t, tb_dsc_top.current_frame + 1);
    tb_dsc_top.tod_manual = 1;
    tb_dsc_top.tod_source.set(t.a0 + 64'(tod_boundary) * 64'(t.den));
    tb_dsc_top.strobe_frame(tb_dsc_top.current_frame + 1);
    tb_dsc_top.settle();
    tb_dsc_top.read(REG_TOD_OFFSET, value);
    begin
      longint expected_offset;
      expected_offset = tod_boundary * longint'(t.num) -
          longint'(tb_dsc_top.current_frame - t.f0) * longint'(t.fl);
      if ($signed(value) != expected_offset)
        tb_dsc_top.tb_fail($sformatf("TOD_OFFSET %0d at a radio slot boundary, expected %0d",
                                     $signed(value), expected_offset));
    end
    tb_dsc_top.finish_test();
  end

endmodule
