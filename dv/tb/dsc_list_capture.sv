module dsc_list_capture (
    input logic         rst_n,
    input logic         rec_tvalid,
    input logic         rec_tready,
    input logic  [63:0] rec_tdata,
    input logic         rec_tlast,
    input logic         rec_tdest,
    input longint       cycle
);

  import dsc_tb_pkg::*;

  // The scoreboard keeps one list per frame number, and a resync back can
  // send two lists of one number, so the tests that need every list in
  // order keep them here. Every test module is a top in every run, so only
  // the test that watches calls sample(), at each rising edge from an
  // always block of its own.
  tb_list_t   lists[$];
  tb_list_t   current;
  bit         have_beat0 = 0;
  bit  [63:0] beat0;

  function automatic void sample();
    if (!rst_n) begin
      lists.delete();
      current.records.delete();
      have_beat0 = 0;
    end else if (rec_tvalid && rec_tready) begin
      if (!have_beat0 && current.records.size() == 0) begin
        current.port = rec_tdest;
        current.first_beat_cycle = cycle;
      end
      if (!have_beat0) begin
        beat0 = rec_tdata;
        have_beat0 = 1;
      end else begin
        current.records.push_back({beat0, rec_tdata});
        have_beat0 = 0;
      end
      if (rec_tlast) begin
        current.end_cycle = cycle;
        lists.push_back(current);
        current.records.delete();
        have_beat0 = 0;
      end
    end
  endfunction

  // A list has begun to move and has not ended
  function automatic bit begun();
    return current.records.size() != 0 || have_beat0;
  endfunction

  function automatic string list_text(int k);
    if (k < 0 || k >= lists.size()) return "no list";
    return list_summary(lists[k]);
  endfunction

  function automatic bit list_frame(int k, output bit [31:0] frame);
    frame = 0;
    if (k < 0 || k >= lists.size() || lists[k].records.size() == 0) return 0;
    frame = rec_frame(lists[k].records[0]);
    return 1;
  endfunction

  // The first pinned record of an entry in list k
  function automatic bit entry_record(int k, int entry, output tb_record_t found);
    found = '0;
    if (k < 0 || k >= lists.size()) return 0;
    foreach (lists[k].records[r])
      if (rec_flags(lists[k].records[r])[FLAG_PINNED] &&
          rec_entry(lists[k].records[r]) == entry) begin
        found = lists[k].records[r];
        return 1;
      end
    return 0;
  endfunction

  // Words of an entry's records in the lists, quiet windows aside
  function automatic longint granted_words(int entry);
    longint words;
    words = 0;
    foreach (lists[l])
      foreach (lists[l].records[r])
        if (rec_entry(lists[l].records[r]) == entry && !rec_flags(lists[l].records[r])[FLAG_QUIET])
          words += longint'(rec_size(lists[l].records[r]));
    return words;
  endfunction

endmodule
