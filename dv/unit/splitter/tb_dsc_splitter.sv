// Split-and-cap and merge-order test of dsc_splitter against a model of the split rule.
module tb_dsc_splitter;

  parameter int FH_ALLOCS = 32;
  parameter int MAX_SPLITS = 16;
  parameter int WAVELENGTHS = 4;

  localparam int CYCLE_LIMIT = 400000;
  localparam int PROFILES = 4;
  localparam int RANDOM_FRAMES = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // CONFIGURATION
  int unsigned frame_length;
  int unsigned overhead[PROFILES];
  bit entry_enable[FH_ALLOCS];
  int unsigned entry_onu[FH_ALLOCS];
  int unsigned entry_phase[FH_ALLOCS];
  int unsigned entry_spacing[FH_ALLOCS];
  int unsigned entry_splits[FH_ALLOCS];
  int unsigned entry_profile[FH_ALLOCS];
  int unsigned entry_fixed[FH_ALLOCS];
  int unsigned entry_wavelength[FH_ALLOCS];

  logic [15:0] cfg_frame_length;
  logic [FH_ALLOCS*8-1:0] cfg_fh_onu;
  logic [FH_ALLOCS*16-1:0] cfg_fh_phase;
  logic [FH_ALLOCS*16-1:0] cfg_fh_spacing;
  logic [FH_ALLOCS*5-1:0] cfg_fh_splits;
  logic [FH_ALLOCS*2-1:0] cfg_fh_profile;
  logic [FH_ALLOCS*16-1:0] cfg_fh_fixed_words;
  logic [39:0] cfg_profile_overhead;
  logic [FH_ALLOCS*2-1:0] cfg_fh_wavelength;

  always_comb begin
    cfg_frame_length = frame_length[15:0];
    for (int p = 0; p < PROFILES; p++) cfg_profile_overhead[p*10+:10] = overhead[p][9:0];
    for (int i = 0; i < FH_ALLOCS; i++) begin
      cfg_fh_onu[i*8+:8] = entry_onu[i][7:0];
      cfg_fh_phase[i*16+:16] = entry_phase[i][15:0];
      cfg_fh_spacing[i*16+:16] = entry_spacing[i][15:0];
      cfg_fh_splits[i*5+:5] = entry_splits[i][4:0];
      cfg_fh_profile[i*2+:2] = entry_profile[i][1:0];
      cfg_fh_fixed_words[i*16+:16] = entry_fixed[i][15:0];
      cfg_fh_wavelength[i*2+:2] = entry_wavelength[i][1:0];
    end
  end

  // DUT
  logic        s_slot_valid = 1'b0;
  logic        s_slot_ready;
  logic        s_slot_end = 1'b0;
  logic [ 4:0] s_slot_index = '0;
  logic [ 3:0] s_slot_number = '0;
  logic [31:0] s_slot_bytes = '0;
  logic        carry_valid;
  logic [ 4:0] carry_index;
  logic [31:0] carry_bytes;
  logic        m_pin_valid;
  logic        m_pin_ready = 1'b0;
  logic        m_pin_end;
  logic [ 4:0] m_pin_index;
  logic [ 3:0] m_pin_slot;
  logic [15:0] m_pin_start;
  logic [15:0] m_pin_words;
  logic [15:0] m_pin_cap;
  logic [31:0] m_pin_bytes;
  logic [ 7:0] m_pin_onu;
  logic [ 1:0] m_pin_profile;
  logic [ 1:0] m_pin_wavelength;

  dsc_splitter #(
      .FH_ALLOCS  (FH_ALLOCS),
      .MAX_SPLITS (MAX_SPLITS),
      .WAVELENGTHS(WAVELENGTHS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_frame_length(cfg_frame_length),
      .cfg_fh_onu(cfg_fh_onu),
      .cfg_fh_phase(cfg_fh_phase),
      .cfg_fh_spacing(cfg_fh_spacing),
      .cfg_fh_splits(cfg_fh_splits),
      .cfg_fh_profile(cfg_fh_profile),
      .cfg_fh_fixed_words(cfg_fh_fixed_words),
      .cfg_profile_overhead(cfg_profile_overhead),
      .cfg_fh_wavelength(cfg_fh_wavelength),
      .s_slot_valid(s_slot_valid),
      .s_slot_ready(s_slot_ready),
      .s_slot_end(s_slot_end),
      .s_slot_index(s_slot_index),
      .s_slot_number(s_slot_number),
      .s_slot_bytes(s_slot_bytes),
      .carry_valid(carry_valid),
      .carry_index(carry_index),
      .carry_bytes(carry_bytes),
      .m_pin_valid(m_pin_valid),
      .m_pin_ready(m_pin_ready),
      .m_pin_end(m_pin_end),
      .m_pin_index(m_pin_index),
      .m_pin_slot(m_pin_slot),
      .m_pin_start(m_pin_start),
      .m_pin_words(m_pin_words),
      .m_pin_cap(m_pin_cap),
      .m_pin_bytes(m_pin_bytes),
      .m_pin_onu(m_pin_onu),
      .m_pin_profile(m_pin_profile),
      .m_pin_wavelength(m_pin_wavelength)
  );

  // MODEL
  `include "split_rule.svh"

  typedef split_item_t item_t;

  typedef struct {
    bit          end_beat;
    int unsigned index;
    int unsigned slot;
    longint      bytes;
  } slot_t;

  typedef struct {
    int unsigned index;
    longint      bytes;
  } carry_t;

  slot_t slot_queue[$];
  item_t expected_items[$];
  carry_t expected_carries[$];
  longint demand[FH_ALLOCS][MAX_SPLITS];

  int errors = 0;
  int items_checked = 0;
  int carries_checked = 0;
  int frames_done = 0;
  int cycle = 0;
  int ready_percent = 100;
  int source_gap_percent = 0;
  bit abort_source = 1'b0;

  // Order of the merge: wavelength of the entry's ONU, then start word, then
  // entry index. The slot only keeps the key unique.
  function automatic bit [47:0] merge_key(item_t item);
    return {item.end_beat, 8'(entry_wavelength[item.index]), 16'(item.start), 16'(item.index),
            7'(item.slot)};
  endfunction

  function automatic void insert_by_key(ref item_t list[$], input item_t item);
    int position = list.size();
    while (position > 0 && merge_key(list[position-1]) > merge_key(item)) position--;
    list.insert(position, item);
  endfunction

  // Split and cap as the specification states it, slot by slot.
  task automatic model_frame();
    item_t items[$];
    expected_items.delete();
    for (int i = 0; i < FH_ALLOCS; i++) begin
      longint row[$];
      longint excess;
      if (!entry_enable[i]) continue;
      for (int j = 0; j < MAX_SPLITS; j++) row.push_back(demand[i][j]);
      excess = split_entry(i, entry_phase[i], entry_spacing[i], entry_splits[i], entry_fixed[i],
                           overhead[entry_profile[i]], entry_onu[i], entry_profile[i],
                           frame_length, row, items);
      if (excess != 0) expected_carries.push_back('{index: i, bytes: excess});
    end
    foreach (items[k]) insert_by_key(expected_items, items[k]);
    expected_items.push_back('{end_beat: 1'b1, default: 0});
  endtask

  task automatic build_slot_queue();
    slot_queue.delete();
    for (int i = 0; i < FH_ALLOCS; i++) begin
      if (!entry_enable[i]) continue;
      for (int j = 0; j < entry_splits[i]; j++) begin
        slot_queue.push_back('{end_beat: 1'b0, index: i, slot: j, bytes: demand[i][j]});
      end
    end
    slot_queue.push_back('{end_beat: 1'b1, index: 0, slot: 0, bytes: 0});
  endtask

  // SOURCE
  task automatic drive_slots();
    while (slot_queue.size() != 0) begin
      if (abort_source) return;
      if ($urandom_range(99) < source_gap_percent) begin
        s_slot_valid <= 1'b0;
        @(posedge clk);
        continue;
      end
      s_slot_valid  <= 1'b1;
      s_slot_end    <= slot_queue[0].end_beat;
      s_slot_index  <= slot_queue[0].index[4:0];
      s_slot_number <= slot_queue[0].slot[3:0];
      s_slot_bytes  <= slot_queue[0].bytes[31:0];
      do begin
        @(posedge clk);
        if (abort_source) return;
      end while (!s_slot_ready);
      void'(slot_queue.pop_front());
    end
    s_slot_valid <= 1'b0;
  endtask

  // SINK AND MONITORS
  int out_first_cycle = -1;
  int out_end_cycle = -1;
  int in_first_cycle = -1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: %0d cycles", cycle);
    m_pin_ready <= ($urandom_range(99) < ready_percent);
    if (rst_n && s_slot_valid && s_slot_ready && in_first_cycle < 0) in_first_cycle = cycle;
    if (rst_n && m_pin_valid && m_pin_ready) begin
      item_t e;
      if (expected_items.size() == 0) begin
        errors++;
        $error("unexpected pinned item index %0d slot %0d", m_pin_index, m_pin_slot);
      end else begin
        e = expected_items.pop_front();
        if (out_first_cycle < 0) out_first_cycle = cycle;
        if (m_pin_end !== e.end_beat) begin
          errors++;
          $error("end beat %0b, expected %0b", m_pin_end, e.end_beat);
        end else if (e.end_beat) begin
          out_end_cycle = cycle;
          frames_done++;
        end else if (m_pin_index !== e.index[4:0] || m_pin_slot !== e.slot[3:0] ||
                     m_pin_start !== e.start[15:0] ||
                     m_pin_words !== e.words[15:0] || m_pin_cap !== e.cap[15:0] ||
                     m_pin_bytes !== e.bytes[31:0] || m_pin_onu !== e.onu[7:0] ||
                     m_pin_profile !== e.profile[1:0] ||
                     m_pin_wavelength !== entry_wavelength[e.index][1:0]) begin
          errors++;
          $error(
              "item (%0d,%0d) wavelength %0d start %0d words %0d cap %0d bytes %0d onu %0d profile %0d, expected (%0d,%0d) wavelength %0d start %0d words %0d cap %0d bytes %0d onu %0d profile %0d",
              m_pin_index, m_pin_slot, m_pin_wavelength, m_pin_start, m_pin_words, m_pin_cap,
              m_pin_bytes, m_pin_onu, m_pin_profile, e.index, e.slot,
              entry_wavelength[e.index], e.start, e.words, e.cap, e.bytes, e.onu, e.profile);
        end else begin
          items_checked++;
        end
      end
    end
    if (rst_n && carry_valid) begin
      if (expected_carries.size() == 0) begin
        errors++;
        $error("unexpected carry index %0d bytes %0d", carry_index, carry_bytes);
      end else begin
        carry_t c;
        c = expected_carries.pop_front();
        if (carry_index !== c.index[4:0] || carry_bytes !== c.bytes[31:0]) begin
          errors++;
          $error("carry index %0d bytes %0d, expected index %0d bytes %0d", carry_index,
                 carry_bytes, c.index, c.bytes);
        end else begin
          carries_checked++;
        end
      end
    end
  end

  // CONFIGURATION AND DEMAND
  function automatic void clear_entries();
    for (int i = 0; i < FH_ALLOCS; i++) begin
      entry_enable[i] = 1'b0;
      entry_onu[i] = 0;
      entry_phase[i] = 0;
      entry_spacing[i] = 0;
      entry_splits[i] = 0;
      entry_profile[i] = 0;
      entry_fixed[i] = 0;
      entry_wavelength[i] = 0;
      for (int j = 0; j < MAX_SPLITS; j++) demand[i][j] = 0;
    end
  endfunction

  function automatic void set_entry(int i, int unsigned phase, int unsigned spacing,
                                    int unsigned splits, int unsigned profile,
                                    int unsigned fixed, int unsigned onu);
    entry_enable[i] = 1'b1;
    entry_phase[i] = phase;
    entry_spacing[i] = spacing;
    entry_splits[i] = splits;
    entry_profile[i] = profile;
    entry_fixed[i] = fixed;
    entry_onu[i] = onu;
  endfunction

  function automatic void set_wavelength(int i, int unsigned wavelength);
    entry_wavelength[i] = wavelength % WAVELENGTHS;
  endfunction

  function automatic longint random_demand(int unsigned cap);
    int unsigned pick = $urandom_range(99);
    if (pick < 25) return 0;
    if (pick < 60) return $urandom_range(4 * cap);
    if (pick < 85) return $urandom_range(12 * cap);
    if (pick < 95) return $urandom_range(3);
    return $urandom_range(32'h03ff_ffff);
  endfunction

  // Random entries that pass the commit checks of the specification.
  function automatic void random_config(int enable_percent);
    frame_length = $urandom_range(65535, 600);
    for (int p = 0; p < PROFILES; p++) overhead[p] = $urandom_range(40, 1);
    clear_entries();
    for (int i = 0; i < FH_ALLOCS; i++) begin
      int unsigned splits;
      int unsigned profile;
      int unsigned oh;
      int unsigned spacing;
      int unsigned phase;
      int unsigned fixed;
      if ($urandom_range(99) >= enable_percent) continue;
      splits  = $urandom_range(MAX_SPLITS, 1);
      profile = $urandom_range(PROFILES - 1);
      oh      = overhead[profile];
      if (splits > 1) begin
        int unsigned most = (frame_length - 1 - oh) / (splits - 1);
        if (most <= oh) begin
          splits = 1;
          spacing = $urandom_range(200, 1);
        end else begin
          spacing = $urandom_range(most, oh + 1);
          if ($urandom_range(3) == 0) spacing = oh + 1 + $urandom_range(4);
          if (spacing > most) spacing = most;
        end
      end else begin
        spacing = $urandom_range(200, 1);
      end
      phase = $urandom_range(frame_length - 1 - (splits - 1) * spacing, oh);
      case ($urandom_range(5))
        0: fixed = (spacing + 4 > 65535) ? 65535 : $urandom_range(spacing + 4);
        1: fixed = $urandom_range(8);
        default: fixed = 0;
      endcase
      set_entry(i, phase, spacing, splits, profile, fixed, $urandom_range(255));
      set_wavelength(i, $urandom_range(WAVELENGTHS - 1));
    end
    for (int i = 0; i < FH_ALLOCS; i++) begin
      if (!entry_enable[i]) continue;
      for (int j = 0; j < entry_splits[i]; j++) begin
        int unsigned cap = (j == entry_splits[i] - 1) ?
            frame_length - (entry_phase[i] + j * entry_spacing[i]) :
            entry_spacing[i] - overhead[entry_profile[i]];
        demand[i][j] = random_demand(cap);
      end
    end
  endfunction

  // FRAME RUNNER
  task automatic run_frame(string name);
    int timeout = 0;
    int start_frames = frames_done;
    model_frame();
    build_slot_queue();
    drive_slots();
    while (frames_done == start_frames) begin
      @(posedge clk);
      if (++timeout > 20000) $fatal(1, "frame %s did not end", name);
    end
    if (expected_items.size() != 0 || expected_carries.size() != 0) begin
      errors++;
      $error("frame %s left %0d items and %0d carries", name, expected_items.size(),
             expected_carries.size());
    end
  endtask

  task automatic reset_dut(int cycles);
    rst_n <= 1'b0;
    s_slot_valid <= 1'b0;
    repeat (cycles) @(posedge clk);
    // Ready is a flop, so it falls one clock into the reset.
    if (s_slot_ready !== 1'b0 || m_pin_valid !== 1'b0 || carry_valid !== 1'b0) begin
      errors++;
      $error("splitter output active in reset");
    end
    rst_n <= 1'b1;
  endtask

  // DIRECTED CASES
  task automatic case_excess_chain();
    frame_length = 20000;
    overhead = '{4, 10, 2, 30};
    clear_entries();
    set_entry(0, 100, 1000, (MAX_SPLITS >= 4) ? 4 : MAX_SPLITS, 1, 0, 7);
    // The first slot overflows into every later one, and the last spills to the carry.
    demand[0][0] = 4 * 990 * 6 + 3;
    if (MAX_SPLITS >= 4) demand[0][2] = 17;
    run_frame("excess chain");
  endtask

  task automatic case_last_slot_at_frame_end();
    frame_length = 5000;
    overhead = '{3, 3, 3, 3};
    clear_entries();
    set_entry(0, 3, (MAX_SPLITS > 1) ? 2497 : 1, (MAX_SPLITS > 1) ? 3 : 1, 0, 2, 1);
    if (MAX_SPLITS > 1) begin
      // The last slot starts at 4997 and may hold 3 words.
      demand[0][0] = 100;
      demand[0][2] = 4 * 50;
    end else begin
      demand[0][0] = 4 * 6000;
    end
    run_frame("last slot at the frame end");
  endtask

  task automatic case_fixed_covers_cap();
    frame_length = 9000;
    overhead = '{5, 5, 5, 5};
    clear_entries();
    set_entry(0, 10, 100, (MAX_SPLITS > 1) ? 3 : 1, 2, 95, 2);
    demand[0][0] = 400;
    if (MAX_SPLITS > 1) demand[0][1] = 1;
    if (FH_ALLOCS > 1) begin
      set_entry(FH_ALLOCS - 1, 8000, 200, 1, 3, 2000, 3);
      demand[FH_ALLOCS-1][0] = 77;
    end
    run_frame("fixed words at or above the cap");
  endtask

  task automatic case_equal_starts();
    frame_length = 40000;
    overhead = '{2, 2, 2, 2};
    clear_entries();
    for (int i = 0; i < FH_ALLOCS; i++) begin
      set_entry(FH_ALLOCS - 1 - i, 500, 2000, MAX_SPLITS, i % PROFILES, 0, i);
      for (int j = 0; j < MAX_SPLITS; j++) demand[FH_ALLOCS-1-i][j] = 4 * (i + j);
    end
    run_frame("equal starts");
  endtask

  // Entries on several wavelengths: equal start words on different
  // wavelengths, and a later wavelength holding the earliest starts, so that
  // the wavelength alone decides between them.
  task automatic case_wavelength_order();
    frame_length = 30000;
    overhead = '{2, 3, 4, 5};
    clear_entries();
    for (int i = 0; i < FH_ALLOCS; i++) begin
      int unsigned wavelength = (WAVELENGTHS - 1 - i % WAVELENGTHS);
      int unsigned phase = (i % 3 == 0) ? 700 : 100 + 10 * wavelength + 7 * (i % 5);
      set_entry(i, phase, 1500, MAX_SPLITS, i % PROFILES, i % 3, 40 + i);
      set_wavelength(i, wavelength);
      for (int j = 0; j < MAX_SPLITS; j++) demand[i][j] = 4 * (3 * i + j) + 1;
    end
    run_frame("wavelength order");
    // The same entries with every wavelength reversed
    for (int i = 0; i < FH_ALLOCS; i++) set_wavelength(i, i % WAVELENGTHS);
    run_frame("wavelength order reversed");
  endtask

  task automatic case_no_entries();
    clear_entries();
    run_frame("no entries");
  endtask

  // Every entry with every slot, input at one beat a cycle and the output
  // always ready: the output must move one item a cycle once it starts.
  task automatic case_throughput();
    int item_count = FH_ALLOCS * MAX_SPLITS;
    int span;
    frame_length = 65535;
    overhead = '{3, 5, 7, 9};
    clear_entries();
    for (int i = 0; i < FH_ALLOCS; i++) begin
      set_entry(i, 40 + 3 * i, 4000 / MAX_SPLITS + 100, MAX_SPLITS, i % PROFILES, 1, i);
      set_wavelength(i, i / 3);
      for (int j = 0; j < MAX_SPLITS; j++) demand[i][j] = 4 * j + i;
    end
    ready_percent = 100;
    source_gap_percent = 0;
    out_first_cycle = -1;
    in_first_cycle = -1;
    run_frame("throughput");
    span = out_end_cycle - out_first_cycle;
    $display("throughput: %0d items, %0d cycles from first item to end beat", item_count, span);
    $display("latency: %0d cycles from the first slot to the first item, %0d to the end beat",
             out_first_cycle - in_first_cycle, out_end_cycle - in_first_cycle);
    if (span > item_count + 2) begin
      errors++;
      $error("output took %0d cycles for %0d items", span, item_count);
    end
  endtask

  task automatic case_reset_mid_traffic();
    random_config(100);
    model_frame();
    build_slot_queue();
    fork
      drive_slots();
      begin
        repeat ($urandom_range(40, 5)) @(posedge clk);
        abort_source = 1'b1;
      end
    join
    reset_dut(3);
    abort_source = 1'b0;
    expected_items.delete();
    expected_carries.delete();
    // An input beat waits in the first cycle after the reset.
    random_config(60);
    model_frame();
    build_slot_queue();
    begin
      int start_frames = frames_done;
      int timeout = 0;
      drive_slots();
      while (frames_done == start_frames) begin
        @(posedge clk);
        if (++timeout > 20000) $fatal(1, "frame after reset did not end");
      end
    end
  endtask

  initial begin
    frame_length = 1000;
    overhead = '{1, 1, 1, 1};
    clear_entries();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case_excess_chain();
    case_last_slot_at_frame_end();
    case_fixed_covers_cap();
    case_equal_starts();
    case_wavelength_order();
    case_no_entries();
    case_throughput();

    ready_percent = 50;
    source_gap_percent = 30;
    for (int f = 0; f < RANDOM_FRAMES; f++) begin
      random_config((f % 4 == 0) ? 100 : $urandom_range(100, 10));
      ready_percent = (f % 3 == 0) ? 100 : $urandom_range(90, 20);
      source_gap_percent = $urandom_range(50);
      run_frame($sformatf("random %0d", f));
    end

    case_reset_mid_traffic();

    ready_percent = 30;
    random_config(100);
    run_frame("after reset");

    repeat (5) @(posedge clk);
    $display("splitter: %0d items, %0d carries, %0d frames checked", items_checked,
             carries_checked, frames_done);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
