module test_release_near_strobe;

  import dsc_tb_pkg::*;

  int entries;

  // LISTS SENT
  bit watching = 0;

  always @(posedge tb_dsc_top.clk) if (watching) tb_dsc_top.sent.sample();

  // ONE ROUND
  // Strobe A's list is held from its first beat, strobe B comes over it, and
  // the last beat moves `lead` cycles before strobe C (after it if negative).
  // B's list is chosen when A's list ends, so B gets its list when the end
  // comes before C, and none when C comes first.
  task automatic release_round(int lead, output int seen_lead, output bit [31:0] taker,
                               output int misses);
    bit [31:0] held;
    int base;
    longint planned, strobe_cycle;

    base = tb_dsc_top.sent.lists.size();
    tb_dsc_top.hold_next_list();
    held = tb_dsc_top.current_frame;

    // Strobe B over the held list
    tb_dsc_top.strobe_while_held(held + 1, 0, -1, 1);
    tb_dsc_top.hold_traffic(2 * entries, entries);
    tb_dsc_top.take_all_but_last();

    // Strobe C at a planned cycle, with the last beat's cycle fixed ahead of
    // it. C comes after the build started behind B has surely ended, so the
    // testbench knows that build was discarded before C.
    planned = tb_dsc_top.held_builds_end() + 16;
    if (planned < tb_dsc_top.now() + 64) planned = tb_dsc_top.now() + 64;
    tb_dsc_top.framer.ready_from = planned - lead;
    tb_dsc_top.framer.ready_beats = 1;
    tb_dsc_top.framer.ready_mode = READY_COUNT;
    fork
      begin
        while (tb_dsc_top.sent.lists.size() == base) @(posedge tb_dsc_top.clk);
        tb_dsc_top.framer.ready_mode = READY_RANDOM;
      end
    join_none
    tb_dsc_top.strobe_while_held(held + 2, 0, int'(planned - tb_dsc_top.last_strobe_cycle), 0);
    strobe_cycle = tb_dsc_top.last_strobe_cycle;
    while (tb_dsc_top.sent.lists.size() == base) @(posedge tb_dsc_top.clk);
    seen_lead = int'(strobe_cycle - tb_dsc_top.sent.lists[base].end_cycle);

    while (tb_dsc_top.sent.lists.size() < base + 2) @(posedge tb_dsc_top.clk);
    taker = rec_frame(tb_dsc_top.sent.lists[base+1].records[0]);
    if (seen_lead > 0 && taker != held + 1)
      tb_dsc_top.tb_fail($sformatf("held list ended %0d cycles before strobe %0d, but the next list is for %0d, not for the waiting strobe %0d",
                                   seen_lead, held + 2, taker, held + 1));
    if (seen_lead < 0 && taker != held + 2)
      tb_dsc_top.tb_fail($sformatf("held list ended %0d cycles after strobe %0d, but the next list is for %0d, not for that strobe",
                                   -seen_lead, held + 2, taker));
    if (taker != held + 1 && taker != held + 2)
      tb_dsc_top.tb_fail($sformatf("list after the held list is for %0d", taker));

    // Strobe C misses its deadline, since its build started with no buffer,
    // and B misses when C comes before its list.
    misses = (taker == held + 1) ? 1 : 2;

    tb_dsc_top.next_frame();
    tb_dsc_top.random_reports(2 * entries);
    tb_dsc_top.next_frame();
    tb_dsc_top.settle();
  endtask

  initial if (tb_dsc_top.selected("release_near_strobe")) begin
    int leads[$];
    int seen_lead, misses, expected_misses, waiting_lists;
    bit [31:0] taker, misses_before, value;
    string summary;

    // Variant 0: the last beat from 24 cycles before strobe C to 2 after it,
    // every cycle; 1: from 8 before to 2 after
    case (tb_dsc_top.variant)
      1: for (int lead = 8; lead >= -2; lead--) leads.push_back(lead);
      default: for (int lead = 24; lead >= -2; lead--) leads.push_back(lead);
    endcase

    entries = tb_dsc_top.FH_ALLOCS;
    watching = 1;
    tb_dsc_top.bring_up_held(entries, 1);
    tb_dsc_top.next_frame();
    repeat (tb_dsc_top.LOOKAHEAD + 1) begin
      tb_dsc_top.random_reports(2 * entries);
      tb_dsc_top.next_frame();
    end
    tb_dsc_top.settle();
    tb_dsc_top.read_counter(CNT_DEADLINE_MISS, misses_before);

    expected_misses = 0;
    waiting_lists = 0;
    summary = "";
    foreach (leads[k]) begin
      release_round(leads[k], seen_lead, taker, misses);
      expected_misses += misses;
      if (misses == 1) waiting_lists++;
      summary = {summary, $sformatf(" %0d%s", seen_lead, (misses == 1) ? "w" : "n")};
    end

    // Outcomes of the last lists
    repeat (3) tb_dsc_top.next_frame();
    tb_dsc_top.settle();

    tb_dsc_top.expect_counter(CNT_DEADLINE_MISS, misses_before + 32'(expected_misses));
    for (int k = 0; k < COUNTERS; k++) tb_dsc_top.read_counter(k, value);
    tb_dsc_top.print_ledger_totals(entries);
    $display("held list ends before strobe C (cycles, w: waiting strobe got its list, n: it got none):%s",
             summary);
    $display("%0d rounds, %0d waiting strobes got their list", leads.size(), waiting_lists);
    tb_dsc_top.finish_test();
  end

endmodule
