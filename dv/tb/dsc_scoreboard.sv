`timescale 1ns / 1ps

module dsc_scoreboard #(
    parameter int ONUS = 128,
    parameter int ALLOCS = 512,
    parameter int FH_ALLOCS = 32,
    parameter int MAX_SPLITS = 16,
    parameter int LOOKAHEAD = 8,
    parameter int MAX_RECORDS = 1024,
    parameter int REPORT_DEPTH = 1024,
    parameter int OUTCOME_FRAMES = 4,
    parameter int WAVELENGTHS = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic [31:0] apb_prdata,
    input logic        apb_pready,
    input logic        apb_pslverr,
    input logic        adv_tvalid,
    input logic        adv_tready,
    input logic [63:0] adv_tdata,
    input logic        adv_tlast,
    input logic        sts_tvalid,
    input logic        sts_tready,
    input logic [63:0] sts_tdata,
    input logic        sts_tlast,
    input logic        rec_tvalid,
    input logic        rec_tready,
    input logic [63:0] rec_tdata,
    input logic        rec_tlast,
    input logic        frame_start,
    input logic [31:0] frame_number,
    input logic [15:0] record_deadline,
    input logic [63:0] tod,
    input logic        irq,
    input logic        strobe_missed,   // the test built this strobe to miss its deadline
    input logic        strobe_prompt,   // the frame is built before the strobe
    input logic        strobe_open      // the specification leaves this strobe's timing open
);

  import dsc_tb_pkg::*;
  import dsc_model_pkg::dsc_model;
  import dsc_model_pkg::record_t;
  import dsc_model_pkg::BUILD_ON_TIME;
  import dsc_model_pkg::BUILD_MISSED;

  typedef struct {
    tb_record_t records[$];
    longint     strobe_cycle;
    bit [31:0]  frame;
  } expected_t;

  typedef struct {
    bit          immediate;  // switched while not running: applies to every later frame
    bit [31:0]   first;
    bit [31:0]   image[bit [15:0]];
  } config_t;

  dsc_model    model;

  longint      cycle;
  bit          in_reset;
  int unsigned reset_edges;
  bit powered_up = 1'b0;  // a reset has ended since time 0
  bit [63:0]   adv_beats[$];
  bit [63:0]   sts_beats[$];
  bit [63:0]   rec_beat0;
  bit          rec_have_beat0;
  tb_record_t  rec_list[$];
  expected_t   expected[$];
  longint      list_end_cycles[$];  // end of every expected list since reset
  tb_record_t  recent[bit [31:0]][$];  // the latest lists seen, by frame
  bit [31:0]   recent_order[$];
  bit [63:0]   last_rec_tdata;
  bit          last_rec_tlast;
  bit          last_rec_stalled;

  // Run state seen at the ports
  bit          enabled;
  bit          running;
  bit          have_strobe;
  bit [31:0]   previous_frame;
  longint      last_accepted_strobe;
  int unsigned early_strobes;

  // Configuration mirror for the invariants
  bit [31:0]   shadow[bit [15:0]];
  config_t     history[$];
  int          build_config[bit [31:0]];  // history entry that built each frame
  bit          commit_pending;
  bit [31:0]   commit_frame;
  config_t     pending_config;
  bit [31:0]   irq_enable;

  // First beat promise
  bit          first_beat_due;
  longint      first_beat_deadline;

  // A strobe whose build may or may not end in time. The model hears of it
  // once the first record of its list shows which way the block went.
  bit          undecided;
  bit [31:0]   undecided_frame;
  bit [15:0]   undecided_deadline;
  bit [63:0]   undecided_tod;
  longint      undecided_cycle;
  int unsigned open_strobes;
  int unsigned open_misses;

  // Results
  int unsigned errors;
  int unsigned lists_checked;
  int unsigned records_checked;
  int unsigned apb_checked;
  int unsigned adv_messages;
  int unsigned sts_messages;
  int unsigned model_strobes;
  longint      list_latency_last;
  longint      list_latency_max;
  int unsigned list_latency_records;
  int unsigned invariant_lists;
  int unsigned pinned_checked;

  initial begin
    model = new(ONUS, ALLOCS, FH_ALLOCS, MAX_SPLITS, LOOKAHEAD, MAX_RECORDS, REPORT_DEPTH,
                OUTCOME_FRAMES, WAVELENGTHS);
    errors = 0;
    lists_checked = 0;
    records_checked = 0;
    apb_checked = 0;
    adv_messages = 0;
    sts_messages = 0;
    model_strobes = 0;
    list_latency_last = 0;
    list_latency_max = 0;
    list_latency_records = 0;
    invariant_lists = 0;
    pinned_checked = 0;
    open_strobes = 0;
    open_misses = 0;
    cycle = 0;
    in_reset = 0;
    reset_edges = 0;
    clear_state();
  end

  function automatic void fail(string text);
    errors++;
    $error("scoreboard: %s (cycle %0d)", text, cycle);
  endfunction

  function automatic void clear_state();
    adv_beats.delete();
    sts_beats.delete();
    rec_list.delete();
    rec_have_beat0 = 0;
    expected.delete();
    list_end_cycles.delete();
    recent.delete();
    recent_order.delete();
    enabled = 0;
    running = 0;
    have_strobe = 0;
    previous_frame = 0;
    last_accepted_strobe = -1;
    early_strobes = 0;
    shadow.delete();
    history.delete();
    build_config.delete();
    commit_pending = 0;
    commit_frame = 0;
    irq_enable = 0;
    first_beat_due = 0;
    last_rec_stalled = 0;
    undecided = 0;
  endfunction

  // CONFIGURATION MIRROR
  function automatic bit is_shadowed(bit [15:0] addr);
    if (addr >= REG_FRAME_LENGTH && addr <= REG_WAIT_BIN) return 1;
    if (addr >= TABLE_FRONTHAUL && addr < TABLE_FRONTHAUL + 16 * FH_ALLOCS) return 1;
    if (addr >= TABLE_ONU && addr < TABLE_ONU + 4 * ONUS) return 1;
    if (addr >= TABLE_TUNING && addr < TABLE_TUNING + 4 * ONUS) return 1;
    if (addr >= TABLE_PROFILE && addr < TABLE_PROFILE + 16) return 1;
    if (addr >= TABLE_QUIET && addr < TABLE_QUIET + 32) return 1;
    if (addr >= TABLE_ALLOC && addr < TABLE_ALLOC + 16 * ALLOCS) return 1;
    return 0;
  endfunction

  function automatic bit [31:0] shadow_word(bit [15:0] addr);
    return shadow.exists(addr) ? shadow[addr] : 32'h0;
  endfunction

  // The configuration that built frame f. A resync to an earlier number
  // builds old numbers under newer tables, so the frame's own build decides.
  function automatic void config_for_frame(bit [31:0] frame, output config_t found,
                                           output bit ok);
    ok = 0;
    if (build_config.exists(frame)) begin
      found = history[build_config[frame]];
      ok = 1;
      return;
    end
    for (int h = history.size() - 1; h >= 0; h--) begin
      if (history[h].immediate || frame_diff(frame, history[h].first) >= 0) begin
        found = history[h];
        ok = 1;
        return;
      end
    end
  endfunction

  function automatic bit [31:0] word_of(config_t c, bit [15:0] addr);
    return c.image.exists(addr) ? c.image[addr] : 32'h0;
  endfunction

  function automatic int overhead(config_t c, int profile);
    bit [31:0] p;
    p = word_of(c, TABLE_PROFILE + 16'(4 * profile));
    return int'(p[7:0]) + int'(p[15:8]) + int'(p[23:16]);
  endfunction

  function automatic void commit_seen(bit [31:0] first);
    bit [31:0] status, mask;
    config_t c;
    void'(model.apb_read(REG_COMMIT_STATUS, status, mask));
    if (status[COMMIT_REFUSED]) return;
    c.image = shadow;
    c.first = first;
    if (!running) begin
      c.immediate = 1;
      history.push_back(c);
    end else begin
      c.immediate = 0;
      pending_config = c;
      commit_pending = 1;
      commit_frame = first;
    end
  endfunction

  // APB
  function automatic void apb_done();
    bit expected_error;
    bit [31:0] data, mask;
    bit [15:0] addr;
    addr = {apb_paddr[15:2], 2'b00};
    apb_checked++;
    if (apb_pwrite) begin
      expected_error = model.apb_write(addr, apb_pwdata, apb_pstrb);
      if (apb_pslverr !== expected_error)
        fail($sformatf("APB write 0x%04h = 0x%08h strobes %b: PSLVERR %b, expected %b", addr,
                       apb_pwdata, apb_pstrb, apb_pslverr, expected_error));
      if (!expected_error) begin
        if (is_shadowed(addr)) shadow[addr] = apply_strobes(shadow_word(addr), apb_pwdata,
                                                            apb_pstrb);
        if (addr == REG_CTRL && apb_pstrb[0]) begin
          enabled = apb_pwdata[CTRL_ENABLE];
          if (!enabled) running = 0;
          // A commit still pending when the block stops is switched at once
          if (!enabled && commit_pending) begin
            pending_config.immediate = 1;
            history.push_back(pending_config);
            commit_pending = 0;
          end
        end
        if (addr == REG_IRQ_ENABLE) irq_enable = apply_strobes(irq_enable, apb_pwdata, apb_pstrb);
        if (addr == REG_COMMIT) commit_seen(model_commit_value());
      end
    end else begin
      expected_error = model.apb_read(addr, data, mask);
      if (apb_pslverr !== expected_error)
        fail($sformatf("APB read 0x%04h: PSLVERR %b, expected %b", addr, apb_pslverr,
                       expected_error));
      else if (!expected_error && ((apb_prdata ^ data) & mask) != 0)
        fail($sformatf("APB read 0x%04h: 0x%08h, expected 0x%08h under mask 0x%08h", addr,
                       apb_prdata, data, mask));
      if (!expected_error && addr == REG_IRQ_STATUS && irq !== |(apb_prdata & irq_enable))
        fail($sformatf("irq %b with IRQ_STATUS 0x%08h and IRQ_ENABLE 0x%08h", irq, apb_prdata,
                       irq_enable));
    end
  endfunction

  function automatic bit [31:0] model_commit_value();
    bit [31:0] data, mask;
    void'(model.apb_read(REG_COMMIT, data, mask));
    return data;
  endfunction

  // STROBE
  function automatic void strobe_seen();
    bit normal;
    if (undecided) fail("a strobe came before the list of an undecided strobe began");
    // The model sees no cycle times, so the testbench tells it of early strobes
    if (running && last_accepted_strobe >= 0 &&
        cycle - last_accepted_strobe < MIN_STROBE_SPACING) begin
      model.early_strobe();
      early_strobes++;
      return;
    end
    normal = running && have_strobe && frame_number == previous_frame + 1;
    if (enabled) begin
      last_accepted_strobe = cycle;
      if (running && commit_pending && frame_diff(frame_number + 1, commit_frame) >= 0) begin
        pending_config.first = frame_number + 1;
        history.push_back(pending_config);
        commit_pending = 0;
      end
      running = 1;
      have_strobe = 1;
      previous_frame = frame_number;
      if (history.size() != 0) build_config[frame_number + 1] = history.size() - 1;
    end
    if (strobe_open && normal) begin
      undecided = 1;
      undecided_frame = frame_number;
      undecided_deadline = record_deadline;
      undecided_tod = tod;
      undecided_cycle = cycle;
      open_strobes++;
      return;
    end
    model_strobe(frame_number, record_deadline, tod, strobe_missed, cycle);
    if (normal && !strobe_missed && strobe_prompt && expected.size() == 1 && rec_list.size() == 0
        && !rec_have_beat0) begin
      first_beat_due = 1;
      first_beat_deadline = cycle + FIRST_BEAT_BOUND;
    end
  endfunction

  function automatic void model_strobe(bit [31:0] frame, bit [15:0] deadline, bit [63:0] sample,
                                       bit missed, longint strobe_cycle);
    record_t list[$];
    expected_t entry;
    model.strobe(frame, deadline, sample, missed ? BUILD_MISSED : BUILD_ON_TIME);
    model_strobes++;
    model.get_list(list);
    if (list.size() == 0) return;
    entry.records = list;
    entry.strobe_cycle = strobe_cycle;
    entry.frame = frame;
    expected.push_back(entry);
  endfunction

  // The first record of the undecided strobe's list carries MISS exactly when
  // the block missed the deadline.
  function automatic void decide(bit missed);
    undecided = 0;
    if (missed) open_misses++;
    model_strobe(undecided_frame, undecided_deadline, undecided_tod, missed, undecided_cycle);
  endfunction

  // Any other model call must wait for the decision
  function automatic void before_model_call(string what);
    if (!undecided) return;
    fail($sformatf("%s while the timing of strobe %0d is undecided", what, undecided_frame));
    decide(0);
  endfunction

  // RECORDS
  function automatic void list_done();
    expected_t entry;
    if (expected.size() == 0) begin
      fail($sformatf("list of %0d records with none expected, first: %s", rec_list.size(),
                     record_text(rec_list[0])));
      check_invariants(rec_list);
      return;
    end
    entry = expected.pop_front();
    list_end_cycles.push_back(cycle);
    keep_recent(rec_frame(rec_list[0]), rec_list);
    lists_checked++;
    compare_list(entry.records, rec_list, entry.frame);
    check_invariants(rec_list);
    list_latency_last = cycle - entry.strobe_cycle;
    list_latency_records = rec_list.size();
    if (list_latency_last > list_latency_max) list_latency_max = list_latency_last;
  endfunction

  function automatic void keep_recent(bit [31:0] frame, tb_record_t list[$]);
    if (recent.exists(frame)) recent.delete(frame);
    recent[frame] = list;
    recent_order.push_back(frame);
    if (recent_order.size() > 64) begin
      bit [31:0] oldest;
      oldest = recent_order.pop_front();
      if (oldest != frame && recent.exists(oldest)) recent.delete(oldest);
    end
  endfunction

  function automatic void compare_list(tb_record_t want[$], tb_record_t seen[$],
                                       bit [31:0] frame);
    int shown;
    shown = 0;
    if (want.size() != seen.size())
      fail($sformatf("list for strobe %0d has %0d records, expected %0d", frame, seen.size(),
                     want.size()));
    for (int r = 0; r < want.size() || r < seen.size(); r++) begin
      if (r < want.size() && r < seen.size() && want[r] == seen[r]) begin
        records_checked++;
        continue;
      end
      if (shown < 8) begin
        if (r < want.size() && r < seen.size())
          fail($sformatf("strobe %0d record %0d:\n  seen     %s\n  expected %s", frame, r,
                         record_text(seen[r]), record_text(want[r])));
        else if (r < seen.size())
          fail($sformatf("strobe %0d extra record %0d: %s", frame, r, record_text(seen[r])));
        else
          fail($sformatf("strobe %0d missing record %0d: %s", frame, r, record_text(want[r])));
      end
      shown++;
    end
  endfunction

  // INVARIANTS
  // Bursts never overlap with their overhead, every span lies inside the
  // frame, and every pinned record starts on its slot word.
  function automatic void check_invariants(tb_record_t list[$]);
    config_t c;
    bit ok;
    int fl, previous_end, previous_onu, burst_end;
    bit previous_grant;
    if (list.size() == 0) return;
    if (list.size() == 1 && rec_flags(list[0])[FLAG_EMPTY]) return;
    config_for_frame(rec_frame(list[0]), c, ok);
    if (!ok) begin
      fail($sformatf("no committed configuration for frame %0d", rec_frame(list[0])));
      return;
    end
    invariant_lists++;
    fl = int'(word_of(c, REG_FRAME_LENGTH) & 32'hFFFF);
    previous_end = 0;
    previous_onu = -1;
    previous_grant = 0;
    burst_end = -1;
    foreach (list[r]) begin
      tb_record_t record;
      bit [7:0] flags;
      int start, size, low, high;
      record = list[r];
      flags = rec_flags(record);
      start = rec_start(record);
      size = rec_size(record);
      if (rec_frame(record) != rec_frame(list[0]))
        fail($sformatf("record %0d of a list for frame %0d: %s", r, rec_frame(list[0]),
                       record_text(record)));
      if (flags[FLAG_EMPTY]) begin
        fail($sformatf("empty record inside a list: %s", record_text(record)));
        continue;
      end
      low = start;
      high = start + size;
      if (flags[FLAG_QUIET]) begin
        previous_grant = 0;
      end else if (flags[FLAG_FIRST]) begin
        low = start - overhead(c, rec_profile(record));
        previous_grant = 1;
      end else begin
        if (!previous_grant || previous_onu != rec_onu(record) || burst_end != start)
          fail($sformatf("record %0d continues no burst of its ONU: %s", r,
                         record_text(record)));
        previous_grant = 1;
      end
      if (low < 0 || high > fl)
        fail($sformatf("record %0d span [%0d, %0d) leaves the frame of %0d words: %s", r, low,
                       high, fl, record_text(record)));
      if (low < previous_end)
        fail($sformatf("record %0d span [%0d, %0d) overlaps the span ending at %0d: %s", r, low,
                       high, previous_end, record_text(record)));
      if (high > previous_end) previous_end = high;
      previous_onu = rec_onu(record);
      burst_end = high;
      if (flags[FLAG_PINNED]) check_pinned(c, record, r);
    end
  endfunction

  function automatic bit onu_active(config_t c, int onu);
    bit [31:0] word;
    word = word_of(c, TABLE_ONU + 16'(4 * onu));
    return word[31];
  endfunction

  function automatic void check_pinned(config_t c, tb_record_t record, int r);
    int entry, slot;
    bit [31:0] word0, word1, word2;
    int phase, spacing, splits;
    entry = rec_entry(record);
    slot = rec_slot(record);
    pinned_checked++;
    if (entry >= FH_ALLOCS) begin
      fail($sformatf("pinned record %0d of entry %0d: %s", r, entry, record_text(record)));
      return;
    end
    word0 = word_of(c, TABLE_FRONTHAUL + 16'(16 * entry));
    word1 = word_of(c, TABLE_FRONTHAUL + 16'(16 * entry + 4));
    word2 = word_of(c, TABLE_FRONTHAUL + 16'(16 * entry + 8));
    phase = int'(word1[15:0]);
    spacing = int'(word1[31:16]);
    splits = int'(word2[4:0]);
    if (!word0[31] || slot >= splits)
      fail($sformatf("pinned record %0d for a disabled entry or a slot past SPLITS: %s", r,
                     record_text(record)));
    else if (!onu_active(c, int'(word0[23:16])))
      fail($sformatf("pinned record %0d for an entry whose ONU is not active: %s", r,
                     record_text(record)));
    else if (rec_start(record) != phase + slot * spacing)
      fail($sformatf("pinned record %0d not on its slot word %0d: %s", r, phase + slot * spacing,
                     record_text(record)));
    if (rec_alloc_id(record) != word0[13:0] || rec_onu(record) != word0[23:16] ||
        rec_profile(record) != word2[9:8])
      fail($sformatf("pinned record %0d does not carry its entry's Alloc-ID, ONU and profile: %s",
                     r, record_text(record)));
  endfunction

  // MONITOR
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (!in_reset) begin
        model.reset();
        clear_state();
        reset_edges = 0;
      end
      in_reset = 1;
      reset_edges++;
      // Only the first edge of the power-up reset may show unknown outputs;
      // every edge of a later reset, also of a one-cycle one, is checked.
      if ((reset_edges > 1 || powered_up) && (adv_tready !== 1'b0 || sts_tready !== 1'b0 || rec_tvalid !== 1'b0 ||
          apb_pready !== 1'b0))
        fail($sformatf("port active in reset: adv_tready %b sts_tready %b rec_tvalid %b pready %b",
                       adv_tready, sts_tready, rec_tvalid, apb_pready));
    end else begin
      in_reset = 0;
      powered_up = 1'b1;

      // Messages before a strobe of the same cycle
      if (adv_tvalid && adv_tready) begin
        adv_beats.push_back(adv_tdata);
        if (adv_tlast) begin
          before_model_call("advance message");
          model.adv_message(adv_beats);
          adv_messages++;
          adv_beats.delete();
        end
      end
      if (sts_tvalid && sts_tready) begin
        sts_beats.push_back(sts_tdata);
        if (sts_tlast) begin
          before_model_call("status message");
          model.sts_message(sts_beats);
          sts_messages++;
          sts_beats.delete();
        end
      end
      if (apb_psel && apb_penable && apb_pready) begin
        before_model_call("APB access");
        apb_done();
      end
      if (frame_start) strobe_seen();

      // Record stream
      if (last_rec_stalled && (rec_tvalid !== 1'b1 || rec_tdata !== last_rec_tdata ||
                               rec_tlast !== last_rec_tlast))
        fail("record beat changed or withdrawn before it moved");
      if (rec_tvalid) first_beat_due = 0;
      else if (first_beat_due && cycle > first_beat_deadline) begin
        fail($sformatf("no record beat within %0d cycles of a strobe with its frame built",
                       FIRST_BEAT_BOUND));
        first_beat_due = 0;
      end
      last_rec_stalled = rec_tvalid && !rec_tready;
      last_rec_tdata = rec_tdata;
      last_rec_tlast = rec_tlast;
      if (rec_tvalid && rec_tready) begin
        if (!rec_have_beat0) begin
          rec_beat0 = rec_tdata;
          rec_have_beat0 = 1;
          if (rec_tlast) fail("TLAST on the first beat of a record");
        end else begin
          if (undecided && expected.size() == 0 && rec_list.size() == 0)
            decide(rec_tdata[56+FLAG_MISS]);
          rec_list.push_back({rec_beat0, rec_tdata});
          rec_have_beat0 = 0;
          if (rec_list.size() > MAX_RECORDS)
            fail($sformatf("list longer than MAX_RECORDS (%0d)", MAX_RECORDS));
        end
        if (rec_tlast && rec_list.size() != 0) begin
          list_done();
          rec_list.delete();
        end
      end
    end
  end

  // END OF TEST
  function automatic void final_check();
    if (undecided) fail($sformatf("no list for the undecided strobe %0d", undecided_frame));
    if (expected.size() != 0)
      fail($sformatf("%0d expected lists never sent, the first for strobe %0d", expected.size(),
                     expected[0].frame));
    if (adv_beats.size() != 0 || sts_beats.size() != 0 || rec_have_beat0 || rec_list.size() != 0)
      fail("a message or list was left unfinished");
    begin
      string text;
      text = "";
      for (int k = 0; k < COUNTERS; k++)
        if (model.counter(k) != 0) text = {text, $sformatf(" %s=%0d", counter_name(k), model.counter(k))};
      $display("expected counters:%s", text);
    end
    $display("scoreboard: %0d lists (%0d records) matched, %0d lists checked for overlap, %0d pinned records on their words, %0d APB accesses, %0d advance and %0d status messages, %0d strobes to the model, %0d errors",
             lists_checked, records_checked, invariant_lists, pinned_checked, apb_checked,
             adv_messages, sts_messages, model_strobes, errors);
  endfunction

endmodule
