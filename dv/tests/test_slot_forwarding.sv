module test_slot_forwarding;

  import dsc_tb_pkg::*;

  longint expected_bytes[int];  // per entry * 16 + slot

  // A report on slot j of entry i, landing on the slot's own start word
  task automatic slot_report(bit [31:0] frame, int entry, int slot, int bytes);
    int word;
    if (slot < 0) word = tb_dsc_top.cfg.timing.fl - 1;
    else word = tb_dsc_top.cfg.fh_phase[entry] + slot * tb_dsc_top.cfg.fh_spacing[entry];
    tb_dsc_top.report_at(entry, frame, word, bytes);
    if (slot >= 0) begin
      if (!expected_bytes.exists(entry * 16 + slot)) expected_bytes[entry*16+slot] = 0;
      expected_bytes[entry*16+slot] += bytes;
    end
  endtask

  initial if (tb_dsc_top.selected("slot_forwarding")) begin
    int entries, splits, others;
    bit [31:0] frame;
    entries = (tb_dsc_top.FH_ALLOCS < 4) ? tb_dsc_top.FH_ALLOCS : 4;
    splits = (tb_dsc_top.MAX_SPLITS < 4) ? tb_dsc_top.MAX_SPLITS : 4;
    tb_dsc_top.framer.ready_percent = 50;
    tb_dsc_top.du.stream.gap_percent = 0;
    tb_dsc_top.reset_dut();
    tb_dsc_top.bring_up(entries, splits, $urandom());
    tb_dsc_top.run_frames(2, 0);

    // In one bank, the same slot again after 0 to 3 reports for other slots.
    // Without another slot the reports in between go to the carry.
    tb_dsc_top.next_frame();
    frame = tb_dsc_top.current_frame + 2;
    others = entries * splits - 1;
    for (int distance = 1; distance <= 4; distance++) begin
      slot_report(frame, 0, 0, 1 << (distance + 2));
      for (int k = 1; k < distance; k++) begin
        int pair;
        pair = (others > 0) ? 1 + (k - 1) % others : -1;
        if (pair < 0) slot_report(frame, 0, -1, 7);
        else slot_report(frame, pair / splits, pair % splits, 3 + k);
      end
      slot_report(frame, 0, 0, 1 << (distance + 6));
    end
    tb_dsc_top.run_frames(3, 0);
    tb_dsc_top.settle();

    // Every slot holds exactly its own sum, by the testbench's count
    foreach (expected_bytes[key]) begin
      tb_record_t record;
      int words;
      words = int'((expected_bytes[key] + 3) / 4);
      if (!tb_dsc_top.find_pinned(frame, key / 16, key % 16, record))
        tb_dsc_top.tb_fail($sformatf("frame %0d has no grant of entry %0d slot %0d", frame,
                                     key / 16, key % 16));
      else if (rec_size(record) != words)
        tb_dsc_top.tb_fail($sformatf("entry %0d slot %0d granted %0d words for %0d bytes: %s",
                                     key / 16, key % 16, rec_size(record), expected_bytes[key],
                                     record_text(record)));
    end
    tb_dsc_top.finish_test();
  end

endmodule
