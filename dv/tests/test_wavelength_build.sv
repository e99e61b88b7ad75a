module test_wavelength_build;

  import dsc_tb_pkg::*;

  localparam int STEP = 20;   // words between the slots of neighbouring entries
  localparam int FIXED = 40;  // fixed words of every slot, more than STEP
  localparam int BLOCK = 8;   // entries per wavelength

  // A full bank for frame f, of every entry but the first of each block,
  // which is never cut and keeps its fixed size
  task automatic fill_bank(bit [31:0] frame);
    int r, entry;
    r = 0;
    while (r < tb_dsc_top.REPORT_DEPTH) begin
      entry = r % tb_dsc_top.FH_ALLOCS;
      r++;
      if (entry % BLOCK == 0) continue;
      tb_dsc_top.report_at(entry, frame, $urandom_range(tb_dsc_top.cfg.timing.fl - 1),
                           $urandom_range(64, 1), 0);
    end
  endtask

  task automatic next_full_frame();
    tb_dsc_top.next_frame();
    fill_bank(tb_dsc_top.current_frame + 3);
  endtask

  initial if (tb_dsc_top.selected("wavelength_build")) begin
    int entries, splits, overhead, lists, full_lists, worst_build;
    longint worst_leave;
    bit [31:0] build_cycles;
    entries = tb_dsc_top.FH_ALLOCS;
    splits = tb_dsc_top.MAX_SPLITS;
    tb_dsc_top.framer.ready_mode = dsc_tb_pkg::READY_ALTERNATE;
    tb_dsc_top.deadline_mode = 1;
    tb_dsc_top.fixed_deadline = 16'd0;
    tb_dsc_top.receiver.status_percent = 100;
    tb_dsc_top.reset_dut();
    tb_dsc_top.wait_init();

    // A staircase of pinned items on each wavelength
    // Eight entries per wavelength. Within a block entry i starts STEP words
    // after entry i + 1 and has FIXED words, so every item collides.
    tb_dsc_top.default_config(entries, splits, $urandom());
    overhead = profile_overhead(tb_dsc_top.cfg, 0);
    for (int i = 0; i < entries; i++) begin
      tb_dsc_top.cfg.fh_onu[i] = 8'(i);
      tb_dsc_top.cfg.fh_profile[i] = 2'd0;
      tb_dsc_top.cfg.fh_phase[i] = 16'(overhead + 2 + (BLOCK - 1 - i % BLOCK) * STEP);
      tb_dsc_top.cfg.fh_fixed[i] = 16'(FIXED);
      tb_dsc_top.set_onu_wavelength(i, (i / BLOCK) % tb_dsc_top.WAVELENGTHS);
    end
    for (int o = entries; o < tb_dsc_top.ONUS; o++)
      tb_dsc_top.set_onu_wavelength(o, o % tb_dsc_top.WAVELENGTHS);

    // Best-effort entries on every wavelength fill past MAX_RECORDS
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.ALLOCS; a++) begin
      tb_dsc_top.write_alloc(a, 14'(3000 + a), 8'(a % tb_dsc_top.ONUS), 2'(a % 4), 2'd2, 1,
                             16'd4, 16'd2000, 8'($urandom_range(8, 1)));
      tb_dsc_top.receiver.onus.arrive_best_effort(a, 1000000);
    end
    tb_dsc_top.commit_at_start();
    tb_dsc_top.enable();
    tb_dsc_top.current_frame = tb_dsc_top.cfg.timing.f0 - 1;
    repeat (2) next_full_frame();
    for (int a = tb_dsc_top.FH_ALLOCS; a < tb_dsc_top.ALLOCS; a++)
      tb_dsc_top.receiver.send_status_report(16'(a << 7), tb_dsc_top.current_frame,
                                             24'(tb_dsc_top.receiver.onus.backlog[a]));
    repeat (2) next_full_frame();

    // Full frames
    worst_leave = 0;
    worst_build = 0;
    full_lists = 0;
    lists = 6;
    for (int n = 0; n < lists; n++) begin
      tb_record_t records[$];
      int pinned, collided;
      next_full_frame();
      tb_dsc_top.settle();
      tb_dsc_top.read(REG_BUILD_CYCLES, build_cycles);
      if (int'(build_cycles[15:0]) > worst_build) worst_build = int'(build_cycles[15:0]);
      void'(tb_dsc_top.sent_records(tb_dsc_top.current_frame, records));
      pinned = 0;
      collided = 0;
      foreach (records[r])
        if (rec_flags(records[r])[FLAG_PINNED]) begin
          pinned++;
          if (rec_flags(records[r])[FLAG_COLLISION]) collided++;
        end
      if (pinned != entries * splits || collided != pinned)
        tb_dsc_top.tb_fail($sformatf(
                           "frame %0d: %0d pinned records, %0d with COLLISION, the test expected %0d of each",
                           tb_dsc_top.current_frame, pinned, collided, entries * splits));
      if (tb_dsc_top.scoreboard.list_latency_records == tb_dsc_top.MAX_RECORDS) begin
        full_lists++;
        if (tb_dsc_top.scoreboard.list_latency_last > worst_leave)
          worst_leave = tb_dsc_top.scoreboard.list_latency_last;
      end
    end

    // Figures
    tb_dsc_top.read(REG_BUILD_CYCLES, build_cycles);
    $display("worst-case build over %0d wavelengths (make test-wavelength_build): banks of %0d reports, every one of %0d pinned items collides on its wavelength, %0d of %0d lists hold %0d records",
             tb_dsc_top.WAVELENGTHS, tb_dsc_top.REPORT_DEPTH, entries * splits, full_lists, lists,
             tb_dsc_top.MAX_RECORDS);
    $display("worst-case build over %0d wavelengths (make test-wavelength_build): build %0d cycles (longest since reset %0d); BUILD_BOUND %0d",
             tb_dsc_top.WAVELENGTHS, worst_build, build_cycles[31:16], BUILD_BOUND);
    $display("worst-case build over %0d wavelengths (make test-wavelength_build): %0d records left within %0d cycles of the strobe, output ready half the time; target %0d",
             tb_dsc_top.WAVELENGTHS, tb_dsc_top.MAX_RECORDS, worst_leave, RECORD_DEADLINE_TARGET);
    if (int'(build_cycles[31:16]) > BUILD_BOUND)
      tb_dsc_top.tb_fail($sformatf("a build took %0d cycles, more than BUILD_BOUND %0d",
                                   build_cycles[31:16], BUILD_BOUND));
    if (full_lists == 0) tb_dsc_top.tb_fail("no list of MAX_RECORDS records was sent");
    if (worst_leave > RECORD_DEADLINE_TARGET)
      tb_dsc_top.tb_fail($sformatf("a full list took %0d cycles, more than %0d", worst_leave,
                                   RECORD_DEADLINE_TARGET));
    tb_dsc_top.finish_test();
  end

endmodule
