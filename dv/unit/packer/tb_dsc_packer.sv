// Pinned placement, gap fill and record list of dsc_packer against a model of the specification.
module tb_dsc_packer;

  parameter int FH_ALLOCS = 32;
  parameter int MAX_SPLITS = 16;
  parameter int MAX_RECORDS = 1024;
  parameter int RANDOM_FRAMES = 60;
  parameter int CACHE_DEPTH = 4;
  parameter int WAVELENGTHS = 4;
  parameter int ONUS = 128;

  localparam int PROFILES = 4;
  localparam int QUIET = 4;
  localparam int CYCLE_LIMIT = 3000000;
  localparam int FRAME_CYCLE_LIMIT = 40000;

  localparam int F_PINNED = 0;
  localparam int F_FIRST = 1;
  localparam int F_STATUS = 2;
  localparam int F_QUIET = 3;
  localparam int F_COLLISION = 5;
  localparam int EV_COLLISION = 14;
  localparam int EV_RECORD_CAP = 16;
  localparam int EV_BLACKOUT_DROP = 23;
  localparam int SOURCE_BUILD = 0;
  localparam int SOURCE_REPEAT = 1;
  localparam int SOURCE_EMPTY = 2;
  localparam int SOURCE_NONE = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // CONFIGURATION
  int unsigned frame_length;
  int unsigned min_grant;
  int unsigned overhead[PROFILES];
  int unsigned fixed_words[FH_ALLOCS];
  int unsigned fh_alloc_id[FH_ALLOCS];
  bit quiet_enable[QUIET];
  int unsigned quiet_start[QUIET];
  int unsigned quiet_length[QUIET];
  int unsigned quiet_alloc_id[QUIET];
  int unsigned quiet_wavelength[QUIET];
  int unsigned onu_wavelength[256];
  bit onu_moving[ONUS];
  int unsigned tune_need[ONUS];

  // Entries that the pinned items are split from
  bit entry_enable[FH_ALLOCS];
  int unsigned entry_phase[FH_ALLOCS];
  int unsigned entry_spacing[FH_ALLOCS];
  int unsigned entry_splits[FH_ALLOCS];
  int unsigned entry_profile[FH_ALLOCS];
  int unsigned entry_onu[FH_ALLOCS];
  longint demand[FH_ALLOCS][MAX_SPLITS];

  logic [15:0] cfg_frame_length;
  logic [15:0] cfg_min_grant;
  logic [FH_ALLOCS*16-1:0] cfg_fh_fixed_words;
  logic [FH_ALLOCS*14-1:0] cfg_fh_alloc_id;
  logic [39:0] cfg_profile_overhead;
  logic [3:0] cfg_quiet_enable;
  logic [63:0] cfg_quiet_start;
  logic [63:0] cfg_quiet_length;
  logic [55:0] cfg_quiet_alloc_id;
  logic [7:0] cfg_quiet_wavelength;
  logic [ONUS-1:0] cfg_onu_moving;
  logic [ONUS*16-1:0] cfg_onu_tune_need;

  always_comb begin
    cfg_frame_length = frame_length[15:0];
    cfg_min_grant = min_grant[15:0];
    for (int p = 0; p < PROFILES; p++) cfg_profile_overhead[p*10+:10] = overhead[p][9:0];
    for (int i = 0; i < FH_ALLOCS; i++) begin
      cfg_fh_fixed_words[i*16+:16] = fixed_words[i][15:0];
      cfg_fh_alloc_id[i*14+:14] = fh_alloc_id[i][13:0];
    end
    for (int q = 0; q < QUIET; q++) begin
      cfg_quiet_enable[q] = quiet_enable[q];
      cfg_quiet_start[q*16+:16] = quiet_start[q][15:0];
      cfg_quiet_length[q*16+:16] = quiet_length[q][15:0];
      cfg_quiet_alloc_id[q*14+:14] = quiet_alloc_id[q][13:0];
      cfg_quiet_wavelength[q*2+:2] = quiet_wavelength[q][1:0];
    end
    for (int o = 0; o < ONUS; o++) begin
      cfg_onu_moving[o] = onu_moving[o];
      cfg_onu_tune_need[o*16+:16] = tune_need[o][15:0];
    end
  end

  // DUT
  logic init_done_packer;
  logic build_start = 1'b0;
  logic [31:0] build_frame = '0;
  localparam int SPILL_COPIES = (FH_ALLOCS < 4) ? 1 : 4;

  logic build_done;
  logic [WAVELENGTHS-1:0] stats_build_done;
  logic s_pin_valid = 1'b0;
  logic s_pin_ready;
  logic s_pin_end = 1'b0;
  logic [4:0] s_pin_index = '0;
  logic [3:0] s_pin_slot = '0;
  logic [15:0] s_pin_start = '0;
  logic [15:0] s_pin_words = '0;
  logic [15:0] s_pin_cap = '0;
  logic [31:0] s_pin_bytes = '0;
  logic [7:0] s_pin_onu = '0;
  logic [1:0] s_pin_profile = '0;
  logic [1:0] s_pin_wavelength = '0;
  logic carry_valid;
  logic [4:0] carry_index;
  logic [31:0] carry_bytes;
  logic dba_start;
  logic [WAVELENGTHS*32-1:0] dba_capacity;
  logic s_be_valid = 1'b0;
  logic s_be_ready;
  logic s_be_end = 1'b0;
  logic [8:0] s_be_index = '0;
  logic [13:0] s_be_alloc_id = '0;
  logic [7:0] s_be_onu = '0;
  logic [1:0] s_be_profile = '0;
  logic [15:0] s_be_words = '0;
  logic s_be_status_request = 1'b0;
  logic [1:0] s_be_wavelength = '0;
  logic unplaced_valid;
  logic [8:0] unplaced_index;
  logic [15:0] unplaced_words;
  logic placed_valid;
  logic [8:0] placed_index;
  logic [15:0] placed_words;
  logic scheduled_valid;
  logic [4:0] scheduled_index;
  logic [3:0] scheduled_slot;
  logic [31:0] scheduled_bytes;
  logic record_write_valid;
  logic [127:0] record_write_data;
  logic record_write_pinned;
  logic list_choice_valid = 1'b0;
  logic [31:0] list_choice_frame = '0;
  logic [1:0] list_choice_source = '0;
  logic [WAVELENGTHS*32-1:0] load_pinned;
  logic [WAVELENGTHS*32-1:0] load_be;
  logic [WAVELENGTHS*32-1:0] load_idle;
  logic [23:0] event_packer;

  dsc_packer #(
      .FH_ALLOCS  (FH_ALLOCS),
      .MAX_RECORDS(MAX_RECORDS),
      .MAX_SPLITS (MAX_SPLITS),
      .CACHE_DEPTH(CACHE_DEPTH),
      .ONUS       (ONUS),
      .WAVELENGTHS(WAVELENGTHS),
      .SPILL_COPIES(SPILL_COPIES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done_packer(init_done_packer),
      .build_start({(WAVELENGTHS + SPILL_COPIES + 5) {build_start}}),
      .build_frame(build_frame),
      .build_done(build_done),
      .stats_build_done(stats_build_done),
      .cfg_frame_length(cfg_frame_length),
      .cfg_min_grant(cfg_min_grant),
      .cfg_fh_fixed_words(cfg_fh_fixed_words),
      .cfg_fh_alloc_id(cfg_fh_alloc_id),
      .cfg_profile_overhead(cfg_profile_overhead),
      .cfg_quiet_enable(cfg_quiet_enable),
      .cfg_quiet_start(cfg_quiet_start),
      .cfg_quiet_length(cfg_quiet_length),
      .cfg_quiet_alloc_id(cfg_quiet_alloc_id),
      .cfg_quiet_wavelength(cfg_quiet_wavelength),
      .cfg_onu_moving(cfg_onu_moving),
      .cfg_onu_tune_need(cfg_onu_tune_need),
      .s_pin_valid(s_pin_valid),
      .s_pin_ready(s_pin_ready),
      .s_pin_end(s_pin_end),
      .s_pin_index(s_pin_index),
      .s_pin_slot(s_pin_slot),
      .s_pin_start(s_pin_start),
      .s_pin_words(s_pin_words),
      .s_pin_cap(s_pin_cap),
      .s_pin_bytes(s_pin_bytes),
      .s_pin_onu(s_pin_onu),
      .s_pin_profile(s_pin_profile),
      .s_pin_wavelength(s_pin_wavelength),
      .carry_valid(carry_valid),
      .carry_index(carry_index),
      .carry_bytes(carry_bytes),
      .dba_start(dba_start),
      .dba_capacity(dba_capacity),
      .s_be_valid(s_be_valid),
      .s_be_ready(s_be_ready),
      .s_be_end(s_be_end),
      .s_be_index(s_be_index),
      .s_be_alloc_id(s_be_alloc_id),
      .s_be_onu(s_be_onu),
      .s_be_profile(s_be_profile),
      .s_be_words(s_be_words),
      .s_be_status_request(s_be_status_request),
      .s_be_wavelength(s_be_wavelength),
      .unplaced_valid(unplaced_valid),
      .unplaced_index(unplaced_index),
      .unplaced_words(unplaced_words),
      .placed_valid(placed_valid),
      .placed_index(placed_index),
      .placed_words(placed_words),
      .scheduled_valid(scheduled_valid),
      .scheduled_index(scheduled_index),
      .scheduled_slot(scheduled_slot),
      .scheduled_bytes(scheduled_bytes),
      .record_write_valid(record_write_valid),
      .record_write_data(record_write_data),
      .record_write_pinned(record_write_pinned),
      .list_choice_valid(list_choice_valid),
      .list_choice_frame(list_choice_frame),
      .list_choice_source(list_choice_source),
      .load_pinned(load_pinned),
      .load_be(load_be),
      .load_idle(load_idle),
      .event_packer(event_packer)
  );

  // STIMULUS AND EXPECTED RESULTS
  `include "split_rule.svh"

  typedef split_item_t pin_t;

  typedef struct {
    int unsigned index;
    int unsigned alloc_id;
    int unsigned onu;
    int unsigned profile;
    int unsigned words;
    bit          status;
  } grant_t;

  typedef struct {
    int unsigned index;
    int unsigned slot;
    longint      bytes;
  } tagged_t;

  typedef struct {
    bit          pinned;
    logic [127:0] data;
  } record_t;

  pin_t pins[$];
  grant_t grants[$];

  record_t expected_records[$];
  tagged_t expected_scheduled[$];
  tagged_t expected_carries[$];
  tagged_t expected_placed[$];
  tagged_t expected_unplaced[$];
  int expected_collisions;
  int expected_caps;
  int expected_blackouts;
  longint expected_capacity[4];
  longint expected_load_pinned[4];
  longint expected_load_be[4];
  longint expected_load_idle[4];

  record_t got_records[$];
  tagged_t got_scheduled[$];
  tagged_t got_carries[$];
  tagged_t got_placed[$];
  tagged_t got_unplaced[$];
  int got_collisions;
  int got_caps;
  int got_blackouts;
  longint got_capacity[4];
  int got_dba_starts;
  int got_build_dones;
  int got_pins_taken;

  int errors = 0;
  int cycle = 0;
  int frames_checked = 0;
  int records_checked = 0;
  int total_collisions = 0;
  int total_caps = 0;
  int total_blackouts = 0;
  int total_moving_frames = 0;
  int pin_gap_percent = 0;
  int be_gap_percent = 0;
  bit abort_sources = 1'b0;
  int first_pin_cycle;
  int dba_start_cycle;
  int build_done_cycle;

  // BLACKOUT
  // The list chosen for the frame before, as the testbench plays the
  // emitter: its source, and whether the choice is sent before the build
  // starts or that many cycles after it.
  int choice_source = SOURCE_BUILD;
  int choice_delay = 0;
  bit previous_valid = 1'b0;
  int unsigned previous_length;
  record_t previous_records[$];
  int unsigned previous_blackout[ONUS];
  int unsigned blackout[ONUS];

  function automatic int unsigned wavelength_of(int unsigned onu);
    return onu_wavelength[onu[7:0]] % WAVELENGTHS;
  endfunction

  // B = max(0, need - D), with D = FL(X) - END(o) of the list chosen for X.
  function automatic void blackout_ends();
    for (int o = 0; o < ONUS; o++) begin
      longint end_word = 0;
      longint distance;
      blackout[o] = 0;
      if (!onu_moving[o]) continue;
      case (choice_source)
        SOURCE_BUILD: begin
          end_word = previous_blackout[o];
          foreach (previous_records[k]) begin
            logic [127:0] r = previous_records[k].data;
            if (!r[56+F_QUIET] && r[55:48] == o && r[95:80] + r[79:64] > end_word)
              end_word = r[95:80] + r[79:64];
          end
        end
        SOURCE_REPEAT: end_word = previous_length;
        default: end_word = (choice_delay == 0) ? previous_blackout[o] : 0;
      endcase
      distance = longint'(previous_length) - end_word;
      if (longint'(tune_need[o]) > distance) blackout[o] = tune_need[o] - distance;
    end
  endfunction

  // Pinned items come from entries the way the splitter makes them, ordered
  // by wavelength, start word and index.
  function automatic void split_entries();
    pin_t items[$];
    pin_t by_start[$];
    pins.delete();
    for (int i = 0; i < FH_ALLOCS; i++) begin
      longint row[$];
      if (!entry_enable[i]) continue;
      for (int j = 0; j < MAX_SPLITS; j++) row.push_back(demand[i][j]);
      void'(split_entry(i, entry_phase[i], entry_spacing[i], entry_splits[i], fixed_words[i],
                        overhead[entry_profile[i]], entry_onu[i], entry_profile[i], frame_length,
                        row, items));
    end
    foreach (items[k]) insert_by_start(by_start, items[k]);
    for (int w = 0; w < WAVELENGTHS; w++) begin
      foreach (by_start[k]) if (wavelength_of(by_start[k].onu) == w) pins.push_back(by_start[k]);
    end
  endfunction

  // The list comes grouped by wavelength in the frame's group order, each
  // group in the order its grants were made.
  function automatic void group_grants(int unsigned frame);
    grant_t grouped[$];
    for (int k = 0; k < WAVELENGTHS; k++) begin
      int unsigned w = (frame + k) % WAVELENGTHS;
      foreach (grants[m]) if (wavelength_of(grants[m].onu) == w) grouped.push_back(grants[m]);
    end
    grants = grouped;
  endfunction

  // MODEL: PINNED PLACEMENT AND FILL
  typedef struct {
    bit          quiet;
    int unsigned index;  // entry, or window for a quiet window
    int unsigned slot;
    int unsigned onu;
    int unsigned profile;
    int          start;
    int          words;
    longint      bytes;
    bit          first;
    bit          collision;
    int          span_start;
  } placed_t;

  function automatic logic [127:0] make_record(int unsigned frame, int unsigned start,
                                               int unsigned size, logic [7:0] flags,
                                               int unsigned onu, int unsigned profile,
                                               int unsigned alloc, int unsigned tag,
                                               int unsigned wavelength);
    logic [127:0] r = '0;
    r[127:96] = frame;
    r[95:80] = start[15:0];
    r[79:64] = size[15:0];
    r[63:56] = flags;
    r[55:48] = onu[7:0];
    r[47:46] = profile[1:0];
    r[45:32] = alloc[13:0];
    r[17:16] = wavelength[1:0];
    r[15:0] = tag[15:0];
    return r;
  endfunction

  function automatic int end_of(placed_t item);
    return item.start + item.words;
  endfunction

  // The top of the stack ends at a, or is dropped if that leaves no word. A
  // cut item keeps min(bytes, 4 * max(words - F, 0)) and spills the rest.
  function automatic void cut_top(ref placed_t stack[$], ref longint spill[FH_ALLOCS], input int a,
                                  input int unsigned fixed[FH_ALLOCS]);
    int new_words = a - stack[$].start;
    if (new_words <= 0) begin
      spill[stack[$].index] += stack[$].bytes;
      void'(stack.pop_back());
    end else begin
      longint room = new_words - longint'(fixed[stack[$].index]);
      longint keep = (room > 0) ? 4 * room : 0;
      if (keep > stack[$].bytes) keep = stack[$].bytes;
      spill[stack[$].index] += stack[$].bytes - keep;
      stack[$].bytes = keep;
      stack[$].words = new_words;
      stack[$].collision = 1'b1;
    end
  endfunction

  // Each wavelength keeps a stack of its own, so an item meets only the
  // items of its wavelength.
  function automatic void place_pinned(ref placed_t stacks[4][$], ref longint spill[FH_ALLOCS]);
    int windows[$];
    int quiet_next = 0;
    int pin_next = 0;

    // Enabled windows by wavelength, start and index
    for (int w = 0; w < WAVELENGTHS; w++) begin
      for (int q = 0; q < QUIET; q++) begin
        int position;
        if (!quiet_enable[q] || quiet_wavelength[q] % WAVELENGTHS != w) continue;
        position = windows.size();
        while (position > 0 && quiet_wavelength[windows[position-1]] % WAVELENGTHS == w &&
               quiet_start[windows[position-1]] > quiet_start[q])
          position--;
        windows.insert(position, q);
      end
    end

    while (quiet_next < windows.size() || pin_next < pins.size()) begin
      bit take_quiet;
      if (quiet_next >= windows.size()) begin
        take_quiet = 1'b0;
      end else if (pin_next >= pins.size()) begin
        take_quiet = 1'b1;
      end else begin
        int q = windows[quiet_next];
        longint quiet_key = (quiet_wavelength[q] % WAVELENGTHS) * 65536 + quiet_start[q];
        longint pin_key = wavelength_of(pins[pin_next].onu) * 65536 + pins[pin_next].start;
        take_quiet = quiet_key <= pin_key;
      end
      if (take_quiet) begin
        int q_index = windows[quiet_next];
        int w = quiet_wavelength[q_index] % WAVELENGTHS;
        placed_t q;
        int a = quiet_start[q_index];
        q.quiet = 1'b1;
        q.index = q_index;
        q.slot = 0;
        q.onu = 255;
        q.profile = 0;
        q.start = a;
        q.words = quiet_length[q_index];
        q.bytes = 0;
        q.first = 1'b0;
        q.collision = 1'b0;
        q.span_start = a;
        while (stacks[w].size() != 0 && end_of(stacks[w][$]) > a) begin
          expected_collisions++;
          q.collision = 1'b1;
          if (stacks[w][$].quiet) begin
            // Overlapping windows are refused at commit; the older one stays.
            q.words = 0;
            break;
          end else begin
            cut_top(stacks[w], spill, a, fixed_words);
          end
        end
        if (q.words != 0) stacks[w].push_back(q);
        quiet_next++;
      end else begin
        pin_t p = pins[pin_next];
        int w = wavelength_of(p.onu);
        placed_t g;
        int a;
        bit dropped = 1'b0;
        int oh = overhead[p.profile];
        pin_next++;
        g.quiet = 1'b0;
        g.index = p.index;
        g.slot = p.slot;
        g.onu = p.onu;
        g.profile = p.profile;
        g.start = p.start;
        g.words = p.words;
        g.bytes = p.bytes;
        g.collision = 1'b0;
        if (spill[p.index] != 0) begin
          longint b = p.bytes + spill[p.index];
          longint words;
          split_slot(b, fixed_words[p.index], p.cap, words, g.bytes);
          g.words = words;
          spill[p.index] = b - g.bytes;
        end
        if (g.words == 0) continue;
        if (p.onu < ONUS && onu_moving[p.onu] && g.start - oh < int'(blackout[p.onu])) begin
          spill[g.index] += g.bytes;
          expected_blackouts++;
          continue;
        end
        if (stacks[w].size() != 0 && !stacks[w][$].quiet && stacks[w][$].onu == g.onu &&
            end_of(stacks[w][$]) == g.start) begin
          a = g.start;
          g.first = 1'b0;
        end else begin
          a = g.start - oh;
          g.first = 1'b1;
        end
        g.span_start = a;
        while (stacks[w].size() != 0 && end_of(stacks[w][$]) > a) begin
          expected_collisions++;
          if (stacks[w][$].quiet || stacks[w][$].index <= g.index) begin
            spill[g.index] += g.bytes;
            stacks[w][$].collision = 1'b1;
            dropped = 1'b1;
            break;
          end else begin
            g.collision = 1'b1;
            cut_top(stacks[w], spill, a, fixed_words);
          end
        end
        if (!dropped) stacks[w].push_back(g);
      end
    end
  endfunction

  function automatic void model_frame(int unsigned frame);
    placed_t stacks[4][$];
    longint spill[FH_ALLOCS];
    int fragment_number[512];
    int budget;
    int fragment_total;
    bit stop;

    expected_records.delete();
    expected_scheduled.delete();
    expected_carries.delete();
    expected_placed.delete();
    expected_unplaced.delete();
    expected_collisions = 0;
    expected_caps = 0;
    expected_blackouts = 0;
    foreach (spill[i]) spill[i] = 0;

    place_pinned(stacks, spill);

    for (int i = 0; i < FH_ALLOCS; i++) begin
      if (spill[i] != 0) expected_carries.push_back('{index: i, slot: 0, bytes: spill[i]});
    end

    // Every wavelength's stack records count against the cap before any fill.
    budget = MAX_RECORDS;
    for (int w = 0; w < WAVELENGTHS; w++) budget -= stacks[w].size();
    fragment_total = 0;
    stop = 1'b0;
    foreach (fragment_number[n]) fragment_number[n] = 0;

    for (int k = 0; k < WAVELENGTHS; k++) begin
      int unsigned w = (frame + k) % WAVELENGTHS;
      int gap_start[$];
      int gap_end[$];
      record_t fragment_list[$];
      int fragment_gap[$];
      int gap = 0;
      int gap_limit = stacks[w].size();
      int position;
      bit before_grant = 1'b0;
      int unsigned before_onu = 0;
      bit gaps_done = 1'b0;
      longint occupied = 0;

      // Gaps, one before each stack item and one up to the frame end
      for (int m = 0; m <= stacks[w].size(); m++) begin
        gap_start.push_back((m == 0) ? 0 : end_of(stacks[w][m-1]));
        gap_end.push_back((m < stacks[w].size()) ? stacks[w][m].span_start : int'(frame_length));
        if (m < stacks[w].size()) occupied += end_of(stacks[w][m]) - stacks[w][m].span_start;
      end
      expected_capacity[w] = frame_length - occupied;
      position = gap_start[0];

      foreach (grants[m]) begin
        grant_t gr = grants[m];
        int remaining = gr.words;
        int placed_words = 0;
        if (wavelength_of(gr.onu) != w || remaining == 0) continue;
        while (remaining > 0 && !stop && !gaps_done) begin
          bit joins;
          int oh;
          int n;
          if (gap > gap_limit) begin
            gaps_done = 1'b1;
            break;
          end
          joins = before_grant && before_onu == gr.onu;
          oh = joins ? 0 : overhead[gr.profile];
          if (gap_end[gap] - position < oh + int'(min_grant)) begin
            gap++;
            if (gap <= gap_limit) begin
              position = gap_start[gap];
              before_grant = !stacks[w][gap-1].quiet;
              before_onu = stacks[w][gap-1].onu;
            end
            continue;
          end
          if (fragment_total == budget) begin
            stop = 1'b1;
            expected_caps++;
            break;
          end
          n = gap_end[gap] - position - oh;
          if (n > remaining) n = remaining;
          fragment_gap.push_back(gap);
          fragment_list.push_back('{
              pinned: 1'b0,
              data: make_record(
              frame,
              position + oh,
              n,
              {5'd0, gr.status, !joins, 1'b0},
              gr.onu,
              gr.profile,
              gr.alloc_id,
              gr.index * 128 + fragment_number[gr.index],
              w
          )
          });
          if (fragment_number[gr.index] < 127) fragment_number[gr.index]++;
          fragment_total++;
          position += oh + n;
          remaining -= n;
          placed_words += n;
          before_grant = 1'b1;
          before_onu = gr.onu;
          if (position == gap_end[gap]) begin
            gap++;
            if (gap <= gap_limit) begin
              position = gap_start[gap];
              before_grant = !stacks[w][gap-1].quiet;
              before_onu = stacks[w][gap-1].onu;
            end
          end
        end
        if (placed_words > 0) expected_placed.push_back('{index: gr.index, slot: 0, bytes: placed_words});
        if (remaining > 0) expected_unplaced.push_back('{index: gr.index, slot: 0, bytes: remaining});
      end

      for (int m = 0, f = 0; m <= stacks[w].size(); m++) begin
        while (f < fragment_list.size() && fragment_gap[f] == m) expected_records.push_back(fragment_list[f++]);
        if (m < stacks[w].size()) begin
          placed_t it = stacks[w][m];
          logic [7:0] flags = '0;
          flags[F_PINNED] = !it.quiet;
          flags[F_FIRST] = it.first;
          flags[F_QUIET] = it.quiet;
          flags[F_COLLISION] = it.collision;
          if (it.quiet) begin
            expected_records.push_back('{
                pinned: 1'b1,
                data: make_record(frame, it.start, it.words, flags, 255, 0, quiet_alloc_id[it.index], 0, w)
            });
          end else begin
            expected_records.push_back('{
                pinned: 1'b1,
                data: make_record(
                frame,
                it.start,
                it.words,
                flags,
                it.onu,
                it.profile,
                fh_alloc_id[it.index],
                it.index * 128 + it.slot,
                w
            )
            });
            expected_scheduled.push_back('{index: it.index, slot: it.slot, bytes: it.bytes});
          end
        end
      end
    end

    // Load of each wavelength from the expected list
    for (int w = 0; w < 4; w++) begin
      expected_load_pinned[w] = 0;
      expected_load_be[w] = 0;
      expected_load_idle[w] = frame_length;
    end
    foreach (expected_records[k]) begin
      logic [127:0] r = expected_records[k].data;
      int unsigned w = r[17:16];
      expected_load_idle[w] -= r[79:64];
      if (r[56+F_FIRST]) expected_load_idle[w] -= overhead[r[47:46]];
      if (r[56+F_PINNED]) expected_load_pinned[w] += r[79:64];
      else if (!r[56+F_QUIET]) expected_load_be[w] += r[79:64];
    end
  endfunction

  // MONITORS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: %0d cycles", cycle);
    if (rst_n) begin
      if (record_write_valid) got_records.push_back('{pinned: record_write_pinned, data: record_write_data});
      if (scheduled_valid)
        got_scheduled.push_back('{index: scheduled_index, slot: scheduled_slot, bytes: scheduled_bytes});
      if (carry_valid) got_carries.push_back('{index: carry_index, slot: 0, bytes: carry_bytes});
      if (placed_valid) got_placed.push_back('{index: placed_index, slot: 0, bytes: placed_words});
      if (unplaced_valid) got_unplaced.push_back('{index: unplaced_index, slot: 0, bytes: unplaced_words});
      if (event_packer[EV_COLLISION]) got_collisions++;
      if (event_packer[EV_RECORD_CAP]) got_caps++;
      if (event_packer[EV_BLACKOUT_DROP]) got_blackouts++;
      if (event_packer & ~24'h814000) begin
        errors++;
        $error("packer raised event bits %h", event_packer);
      end
      if (dba_start) begin
        got_dba_starts++;
        for (int w = 0; w < WAVELENGTHS; w++) got_capacity[w] = dba_capacity[w*32+:32];
        dba_start_cycle = cycle;
      end
      if (build_done) begin
        got_build_dones++;
        build_done_cycle = cycle;
      end
      if (s_pin_valid && s_pin_ready && first_pin_cycle < 0) first_pin_cycle = cycle;
      if (s_pin_valid && s_pin_ready) got_pins_taken++;
    end
  end

  // SOURCES
  task automatic drive_pins();
    int next = 0;
    while (next <= pins.size()) begin
      if (abort_sources) return;
      if ($urandom_range(99) < pin_gap_percent) begin
        s_pin_valid <= 1'b0;
        @(posedge clk);
        continue;
      end
      s_pin_valid <= 1'b1;
      if (next == pins.size()) begin
        s_pin_end <= 1'b1;
        s_pin_index <= '0;
        s_pin_slot <= '0;
        s_pin_start <= '0;
        s_pin_words <= '0;
        s_pin_cap <= '0;
        s_pin_bytes <= '0;
        s_pin_onu <= '0;
        s_pin_profile <= '0;
        s_pin_wavelength <= '0;
      end else begin
        s_pin_end <= 1'b0;
        s_pin_index <= pins[next].index[4:0];
        s_pin_slot <= pins[next].slot[3:0];
        s_pin_start <= pins[next].start[15:0];
        s_pin_words <= pins[next].words[15:0];
        s_pin_cap <= pins[next].cap[15:0];
        s_pin_bytes <= pins[next].bytes[31:0];
        s_pin_onu <= pins[next].onu[7:0];
        s_pin_profile <= pins[next].profile[1:0];
        s_pin_wavelength <= wavelength_of(pins[next].onu);
      end
      do begin
        @(posedge clk);
        if (abort_sources) return;
      end while (!s_pin_ready);
      next++;
    end
    s_pin_valid <= 1'b0;
  endtask

  // The testbench plays the DBA: the list follows dba_start.
  task automatic drive_grants();
    int next = 0;
    while (got_dba_starts == 0) begin
      @(posedge clk);
      if (abort_sources) return;
    end
    while (next <= grants.size()) begin
      if (abort_sources) return;
      if ($urandom_range(99) < be_gap_percent) begin
        s_be_valid <= 1'b0;
        @(posedge clk);
        continue;
      end
      s_be_valid <= 1'b1;
      if (next == grants.size()) begin
        s_be_end <= 1'b1;
        s_be_words <= '0;
      end else begin
        s_be_end <= 1'b0;
        s_be_index <= grants[next].index[8:0];
        s_be_alloc_id <= grants[next].alloc_id[13:0];
        s_be_onu <= grants[next].onu[7:0];
        s_be_profile <= grants[next].profile[1:0];
        s_be_words <= grants[next].words[15:0];
        s_be_status_request <= grants[next].status;
        s_be_wavelength <= wavelength_of(grants[next].onu);
      end
      do begin
        @(posedge clk);
        if (abort_sources) return;
      end while (!s_be_ready);
      next++;
    end
    s_be_valid <= 1'b0;
  endtask

  // CHECKS
  function automatic void compare_tagged(string what, ref tagged_t got[$], ref tagged_t expected[$]);
    if (got.size() != expected.size()) begin
      errors++;
      $error("%s: %0d pulses, expected %0d", what, got.size(), expected.size());
    end
    for (int k = 0; k < got.size() && k < expected.size(); k++) begin
      if (got[k].index != expected[k].index || got[k].slot != expected[k].slot ||
          got[k].bytes != expected[k].bytes) begin
        errors++;
        $error("%s %0d: index %0d slot %0d value %0d, expected index %0d slot %0d value %0d", what,
               k, got[k].index, got[k].slot, got[k].bytes, expected[k].index, expected[k].slot,
               expected[k].bytes);
        break;
      end
    end
  endfunction

  // Invariants that hold whatever the model says: spans in the frame and
  // apart, overhead included, bursts continuous, pinned grants on their word.
  function automatic void check_invariants(string name);
    int previous_end = 0;
    bit previous_grant = 1'b0;
    int unsigned previous_onu = 0;
    longint pinned_in = 0;
    longint pinned_out = 0;
    int granted = 0;
    int offered = 0;
    int group = -1;
    foreach (got_records[k]) begin
      logic [127:0] r = got_records[k].data;
      int start = r[95:80];
      int size = r[79:64];
      logic [7:0] flags = r[63:56];
      int unsigned onu = r[55:48];
      int unsigned profile = r[47:46];
      int unsigned wavelength = r[17:16];
      int span = flags[F_FIRST] ? start - int'(overhead[profile]) : start;
      bit grant = !flags[F_QUIET];
      // Each wavelength is a timeline of its own, and the groups follow in
      // rotating order from frame mod WAVELENGTHS.
      int rank = (wavelength + WAVELENGTHS - build_frame % WAVELENGTHS) % WAVELENGTHS;
      if (rank != group) begin
        if (rank < group || wavelength >= WAVELENGTHS) begin
          errors++;
          $error("%s record %0d on wavelength %0d out of group order", name, k, wavelength);
        end
        group = rank;
        previous_end = 0;
        previous_grant = 1'b0;
      end
      if (grant && wavelength != wavelength_of(onu)) begin
        errors++;
        $error("%s record %0d of ONU %0d on wavelength %0d", name, k, onu, wavelength);
      end
      if (flags[F_PINNED] && onu < ONUS && onu_moving[onu] &&
          start - int'(overhead[profile]) < int'(blackout[onu])) begin
        errors++;
        $error("%s pinned record %0d of moving ONU %0d at %0d inside its blackout to %0d", name, k,
               onu, start, blackout[onu]);
      end
      if (span < previous_end || span < 0 || start + size > int'(frame_length) || size == 0) begin
        errors++;
        $error("%s record %0d span [%0d, %0d) overlaps the previous end %0d or leaves the frame",
               name, k, span, start + size, previous_end);
      end
      if (grant && !flags[F_FIRST] &&
          (start != previous_end || !previous_grant || onu != previous_onu)) begin
        errors++;
        $error("%s record %0d at %0d joins no burst of ONU %0d", name, k, start, onu);
      end
      if (flags[F_PINNED]) begin
        int unsigned index = r[15:7];
        int unsigned slot = r[6:0];
        bit found = 1'b0;
        foreach (pins[m]) begin
          if (pins[m].index == index && pins[m].slot == slot) begin
            found = 1'b1;
            if (pins[m].start != start || size > pins[m].cap) begin
              errors++;
              $error("%s pinned (%0d,%0d) at %0d size %0d, item at %0d cap %0d", name, index, slot,
                     start, size, pins[m].start, pins[m].cap);
            end
          end
        end
        if (!found) begin
          errors++;
          $error("%s pinned record (%0d,%0d) has no item", name, index, slot);
        end
      end
      previous_end = start + size;
      previous_grant = grant;
      previous_onu = onu;
    end
    // Every pinned byte is placed or carried, and every list word placed or returned.
    foreach (pins[m]) pinned_in += pins[m].bytes;
    foreach (got_scheduled[m]) pinned_out += got_scheduled[m].bytes;
    foreach (got_carries[m]) pinned_out += got_carries[m].bytes;
    if (pinned_in != pinned_out) begin
      errors++;
      $error("%s pinned bytes in %0d, scheduled and carried %0d", name, pinned_in, pinned_out);
    end
    foreach (grants[m]) offered += grants[m].words;
    foreach (got_placed[m]) granted += got_placed[m].bytes;
    foreach (got_unplaced[m]) granted += got_unplaced[m].bytes;
    if (offered != granted) begin
      errors++;
      $error("%s list words %0d, placed and returned %0d", name, offered, granted);
    end
  endfunction

  function automatic void clear_got();
    got_records.delete();
    got_scheduled.delete();
    got_carries.delete();
    got_placed.delete();
    got_unplaced.delete();
    got_collisions = 0;
    got_caps = 0;
    got_blackouts = 0;
    got_pins_taken = 0;
    foreach (got_capacity[w]) got_capacity[w] = -1;
    got_dba_starts = 0;
    got_build_dones = 0;
    first_pin_cycle = -1;
  endfunction

  int unsigned frame_number = 32'h1000;

  // The frame's expected results, with the blackout ends of its moving ONUs
  function automatic void prepare_frame();
    frame_number++;
    if (!previous_valid) foreach (onu_moving[o]) onu_moving[o] = 1'b0;
    blackout_ends();
    group_grants(frame_number);
    model_frame(frame_number);
    clear_got();
  endfunction

  task automatic send_choice();
    list_choice_valid <= 1'b1;
    list_choice_frame <= frame_number - 1;
    list_choice_source <= choice_source[1:0];
    @(posedge clk);
    list_choice_valid <= 1'b0;
  endtask

  // A choice that comes after the build start holds the pinned items back
  // while an ONU moves.
  task automatic late_choice(bit moving);
    repeat (choice_delay) @(posedge clk);
    if (moving && got_pins_taken != 0) begin
      errors++;
      $error("%0d pinned items taken before the list choice", got_pins_taken);
    end
    send_choice();
  endtask

  task automatic run_frame(string name);
    int timeout = 0;
    bit moving = 1'b0;
    prepare_frame();
    foreach (onu_moving[o]) moving |= onu_moving[o];
    if (moving) total_moving_frames++;
    if (choice_delay == 0) send_choice();
    build_frame <= frame_number;
    build_start <= 1'b1;
    @(posedge clk);
    build_start <= 1'b0;
    fork
      drive_pins();
      drive_grants();
      if (choice_delay != 0) late_choice(moving);
    join
    while (got_build_dones == 0) begin
      @(posedge clk);
      if (++timeout > FRAME_CYCLE_LIMIT) $fatal(1, "frame %s did not end", name);
    end
    repeat (3) @(posedge clk);
    if (got_build_dones != 1 || got_dba_starts != 1) begin
      errors++;
      $error("%s: %0d build_done and %0d dba_start pulses", name, got_build_dones, got_dba_starts);
    end
    for (int w = 0; w < WAVELENGTHS; w++) begin
      if (got_capacity[w] != expected_capacity[w]) begin
        errors++;
        $error("%s: capacity %0d on wavelength %0d, expected %0d", name, got_capacity[w], w,
               expected_capacity[w]);
      end
      if (load_pinned[w*32+:32] != expected_load_pinned[w][31:0] ||
          load_be[w*32+:32] != expected_load_be[w][31:0] ||
          load_idle[w*32+:32] != expected_load_idle[w][31:0]) begin
        errors++;
        $error("%s: load on wavelength %0d pinned %0d fill %0d idle %0d, expected %0d %0d %0d", name,
               w, load_pinned[w*32+:32], load_be[w*32+:32], load_idle[w*32+:32],
               expected_load_pinned[w], expected_load_be[w], expected_load_idle[w]);
      end
    end
    if (got_blackouts != expected_blackouts) begin
      errors++;
      $error("%s: %0d blackout drops, expected %0d", name, got_blackouts, expected_blackouts);
    end
    if (got_records.size() != expected_records.size()) begin
      errors++;
      $error("%s: %0d records, expected %0d", name, got_records.size(), expected_records.size());
    end
    for (int k = 0; k < got_records.size() && k < expected_records.size(); k++) begin
      if (got_records[k].data !== expected_records[k].data ||
          got_records[k].pinned !== expected_records[k].pinned) begin
        errors++;
        $error("%s record %0d: %h pinned %0b, expected %h pinned %0b", name, k, got_records[k].data,
               got_records[k].pinned, expected_records[k].data, expected_records[k].pinned);
        break;
      end
    end
    compare_tagged({name, " scheduled"}, got_scheduled, expected_scheduled);
    compare_tagged({name, " carry"}, got_carries, expected_carries);
    compare_tagged({name, " placed"}, got_placed, expected_placed);
    compare_tagged({name, " unplaced"}, got_unplaced, expected_unplaced);
    if (got_collisions != expected_collisions || got_caps != expected_caps) begin
      errors++;
      $error("%s: %0d collisions and %0d caps, expected %0d and %0d", name, got_collisions,
             got_caps, expected_collisions, expected_caps);
    end
    check_invariants(name);
    records_checked += got_records.size();
    total_collisions += got_collisions;
    total_caps += got_caps;
    total_blackouts += got_blackouts;
    frames_checked++;
    previous_valid = 1'b1;
    previous_length = frame_length;
    previous_records = expected_records;
    previous_blackout = blackout;
  endtask

  // CONFIGURATION HELPERS
  function automatic void clear_config();
    for (int i = 0; i < FH_ALLOCS; i++) begin
      entry_enable[i] = 1'b0;
      entry_phase[i] = 0;
      entry_spacing[i] = 0;
      entry_splits[i] = 0;
      entry_profile[i] = 0;
      entry_onu[i] = 0;
      fixed_words[i] = 0;
      fh_alloc_id[i] = 100 + i;
      for (int j = 0; j < MAX_SPLITS; j++) demand[i][j] = 0;
    end
    for (int q = 0; q < QUIET; q++) begin
      quiet_enable[q] = 1'b0;
      quiet_start[q] = 0;
      quiet_length[q] = 0;
      quiet_alloc_id[q] = 16000 + q;
      quiet_wavelength[q] = 0;
    end
    foreach (onu_wavelength[o]) onu_wavelength[o] = 0;
    foreach (onu_moving[o]) onu_moving[o] = 1'b0;
    foreach (tune_need[o]) tune_need[o] = 0;
    choice_source = SOURCE_BUILD;
    choice_delay = 0;
    grants.delete();
  endfunction

  function automatic void set_entry(int i, int unsigned phase, int unsigned spacing,
                                    int unsigned splits, int unsigned profile,
                                    int unsigned onu);
    entry_enable[i] = 1'b1;
    entry_phase[i] = phase;
    entry_spacing[i] = spacing;
    entry_splits[i] = splits;
    entry_profile[i] = profile;
    entry_onu[i] = onu;
  endfunction

  function automatic void add_grant(int unsigned index, int unsigned onu, int unsigned profile,
                                    int unsigned words, bit status);
    grants.push_back('{index: index, alloc_id: 2000 + index, onu: onu, profile: profile,
                       words: words, status: status});
  endfunction

  function automatic void random_grants(int count, int most_words);
    for (int k = 0; k < count; k++) begin
      int unsigned words = $urandom_range(most_words, 1);
      if ($urandom_range(19) == 0) words = 0;
      add_grant($urandom_range(511, FH_ALLOCS), $urandom_range(15), $urandom_range(PROFILES - 1),
                words, $urandom_range(7) == 0);
    end
  endfunction

  // Random entries that pass the commit checks, crowded on purpose so that
  // grants of different entries collide.
  function automatic void random_config(int enable_percent, int crowd);
    frame_length = $urandom_range(65535, 2000);
    min_grant = $urandom_range(16, 1);
    for (int p = 0; p < PROFILES; p++) overhead[p] = $urandom_range(30, 1);
    clear_config();
    for (int i = 0; i < FH_ALLOCS; i++) begin
      int unsigned splits;
      int unsigned profile;
      int unsigned oh;
      int unsigned spacing;
      int unsigned phase;
      int unsigned span;
      if ($urandom_range(99) >= enable_percent) continue;
      splits = $urandom_range(MAX_SPLITS, 1);
      profile = $urandom_range(PROFILES - 1);
      oh = overhead[profile];
      span = (crowd != 0) ? frame_length / 4 : frame_length - 1 - oh;
      if (splits > 1 && span / (splits - 1) > oh + 1) begin
        spacing = $urandom_range(span / (splits - 1), oh + 1);
      end else begin
        splits  = 1;
        spacing = $urandom_range(300, 1);
      end
      phase = $urandom_range(frame_length - 1 - (splits - 1) * spacing, oh);
      if (crowd != 0 && $urandom_range(1) == 0) begin
        int unsigned most = frame_length - 1 - (splits - 1) * spacing;
        phase = oh + $urandom_range(200);
        if (phase > most) phase = most;
      end
      set_entry(i, phase, spacing, splits, profile, $urandom_range(7));
      case ($urandom_range(5))
        0: fixed_words[i] = $urandom_range(spacing + 4);
        1: fixed_words[i] = $urandom_range(6);
        default: fixed_words[i] = 0;
      endcase
      if (fixed_words[i] > 65535) fixed_words[i] = 65535;
      for (int j = 0; j < splits; j++) begin
        int unsigned pick = $urandom_range(99);
        demand[i][j] = (pick < 30) ? 0 : (pick < 80) ? $urandom_range(4 * spacing) :
            $urandom_range(40 * spacing);
      end
    end
    // ONUs spread over the wavelengths. Quiet windows in start order, apart
    // and inside the frame within each wavelength.
    if (WAVELENGTHS > 1) begin
      for (int o = 0; o < 32; o++) onu_wavelength[o] = $urandom_range(WAVELENGTHS - 1);
    end
    begin
      int unsigned cursor[4] = '{0, 0, 0, 0};
      for (int q = 0; q < QUIET; q++) begin
        int unsigned w = $urandom_range(WAVELENGTHS - 1);
        int unsigned gap = $urandom_range(frame_length / 4);
        int unsigned length = $urandom_range(400, 1);
        if (cursor[w] + gap + length > frame_length) break;
        quiet_wavelength[q] = w;
        quiet_start[q] = cursor[w] + gap;
        quiet_length[q] = length;
        quiet_enable[q] = ($urandom_range(2) != 0);
        cursor[w] = quiet_start[q] + length;
      end
    end
    // Moving ONUs with a tuning need up to the shorter FL, and any list choice
    if (previous_valid && $urandom_range(2) == 0) begin
      int unsigned most = (previous_length < frame_length) ? previous_length : frame_length;
      for (int o = 0; o < 32 && o < ONUS; o++) begin
        if ($urandom_range(3) != 0) continue;
        onu_moving[o] = 1'b1;
        tune_need[o]  = ($urandom_range(3) == 0) ? most : $urandom_range(most);
      end
      choice_source = $urandom_range(SOURCE_NONE);
      choice_delay  = ($urandom_range(2) == 0) ? $urandom_range(60, 1) : 0;
    end
    split_entries();
  endfunction

  task automatic reset_dut(int cycles);
    rst_n <= 1'b0;
    s_pin_valid <= 1'b0;
    s_be_valid <= 1'b0;
    build_start <= 1'b0;
    repeat (cycles) @(posedge clk);
    previous_valid = 1'b0;
    if (s_pin_ready !== 1'b0 || s_be_ready !== 1'b0 || record_write_valid !== 1'b0 ||
        build_done !== 1'b0 || init_done_packer !== 1'b0) begin
      errors++;
      $error("packer outputs active in reset");
    end
    rst_n <= 1'b1;
  endtask

  // DIRECTED CASES
  function automatic void base_config();
    frame_length = 30000;
    min_grant = 4;
    overhead = '{10, 20, 5, 8};
    clear_config();
  endfunction

  task automatic case_cut();
    base_config();
    // Entry 1 runs past the start of entry 0's span and is cut short.
    set_entry(0, 1000, 1, 1, 0, 1);
    set_entry(1, 900, 1, 1, 2, 2);
    fixed_words[1] = 3;
    demand[0][0] = 40;
    demand[1][0] = 800;
    split_entries();
    add_grant(300, 9, 1, 5000, 1'b0);
    run_frame("cut");
  endtask

  task automatic case_drop();
    base_config();
    set_entry(0, 900, 1, 1, 0, 1);
    set_entry(1, 1000, (MAX_SPLITS > 1) ? 2000 : 1, (MAX_SPLITS > 1) ? 2 : 1, 2, 2);
    demand[0][0] = 800;
    demand[1][0] = 400;
    split_entries();
    add_grant(301, 9, 1, 100, 1'b0);
    run_frame("drop");
  endtask

  task automatic case_cascade();
    base_config();
    // Eight short low-priority grants, then one early-starting grant of
    // entry 0 whose overhead reaches back over all of them.
    overhead = '{300, 2, 2, 2};
    for (int k = 1; k < FH_ALLOCS && k <= 8; k++) begin
      set_entry(k, 1000 + 20 * k, 1, 1, 1, 10 + k);
      demand[k][0] = 40;
    end
    set_entry(0, 1250, 1, 1, 0, 1);
    demand[0][0] = 400;
    split_entries();
    add_grant(302, 3, 2, 2000, 1'b1);
    run_frame("cascade of pops");
  endtask

  task automatic case_quiet_cut();
    base_config();
    quiet_enable[0] = 1'b1;
    quiet_start[0] = 1000;
    quiet_length[0] = 50;
    quiet_enable[2] = 1'b1;
    quiet_start[2] = 5000;
    quiet_length[2] = 10;
    set_entry(0, 950, 1, 1, 2, 4);
    demand[0][0] = 400;
    if (FH_ALLOCS > 1) begin
      set_entry(FH_ALLOCS - 1, 5005, 1, 1, 2, 5);
      demand[FH_ALLOCS-1][0] = 40;
    end
    split_entries();
    add_grant(303, 4, 0, 20000, 1'b0);
    add_grant(304, 6, 3, 20000, 1'b0);
    run_frame("quiet window cut");
  endtask

  // Two grants of one ONU back to back, the first cut and then dropped by a
  // grant of higher priority: the second must keep its own overhead.
  task automatic case_same_onu_pair();
    if (FH_ALLOCS < 3) return;
    base_config();
    set_entry(1, 1000, 1, 1, 2, 7);
    set_entry(2, 1100, 1, 1, 2, 7);
    set_entry(0, 1050, 1, 1, 2, 3);
    demand[1][0] = 400;
    demand[2][0] = 200;
    demand[0][0] = 80;
    split_entries();
    add_grant(305, 7, 2, 3000, 1'b0);
    run_frame("same-ONU pair, first cut");
    base_config();
    set_entry(1, 1000, 1, 1, 2, 7);
    set_entry(2, 1100, 1, 1, 2, 7);
    set_entry(0, 1000, 1, 1, 2, 3);
    demand[1][0] = 400;
    demand[2][0] = 200;
    demand[0][0] = 80;
    split_entries();
    add_grant(305, 7, 2, 3000, 1'b0);
    run_frame("same-ONU pair, first dropped");
  endtask

  // A frame filled to its last word, then a frame with a pinned grant whose
  // overhead starts at word 0.
  task automatic case_edges();
    base_config();
    frame_length = 4000;
    split_entries();
    add_grant(306, 1, 0, 5000, 1'b0);
    run_frame("fill to the frame end");
    base_config();
    frame_length = 4000;
    set_entry(0, 10, 1, 1, 0, 2);
    demand[0][0] = 100;
    split_entries();
    add_grant(306, 1, 0, 5000, 1'b0);
    run_frame("pinned grant at word 0");
  endtask

  // Bytes of a dropped slot move to the entry's next slot, and those of its
  // last slot to the carry.
  task automatic case_spill();
    if (MAX_SPLITS < 3 || FH_ALLOCS < 2) return;
    base_config();
    set_entry(1, 1000, 2000, 3, 2, 2);
    demand[1][0] = 600;
    demand[1][1] = 100;
    demand[1][2] = 7000;
    set_entry(0, 900, 4100, 2, 0, 1);
    demand[0][0] = 800;
    demand[0][1] = 800;
    split_entries();
    add_grant(307, 9, 1, 400, 1'b0);
    run_frame("spill to the next slot and the carry");
  endtask

  // Fixed words one below, equal to and one above the cap of a last slot
  // (500 words), which takes the bytes of a dropped first slot and is split
  // again. The first slot's cap is larger, so it has bytes to pass on.
  task automatic case_fixed_at_cap();
    if (MAX_SPLITS < 2 || FH_ALLOCS < 2) return;
    for (int delta = -1; delta <= 1; delta++) begin
      int resplits = dut.packer_checker.count_resplit;
      base_config();
      frame_length = 3500;
      set_entry(1, 1000, 2000, 2, 2, 2);
      fixed_words[1] = 500 + delta;
      demand[1][0] = 600;
      demand[1][1] = 100;
      set_entry(0, 900, 2000, 1, 0, 1);
      demand[0][0] = 800;
      split_entries();
      add_grant(307, 9, 1, 400, 1'b0);
      run_frame($sformatf("fixed words at the cap %0d", delta));
      if (dut.packer_checker.count_resplit == resplits) begin
        errors++;
        $error("fixed words at the cap %0d: no slot split again", delta);
      end
    end
  endtask

  // One Alloc-ID index at distances 1 to 6 in the list, with short gaps so
  // that its grants split and the fragment numbers run on across grants.
  task automatic case_fragment_numbers();
    base_config();
    frame_length = 8000;
    set_entry(0, 100, 300, MAX_SPLITS, 2, 1);
    for (int j = 0; j < MAX_SPLITS; j++) demand[0][j] = 40;
    split_entries();
    for (int distance = 1; distance <= 6; distance++) begin
      add_grant(400, 3, 1, 150 + 10 * distance, 1'b0);
      for (int k = 1; k < distance; k++) add_grant(400 + k, 4 + k, 0, 30, 1'b0);
    end
    add_grant(400, 3, 1, 500, 1'b0);
    pin_gap_percent = 0;
    be_gap_percent  = 0;
    run_frame("fragment numbers across grants");

    // Again with gaps short enough that every grant takes several fragments,
    // so that the list backs up behind the fill.
    base_config();
    frame_length = 31000;
    for (int i = 0; i < FH_ALLOCS; i++) begin
      set_entry(i, 20 + 60 * i, 60 * FH_ALLOCS, MAX_SPLITS, 2, i);
      for (int j = 0; j < MAX_SPLITS; j++) demand[i][j] = 40;
    end
    split_entries();
    for (int distance = 1; distance <= 10; distance++) begin
      add_grant(400, 3, 1, 100, 1'b0);
      for (int k = 1; k < distance; k++) add_grant(400 + k, 4 + k, 0, 100, 1'b0);
    end
    pin_gap_percent = 0;
    be_gap_percent  = 0;
    run_frame("fragment numbers with the list backed up");
  endtask

  // More list grants than records: the cap stops the fill once.
  task automatic case_record_cap();
    base_config();
    frame_length = 65535;
    min_grant = 1;
    for (int i = 0; i < FH_ALLOCS; i++) begin
      set_entry(i, 100 + 37 * i, 4000, (MAX_SPLITS > 8) ? 8 : MAX_SPLITS, i % PROFILES, i % 16);
      for (int j = 0; j < MAX_SPLITS; j++) demand[i][j] = 8 * (j + 1);
    end
    split_entries();
    for (int k = 0; k < MAX_RECORDS + 40; k++) add_grant(FH_ALLOCS + (k % 300), 20 + k % 5, k % 4, 7 + k % 5,
                                                        k % 9 == 0);
    run_frame("record cap");
    if (got_caps != 1) begin
      errors++;
      $error("record cap counted %0d times", got_caps);
    end
  endtask

  // 512 pinned items with no collision, and a fill of 1,024 records.
  task automatic case_throughput();
    int spacing = 65000 / MAX_SPLITS;
    base_config();
    frame_length = 65535;
    overhead = '{2, 2, 2, 2};
    for (int i = 0; i < FH_ALLOCS; i++) begin
      set_entry(i, 3 + 60 * i, spacing, MAX_SPLITS, i % PROFILES, i);
      for (int j = 0; j < MAX_SPLITS; j++) demand[i][j] = 4 * ((i + j) % 9 + 1);
    end
    pin_gap_percent = 0;
    be_gap_percent  = 0;
    split_entries();
    run_frame("512 pinned items");
    $display("throughput: %0d pinned items placed in %0d cycles (first item to dba_start)",
             pins.size(), dba_start_cycle - first_pin_cycle);

    base_config();
    frame_length = 65535;
    min_grant = 1;
    overhead = '{2, 2, 2, 2};
    split_entries();
    for (int k = 0; k < MAX_RECORDS; k++) add_grant(FH_ALLOCS + k % 400, k % 2, 0, 20, 1'b0);
    run_frame("fill of 1,024 records");
    $display("throughput: %0d records filled in %0d cycles (dba_start to build_done)",
             got_records.size(), build_done_cycle - dba_start_cycle);
  endtask

  function automatic void report_placement(int limit);
    int cycles = dba_start_cycle - first_pin_cycle;
    $display("worst case: %0d pinned items, %0d collisions, placed in %0d cycles", pins.size(),
             got_collisions, cycles);
    if (cycles > limit) begin
      errors++;
      $error("placement took %0d cycles, over %0d", cycles, limit);
    end
  endfunction

  // Worst cases for the placement time: every item of entries above 0 lands
  // on a grant of entry 0, or entry 0 reaches back over all other entries'
  // grants at every slot and pops them one by one.
  task automatic case_worst_placement();
    int limit = 6 * FH_ALLOCS * MAX_SPLITS + 64;
    int spacing = 4000;
    if (FH_ALLOCS < 2 || MAX_SPLITS < 2) return;
    base_config();
    frame_length = 65535;
    overhead = '{12, 12, 12, 12};
    for (int i = 0; i < FH_ALLOCS; i++) begin
      set_entry(i, 100, spacing, MAX_SPLITS, i % PROFILES, i);
      for (int j = 0; j < MAX_SPLITS; j++) demand[i][j] = 4000;
    end
    pin_gap_percent = 0;
    be_gap_percent  = 0;
    split_entries();
    run_frame("every item collides");
    report_placement(limit);

    base_config();
    frame_length = 65535;
    overhead = '{400, 1, 1, 1};
    for (int i = 1; i < FH_ALLOCS; i++) begin
      set_entry(i, 1000 + 10 * i, spacing, MAX_SPLITS, 1, i);
      for (int j = 0; j < MAX_SPLITS; j++) demand[i][j] = 4;
    end
    set_entry(0, 1000 + 10 * FH_ALLOCS, spacing, MAX_SPLITS, 0, 0);
    for (int j = 0; j < MAX_SPLITS; j++) demand[0][j] = 40;
    split_entries();
    run_frame("cascades of pops");
    report_placement(limit);

    // Each item starts after the one of the next higher index and cuts it.
    base_config();
    frame_length = 65535;
    overhead = '{12, 12, 12, 12};
    for (int i = 0; i < FH_ALLOCS; i++) begin
      set_entry(i, 1000 + 30 * (FH_ALLOCS - 1 - i), spacing, MAX_SPLITS, i % PROFILES, i);
      for (int j = 0; j < MAX_SPLITS; j++) demand[i][j] = 80;
    end
    split_entries();
    run_frame("every item cuts the one before");
    report_placement(limit);

    // Each item reaches over the one of the next higher index and pops it.
    base_config();
    frame_length = 65535;
    overhead = '{40, 40, 40, 40};
    for (int i = 0; i < FH_ALLOCS; i++) begin
      set_entry(i, 1000 + 30 * (FH_ALLOCS - 1 - i), spacing, MAX_SPLITS, i % PROFILES, i);
      for (int j = 0; j < MAX_SPLITS; j++) demand[i][j] = 4;
    end
    split_entries();
    run_frame("every item pops the one before");
    report_placement(limit);
  endtask

  task automatic case_reset_mid_traffic();
    random_config(100, 1);
    random_grants(200, 300);
    choice_delay = 0;
    prepare_frame();
    send_choice();
    build_frame <= frame_number;
    build_start <= 1'b1;
    @(posedge clk);
    build_start <= 1'b0;
    fork
      drive_pins();
      drive_grants();
      begin
        repeat ($urandom_range(300, 20)) @(posedge clk);
        abort_sources = 1'b1;
      end
    join
    reset_dut(4);
    abort_sources = 1'b0;
    // A build starts in the first cycle after the reset.
    random_config(70, 0);
    random_grants(50, 2000);
    run_frame("first build after reset");

    // Again, with the reset inside the fill.
    random_config(100, 0);
    random_grants(300, 100);
    be_gap_percent = 50;
    choice_delay = 0;
    prepare_frame();
    send_choice();
    build_frame <= frame_number;
    build_start <= 1'b1;
    @(posedge clk);
    build_start <= 1'b0;
    fork
      drive_pins();
      drive_grants();
      begin
        // The first record takes a seed-dependent time after dba_start, so
        // the reset waits for it rather than for a fixed count.
        while (got_dba_starts == 0 || got_records.size() == 0) @(posedge clk);
        repeat ($urandom_range(55)) @(posedge clk);
        abort_sources = 1'b1;
      end
    join
    if (got_records.size() == 0) begin
      errors++;
      $error("reset came before the fill wrote a record");
    end
    reset_dut(2);
    abort_sources = 1'b0;
    random_config(70, 1);
    random_grants(100, 500);
    run_frame("build after a reset in the fill");
  endtask

  task automatic case_empty();
    base_config();
    split_entries();
    run_frame("empty build");
    base_config();
    quiet_enable[1] = 1'b1;
    quiet_start[1] = 0;
    quiet_length[1] = frame_length;
    split_entries();
    add_grant(310, 1, 0, 10, 1'b1);
    run_frame("quiet window over the whole frame");
  endtask


  // WAVELENGTH CASES
  // Grants of four entries at the same words, one per wavelength where there
  // are four: none collides, and each wavelength gets its own gaps.
  task automatic case_same_words();
    if (FH_ALLOCS < 4) return;
    base_config();
    for (int i = 0; i < 4; i++) begin
      set_entry(i, 1000, (MAX_SPLITS > 1) ? 3000 : 1, (MAX_SPLITS > 1) ? 2 : 1, 1, 20 + i);
      onu_wavelength[20+i] = i;
      demand[i][0] = 400;
      demand[i][1] = 200;
    end
    split_entries();
    for (int i = 0; i < 4; i++) add_grant(320 + i, 20 + i, 0, 3000, 1'b0);
    add_grant(330, 30, 2, 100, 1'b1);
    run_frame("four wavelengths at the same words");
    if (WAVELENGTHS == 4 && got_collisions != 0) begin
      errors++;
      $error("grants on four wavelengths collided %0d times", got_collisions);
    end
  endtask

  // A quiet window on one wavelength beside a grant at the same words on
  // another, and a grant of the window's own wavelength that it cuts.
  task automatic case_quiet_beside();
    if (FH_ALLOCS < 2) return;
    base_config();
    quiet_enable[1] = 1'b1;
    quiet_start[1] = 1000;
    quiet_length[1] = 50;
    quiet_wavelength[1] = WAVELENGTHS - 1;
    quiet_enable[0] = 1'b1;
    quiet_start[0] = 3000;
    quiet_length[0] = 20;
    set_entry(0, 1000, 1, 1, 2, 4);
    onu_wavelength[4] = 0;
    demand[0][0] = 400;
    set_entry(1, 980, 1, 1, 2, 5);
    onu_wavelength[5] = WAVELENGTHS - 1;
    demand[1][0] = 400;
    split_entries();
    add_grant(340, 4, 0, 2000, 1'b0);
    add_grant(341, 5, 0, 2000, 1'b0);
    run_frame("quiet window beside a grant on another wavelength");
  endtask

  // The same list in four frames in a row: the groups rotate with the frame.
  task automatic case_group_rotation();
    for (int k = 0; k < 4; k++) begin
      base_config();
      for (int o = 0; o < 8; o++) onu_wavelength[o] = o % 4;
      for (int i = 0; i < FH_ALLOCS && i < 8; i++) begin
        set_entry(i, 500 + 300 * i, 1, 1, 0, i);
        demand[i][0] = 80;
      end
      split_entries();
      for (int o = 0; o < 8; o++) add_grant(350 + o, o, 1, 700, o == 3);
      run_frame($sformatf("group rotation %0d", k));
      if (got_records.size() != 0 && got_records[0].data[17:16] != frame_number % WAVELENGTHS) begin
        errors++;
        $error("frame %0h begins with wavelength %0d", frame_number, got_records[0].data[17:16]);
      end
    end
  endtask

  // More list grants than records on every wavelength: the cap stops the
  // fill in one group, and the later groups keep their pinned records.
  task automatic case_cap_across_groups();
    int last_fill;
    int last_pinned;
    base_config();
    frame_length = 65535;
    min_grant = 1;
    for (int o = 0; o < 32; o++) onu_wavelength[o] = o % 4;
    for (int i = 0; i < FH_ALLOCS; i++) begin
      set_entry(i, 100 + 37 * i, 4000, (MAX_SPLITS > 8) ? 8 : MAX_SPLITS, i % PROFILES, i % 16);
      for (int j = 0; j < MAX_SPLITS; j++) demand[i][j] = 8 * (j + 1);
    end
    split_entries();
    for (int k = 0; k < MAX_RECORDS + 400; k++)
      add_grant(FH_ALLOCS + (k % 300), 16 + k % 16, k % 4, 7 + k % 5, k % 9 == 0);
    run_frame("record cap across groups");
    if (got_caps != 1) begin
      errors++;
      $error("record cap counted %0d times", got_caps);
    end
    // No fill record after the first pinned record of a later group
    last_fill = -1;
    last_pinned = -1;
    foreach (got_records[k]) begin
      if (!got_records[k].pinned) last_fill = k;
      else last_pinned = k;
    end
    if (WAVELENGTHS > 1 && FH_ALLOCS >= 4 &&
        got_records[$].data[17:16] == got_records[last_fill].data[17:16]) begin
      errors++;
      $error("the cap left no later group with pinned records only");
    end
  endtask

  // An ONU with records in one frame moves in the next, with each list
  // choice, and moves back in the frame after with its blackout left.
  task automatic case_blackout();
    if (MAX_SPLITS < 4) return;
    for (int source = SOURCE_BUILD; source <= SOURCE_NONE; source++) begin
      for (int late = 0; late < 2; late++) begin
        base_config();
        frame_length = 20000;
        onu_wavelength[6] = 0;
        set_entry(0, 400, 4000, 4, 1, 6);
        for (int j = 0; j < 4; j++) demand[0][j] = 300;
        split_entries();
        add_grant(360, 6, 1, 900, 1'b0);
        add_grant(361, 7, 0, 20000, 1'b0);
        run_frame($sformatf("before the move, choice %0d late %0d", source, late));

        base_config();
        frame_length = 20000;
        onu_wavelength[6] = WAVELENGTHS - 1;
        set_entry(0, 400, 4000, 4, 1, 6);
        for (int j = 0; j < 4; j++) demand[0][j] = 300;
        onu_moving[6] = 1'b1;
        tune_need[6] = 9000;
        choice_source = source;
        choice_delay = late ? 40 : 0;
        split_entries();
        add_grant(362, 8, 0, 500, 1'b0);
        run_frame($sformatf("move with choice %0d late %0d", source, late));

        base_config();
        frame_length = 20000;
        onu_wavelength[6] = 0;
        set_entry(0, 400, 4000, 4, 1, 6);
        for (int j = 0; j < 4; j++) demand[0][j] = 300;
        onu_moving[6] = 1'b1;
        tune_need[6] = 6000;
        split_entries();
        run_frame($sformatf("move back, choice %0d late %0d", source, late));
      end
    end
    if (total_blackouts == 0) begin
      errors++;
      $error("no pinned item was blacked out");
    end
  endtask

  // A repeated list leaves no distance, so the blackout ends at the tuning
  // need: a slot whose overhead starts exactly there is placed, one word
  // later it is not.
  task automatic case_blackout_edge();
    for (int extra = 0; extra < 2; extra++) begin
      base_config();
      set_entry(0, 400, 1, 1, 1, 11);
      demand[0][0] = 200;
      split_entries();
      run_frame("frame before the edge");
      base_config();
      set_entry(0, 400, 1, 1, 1, 11);
      demand[0][0] = 200;
      onu_moving[11] = 1'b1;
      tune_need[11] = 400 - overhead[1] + extra;
      choice_source = SOURCE_REPEAT;
      split_entries();
      run_frame($sformatf("slot overhead at the blackout end plus %0d", extra));
      if (got_blackouts != extra) begin
        errors++;
        $error("slot at the blackout end plus %0d: %0d drops", extra, got_blackouts);
      end
    end
  endtask

  // The choice for the frame before comes long after the build starts: the
  // pinned items wait for it, and the records are as if it came first.
  task automatic case_choice_wait();
    int began;
    base_config();
    set_entry(0, 200, 1, 1, 0, 9);
    demand[0][0] = 100;
    split_entries();
    run_frame("frame before the wait");
    base_config();
    set_entry(0, 200, 1, 1, 0, 9);
    demand[0][0] = 100;
    onu_moving[9] = 1'b1;
    tune_need[9] = 29000;
    choice_source = SOURCE_REPEAT;
    choice_delay = 500;
    split_entries();
    began = cycle;
    run_frame("build waiting for the list choice");
    if (build_done_cycle - began < 500 + ONUS) begin
      errors++;
      $error("build ended %0d cycles after its start, before the list choice", build_done_cycle - began);
    end
    // Nothing moves: the same late choice costs no cycle.
    base_config();
    set_entry(0, 200, 1, 1, 0, 9);
    demand[0][0] = 100;
    choice_delay = 500;
    split_entries();
    began = cycle;
    run_frame("build with a late choice and no move");
    if (build_done_cycle - began > 200) begin
      errors++;
      $error("build with no move took %0d cycles", build_done_cycle - began);
    end
  endtask

  // The random frames must reach every path of the placement and the fill;
  // the counts come from the bound checker.
  task automatic check_coverage();
    $display(
        "coverage: cuts %0d, drops %0d, pops %0d, evictions %0d, refills %0d (%0d discarded), refill waits %0d, re-splits %0d, abandoned gaps %0d, joined fragments %0d, full gaps %0d",
        dut.packer_checker.count_cut, dut.packer_checker.count_drop, dut.packer_checker.count_pop,
        dut.packer_checker.count_evict, dut.packer_checker.count_refill,
        dut.packer_checker.count_refill_lost, dut.packer_checker.count_wait,
        dut.packer_checker.count_resplit, dut.packer_checker.count_abandon,
        dut.packer_checker.count_join, dut.packer_checker.count_gap_full);
    if (dut.packer_checker.count_abandon == 0 || dut.packer_checker.count_join == 0 ||
        dut.packer_checker.count_gap_full == 0 || dut.packer_checker.count_cut == 0) begin
      errors++;
      $error("fill or cut paths not reached");
    end
    if (FH_ALLOCS > 8 && (dut.packer_checker.count_drop == 0 || dut.packer_checker.count_pop == 0 ||
        dut.packer_checker.count_evict == 0 ||
        dut.packer_checker.count_refill == 0 || dut.packer_checker.count_resplit == 0 ||
        (CACHE_DEPTH <= 2 && dut.packer_checker.count_wait == 0))) begin
      errors++;
      $error("stack paths not reached");
    end
  endtask

  initial begin
    frame_length = 1000;
    min_grant = 1;
    overhead = '{1, 1, 1, 1};
    clear_config();
    clear_got();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case_empty();
    case_cut();
    case_drop();
    case_cascade();
    case_quiet_cut();
    case_same_onu_pair();
    case_edges();
    case_spill();
    case_fixed_at_cap();
    case_fragment_numbers();
    case_throughput();
    case_record_cap();
    case_worst_placement();
    case_same_words();
    case_quiet_beside();
    case_group_rotation();
    case_cap_across_groups();
    case_blackout();
    case_blackout_edge();
    case_choice_wait();

    for (int f = 0; f < RANDOM_FRAMES; f++) begin
      random_config((f % 3 == 0) ? 100 : $urandom_range(100, 20), f % 2);
      random_grants($urandom_range(300), (f % 4 == 0) ? 20 : 3000);
      pin_gap_percent = (f % 5 == 0) ? 0 : $urandom_range(60);
      be_gap_percent  = (f % 5 == 0) ? 0 : $urandom_range(60);
      run_frame($sformatf("random %0d", f));
    end

    case_reset_mid_traffic();

    repeat (5) @(posedge clk);
    $display("packer: %0d frames, %0d records, %0d collisions, %0d record caps checked",
             frames_checked, records_checked, total_collisions, total_caps);
    $display("packer: %0d frames with a move, %0d blackout drops", total_moving_frames,
             total_blackouts);
    check_coverage();
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
