`timescale 1ns / 1ps

module tb_dsc_dba #(
    parameter int ONUS           = 128,
    parameter int ALLOCS         = 512,
    parameter int FH_ALLOCS      = 32,
    parameter int OUTCOME_FRAMES = 4,
    parameter int WAVELENGTHS    = 4,
    parameter int RANDOM_BUILDS  = 80
);

  localparam int ENTRIES = ALLOCS - FH_ALLOCS;
  localparam int SLOTS = OUTCOME_FRAMES + 1;
  localparam int EV_UNKNOWN = 8;
  localparam int EV_STALE = 9;
  localparam int INIT_BOUND = 2048;
  localparam int LIST_BOUND = 20000;
  localparam longint WATCHDOG_CYCLES = 20_000_000;

  // Walk kinds of the model
  localparam int KIND_ASSURED = 0;
  localparam int KIND_POLL = 1;
  localparam int KIND_SHARE = 2;
  localparam int KIND_REST = 3;

  // Parts of a list item, in the order the walks add them
  localparam int PART_FIRST = 0;  // assured or poll
  localparam int PART_SHARE = 1;
  localparam int PART_REST = 2;
  localparam int PARTS = 3;

  // Status outcomes of the model
  localparam int STATUS_APPLIED = 0;
  localparam int STATUS_UNKNOWN = 1;
  localparam int STATUS_STALE = 2;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic init_done_dba;
  logic running;
  logic build_start;
  logic [31:0] build_frame;
  logic [ONUS-1:0] cfg_onu_active;
  logic [ONUS*2-1:0] cfg_onu_wavelength;
  logic [ONUS-1:0] cfg_onu_moving;
  logic [15:0] cfg_poll_words;
  logic [15:0] cfg_poll_interval;
  logic [39:0] cfg_profile_overhead;
  logic alloc_rd_enable;
  logic [8:0] alloc_rd_index;
  logic [71:0] alloc_rd_data;
  logic status_valid;
  logic [8:0] status_index;
  logic [31:0] status_frame;
  logic [23:0] status_occupancy;
  logic dba_start;
  logic [WAVELENGTHS*32-1:0] dba_capacity;
  logic m_be_valid;
  logic m_be_ready;
  logic m_be_end;
  logic [8:0] m_be_index;
  logic [13:0] m_be_alloc_id;
  logic [7:0] m_be_onu;
  logic [1:0] m_be_profile;
  logic [15:0] m_be_words;
  logic m_be_status_request;
  logic [1:0] m_be_wavelength;
  logic [WAVELENGTHS*32-1:0] load_unserved;
  logic unplaced_valid;
  logic [8:0] unplaced_index;
  logic [15:0] unplaced_words;
  logic placed_valid;
  logic [8:0] placed_index;
  logic [15:0] placed_words;
  logic [22:0] event_dba;

  dsc_dba #(
      .ONUS          (ONUS),
      .ALLOCS        (ALLOCS),
      .FH_ALLOCS     (FH_ALLOCS),
      .OUTCOME_FRAMES(OUTCOME_FRAMES),
      .WAVELENGTHS   (WAVELENGTHS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done_dba       (init_done_dba),
      .running             (running),
      .build_start         (build_start),
      .build_frame         (build_frame),
      .cfg_onu_active      (cfg_onu_active),
      .cfg_onu_wavelength  (cfg_onu_wavelength),
      .cfg_onu_moving      (cfg_onu_moving),
      .cfg_poll_words      (cfg_poll_words),
      .cfg_poll_interval   (cfg_poll_interval),
      .cfg_profile_overhead(cfg_profile_overhead),
      .alloc_rd_enable     (alloc_rd_enable),
      .alloc_rd_index      (alloc_rd_index),
      .alloc_rd_data       (alloc_rd_data),
      .status_valid        (status_valid),
      .status_index        (status_index),
      .status_frame        (status_frame),
      .status_occupancy    (status_occupancy),
      .dba_start           (dba_start),
      .dba_capacity        (dba_capacity),
      .m_be_valid          (m_be_valid),
      .m_be_ready          (m_be_ready),
      .m_be_end            (m_be_end),
      .m_be_index          (m_be_index),
      .m_be_alloc_id       (m_be_alloc_id),
      .m_be_onu            (m_be_onu),
      .m_be_profile        (m_be_profile),
      .m_be_words          (m_be_words),
      .m_be_status_request (m_be_status_request),
      .m_be_wavelength     (m_be_wavelength),
      .unplaced_valid      (unplaced_valid),
      .unplaced_index      (unplaced_index),
      .unplaced_words      (unplaced_words),
      .placed_valid        (placed_valid),
      .placed_index        (placed_index),
      .placed_words        (placed_words),
      .load_unserved       (load_unserved),
      .event_dba           (event_dba)
  );

  // CYCLES AND WATCHDOG
  longint cycle = 0;
  int errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: test still running after %0d cycles", cycle);
    end
  end

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // ALLOC-ID TABLE AND CONFIGURATION
  int al_alloc_id[ALLOCS];
  int al_onu[ALLOCS];
  int al_class[ALLOCS];
  int al_profile[ALLOCS];
  bit al_enable[ALLOCS];
  int al_assured[ALLOCS];
  int al_maximum[ALLOCS];
  int al_weight[ALLOCS];
  bit onu_active[ONUS];
  int onu_wavelength[ONUS];
  bit onu_moving[ONUS];
  int overhead[4];
  int poll_words;
  int poll_interval;

  function automatic logic [71:0] table_entry(int a);
    logic [71:0] entry;
    entry = '0;
    entry[13:0] = al_alloc_id[a];
    entry[21:14] = al_onu[a];
    entry[23:22] = al_class[a];
    entry[25:24] = al_profile[a];
    entry[26] = al_enable[a];
    entry[42:27] = al_assured[a];
    entry[58:43] = al_maximum[a];
    entry[66:59] = al_weight[a];
    return entry;
  endfunction

  // The table answers two cycles after the read, as the RAM does.
  logic table_read_reg;
  logic [8:0] table_index_reg;
  always @(posedge clk) begin
    table_read_reg  <= alloc_rd_enable;
    table_index_reg <= alloc_rd_index;
    if (alloc_rd_enable && alloc_rd_index >= ALLOCS) begin
      fail($sformatf("Alloc-ID table read past the table: %0d", alloc_rd_index));
    end
    if (table_read_reg) begin
      alloc_rd_data <= (table_index_reg < ALLOCS) ? table_entry(table_index_reg) : 72'hx;
    end
  end

  // Drives the configuration buses from the model's copy.
  task automatic apply_config();
    for (int o = 0; o < ONUS; o++) begin
      cfg_onu_active[o] = onu_active[o];
      cfg_onu_wavelength[o*2+:2] = onu_wavelength[o][1:0];
      cfg_onu_moving[o] = onu_moving[o];
    end
    cfg_poll_words = poll_words;
    cfg_poll_interval = poll_interval;
    for (int p = 0; p < 4; p++) cfg_profile_overhead[p*10+:10] = overhead[p];
  endtask

  // MODEL
  // The list holds one item per entry. The first grant of an entry appends
  // it and pays the overhead when its ONU differs from the last item appended
  // on its wavelength. Later grants add parts to it at no overhead. Unplaced
  // words go back part by part, the latest part first.
  typedef struct {
    int index;
    int alloc_id;
    int onu;
    int profile;
    int words;
    bit poll;
    int wavelength;
    int part_words[PARTS];
    int part_from_demand[PARTS];
    int placed;
    int unplaced;
  } item_t;

  item_t expected[$];
  item_t received[$];

  // Tallies for the closing summary
  int parts_by_kind[4] = '{0, 0, 0, 0};
  int items_merged = 0;
  int returns_spanning = 0;
  int items_split = 0;
  int items_unplaced = 0;
  int statuses_applied = 0;

  longint model_demand[ALLOCS];
  longint model_deficit[ALLOCS];
  int model_since[ALLOCS];
  int model_start;
  bit [31:0] history_frame[SLOTS];
  int history_words[SLOTS][ALLOCS];
  int history_count;

  longint list_capacity[WAVELENGTHS];
  int list_last_onu[WAVELENGTHS];
  int list_listed[ALLOCS];
  int list_item_of[ALLOCS];
  item_t made[$];  // items in the order appended

  function automatic bit frame_after(bit [31:0] a, bit [31:0] b);
    bit [31:0] difference;
    difference = a - b;
    return difference != 0 && !difference[31];
  endfunction

  function automatic bit best_effort(int a);
    return a >= FH_ALLOCS && a < ALLOCS && al_enable[a] && al_onu[a] < ONUS && onu_active[al_onu[a]];
  endfunction

  // A best-effort entry of a moving ONU takes part in no walk.
  function automatic bit walks(int a);
    return best_effort(a) && !onu_moving[al_onu[a]];
  endfunction

  function automatic int wavelength_of(int a);
    return onu_wavelength[al_onu[a]];
  endfunction

  function automatic void model_clear(bit restart);
    for (int a = 0; a < ALLOCS; a++) begin
      model_demand[a]  = 0;
      model_deficit[a] = 0;
      model_since[a]   = 0;
    end
    history_count = 0;
    if (restart) model_start = FH_ALLOCS;
  endfunction

  function automatic int model_grant(int a, longint wanted, int kind);
    longint charge;
    longint words;
    int     taken;
    int     part;
    item_t  item;
    int     w;
    bit     appends;
    if (wanted <= 0) return 0;
    w = wavelength_of(a);
    appends = (list_item_of[a] < 0);
    charge = (!appends || list_last_onu[w] == al_onu[a]) ? 0 : overhead[al_profile[a]];
    words = wanted;
    if (words > list_capacity[w] - charge) words = list_capacity[w] - charge;
    if (words > al_maximum[a] - list_listed[a]) words = al_maximum[a] - list_listed[a];
    if (words <= 0) return 0;
    list_capacity[w] -= words + charge;
    list_listed[a] += int'(words);
    taken = int'((words < model_demand[a]) ? words : model_demand[a]);
    model_demand[a] -= taken;

    if (appends) begin
      item = '{default: 0};
      item.index = a;
      item.alloc_id = al_alloc_id[a];
      item.onu = al_onu[a];
      item.profile = al_profile[a];
      item.poll = (kind == KIND_POLL);
      item.wavelength = w;
      list_item_of[a] = made.size();
      made.push_back(item);
      list_last_onu[w] = al_onu[a];
    end
    case (kind)
      KIND_SHARE: part = PART_SHARE;
      KIND_REST: part = PART_REST;
      default: part = PART_FIRST;
    endcase
    made[list_item_of[a]].words += int'(words);
    made[list_item_of[a]].part_words[part] += int'(words);
    made[list_item_of[a]].part_from_demand[part] += taken;
    return int'(words);
  endfunction

  function automatic int rotated(int k);
    return FH_ALLOCS + (model_start - FH_ALLOCS + k) % ENTRIES;
  endfunction

  function automatic void model_list(longint capacity[WAVELENGTHS], bit [31:0] frame);
    longint class_weight[4][WAVELENGTHS];
    longint share[WAVELENGTHS];
    bit has_share[WAVELENGTHS];
    bit any_share;
    longint grant;
    int a;
    int w;
    expected.delete();
    made.delete();
    foreach (list_capacity[v]) begin
      list_capacity[v] = capacity[v];
      list_last_onu[v] = -1;
    end
    foreach (list_listed[i]) list_listed[i] = 0;
    foreach (list_item_of[i]) list_item_of[i] = -1;
    foreach (class_weight[c, v]) class_weight[c][v] = 0;

    for (a = FH_ALLOCS; a < ALLOCS; a++) begin
      if (!walks(a) || model_demand[a] == 0) continue;
      void'(model_grant(
          a, (model_demand[a] < al_assured[a]) ? model_demand[a] : al_assured[a], KIND_ASSURED
      ));
      if (model_demand[a] > 0) class_weight[al_class[a]][wavelength_of(a)] += al_weight[a];
    end

    if (poll_interval != 0) begin
      for (a = FH_ALLOCS; a < ALLOCS; a++) begin
        if (walks(a) && list_listed[a] == 0 && model_since[a] >= poll_interval) begin
          void'(model_grant(a, poll_words, KIND_POLL));
        end
      end
    end

    for (int c = 0; c < 4; c++) begin
      any_share = 1'b0;
      for (w = 0; w < WAVELENGTHS; w++) begin
        has_share[w] = class_weight[c][w] != 0 && list_capacity[w] != 0;
        if (has_share[w]) begin
          share[w]  = (list_capacity[w] + class_weight[c][w] - 1) / class_weight[c][w];
          any_share = 1'b1;
        end
      end
      if (!any_share) continue;
      for (int k = 0; k < ENTRIES; k++) begin
        a = rotated(k);
        if (!walks(a) || al_class[a] != c || model_demand[a] == 0) continue;
        if (!has_share[wavelength_of(a)]) continue;
        model_deficit[a] += share[wavelength_of(a)] * al_weight[a];
        if (model_deficit[a] > al_maximum[a]) model_deficit[a] = al_maximum[a];
        grant = model_grant(a, (model_deficit[a] < model_demand[a]) ? model_deficit[a] :
                            model_demand[a], KIND_SHARE);
        model_deficit[a] -= grant;
      end
      for (int k = 0; k < ENTRIES; k++) begin
        a = rotated(k);
        if (!walks(a) || al_class[a] != c || model_demand[a] == 0) continue;
        if (!has_share[wavelength_of(a)]) continue;
        void'(model_grant(a, model_demand[a], KIND_REST));
      end
    end

    // Groups from wavelength frame mod WAVELENGTHS on, each in the order appended
    for (int g = 0; g < WAVELENGTHS; g++) begin
      w = int'((frame + g) % WAVELENGTHS);
      foreach (made[k]) if (made[k].wavelength == w) expected.push_back(made[k]);
    end

    model_start = rotated(1);
  endfunction

  bit [31:0] unserved_model[WAVELENGTHS];

  // Unplaced words of an item, the latest part first
  function automatic void model_return(item_t item);
    int left;
    int back;
    int parts_hit;
    left = item.unplaced;
    parts_hit = 0;
    for (int part = PARTS - 1; part >= 0; part--) begin
      back = (left < item.part_words[part]) ? left : item.part_words[part];
      left -= back;
      if (back > 0) parts_hit++;
      model_demand[item.index] +=
          (back < item.part_from_demand[part]) ? back : item.part_from_demand[part];
      if (part == PART_SHARE) model_deficit[item.index] += back;
    end
    if (model_deficit[item.index] > al_maximum[item.index]) begin
      model_deficit[item.index] = al_maximum[item.index];
    end
    if (parts_hit > 1) returns_spanning++;
  endfunction

  // After the fill: returns, the granted history, the poll counts and the
  // demand left on each wavelength
  function automatic void model_finish(bit [31:0] frame);
    int placed[ALLOCS];
    foreach (placed[a]) placed[a] = 0;
    foreach (expected[k]) begin
      placed[expected[k].index] += expected[k].placed;
      model_return(expected[k]);
    end
    if (history_count == SLOTS) begin
      for (int h = 1; h < SLOTS; h++) begin
        history_frame[h-1] = history_frame[h];
        history_words[h-1] = history_words[h];
      end
      history_count--;
    end
    history_frame[history_count] = frame;
    history_words[history_count] = placed;
    history_count++;
    for (int a = FH_ALLOCS; a < ALLOCS; a++) begin
      model_since[a] = (placed[a] > 0) ? 0 : model_since[a] + 1;
    end
    foreach (unserved_model[w]) unserved_model[w] = 0;
    for (int a = FH_ALLOCS; a < ALLOCS; a++) begin
      if (best_effort(a)) unserved_model[wavelength_of(a)] += model_demand[a];
    end
  endfunction

  function automatic int model_status(int a, bit [31:0] frame, int occupancy);
    longint later;
    if (a < FH_ALLOCS || a >= ALLOCS || !best_effort(
            a
        ) || history_count == 0 || frame_after(
            frame, history_frame[history_count-1]
        )) begin
      return STATUS_UNKNOWN;
    end
    if (frame_after(history_frame[0], frame)) return STATUS_STALE;
    later = 0;
    for (int h = 0; h < history_count; h++) begin
      if (frame_after(history_frame[h], frame)) later += history_words[h][a];
    end
    model_demand[a] = (occupancy > later) ? occupancy - later : 0;
    return STATUS_APPLIED;
  endfunction

  // PACKER STAND-IN
  // Takes the list with random backpressure and places words in list order
  // until the word budget of the item's wavelength runs out, as a fill that
  // runs out of gaps does. Each item's placed and unplaced words come back in
  // two pulse queues with their own random delays.
  typedef struct {
    int index;
    int words;
    longint due;
  } pulse_t;

  pulse_t placed_queue[$];
  pulse_t unplaced_queue[$];
  bit list_open = 1'b0;
  int list_taken;
  longint budget_left[WAVELENGTHS];
  longint last_result_cycle;
  int ready_percent = 100;
  int pulse_percent = 70;
  int pulse_delay = 3;  // most cycles a result waits after its item
  bit pulse_hold = 1'b0;  // results wait for the end beat
  longint list_start_cycle;
  longint list_end_cycle;
  int list_reads;
  int list_stalls;  // cycles with a beat offered and not taken
  bit list_counting = 1'b0;

  always @(posedge clk) begin
    if (list_counting && alloc_rd_enable) list_reads <= list_reads + 1;
  end

  function automatic void count_parts(item_t item);
    int parts;
    parts = 0;
    for (int part = 0; part < PARTS; part++) begin
      if (item.part_words[part] == 0) continue;
      parts++;
      case (part)
        PART_SHARE: parts_by_kind[KIND_SHARE]++;
        PART_REST: parts_by_kind[KIND_REST]++;
        default: parts_by_kind[item.poll ? KIND_POLL : KIND_ASSURED]++;
      endcase
    end
    if (parts > 1) items_merged++;
  endfunction

  function automatic string item_text(int index, int alloc_id, int onu, int profile, int words,
                                      bit poll, int wavelength);
    return $sformatf(
        "index %0d alloc %0d onu %0d profile %0d words %0d poll %0b wavelength %0d",
        index,
        alloc_id,
        onu,
        profile,
        words,
        poll,
        wavelength
    );
  endfunction

  always @(negedge clk) begin
    bit ready;
    item_t item;
    pulse_t pulse;
    ready = ($urandom_range(99) < ready_percent);
    m_be_ready = ready;
    if (rst_n && list_open && m_be_valid && !ready) list_stalls++;
    if (!rst_n) begin
      m_be_ready = 1'b0;
    end else if (m_be_valid && ready) begin
      if (!list_open) begin
        fail("list beat taken with no list open");
      end else if (m_be_end) begin
        if (list_taken != expected.size()) begin
          fail($sformatf("list ended after %0d items, model has %0d", list_taken, expected.size()));
        end
        list_open = 1'b0;
        list_end_cycle = cycle;
      end else if (list_taken >= expected.size()) begin
        fail($sformatf(
             "list item %0d beyond the model's %0d: %s",
             list_taken,
             expected.size(),
             item_text(
                 m_be_index,
                 m_be_alloc_id,
                 m_be_onu,
                 m_be_profile,
                 m_be_words,
                 m_be_status_request,
                 m_be_wavelength
             )
             ));
        list_taken++;
      end else begin
        item = expected[list_taken];
        if (m_be_index != item.index || m_be_alloc_id != item.alloc_id[13:0] ||
            m_be_onu != item.onu[7:0] || m_be_profile != item.profile[1:0] ||
            m_be_words != item.words[15:0] || m_be_status_request != item.poll ||
            m_be_wavelength != item.wavelength[1:0]) begin
          fail($sformatf(
               "list item %0d: got %s, model %s",
               list_taken,
               item_text(
                   m_be_index,
                   m_be_alloc_id,
                   m_be_onu,
                   m_be_profile,
                   m_be_words,
                   m_be_status_request,
                   m_be_wavelength
               ),
               item_text(
                   item.index,
                   item.alloc_id,
                   item.onu,
                   item.profile,
                   item.words,
                   item.poll,
                   item.wavelength
               )
               ));
        end
        item.placed = int'((budget_left[item.wavelength] < item.words) ?
                           budget_left[item.wavelength] : item.words);
        item.unplaced = item.words - item.placed;
        count_parts(item);
        if (item.placed > 0 && item.unplaced > 0) items_split++;
        if (item.unplaced > 0) items_unplaced++;
        budget_left[item.wavelength] -= item.placed;
        expected[list_taken].placed   = item.placed;
        expected[list_taken].unplaced = item.unplaced;
        received.push_back(item);
        if (item.placed > 0) begin
          pulse.index = item.index;
          pulse.words = item.placed;
          pulse.due   = cycle + 1 + $urandom_range(pulse_delay);
          placed_queue.push_back(pulse);
        end
        if (item.unplaced > 0) begin
          pulse.index = item.index;
          pulse.words = item.unplaced;
          pulse.due   = cycle + 1 + $urandom_range(pulse_delay);
          unplaced_queue.push_back(pulse);
        end
        list_taken++;
      end
    end

    placed_valid   = 1'b0;
    unplaced_valid = 1'b0;
    if (rst_n && !(pulse_hold && list_open) && placed_queue.size() > 0 &&
        placed_queue[0].due <= cycle &&
        $urandom_range(
            99
        ) < pulse_percent) begin
      pulse = placed_queue.pop_front();
      last_result_cycle = cycle;
      placed_valid = 1'b1;
      placed_index = pulse.index[8:0];
      placed_words = pulse.words[15:0];
    end
    if (rst_n && !(pulse_hold && list_open) && unplaced_queue.size() > 0 &&
        unplaced_queue[0].due <= cycle &&
        $urandom_range(
            99
        ) < pulse_percent) begin
      pulse = unplaced_queue.pop_front();
      last_result_cycle = cycle;
      unplaced_valid = 1'b1;
      unplaced_index = pulse.index[8:0];
      unplaced_words = pulse.words[15:0];
    end
  end

  // EVENTS
  int unknown_seen = 0;
  int stale_seen = 0;
  int unknown_expected = 0;
  int stale_expected = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (event_dba[EV_UNKNOWN]) unknown_seen <= unknown_seen + 1;
      if (event_dba[EV_STALE]) stale_seen <= stale_seen + 1;
      if ((event_dba & ~(23'd1 << EV_UNKNOWN | 23'd1 << EV_STALE)) != 0) begin
        fail($sformatf("dba event outside its two counters: %h", event_dba));
      end
    end
  end

  task automatic check_events(string where);
    repeat (12) @(negedge clk);
    if (unknown_seen != unknown_expected || stale_seen != stale_expected) begin
      fail($sformatf(
           "%s: STS_UNKNOWN %0d (model %0d), STS_STALE %0d (model %0d)",
           where,
           unknown_seen,
           unknown_expected,
           stale_seen,
           stale_expected
           ));
    end
  endtask

  // STIMULUS TASKS
  bit [31:0] current_frame;

  task automatic send_status(int index, bit [31:0] frame, int occupancy);
    int outcome;
    @(negedge clk);
    status_valid = 1'b1;
    status_index = index[8:0];
    status_frame = frame;
    status_occupancy = occupancy[23:0];
    outcome = model_status(index, frame, occupancy);
    if (outcome == STATUS_UNKNOWN) unknown_expected++;
    if (outcome == STATUS_STALE) stale_expected++;
    if (outcome == STATUS_APPLIED) statuses_applied++;
    @(negedge clk);
    status_valid = 1'b0;
    repeat ($urandom_range(2)) @(negedge clk);
  endtask

  task automatic begin_build(bit [31:0] frame);
    @(negedge clk);
    build_start   = 1'b1;
    build_frame   = frame;
    current_frame = frame;
    @(negedge clk);
    build_start = 1'b0;
  endtask

  // Capacity and fill budget of each wavelength for the next list
  longint next_capacity[WAVELENGTHS];
  longint next_budget  [WAVELENGTHS];

  function automatic void uniform_list(longint capacity, longint budget);
    foreach (next_capacity[w]) begin
      next_capacity[w] = capacity;
      next_budget[w]   = budget;
    end
  endfunction

  // LOAD REPORT
  // The demand left is final five cycles after the last result (build_done
  // follows the last result by at least one cycle) and holds until the next
  // list starts.
  bit load_held = 1'b0;
  bit [WAVELENGTHS*32-1:0] load_seen;
  int loads_checked = 0;

  task automatic check_load();
    bit [WAVELENGTHS*32-1:0] expected_load;
    while (cycle < last_result_cycle + 5) @(negedge clk);
    foreach (unserved_model[w]) expected_load[w*32+:32] = unserved_model[w];
    if (load_unserved !== expected_load) begin
      fail($sformatf(
           "frame %0d: demand left per wavelength %h, model %h",
           current_frame,
           load_unserved,
           expected_load
           ));
    end
    loads_checked++;
    load_seen = load_unserved;
    load_held = 1'b1;
  endtask

  always @(negedge clk) begin
    if (load_held && rst_n && load_unserved !== load_seen) begin
      fail($sformatf(
           "demand left changed before the next list: %h, was %h", load_unserved, load_seen));
      load_held = 1'b0;
    end
  end

  // The list is read out of the list RAM once the walks end, one item a
  // cycle while the sink takes them, and the end beat follows a few cycles
  // per wavelength later.
  function automatic int readout_cycles();
    return received.size() + list_stalls + WAVELENGTHS + 5;
  endfunction

  // Runs the list of the build begun last with next_capacity and next_budget
  // and waits for every result pulse.
  task automatic run_list_now(int ready, int delay, output int cycles);
    longint limit;
    repeat (delay) @(negedge clk);
    model_list(next_capacity, current_frame);
    received.delete();
    list_taken = 0;
    budget_left = next_budget;
    ready_percent = ready;
    list_open = 1'b1;
    list_reads = 0;
    list_stalls = 0;
    list_counting = 1'b1;
    load_held = 1'b0;
    dba_start = 1'b1;
    foreach (next_capacity[w]) dba_capacity[w*32+:32] = next_capacity[w][31:0];
    list_start_cycle  = cycle;
    last_result_cycle = cycle;
    @(negedge clk);
    dba_start = 1'b0;
    limit = cycle + LIST_BOUND + 4 * ENTRIES + 1000;
    while (list_open) begin
      @(negedge clk);
      if (cycle > limit)
        $fatal(1, "list of frame %0d not ended after %0d cycles", current_frame, LIST_BOUND);
    end
    list_counting = 1'b0;
    cycles = int'(list_end_cycle - list_start_cycle);
    while (placed_queue.size() > 0 || unplaced_queue.size() > 0) @(negedge clk);
    repeat (4) @(negedge clk);
    model_finish(current_frame);
    check_load();
  endtask

  task automatic run_list(longint capacity, longint budget, int ready, int delay,
                          output int cycles);
    uniform_list(capacity, budget);
    run_list_now(ready, delay, cycles);
  endtask

  task automatic build(bit [31:0] frame, longint capacity, longint budget, int ready, int delay);
    int cycles;
    begin_build(frame);
    run_list(capacity, budget, ready, delay, cycles);
  endtask

  task automatic build_each(bit [31:0] frame, int ready, int delay);
    int cycles;
    begin_build(frame);
    run_list_now(ready, delay, cycles);
  endtask

  // Clearing ENABLE: running falls, the DBA clears its state. Status reports
  // come only after the next build, so a caller that sends them first waits
  // for the clear walk; a build may begin at once.
  task automatic disable_enable(bit wait_clear);
    @(negedge clk);
    running = 1'b0;
    model_clear(1'b0);
    repeat (1 + $urandom_range(3)) @(negedge clk);
    running = 1'b1;
    if (wait_clear) repeat (ALLOCS + 16) @(negedge clk);
  endtask

  task automatic reset_dut(int low_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    list_open = 1'b0;
    list_counting = 1'b0;
    placed_queue.delete();
    unplaced_queue.delete();
    load_held = 1'b0;
    dba_start = 1'b0;
    build_start = 1'b0;
    status_valid = 1'b0;
    model_clear(1'b1);
    repeat (low_cycles) begin
      @(negedge clk);
      if (m_be_valid) fail("list beat during reset");
    end
  endtask

  // TABLE SET-UPS
  task automatic table_off();
    for (int a = 0; a < ALLOCS; a++) begin
      al_alloc_id[a] = (a * 37 + 5) % 16384;
      al_onu[a] = a % ONUS;
      al_class[a] = 0;
      al_profile[a] = 0;
      al_enable[a] = 1'b0;
      al_assured[a] = 0;
      al_maximum[a] = 1000;
      al_weight[a] = 1;
    end
    for (int o = 0; o < ONUS; o++) begin
      onu_active[o] = 1'b1;
      onu_wavelength[o] = 0;
      onu_moving[o] = 1'b0;
    end
    overhead = '{4, 6, 9, 13};
    poll_words = 8;
    poll_interval = 0;
    apply_config();
  endtask

  task automatic table_random();
    for (int a = 0; a < ALLOCS; a++) begin
      al_alloc_id[a] = $urandom_range(16383);
      al_onu[a] = ($urandom_range(99) < 3) ? $urandom_range(255) : $urandom_range(ONUS - 1);
      al_class[a] = $urandom_range(3);
      al_profile[a] = $urandom_range(3);
      al_enable[a] = ($urandom_range(99) < 85);
      case ($urandom_range(
          19
      ))
        0: al_assured[a] = $urandom_range(65535);
        1, 2, 3, 4, 5, 6: al_assured[a] = $urandom_range(1, 60);
        default: al_assured[a] = 0;
      endcase
      case ($urandom_range(
          5
      ))
        0: al_maximum[a] = $urandom_range(10);
        1: al_maximum[a] = 65535;
        default: al_maximum[a] = $urandom_range(1, 3000);
      endcase
      al_weight[a] = ($urandom_range(9) == 0) ? 0 : $urandom_range(255);
    end
    for (int o = 0; o < ONUS; o++) begin
      onu_active[o] = ($urandom_range(99) < 92);
      onu_wavelength[o] = $urandom_range(WAVELENGTHS - 1);
      onu_moving[o] = (WAVELENGTHS > 1) && ($urandom_range(99) < 8);
    end
    for (int p = 0; p < 4; p++) begin
      overhead[p] = ($urandom_range(19) == 0) ? $urandom_range(1023) : $urandom_range(40);
    end
    poll_words = $urandom_range(1, 64);
    poll_interval = ($urandom_range(3) == 0) ? 0 : $urandom_range(1, 6);
    apply_config();
  endtask

  // Best-effort entry number k, wrapped into the table
  function automatic int entry(int k);
    return FH_ALLOCS + (k % ENTRIES);
  endfunction

  function automatic int words_of(int a);
    int total;
    total = 0;
    foreach (received[k]) if (received[k].index == a) total += received[k].words;
    return total;
  endfunction

  // DIRECTED CASES
  // Demand from a report two frames behind is reduced by the later grants.
  task automatic case_history_behind();
    int a;
    $display("case: status report behind built grants");
    disable_enable($urandom_range(1));
    table_off();
    a = entry(0);
    al_enable[a] = 1'b1;
    al_maximum[a] = 1000;
    build(32'd100, 5000, 64'h7fffffff, 100, 10);
    send_status(a, 32'd100, 3000);
    build(32'd101, 5000, 64'h7fffffff, 100, 10);
    build(32'd102, 5000, 64'h7fffffff, 100, 10);
    if (words_of(a) != 1000) fail($sformatf("history case: frame 102 lists %0d", words_of(a)));
    send_status(a, 32'd100, 2500);
    build(32'd103, 5000, 64'h7fffffff, 100, 10);
    if (words_of(a) != 500) begin
      fail($sformatf("history case: demand after the late report lists %0d, not 500", words_of(a)));
    end
    check_events("history case");
  endtask

  // An idle entry due for a poll is granted before the class shares of two
  // entries backlogged to their maximum.
  task automatic case_poll_first();
    int a, b, c;
    int poll_at;
    $display("case: poll before class shares");
    if (ENTRIES < 3) return;
    disable_enable($urandom_range(1));
    table_off();
    a = entry(0);
    b = entry(1);
    c = entry(2);
    foreach (al_enable[i]) al_enable[i] = (i == a || i == b || i == c);
    al_onu[a] = 1 % ONUS;
    al_onu[b] = 2 % ONUS;
    al_onu[c] = 3 % ONUS;
    al_maximum[a] = 100;
    al_maximum[b] = 100;
    poll_words = 10;
    poll_interval = 2;
    apply_config();
    // Frame 200 starts the poll count of c; it is due at 202 and again at 205.
    // The capacity is one word short of every grant, so the class shares
    // lose a word and the poll keeps its own.
    build(32'd200, 1000, 64'h7fffffff, 100, 5);
    for (int f = 201; f <= 205; f++) begin
      send_status(a, current_frame, 20000);
      send_status(b, current_frame, 20000);
      build(f, 10 + 100 + 100 + 3 * overhead[0] - 1, 64'h7fffffff, 80, 5);
      poll_at = -1;
      foreach (received[k]) if (received[k].index == c) poll_at = k;
      if (f == 202 || f == 205) begin
        if (poll_at != 0 || !received[0].poll || received[0].words != 10) begin
          fail($sformatf("poll case frame %0d: poll item at %0d", f, poll_at));
        end
        if (words_of(a) + words_of(b) != 199) begin
          fail($sformatf("poll case frame %0d: class shares %0d", f, words_of(a) + words_of(b)));
        end
      end else if (poll_at >= 0) begin
        fail($sformatf("poll case frame %0d: poll before it is due", f));
      end
    end
    check_events("poll case");
  endtask

  // Two walks per class: the table reads of a lightly loaded build.
  task automatic case_walk_count();
    int cycles;
    int classes;
    int bound;
    $display("case: walks per class");
    disable_enable($urandom_range(1));
    table_off();
    poll_interval = 3;
    apply_config();
    for (int k = 0; k < ENTRIES; k++) begin
      al_enable[entry(k)] = 1'b1;
      al_class[entry(k)]  = k % 4;
      al_weight[entry(k)] = 1 + k % 7;
    end
    build(32'd300, 100, 64'h7fffffff, 100, 5);
    for (int k = 0; k < ENTRIES; k++) send_status(entry(k), current_frame, 3);
    begin_build(32'd301);
    run_list(65535, 64'h7fffffff, 100, 600, cycles);
    classes = (ENTRIES < 4) ? ENTRIES : 4;
    if (list_reads != ENTRIES * (2 + 2 * classes)) begin
      fail($sformatf(
           "walk count: %0d table reads, expected %0d", list_reads, ENTRIES * (2 + 2 * classes)));
    end
    bound = 10 * (ENTRIES + 16) + 4 * 40 + readout_cycles();
    $display("DBA list cycles, every walk in full over %0d entries: %0d (bound %0d)", ENTRIES,
             cycles, bound);
    if (cycles > bound) fail($sformatf("full walks took %0d cycles", cycles));
    check_events("walk count case");
  endtask

  // Deficits saturate at the maximum.
  task automatic case_deficit_saturates();
    int a, b;
    int first;
    $display("case: deficit saturation");
    if (ENTRIES < 2) return;
    disable_enable($urandom_range(1));
    table_off();
    a = entry(0);
    b = entry(1);
    al_enable[a] = 1'b1;
    al_weight[a] = 255;
    al_maximum[a] = 20;
    al_onu[a] = 1 % ONUS;
    al_onu[b] = 2 % ONUS;
    build(32'd400, 100, 64'h7fffffff, 100, 5);
    for (int f = 401; f <= 404; f++) begin
      send_status(a, current_frame, 5);
      build(f, 2000, 64'h7fffffff, 100, 5);
      if (words_of(a) != 5) fail($sformatf("saturation case frame %0d: %0d words", f, words_of(a)));
    end
    // The deficit left is 20 - 5. With r = 2 it grows to 17, not past it. The
    // second walk then adds the capacity left to the same item, 512 less two
    // overheads and the one word of b.
    al_weight[a]  = 1;
    al_maximum[a] = 1000;
    al_enable[b]  = 1'b1;
    al_weight[b]  = 255;
    al_maximum[b] = 1;
    send_status(a, current_frame, 100000);
    send_status(b, current_frame, 100000);
    build(32'd405, 2 * 256, 64'h7fffffff, 100, 5);
    first = -1;
    foreach (received[k]) if (received[k].index == a && first < 0) first = received[k].words;
    if (first != 2 * 256 - 2 * overhead[0] - 1) begin
      fail($sformatf("saturation case: item of a %0d words, not %0d", first,
                     2 * 256 - 2 * overhead[0] - 1));
    end
    first = -1;
    foreach (expected[k]) if (expected[k].index == a) first = expected[k].part_words[PART_SHARE];
    if (first != 17) fail($sformatf("saturation case: first share grant %0d, not 17", first));
    check_events("saturation case");
  endtask

  // Unplaced words return to the demand.
  task automatic case_unplaced_return();
    int a;
    $display("case: unplaced words return");
    disable_enable($urandom_range(1));
    table_off();
    a = entry(0);
    al_enable[a] = 1'b1;
    al_assured[a] = 100;
    al_weight[a] = 0;
    build(32'd500, 100, 64'h7fffffff, 100, 5);
    send_status(a, current_frame, 150);
    build(32'd501, 1000, 0, 60, 5);
    if (words_of(a) != 100) fail($sformatf("return case: first list %0d", words_of(a)));
    build(32'd502, 1000, 30, 60, 5);
    if (words_of(a) != 100) fail($sformatf("return case: second list %0d", words_of(a)));
    build(32'd503, 1000, 64'h7fffffff, 60, 5);
    if (words_of(a) != 100) fail($sformatf("return case: third list %0d", words_of(a)));
    build(32'd504, 1000, 64'h7fffffff, 60, 5);
    if (words_of(a) != 20) fail($sformatf("return case: fourth list %0d", words_of(a)));

    // Deficit words come back too: a share walk grant left unplaced.
    table_random();
    for (int k = 0; k < ENTRIES; k++) send_status(entry(k), current_frame, $urandom_range(5000));
    build(32'd505, 3000, 0, 50, 5);
    build(32'd506, 3000, 1000, 50, 5);
    build(32'd507, 3000, 64'h7fffffff, 50, 5);
    check_events("return case");
  endtask

  // Overhead is charged per grant that opens a burst, so backlogged entries
  // use the capacity offered, all but less than one overhead.
  task automatic case_overhead_per_burst();
    int count;
    int base;
    longint capacity;
    longint used;
    int last_onu;
    $display("case: overhead per opened burst");
    disable_enable($urandom_range(1));
    table_off();
    count = (ENTRIES < 120) ? ENTRIES : 120;
    base  = 75 * count;
    for (int k = 0; k < count; k++) begin
      al_enable[entry(k)] = 1'b1;
      al_onu[entry(k)] = (k / 2) % ONUS;
      al_profile[entry(k)] = k % 4;
      al_maximum[entry(k)] = 400;
      al_weight[entry(k)] = 1 + k % 5;
    end
    build(32'd600, 100, 64'h7fffffff, 100, 5);
    for (int k = 0; k < count; k++) send_status(entry(k), current_frame, 100000);
    for (int f = 601; f <= 603; f++) begin
      capacity = base + 50 * (f - 601);
      build(f, capacity, 64'h7fffffff, 100, 5);
      used = 0;
      last_onu = -1;
      foreach (received[k]) begin
        used += received[k].words + ((received[k].onu == last_onu) ? 0 :
                                     overhead[received[k].profile]);
        last_onu = received[k].onu;
      end
      // What stays idle is less than one overhead: no entry can open a burst in it.
      if (used > capacity || used < capacity - 13) begin
        fail($sformatf("overhead case frame %0d: %0d of %0d words used", f, used, capacity));
      end
    end
    check_events("overhead case");
  endtask

  // Reports that are dropped as unknown or stale leave the demand alone.
  task automatic case_dropped_reports();
    int a, b;
    $display("case: unknown and stale reports");
    disable_enable(1'b1);
    table_off();
    a = entry(0);
    b = entry(1);
    al_enable[a] = 1'b1;
    al_onu[a] = 0;
    send_status(a, 32'd700, 500);  // no build since the clear
    build(32'hFFFF_FFFE, 1000, 64'h7fffffff, 100, 5);
    build(32'hFFFF_FFFF, 1000, 64'h7fffffff, 100, 5);
    for (int f = 0; f < SLOTS; f++) build(f, 1000, 64'h7fffffff, 100, 5);
    if (FH_ALLOCS > 0) send_status(FH_ALLOCS - 1, current_frame, 500);
    if (ALLOCS < 512) send_status(ALLOCS, current_frame, 500);
    send_status(b, current_frame, 500);  // disabled when ENTRIES > 1, else a itself
    send_status(a, current_frame + 1, 500);  // after the newest
    send_status(a, 32'hFFFF_FFFF, 500);  // older than every kept frame
    repeat (10) @(negedge clk);
    onu_active[0] = 1'b0;
    apply_config();
    send_status(a, current_frame, 500);  // ONU inactive
    repeat (10) @(negedge clk);  // configuration changes only between reports
    onu_active[0] = 1'b1;
    apply_config();
    build(current_frame + 1, 1000, 64'h7fffffff, 100, 5);
    if (words_of(a) != 0) fail($sformatf("dropped reports case: %0d words", words_of(a)));
    send_status(a, current_frame - SLOTS + 1, 300);  // the oldest kept frame
    build(current_frame + 1, 1000, 64'h7fffffff, 100, 5);
    check_events("dropped reports case");
  endtask

  // Results back to back after the end beat, one per cycle. Entry a gets an
  // assured grant and a grant in each class walk, all in its one item, and
  // one to three small entries follow it in the list. The fill budget cuts
  // a's item at random, so its returns cross from part to part.
  task automatic case_result_forwarding();
    int a;
    int between;
    longint budget;
    $display("case: results back to back");
    if (ENTRIES < 4) return;
    disable_enable($urandom_range(1));
    table_off();
    a = entry(0);
    for (int k = 0; k < 4; k++) begin
      al_enable[entry(k)] = 1'b1;
      al_onu[entry(k)] = (1 + k) % ONUS;
      al_maximum[entry(k)] = 100;
      al_weight[entry(k)] = 255;
    end
    al_assured[a] = 7;
    al_maximum[a] = 60000;
    al_weight[a] = 1;
    pulse_percent = 100;
    pulse_delay = 0;
    pulse_hold = 1'b1;
    build(32'd900, 100, 64'h7fffffff, 100, 5);
    for (int f = 901; f <= 900 + 6 * SLOTS; f++) begin
      // A queue near what a is granted, so a lost word shows in its next
      // list; every other build runs on the returned words alone.
      if (f % 2 == 0) begin
        send_status(a, current_frame - $urandom_range(SLOTS - 1), $urandom_range(500, 7000));
      end
      between = 1 + f % 3;
      for (int k = 1; k < 4; k++) begin
        if (k <= between) send_status(entry(k), current_frame, 5);
      end
      case (f % 4)
        0: budget = 0;
        1: budget = 64'h7fffffff;
        default: budget = $urandom_range(3000);
      endcase
      build(f, 3000, budget, 100, 5);
    end
    pulse_percent = 70;
    pulse_delay = 3;
    pulse_hold = 1'b0;
    check_events("forwarding case");
  endtask

  // Every entry backlogged; the list time is reported.
  task automatic case_backlogged(int ready);
    int cycles;
    $display("case: every entry backlogged, ready %0d%%", ready);
    disable_enable($urandom_range(1));
    table_off();
    poll_interval = 4;
    apply_config();
    for (int k = 0; k < ENTRIES; k++) begin
      al_enable[entry(k)]  = 1'b1;
      al_class[entry(k)]   = k % 4;
      al_profile[entry(k)] = k % 4;
      al_assured[entry(k)] = (k % 3 == 0) ? 8 : 0;
      al_maximum[entry(k)] = 300 + (k * 53) % 1700;
      al_weight[entry(k)]  = 1 + (k * 29) % 255;
    end
    build(32'd800, 100, 64'h7fffffff, 100, 5);
    for (int k = 0; k < ENTRIES; k++) send_status(entry(k), current_frame, 1_000_000);
    for (int f = 801; f <= 803; f++) begin
      begin_build(f);
      run_list(38_000, 30_000, ready, 600, cycles);
      $display(
          "DBA list cycles for %0d backlogged entries, ready %0d%%, frame %0d: %0d (%0d items)",
          ENTRIES, ready, f, cycles, received.size());
      // Every ONU is on wavelength 0, whatever the group order: the capacity
      // runs out in the first class walk, so the list takes three walks.
      if (ENTRIES >= 64 && cycles > 3 * (ENTRIES + 16) + 64 + readout_cycles()) begin
        fail($sformatf("backlogged case frame %0d: list took %0d cycles", f, cycles));
      end
    end
    check_events("backlogged case");
  endtask

  // Words and overhead listed on one wavelength, the overhead paid when the
  // ONU differs from the grant before it on that wavelength
  function automatic longint used_on(int w);
    longint used;
    int last_onu;
    used = 0;
    last_onu = -1;
    foreach (received[k]) begin
      if (received[k].wavelength != w) continue;
      used += received[k].words + ((received[k].onu == last_onu) ? 0 :
                                   overhead[received[k].profile]);
      last_onu = received[k].onu;
    end
    return used;
  endfunction

  // ONUs spread over the wavelengths, every entry backlogged, and a capacity
  // per wavelength from none to more than the demand. Each wavelength leads
  // the group order once.
  task automatic case_wavelength_capacity();
    int count;
    int first_group;
    $display("case: capacity per wavelength and group order");
    disable_enable($urandom_range(1));
    table_off();
    for (int o = 0; o < ONUS; o++) onu_wavelength[o] = o % WAVELENGTHS;
    poll_interval = 3;
    apply_config();
    count = (ENTRIES < 200) ? ENTRIES : 200;
    for (int k = 0; k < count; k++) begin
      al_enable[entry(k)]  = 1'b1;
      al_onu[entry(k)]     = (k / 3) % ONUS;
      al_class[entry(k)]   = k % 4;
      al_profile[entry(k)] = k % 4;
      al_assured[entry(k)] = (k % 2 == 0) ? 6 : 0;
      al_maximum[entry(k)] = 200 + (k * 37) % 300;
      al_weight[entry(k)]  = 1 + (k * 13) % 200;
    end
    build(32'd1200, 100, 64'h7fffffff, 100, 5);
    for (int f = 1201; f <= 1200 + WAVELENGTHS + 1; f++) begin
      for (int k = 0; k < count; k++) send_status(entry(k), current_frame, 50_000);
      for (int w = 0; w < WAVELENGTHS; w++) begin
        case ((w + f) % 4)
          0: next_capacity[w] = 0;
          1: next_capacity[w] = 90;
          2: next_capacity[w] = 4000 + 100 * w;
          default: next_capacity[w] = 65535;
        endcase
        next_budget[w] = (f % 2 == 0) ? 64'h7fffffff : next_capacity[w] / 2;
      end
      build_each(f, 60, 5);
      for (int w = 0; w < WAVELENGTHS; w++) begin
        // Where the entries have more room than the capacity, less than one
        // overhead and the smallest grant stay idle.
        longint room = 0;
        for (int k = 0; k < count; k++) begin
          if (wavelength_of(entry(k)) == w) room += al_maximum[entry(k)];
        end
        if (used_on(
                w
            ) > next_capacity[w] || (room >= next_capacity[w] && used_on(
                w
            ) + 13 < next_capacity[w])) begin
          fail($sformatf(
               "wavelength case frame %0d: %0d of %0d words used on wavelength %0d",
               f,
               used_on(
                   w
               ),
               next_capacity[w],
               w
               ));
        end
      end
      first_group = -1;
      for (int g = WAVELENGTHS - 1; g >= 0; g--) begin
        if (next_capacity[(f+g)%WAVELENGTHS] != 0) first_group = (f + g) % WAVELENGTHS;
      end
      if (received.size() != 0 && received[0].wavelength != first_group) begin
        fail($sformatf(
             "wavelength case frame %0d: list starts on wavelength %0d, not %0d",
             f,
             received[0].wavelength,
             first_group
             ));
      end
    end
    check_events("wavelength case");
  endtask

  // Two ONUs on two wavelengths, their entries alternating in the table.
  // Each wavelength pays one overhead, so capacities of the words plus one
  // overhead take every grant whole.
  task automatic case_overhead_per_wavelength();
    int count;
    $display("case: overhead per wavelength");
    if (WAVELENGTHS < 2 || ONUS < 2 || ENTRIES < 4) return;
    disable_enable($urandom_range(1));
    table_off();
    onu_wavelength[0] = 0;
    onu_wavelength[1] = 1;
    apply_config();
    count = (ENTRIES < 40) ? ENTRIES - ENTRIES % 2 : 40;
    for (int k = 0; k < count; k++) begin
      al_enable[entry(k)]  = 1'b1;
      al_onu[entry(k)]     = k % 2;
      al_profile[entry(k)] = 1;
      al_assured[entry(k)] = 10;
      al_weight[entry(k)]  = 0;
    end
    build(32'd1300, 100, 64'h7fffffff, 100, 5);
    for (int k = 0; k < count; k++) send_status(entry(k), current_frame, 10);
    uniform_list(0, 64'h7fffffff);
    next_capacity[0] = 10 * count / 2 + overhead[1];
    next_capacity[1] = 10 * count / 2 + overhead[1];
    build_each(32'd1301, 100, 5);
    if (received.size() != count || used_on(
            0
        ) != next_capacity[0] || used_on(
            1
        ) != next_capacity[1]) begin
      fail($sformatf(
           "overhead per wavelength: %0d items, %0d and %0d words used",
           received.size(),
           used_on(
               0
           ),
           used_on(
               1
           )
           ));
    end
    check_events("overhead per wavelength case");
  endtask

  // ONUs that move take part in no walk: no assured, poll or class grant,
  // and their weight stays out of the sums. Their demand and deficit wait
  // for the build after the move.
  task automatic case_moving();
    int a, b, c, d;
    $display("case: moving ONUs");
    if (WAVELENGTHS < 2 || ONUS < 4 || ENTRIES < 4) return;
    disable_enable($urandom_range(1));
    table_off();
    a = entry(0);  // moving, backlogged, heavy weight
    b = entry(1);  // same class and wavelength, light weight
    c = entry(2);  // moving, due for a poll
    d = entry(3);  // same ONU as c
    for (int o = 0; o < ONUS; o++) onu_wavelength[o] = 1;
    foreach (al_enable[i]) al_enable[i] = (i == a || i == b || i == c || i == d);
    al_onu[a] = 1;
    al_onu[b] = 2;
    al_onu[c] = 3;
    al_onu[d] = 3;
    al_weight[a] = 255;
    al_weight[b] = 1;
    al_maximum[a] = 3000;
    al_maximum[b] = 3000;
    al_assured[a] = 20;
    al_assured[d] = 20;
    poll_words = 12;
    poll_interval = 2;
    apply_config();
    build(32'd1400, 100, 64'h7fffffff, 100, 5);
    // Demand is reported once, so what a moving entry keeps shows after it.
    send_status(a, current_frame, 5000);
    send_status(d, current_frame, 30);
    for (int f = 1401; f <= 1406; f++) begin
      bit granted;
      send_status(b, current_frame, 5000);
      onu_moving[1] = (f % 3 != 0);
      onu_moving[3] = (f % 2 == 0);
      apply_config();
      build(f, 1000, (f % 2 == 0) ? 300 : 64'h7fffffff, 100, 5);
      granted = (onu_moving[1] && words_of(a) != 0) ||
          (onu_moving[3] && words_of(c) + words_of(d) != 0);
      if (granted) fail($sformatf("moving case frame %0d: moving ONU granted", f));
    end
    foreach (onu_moving[o]) onu_moving[o] = 1'b0;
    apply_config();
    build(32'd1407, 1000, 64'h7fffffff, 100, 5);
    check_events("moving case");
  endtask

  // Moves the rotating start off entry(1), so that the next two builds walk
  // entries 0 to 2 in index order.
  task automatic rotate_past_entry_one();
    while (model_start == entry(1)) build(current_frame + 1, 100, 64'h7fffffff, 100, 5);
  endtask

  // Entry b gets an assured grant and a grant in both class walks, one item
  // of three parts behind the item of a, which later grants of a join at no
  // overhead. With capacity 838 and overhead 4, r is 400: a takes 10 + 380
  // and keeps a deficit of 20, b takes 20 + 400 + 20. The fill budget leaves
  // 30 words of b unplaced, 20 of its rest part and 10 of its share part, so
  // b's demand grows by 30 and its deficit by 10. In the next build b and c
  // share 800 words, r is 400 again, and b's share grant of 410 shows the
  // returned deficit.
  task automatic case_item_parts();
    int a, b, c;
    $display("case: one item of three parts, returned over two");
    if (ENTRIES < 4 || ONUS < 4) return;
    disable_enable($urandom_range(1));
    table_off();
    a = entry(0);
    b = entry(1);
    c = entry(2);
    foreach (al_enable[i]) al_enable[i] = (i == a || i == b || i == c);
    al_onu[a] = 1;
    al_onu[b] = 2;
    al_onu[c] = 3;
    al_assured[a] = 10;
    al_assured[b] = 20;
    apply_config();
    build(current_frame + 1, 100, 64'h7fffffff, 100, 5);
    rotate_past_entry_one();

    send_status(a, current_frame, 390);
    send_status(b, current_frame, 440);
    build(current_frame + 1, 838, 800, 100, 5);
    if (received.size() != 2 || received[0].index != a || received[0].words != 390 ||
        received[1].index != b || received[1].words != 440) begin
      fail($sformatf("parts case: %0d items, a %0d words, b %0d words, not 390 and 440",
                     received.size(), words_of(a), words_of(b)));
    end
    if (model_demand[b] != 30 || model_deficit[b] != 10 || model_deficit[a] != 20) begin
      fail($sformatf("parts case: b demand %0d deficit %0d, a deficit %0d, not 30, 10 and 20",
                     model_demand[b], model_deficit[b], model_deficit[a]));
    end

    send_status(b, current_frame, 5000);
    send_status(c, current_frame, 5000);
    build(current_frame + 1, 824, 64'h7fffffff, 100, 5);
    if (words_of(b) != 430 || words_of(c) != 386) begin
      fail($sformatf("parts case: b %0d and c %0d words after the return, not 430 and 386",
                     words_of(b), words_of(c)));
    end
    check_events("parts case");
  endtask

  // An entry due for a poll with a backlog gets the poll and then a share
  // grant in one item, which keeps STATUS_REQUEST. A budget of 5 returns the
  // share part whole and 3 words of the poll part.
  task automatic case_poll_then_class();
    int p;
    $display("case: poll and class grant in one item");
    if (ENTRIES < 1 || ONUS < 2) return;
    disable_enable(1'b1);
    table_off();
    p = entry(0);
    foreach (al_enable[i]) al_enable[i] = (i == p);
    al_onu[p] = 1;
    poll_words = 8;
    poll_interval = 2;
    apply_config();
    build(current_frame + 1, 1000, 64'h7fffffff, 100, 5);
    build(current_frame + 1, 1000, 64'h7fffffff, 100, 5);
    if (received.size() != 0) fail("poll class case: item before the poll is due");

    send_status(p, current_frame, 300);
    build(current_frame + 1, 1000, 5, 100, 5);
    if (received.size() != 1 || !received[0].poll || received[0].words != 300) begin
      fail($sformatf("poll class case: %0d items, %0d words, not one polled item of 300",
                     received.size(), words_of(p)));
    end
    if (model_demand[p] != 295) begin
      fail($sformatf("poll class case: demand %0d after the return, not 295", model_demand[p]));
    end

    // Placed words restart the poll count, so the next item has no poll part.
    build(current_frame + 1, 1000, 64'h7fffffff, 100, 5);
    if (received.size() != 1 || received[0].poll || received[0].words != 295) begin
      fail($sformatf("poll class case: next list %0d items, %0d words, not 295 without poll",
                     received.size(), words_of(p)));
    end
    check_events("poll class case");
  endtask

  // A lowered maximum meets a deficit above it. Entry a keeps a deficit of
  // 995 under a maximum of 1000, then gets an assured item alone under a
  // maximum of 100, whose return saturates the deficit at 100. Under a
  // maximum of 2000 again, b's weight of 255 makes r 10, so a's share grant
  // is 110 and b takes the rest of the 2560 words.
  task automatic case_deficit_above_maximum();
    int a, b;
    $display("case: deficit above a lowered maximum");
    if (ENTRIES < 4 || ONUS < 3) return;
    disable_enable($urandom_range(1));
    table_off();
    a = entry(0);
    b = entry(1);
    foreach (al_enable[i]) al_enable[i] = (i == a);
    al_onu[a] = 1;
    al_onu[b] = 2;
    apply_config();
    build(current_frame + 1, 100, 64'h7fffffff, 100, 5);
    send_status(a, current_frame, 5);
    build(current_frame + 1, 2000, 64'h7fffffff, 100, 5);
    if (words_of(a) != 5 || model_deficit[a] != 995) begin
      fail($sformatf("deficit above maximum: %0d words, deficit %0d, not 5 and 995",
                     words_of(a), model_deficit[a]));
    end

    al_maximum[a] = 100;
    al_assured[a] = 50;
    send_status(a, current_frame, 30);
    build(current_frame + 1, 2000, 64'h7fffffff, 100, 5);
    if (words_of(a) != 30 || model_deficit[a] != 100) begin
      fail($sformatf("deficit above maximum: %0d words, deficit %0d, not 30 and 100",
                     words_of(a), model_deficit[a]));
    end

    al_maximum[a] = 2000;
    al_assured[a] = 0;
    al_enable[b] = 1'b1;
    al_weight[b] = 255;
    al_maximum[b] = 65535;
    rotate_past_entry_one();
    send_status(a, current_frame, 5000);
    send_status(b, current_frame, 100000);
    build(current_frame + 1, 2560, 64'h7fffffff, 100, 5);
    if (words_of(a) != 110 || words_of(b) != 2560 - 2 * overhead[0] - 110) begin
      fail($sformatf("deficit above maximum: a %0d and b %0d words, not 110 and %0d",
                     words_of(a), words_of(b), 2560 - 2 * overhead[0] - 110));
    end
    check_events("deficit above maximum case");
  endtask

  // RANDOM BUILDS
  task automatic random_builds(int builds, bit with_reset);
    int reset_at;
    bit waited;
    bit sparse;
    int occupancy;
    int statuses;
    int delay;
    int choice;
    longint capacity;
    longint budget;
    bit [31:0] frame;
    int cycles;
    $display("case: %0d random builds", builds);
    table_random();
    reset_at = with_reset ? $urandom_range(builds / 4, builds - 2) : -1;
    frame = $urandom();
    if ($urandom_range(1)) frame = 32'hFFFF_FFF0;
    for (int n = 0; n < builds; n++) begin
      // Between builds: table changes, disables and status reports
      if ($urandom_range(9) == 0) table_random();
      // Dense builds report most entries with large queues; sparse ones a
      // few short queues, which leaves room for polls and the second walks.
      sparse   = $urandom_range(1);
      statuses = sparse ? $urandom_range(ENTRIES / 8 + 2) : $urandom_range(3 * ENTRIES / 2 + 2);
      if ($urandom_range(14) == 0) begin
        waited = $urandom_range(1);
        disable_enable(waited);
        if (!waited) statuses = 0;
      end
      for (int s = 0; s < statuses; s++) begin
        choice = $urandom_range(99);
        if (sparse) occupancy = $urandom_range(300);
        else if ($urandom_range(3) == 0) occupancy = $urandom_range(24'hFFFFFF);
        else occupancy = $urandom_range(4000);
        send_status((choice < 90) ? entry($urandom_range(ENTRIES - 1)) : $urandom_range(511),
                    (choice % 10 == 0) ? frame + 1 : frame - $urandom_range(SLOTS + 1), occupancy);
      end

      case ($urandom_range(
          9
      ))
        0: frame = frame + 2 + $urandom_range(5);
        1: frame = frame;
        default: frame = frame + 1;
      endcase
      // Each wavelength its own capacity and fill budget, sometimes one for all
      for (int w = 0; w < WAVELENGTHS; w++) begin
        if (w == 0 || $urandom_range(3) != 0) begin
          case ($urandom_range(
              7
          ))
            0: capacity = 0;
            1: capacity = $urandom_range(100);
            2: capacity = 60000 + $urandom_range(5535);
            default: capacity = $urandom_range(40000);
          endcase
          case ($urandom_range(
              4
          ))
            0: budget = 0;
            1, 2: budget = 64'h7fffffff;
            default: budget = $urandom_range(capacity);
          endcase
        end
        next_capacity[w] = capacity;
        next_budget[w]   = budget;
      end
      delay = ($urandom_range(3) == 0) ? 0 : $urandom_range(700);

      if (n == reset_at) begin
        // Reset in the middle of the list, then a build in the first cycle after it
        begin_build(frame);
        fork
          run_list_now(50, delay, cycles);
          begin
            repeat (delay + 20 + $urandom_range(400)) @(negedge clk);
          end
        join_any
        disable fork;
        reset_dut(3 + $urandom_range(5));
        @(negedge clk);
        rst_n = 1'b1;
        build_start = 1'b1;
        build_frame = frame + 1;
        current_frame = frame + 1;
        @(negedge clk);
        build_start = 1'b0;
        run_list_now(70, $urandom_range(3), cycles);
        frame = frame + 1;
      end else begin
        build_each(frame, 20 + $urandom_range(80), delay);
      end
    end
    check_events("random builds");
  endtask

  // MAIN
  longint reset_release;

  initial begin
    rst_n = 1'b0;
    running = 1'b1;
    build_start = 1'b0;
    build_frame = '0;
    status_valid = 1'b0;
    status_index = '0;
    status_frame = '0;
    status_occupancy = '0;
    dba_start = 1'b0;
    dba_capacity = '0;
    m_be_ready = 1'b0;
    placed_valid = 1'b0;
    unplaced_valid = 1'b0;
    placed_index = '0;
    placed_words = '0;
    unplaced_index = '0;
    unplaced_words = '0;
    table_off();
    model_clear(1'b1);
    $display(
        "dba unit test: ONUS %0d, ALLOCS %0d, FH_ALLOCS %0d, OUTCOME_FRAMES %0d, WAVELENGTHS %0d",
        ONUS, ALLOCS, FH_ALLOCS, OUTCOME_FRAMES, WAVELENGTHS);

    repeat (6) begin
      @(negedge clk);
      if (m_be_valid || init_done_dba) fail("list or init done during reset");
    end

    // A build begins in the first cycle after reset; its list waits for the
    // initialization walk.
    rst_n = 1'b1;
    reset_release = cycle;
    build_start = 1'b1;
    build_frame = 32'd1;
    current_frame = 32'd1;
    @(negedge clk);
    build_start = 1'b0;
    begin
      int cycles;
      run_list(500, 64'h7fffffff, 100, 0, cycles);
    end
    while (!init_done_dba) @(negedge clk);
    if (cycle - reset_release > INIT_BOUND) begin
      fail($sformatf("initialization took %0d cycles", cycle - reset_release));
    end

    case_history_behind();
    case_poll_first();
    case_walk_count();
    case_deficit_saturates();
    case_unplaced_return();
    case_overhead_per_burst();
    case_dropped_reports();
    case_result_forwarding();
    case_backlogged(100);
    case_backlogged(50);
    case_wavelength_capacity();
    case_overhead_per_wavelength();
    case_moving();
    case_item_parts();
    case_poll_then_class();
    case_deficit_above_maximum();
    random_builds(RANDOM_BUILDS, 1'b1);

    repeat (20) @(negedge clk);
    $display(
        "item parts checked: %0d assured, %0d poll, %0d first class walk, %0d second class walk; %0d items of two or more parts",
        parts_by_kind[KIND_ASSURED], parts_by_kind[KIND_POLL], parts_by_kind[KIND_SHARE],
        parts_by_kind[KIND_REST], items_merged);
    $display(
        "items unplaced: %0d, of them %0d split, %0d returned over two or more parts; status reports: %0d applied, %0d unknown, %0d stale",
        items_unplaced, items_split, returns_spanning, statuses_applied, unknown_expected,
        stale_expected);
    $display("load reports checked: %0d", loads_checked);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
