// Pinned placement, gap fill and record list of dsc_packer against a model of the specification.
module tb_dsc_packer;

  parameter int FH_ALLOCS = 32;
  parameter int MAX_SPLITS = 16;
  parameter int MAX_RECORDS = 1024;
  parameter int RANDOM_FRAMES = 60;
  parameter int CACHE_DEPTH = 4;

  localparam int PROFILES = 4;
  localparam int QUIET = 4;
  localparam int CYCLE_LIMIT = 3000000;
  localparam int FRAME_CYCLE_LIMIT = 40000;

  localparam int F_PINNED = 0;
  localparam int F_FIRST = 1;
  localparam int F_STATUS = 2;
  localparam int F_QUIET = 3;
  localparam int F_COLLISION = 5;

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
    end
  end

  // DUT
  logic init_done_packer;
  logic build_start = 1'b0;
  logic [31:0] build_frame = '0;
  logic build_done;
  logic s_pin_valid = 1'b0;
  logic s_pin_ready;
  logic s_pin_end = 1'b0;
  logic [4:0] s_pin_index = '0;
  logic [3:0] s_pin_slot = '0;
  logic s_pin_last_slot = 1'b0;
  logic [15:0] s_pin_start = '0;
  logic [15:0] s_pin_words = '0;
  logic [15:0] s_pin_cap = '0;
  logic [31:0] s_pin_bytes = '0;
  logic [7:0] s_pin_onu = '0;
  logic [1:0] s_pin_profile = '0;
  logic carry_valid;
  logic [4:0] carry_index;
  logic [31:0] carry_bytes;
  logic dba_start;
  logic [31:0] dba_capacity;
  logic s_be_valid = 1'b0;
  logic s_be_ready;
  logic s_be_end = 1'b0;
  logic [8:0] s_be_index = '0;
  logic [13:0] s_be_alloc_id = '0;
  logic [7:0] s_be_onu = '0;
  logic [1:0] s_be_profile = '0;
  logic [15:0] s_be_words = '0;
  logic s_be_status_request = 1'b0;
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
  logic [22:0] event_packer;

  dsc_packer #(
      .FH_ALLOCS  (FH_ALLOCS),
      .MAX_RECORDS(MAX_RECORDS),
      .MAX_SPLITS (MAX_SPLITS),
      .CACHE_DEPTH(CACHE_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done_packer(init_done_packer),
      .build_start(build_start),
      .build_frame(build_frame),
      .build_done(build_done),
      .cfg_frame_length(cfg_frame_length),
      .cfg_min_grant(cfg_min_grant),
      .cfg_fh_fixed_words(cfg_fh_fixed_words),
      .cfg_fh_alloc_id(cfg_fh_alloc_id),
      .cfg_profile_overhead(cfg_profile_overhead),
      .cfg_quiet_enable(cfg_quiet_enable),
      .cfg_quiet_start(cfg_quiet_start),
      .cfg_quiet_length(cfg_quiet_length),
      .cfg_quiet_alloc_id(cfg_quiet_alloc_id),
      .s_pin_valid(s_pin_valid),
      .s_pin_ready(s_pin_ready),
      .s_pin_end(s_pin_end),
      .s_pin_index(s_pin_index),
      .s_pin_slot(s_pin_slot),
      .s_pin_last_slot(s_pin_last_slot),
      .s_pin_start(s_pin_start),
      .s_pin_words(s_pin_words),
      .s_pin_cap(s_pin_cap),
      .s_pin_bytes(s_pin_bytes),
      .s_pin_onu(s_pin_onu),
      .s_pin_profile(s_pin_profile),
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
  int expected_capacity;

  record_t got_records[$];
  tagged_t got_scheduled[$];
  tagged_t got_carries[$];
  tagged_t got_placed[$];
  tagged_t got_unplaced[$];
  int got_collisions;
  int got_caps;
  int got_capacity;
  int got_dba_starts;
  int got_build_dones;

  int errors = 0;
  int cycle = 0;
  int frames_checked = 0;
  int records_checked = 0;
  int total_collisions = 0;
  int total_caps = 0;
  int pin_gap_percent = 0;
  int be_gap_percent = 0;
  bit abort_sources = 1'b0;
  int first_pin_cycle;
  int dba_start_cycle;
  int build_done_cycle;

  // Pinned items come from entries the way the splitter makes them.
  function automatic void split_entries();
    pin_t items[$];
    pins.delete();
    for (int i = 0; i < FH_ALLOCS; i++) begin
      longint row[$];
      if (!entry_enable[i]) continue;
      for (int j = 0; j < MAX_SPLITS; j++) row.push_back(demand[i][j]);
      void'(split_entry(i, entry_phase[i], entry_spacing[i], entry_splits[i], fixed_words[i],
                        overhead[entry_profile[i]], entry_onu[i], entry_profile[i], frame_length,
                        row, items));
    end
    foreach (items[k]) insert_by_start(pins, items[k]);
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
                                               int unsigned alloc, int unsigned tag);
    logic [127:0] r = '0;
    r[127:96] = frame;
    r[95:80] = start[15:0];
    r[79:64] = size[15:0];
    r[63:56] = flags;
    r[55:48] = onu[7:0];
    r[47:46] = profile[1:0];
    r[45:32] = alloc[13:0];
    r[15:0] = tag[15:0];
    return r;
  endfunction

  function automatic int end_of(placed_t item);
    return item.start + item.words;
  endfunction

  // The top of the stack ends at a, or is dropped if that leaves no word. A
  // cut item keeps min(bytes, 4 * max(words - F, 0)) and spills the rest.
  function automatic void cut_top(ref placed_t stack[$], ref longint spill[FH_ALLOCS], input int a);
    int new_words = a - stack[$].start;
    if (new_words <= 0) begin
      spill[stack[$].index] += stack[$].bytes;
      void'(stack.pop_back());
    end else begin
      longint room = new_words - longint'(fixed_words[stack[$].index]);
      longint keep = (room > 0) ? 4 * room : 0;
      if (keep > stack[$].bytes) keep = stack[$].bytes;
      spill[stack[$].index] += stack[$].bytes - keep;
      stack[$].bytes = keep;
      stack[$].words = new_words;
      stack[$].collision = 1'b1;
    end
  endfunction

  function automatic void model_frame(int unsigned frame);
    placed_t stack[$];
    longint spill[FH_ALLOCS];
    int quiet_next = 0;
    int pin_next = 0;
    int gap_start[$];
    int gap_end[$];
    record_t fragment_list[$];
    int fragment_gap[$];
    int gap;
    int position;
    int gap_limit;
    bit before_grant;
    int unsigned before_onu;
    bit stop;
    int budget;
    int fragment_total;
    int fragment_number[512];
    int occupied;

    expected_records.delete();
    expected_scheduled.delete();
    expected_carries.delete();
    expected_placed.delete();
    expected_unplaced.delete();
    expected_collisions = 0;
    expected_caps = 0;
    foreach (spill[i]) spill[i] = 0;

    while (1) begin
      bit take_quiet;
      while (quiet_next < QUIET && !quiet_enable[quiet_next]) quiet_next++;
      if (quiet_next >= QUIET && pin_next >= pins.size()) break;
      take_quiet = (quiet_next < QUIET) &&
          (pin_next >= pins.size() || quiet_start[quiet_next] <= pins[pin_next].start);
      if (take_quiet) begin
        placed_t q;
        int a = quiet_start[quiet_next];
        q.quiet = 1'b1;
        q.index = quiet_next;
        q.slot = 0;
        q.onu = 255;
        q.profile = 0;
        q.start = a;
        q.words = quiet_length[quiet_next];
        q.bytes = 0;
        q.first = 1'b0;
        q.collision = 1'b0;
        q.span_start = a;
        while (stack.size() != 0 && end_of(stack[$]) > a) begin
          expected_collisions++;
          q.collision = 1'b1;
          if (stack[$].quiet) begin
            // Overlapping windows are refused at commit; the older one stays.
            q.words = 0;
            break;
          end else begin
            cut_top(stack, spill, a);
          end
        end
        if (q.words != 0) stack.push_back(q);
        quiet_next++;
      end else begin
        pin_t p = pins[pin_next];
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
        if (stack.size() != 0 && !stack[$].quiet && stack[$].onu == g.onu &&
            end_of(stack[$]) == g.start) begin
          a = g.start;
          g.first = 1'b0;
        end else begin
          a = g.start - oh;
          g.first = 1'b1;
        end
        g.span_start = a;
        while (stack.size() != 0 && end_of(stack[$]) > a) begin
          expected_collisions++;
          if (stack[$].quiet || stack[$].index <= g.index) begin
            spill[g.index] += g.bytes;
            stack[$].collision = 1'b1;
            dropped = 1'b1;
            break;
          end else begin
            g.collision = 1'b1;
            cut_top(stack, spill, a);
          end
        end
        if (!dropped) stack.push_back(g);
      end
    end

    for (int i = 0; i < FH_ALLOCS; i++) begin
      if (spill[i] != 0) expected_carries.push_back('{index: i, slot: 0, bytes: spill[i]});
    end

    // Gaps, one before each stack item and one up to the frame end
    occupied = 0;
    for (int k = 0; k <= stack.size(); k++) begin
      gap_start.push_back((k == 0) ? 0 : end_of(stack[k-1]));
      gap_end.push_back((k < stack.size()) ? stack[k].span_start : int'(frame_length));
      if (k < stack.size()) occupied += end_of(stack[k]) - stack[k].span_start;
    end
    expected_capacity = frame_length - occupied;

    gap = 0;
    gap_limit = stack.size();
    position = gap_start[0];
    before_grant = 1'b0;
    before_onu = 0;
    stop = 1'b0;
    budget = MAX_RECORDS - stack.size();
    fragment_total = 0;
    foreach (fragment_number[n]) fragment_number[n] = 0;

    foreach (grants[k]) begin
      grant_t gr = grants[k];
      int remaining = gr.words;
      int placed_words = 0;
      if (remaining == 0) continue;
      while (remaining > 0 && !stop) begin
        bit joins;
        int oh;
        int n;
        if (gap > gap_limit) begin
          stop = 1'b1;
          break;
        end
        joins = before_grant && before_onu == gr.onu;
        oh = joins ? 0 : overhead[gr.profile];
        if (gap_end[gap] - position < oh + int'(min_grant)) begin
          gap++;
          if (gap <= gap_limit) begin
            position = gap_start[gap];
            before_grant = !stack[gap-1].quiet;
            before_onu = stack[gap-1].onu;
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
            gr.index * 128 + fragment_number[gr.index]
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
            before_grant = !stack[gap-1].quiet;
            before_onu = stack[gap-1].onu;
          end
        end
      end
      if (placed_words > 0) expected_placed.push_back('{index: gr.index, slot: 0, bytes: placed_words});
      if (remaining > 0) expected_unplaced.push_back('{index: gr.index, slot: 0, bytes: remaining});
    end

    for (int k = 0, m = 0; k <= stack.size(); k++) begin
      while (m < fragment_list.size() && fragment_gap[m] == k) expected_records.push_back(fragment_list[m++]);
      if (k < stack.size()) begin
        placed_t it = stack[k];
        logic [7:0] flags = '0;
        flags[F_PINNED] = !it.quiet;
        flags[F_FIRST] = it.first;
        flags[F_QUIET] = it.quiet;
        flags[F_COLLISION] = it.collision;
        if (it.quiet) begin
          expected_records.push_back('{
              pinned: 1'b1,
              data: make_record(frame, it.start, it.words, flags, 255, 0, quiet_alloc_id[it.index], 0)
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
              it.index * 128 + it.slot
          )
          });
          expected_scheduled.push_back('{index: it.index, slot: it.slot, bytes: it.bytes});
        end
      end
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
      if (event_packer[14]) got_collisions++;
      if (event_packer[16]) got_caps++;
      if (event_packer & ~23'h014000) begin
        errors++;
        $error("packer raised event bits %h", event_packer);
      end
      if (dba_start) begin
        got_dba_starts++;
        got_capacity = dba_capacity;
        dba_start_cycle = cycle;
      end
      if (build_done) begin
        got_build_dones++;
        build_done_cycle = cycle;
      end
      if (s_pin_valid && s_pin_ready && first_pin_cycle < 0) first_pin_cycle = cycle;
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
        s_pin_last_slot <= 1'b0;
        s_pin_start <= '0;
        s_pin_words <= '0;
        s_pin_cap <= '0;
        s_pin_bytes <= '0;
        s_pin_onu <= '0;
        s_pin_profile <= '0;
      end else begin
        s_pin_end <= 1'b0;
        s_pin_index <= pins[next].index[4:0];
        s_pin_slot <= pins[next].slot[3:0];
        s_pin_last_slot <= pins[next].last_slot;
        s_pin_start <= pins[next].start[15:0];
        s_pin_words <= pins[next].words[15:0];
        s_pin_cap <= pins[next].cap[15:0];
        s_pin_bytes <= pins[next].bytes[31:0];
        s_pin_onu <= pins[next].onu[7:0];
        s_pin_profile <= pins[next].profile[1:0];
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
    foreach (got_records[k]) begin
      logic [127:0] r = got_records[k].data;
      int start = r[95:80];
      int size = r[79:64];
      logic [7:0] flags = r[63:56];
      int unsigned onu = r[55:48];
      int unsigned profile = r[47:46];
      int span = flags[F_FIRST] ? start - int'(overhead[profile]) : start;
      bit grant = !flags[F_QUIET];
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
    got_capacity = -1;
    got_dba_starts = 0;
    got_build_dones = 0;
    first_pin_cycle = -1;
  endfunction

  int unsigned frame_number = 32'h1000;

  task automatic run_frame(string name);
    int timeout = 0;
    frame_number++;
    model_frame(frame_number);
    clear_got();
    build_frame <= frame_number;
    build_start <= 1'b1;
    @(posedge clk);
    build_start <= 1'b0;
    fork
      drive_pins();
      drive_grants();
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
    if (got_capacity != expected_capacity) begin
      errors++;
      $error("%s: capacity %0d, expected %0d", name, got_capacity, expected_capacity);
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
    frames_checked++;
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
    end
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
    // Quiet windows in start order, apart and inside the frame
    begin
      int unsigned cursor = 0;
      for (int q = 0; q < QUIET; q++) begin
        int unsigned gap = $urandom_range(frame_length / 4);
        int unsigned length = $urandom_range(400, 1);
        if (cursor + gap + length > frame_length) break;
        quiet_start[q] = cursor + gap;
        quiet_length[q] = length;
        quiet_enable[q] = ($urandom_range(2) != 0);
        cursor = quiet_start[q] + length;
      end
    end
    split_entries();
  endfunction

  task automatic reset_dut(int cycles);
    rst_n <= 1'b0;
    s_pin_valid <= 1'b0;
    s_be_valid <= 1'b0;
    build_start <= 1'b0;
    repeat (cycles) @(posedge clk);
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
    frame_number++;
    model_frame(frame_number);
    clear_got();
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
    frame_number++;
    model_frame(frame_number);
    clear_got();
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
    case_fragment_numbers();
    case_throughput();
    case_record_cap();
    case_worst_placement();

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
    check_coverage();
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
