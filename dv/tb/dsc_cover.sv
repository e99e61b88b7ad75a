`timescale 1ns / 1ps

module dsc_cover #(
    parameter int ONUS = 128,
    parameter int FH_ALLOCS = 32,
    parameter int LOOKAHEAD = 8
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
    input logic        rec_tdest,
    input logic [ 1:0] port_fault
);

  import dsc_tb_pkg::*;
  import dsc_model_pkg::dsc_config;
  import dsc_model_pkg::dsc_history;

  typedef enum int {
    // corner cases of the requirements
    CP_COMMIT_EIGHT_FRAMES_IN_FLIGHT,
    CP_REPORT_AFTER_RECORDS_OUT,
    CP_SLOT_CROSSES_FRAME_END,
    CP_MAX_EQD_ONU_DEACTIVATED,
    CP_EQD_CHANGE_COLLISION,
    // record flags
    CP_FLAG_PINNED,
    CP_FLAG_FIRST,
    CP_FLAG_STATUS_REQUEST,
    CP_FLAG_QUIET,
    CP_FLAG_REPEAT,
    CP_FLAG_COLLISION,
    CP_FLAG_EMPTY,
    CP_FLAG_MISS,
    // error counters read back higher than before
    CP_COUNT_ADV_MALFORMED,
    CP_COUNT_ADV_UNKNOWN,
    CP_COUNT_ADV_ONU_MISMATCH,
    CP_COUNT_ADV_ONU_INACTIVE,
    CP_COUNT_ADV_OUT_OF_WINDOW,
    CP_COUNT_ADV_LATE,
    CP_COUNT_ADV_BANK_FULL,
    CP_COUNT_STS_MALFORMED,
    CP_COUNT_STS_UNKNOWN,
    CP_COUNT_STS_STALE,
    CP_COUNT_OUT_DUPLICATE,
    CP_COUNT_OUT_STALE,
    CP_COUNT_OUT_UNKNOWN,
    CP_COUNT_OUT_TIMEOUT,
    CP_COUNT_COLLISION,
    CP_COUNT_DEADLINE_MISS,
    CP_COUNT_RECORD_CAP,
    CP_COUNT_COMMIT_REFUSED,
    CP_COUNT_RESYNC,
    CP_COUNT_TOD_ALARM,
    CP_COUNT_IDLE_DROP,
    CP_COUNT_STROBE_EARLY,
    CP_COUNT_FLUSHED_REPORTS,
    CP_COUNT_BLACKOUT_DROP,
    CP_COUNT_STS_WRONG_PORT,
    CP_COUNT_SWITCH,
    // message drops by reason
    CP_DROP_ADV_IDLE,
    CP_DROP_ADV_MALFORMED,
    CP_DROP_ADV_UNKNOWN,
    CP_DROP_ADV_ONU_MISMATCH,
    CP_DROP_ADV_ONU_INACTIVE,
    CP_DROP_ADV_OUT_OF_WINDOW,
    CP_DROP_ADV_BANK_FULL,
    CP_DROP_STS_IDLE,
    CP_DROP_STS_MALFORMED,
    CP_DROP_OUT_MALFORMED,
    CP_DROP_STS_UNKNOWN,
    CP_DROP_STS_STALE,
    CP_DROP_OUT_DUPLICATE,
    CP_DROP_OUT_STALE,
    CP_DROP_OUT_UNKNOWN,
    // timeline, placement and accounts
    CP_MISS_REPEAT,
    CP_MISS_EMPTY,
    CP_RESYNC_SKIP,
    CP_RESYNC_REPEAT,
    CP_RESYNC_BACK,
    CP_COLLISION_CUT,
    CP_COLLISION_DROP,
    CP_COLLISION_QUIET,
    CP_REGRANT_BOUND,
    CP_STATUS_LATER_GRANTS,
    // wavelengths and tuning
    CP_MOVE,
    CP_MOVE_OLD_BURST_AT_FL,
    CP_MOVE_TUNE_FULL_FRAME,
    CP_MOVE_SLOT_ACROSS_BLACKOUT,
    CP_MOVE_AFTER_REPEAT,
    CP_MOVE_AFTER_RESYNC,
    CP_MOVE_BACK_IN_BLACKOUT,
    CP_MOVE_DELAY_RISE,
    CP_MOVE_FRAME_LENGTH,
    CP_MOVE_REACTIVATE,
    CP_MOVE_DEACTIVATE,
    CP_MOVE_COLLISION,
    CP_BLACKOUT_BESIDE_PINNED,
    CP_MOVE_BYTES_AFTER_BLACKOUT,
    CP_MOVE_LIST_STREAMING,
    CP_QUIET_BESIDE_GRANT,
    CP_CAP_ROTATES,
    CP_REFUSED_ONU_WAVELENGTH,
    CP_REFUSED_QUIET_ONE_WAVELENGTH,
    CP_QUIET_OVERLAP_TWO_WAVELENGTHS,
    CP_REFUSED_TUNING,
    CP_TUNING_AT_LIMIT,
    CP_LOAD_REPORT_READ,
    // protection switching
    CP_SWITCH_AUTOMATIC,
    CP_SWITCH_FORCED,
    CP_SWITCH_BOTH,
    CP_SWITCH_FRAMES_IN_FLIGHT,
    CP_FORCE_REFUSED,
    CP_FORCE_REPLACED,
    CP_FORCE_ACTIVE_PORT,
    CP_RISE_BLACKOUT_SWITCH,
    CP_RISE_BLACKOUT_COMMIT,
    CP_WRONG_PORT_STATUS,
    CP_WRONG_PORT_OUTCOME,
    CP_CUT_MISSING_OUTCOME,
    CP_LIST_ON_PORT1,
    EVENTS
  } event_e;

  logic [EVENTS-1:0] hit;
  longint unsigned covered[EVENTS];  // hits of each cover property

  // MODEL SNAPSHOT
  // The scoreboard drives the model at the rising edge. Everything here runs
  // at the falling edge, so it sees the model after that edge and the port
  // signals of the beats that move at the next one.
  bit [31:0] counters_before[COUNTERS];
  bit [15:0] epoch_before;
  bit running_before;
  bit [31:0] frame_before;
  dsc_config config_before;
  int unsigned strobes_before;
  int unsigned cuts_before;
  int unsigned drops_before;
  int unsigned caps_before;
  int unsigned limits_before;
  int in_flight_before;
  int unsigned switches_before;
  int unsigned rise_blackouts_before;
  bit force_pending_before;
  bit force_written;
  bit force_written_port;
  bit eqd_epoch_valid;
  bit [15:0] eqd_epoch;
  dsc_model_pkg::dsc_build build_before;
  dsc_model_pkg::dsc_build capped_build;  // latest build that hit the record cap
  int capped_wavelength;
  int blackout_before[];                  // blackout ends of the build before the latest
  bit list_open;                          // a list has begun at the port and not ended
  bit list_open_at_strobe;                // list_open when the model last took a strobe
  bit resync_since_build;

  // Messages moving at the next edge, which the model takes at that edge
  bit adv_message_moving;
  bit sts_message_moving;
  bit [63:0] adv_beats[$];
  bit [63:0] sts_beats[$];
  bit [63:0] adv_message[$];
  bit [63:0] sts_message[$];
  bit rec_second_beat;
  bit commit_written;
  bit [31:0] counter_read[COUNTERS];

  initial begin
    hit = '0;
    foreach (covered[e]) covered[e] = 0;
    clear();
  end

  function automatic void clear();
    foreach (counters_before[k]) counters_before[k] = 0;
    foreach (counter_read[k]) counter_read[k] = 0;
    epoch_before = 0;
    running_before = 0;
    frame_before = 0;
    config_before = null;
    strobes_before = 0;
    cuts_before = 0;
    drops_before = 0;
    caps_before = 0;
    limits_before = 0;
    in_flight_before = 0;
    switches_before = 0;
    rise_blackouts_before = 0;
    force_pending_before = 0;
    force_written = 0;
    force_written_port = 0;
    eqd_epoch_valid = 0;
    eqd_epoch = 0;
    build_before = null;
    capped_build = null;
    capped_wavelength = -1;
    blackout_before = new[ONUS];
    list_open = 0;
    list_open_at_strobe = 0;
    resync_since_build = 0;
    adv_message_moving = 0;
    sts_message_moving = 0;
    adv_beats.delete();
    sts_beats.delete();
    rec_second_beat = 0;
    commit_written = 0;
  endfunction

  function automatic void take_snapshot();
    foreach (counters_before[k]) counters_before[k] = tb_dsc_top.scoreboard.model.counters[k];
    epoch_before = tb_dsc_top.scoreboard.model.epoch;
    running_before = tb_dsc_top.scoreboard.model.running;
    frame_before = tb_dsc_top.scoreboard.model.current_frame;
    config_before = tb_dsc_top.scoreboard.model.active;
    strobes_before = tb_dsc_top.scoreboard.model_strobes;
    cuts_before = tb_dsc_top.scoreboard.model.collision_cuts;
    drops_before = tb_dsc_top.scoreboard.model.collision_drops;
    caps_before = tb_dsc_top.scoreboard.model.frame_end_caps;
    limits_before = tb_dsc_top.scoreboard.model.regrant_limits;
    in_flight_before = frames_in_flight();
    build_before = tb_dsc_top.scoreboard.model.latest_build;
    switches_before = tb_dsc_top.scoreboard.model.switches;
    rise_blackouts_before = tb_dsc_top.scoreboard.model.rise_blackouts;
    force_pending_before = tb_dsc_top.scoreboard.model.force_pending;
  endfunction

  function automatic int grown(int k);
    return int'(tb_dsc_top.scoreboard.model.counters[k] - counters_before[k]);
  endfunction

  // CORNER CASES AT A SWITCH
  // Frames n + 1 to n + L, which hold the reports accepted before strobe n,
  // are the predicted frames in flight when the build of n + 1 switches.
  function automatic int frames_in_flight();
    int frames;
    frames = 0;
    foreach (tb_dsc_top.scoreboard.model.banks[f]) begin
      int distance;
      distance = frame_diff(f, tb_dsc_top.scoreboard.model.current_frame);
      if (distance >= 1 && distance <= LOOKAHEAD &&
          tb_dsc_top.scoreboard.model.banks[f].reports.size() > 0)
        frames++;
    end
    return frames;
  endfunction

  function automatic bit max_delay_onu_dropped(dsc_config old_config, dsc_config new_config);
    for (int i = 0; i < FH_ALLOCS; i++) begin
      int onu;
      if (!old_config.fh_enable[i]) continue;
      onu = old_config.fh_onu[i];
      if (old_config.active(onu) && old_config.eqd(onu) == old_config.fl && !new_config.active(onu) &&
          tb_dsc_top.scoreboard.model.bank_bytes[i] > 0)
        return 1;
    end
    return 0;
  endfunction

  function automatic bit delays_changed(dsc_config old_config, dsc_config new_config);
    for (int o = 0; o < ONUS; o++)
      if (old_config.active(o) && new_config.active(o) && old_config.eqd(o) != new_config.eqd(o)) return 1;
    return 0;
  endfunction

  // LIST OF THE LAST STROBE
  // Pinned records of two ONUs flagged COLLISION in a frame built under the
  // configuration that changed an equalization delay
  function automatic bit collision_after_delay_change();
    int onus_seen[$];
    if (!eqd_epoch_valid || tb_dsc_top.scoreboard.model.schedule_copy == null) return 0;
    if (tb_dsc_top.scoreboard.model.schedule_copy.epoch != eqd_epoch) return 0;
    foreach (tb_dsc_top.scoreboard.model.last_list[r]) begin
      tb_record_t record;
      bit [7:0] flags;
      record = tb_dsc_top.scoreboard.model.last_list[r];
      flags = rec_flags(record);
      if (flags[FLAG_REPEAT] || flags[FLAG_EMPTY]) return 0;
      if (flags[FLAG_PINNED] && flags[FLAG_COLLISION]) begin
        bit known;
        known = 0;
        foreach (onus_seen[o]) if (onus_seen[o] == int'(rec_onu(record))) known = 1;
        if (!known) onus_seen.push_back(int'(rec_onu(record)));
      end
    end
    return onus_seen.size() >= 2;
  endfunction

  // MESSAGES OF THE LAST EDGE
  // Frame offset k of an advance report as the model converted it
  function automatic longint report_offset(bit [63:0] arrival, int onu);
    dsc_config c;
    bit [63:0] start_int;
    bit [23:0] start_rem;
    bit [63:0] delta;
    longint words;
    c = tb_dsc_top.scoreboard.model.active;
    if (c.num == 0 || c.den == 0 || c.fl == 0) return 1 << 40;
    dsc_model_pkg::frame_start_time(c.anchor_tick, c.anchor_frame, 16'(c.fl), c.num, c.den,
                                    tb_dsc_top.scoreboard.model.current_frame, start_int,
                                    start_rem);
    delta = arrival - start_int;
    words = dsc_model_pkg::report_words(longint'(delta), c.num, c.den, start_rem);
    return dsc_model_pkg::floor_div(words + longint'(c.eqd(onu)), longint'(c.fl));
  endfunction

  function automatic bit status_with_later_grants(bit [63:0] head);
    int index;
    longint later;
    index = int'(head[47:39]);
    later = 0;
    foreach (tb_dsc_top.scoreboard.model.history[h]) begin
      dsc_history built;
      built = tb_dsc_top.scoreboard.model.history[h];
      if (index < built.words.size() && dsc_model_pkg::frame_gt(built.frame, head[31:0]))
        later += built.words[index];
    end
    return later > 0;
  endfunction

  // BUILDS WITH MOVES
  // Called once for each new build of the model, with the configuration
  // active before it and the list chosen for the strobe that started it.
  function automatic void build_seen(dsc_model_pkg::dsc_build build, dsc_config old_config,
                                     ref logic [EVENTS-1:0] seen);
    dsc_config c;
    tb_record_t last[$];
    bit repeated;
    int fl_before;
    c = build.config_used;
    last = tb_dsc_top.scoreboard.model.last_list;
    repeated = last.size() != 0 && last[0][56+FLAG_REPEAT];
    fl_before = (old_config != null) ? old_config.fl : c.fl;
    for (int o = 0; o < ONUS; o++) begin
      int blackout_end;
      if (!tb_dsc_top.scoreboard.model.moving[o]) continue;
      blackout_end = build.blackout[o];
      seen[CP_MOVE] = 1;
      if (repeated) seen[CP_MOVE_AFTER_REPEAT] = 1;
      else if (tb_dsc_top.scoreboard.model.end_distance[o] == 0) seen[CP_MOVE_OLD_BURST_AT_FL] = 1;
      if (c.onu_tune[o] == c.fl) seen[CP_MOVE_TUNE_FULL_FRAME] = 1;
      if (resync_since_build) seen[CP_MOVE_AFTER_RESYNC] = 1;
      if (blackout_before[o] > 0 && tb_dsc_top.scoreboard.model.end_distance[o] == fl_before - blackout_before[o])
        seen[CP_MOVE_BACK_IN_BLACKOUT] = 1;
      if (old_config != null) begin
        if (c.active(o) && c.eqd(o) > old_config.eqd(o)) seen[CP_MOVE_DELAY_RISE] = 1;
        if (c.fl != old_config.fl) seen[CP_MOVE_FRAME_LENGTH] = 1;
        if (c.active(o) && !old_config.active(o)) seen[CP_MOVE_REACTIVATE] = 1;
        if (!c.active(o) && old_config.active(o)) seen[CP_MOVE_DEACTIVATE] = 1;
      end
      // The block starts the build at its strobe, while the model runs it at the
      // first message or access after that strobe, so the list may have ended
      // by then.
      if (list_open || list_open_at_strobe) seen[CP_MOVE_LIST_STREAMING] = 1;

      // Slots of the ONU's entries against its blackout
      for (int i = 0; i < FH_ALLOCS; i++) begin
        bit dropped_before;
        if (!c.fh_live(i) || c.fh_onu[i] != o) continue;
        dropped_before = 0;
        for (int j = 0; j < c.fh_splits[i]; j++) begin
          int start;
          start = c.slot_start(i, j);
          if (start - c.fh_overhead(i) < blackout_end && blackout_end <= start)
            seen[CP_MOVE_SLOT_ACROSS_BLACKOUT] = 1;
          if (start - c.fh_overhead(i) < blackout_end) dropped_before = 1;
          else if (dropped_before && placed_bytes(build, i, j) > 0)
            seen[CP_MOVE_BYTES_AFTER_BLACKOUT] = 1;
        end
      end

      // Records of the build on the ONU's new wavelength. Another ONU's
      // pinned grant over the words of a blacked-out item keeps its size and
      // carries no COLLISION.
      foreach (build.records[r]) begin
        tb_record_t record;
        record = build.records[r];
        if (!record[56+FLAG_PINNED] || rec_wavelength(record) != c.wavelength(o)) continue;
        if (int'(rec_onu(record)) == o && record[56+FLAG_COLLISION]) seen[CP_MOVE_COLLISION] = 1;
        if (int'(rec_onu(record)) != o && !record[56+FLAG_COLLISION] &&
            over_blacked_out_item(c, o, blackout_end, rec_start(record), rec_size(record)))
          seen[CP_BLACKOUT_BESIDE_PINNED] = 1;
      end
    end

    // The record cap on consecutive frames, each on another wavelength
    if (build.records.size() == tb_dsc_top.MAX_RECORDS && tb_dsc_top.WAVELENGTHS > 1) begin
      int wavelength;
      wavelength = -1;
      foreach (build.records[r])
        if (!build.records[r][56+FLAG_PINNED] && !build.records[r][56+FLAG_QUIET])
          wavelength = rec_wavelength(build.records[r]);
      if (capped_build != null && build.frame == capped_build.frame + 1 &&
          wavelength != capped_wavelength)
        seen[CP_CAP_ROTATES] = 1;
      capped_build = build;
      capped_wavelength = wavelength;
    end

    // A quiet window beside a grant of another wavelength on the same words
    foreach (build.records[q]) begin
      if (!build.records[q][56+FLAG_QUIET]) continue;
      foreach (build.records[r]) begin
        int low, high;
        if (build.records[r][56+FLAG_QUIET] || build.records[r][56+FLAG_EMPTY]) continue;
        if (rec_wavelength(build.records[r]) == rec_wavelength(build.records[q])) continue;
        low = rec_start(build.records[q]);
        high = low + rec_size(build.records[q]);
        if (int'(rec_start(build.records[r])) < high &&
            int'(rec_start(build.records[r])) + int'(rec_size(build.records[r])) > low)
          seen[CP_QUIET_BESIDE_GRANT] = 1;
      end
    end

    foreach (blackout_before[o]) blackout_before[o] = build.blackout[o];
  endfunction

  // Whether words [start, start + size) meet the span of an item of ONU o
  // not placed for its blackout, taken with its fixed words
  function automatic bit over_blacked_out_item(dsc_config c, int onu, int blackout_end, int start,
                                               int size);
    for (int i = 0; i < FH_ALLOCS; i++) begin
      if (!c.fh_live(i) || c.fh_onu[i] != onu) continue;
      for (int j = 0; j < c.fh_splits[i]; j++) begin
        int low, high;
        low = c.slot_start(i, j) - c.fh_overhead(i);
        high = c.slot_start(i, j) + ((c.fh_fixed[i] > 0) ? c.fh_fixed[i] : 1);
        if (low < blackout_end && start < high && start + size > low) return 1;
      end
    end
    return 0;
  endfunction

  function automatic longint placed_bytes(dsc_model_pkg::dsc_build build, int entry, int slot);
    foreach (build.records[r])
      if (build.records[r][56+FLAG_PINNED] && rec_entry(build.records[r]) == entry &&
          rec_slot(build.records[r]) == slot && r < build.record_bytes.size())
        return build.record_bytes[r];
    return 0;
  endfunction

  // COMMITS OF THE WAVELENGTH FIELDS
  function automatic void commit_seen(ref logic [EVENTS-1:0] seen);
    bit [31:0] result;
    dsc_config shadow, active;
    bit refused;
    result = tb_dsc_top.scoreboard.model.commit_result;
    shadow = tb_dsc_top.scoreboard.model.shadow;
    active = tb_dsc_top.scoreboard.model.active;
    refused = result[dsc_model_pkg::COMMIT_REFUSED_BIT];
    if (refused && result[COMMIT_REASON_ONU])
      for (int o = 0; o < ONUS; o++)
        if (shadow.onu_wavelength[o] >= tb_dsc_top.WAVELENGTHS) seen[CP_REFUSED_ONU_WAVELENGTH] = 1;
    if (refused && result[COMMIT_REASON_TUNING]) seen[CP_REFUSED_TUNING] = 1;
    for (int q = 0; q < 4; q++)
      for (int p = q + 1; p < 4; p++) begin
        if (!shadow.quiet_enable[q] || !shadow.quiet_enable[p]) continue;
        if (shadow.quiet_start[q] >= shadow.quiet_start[p] + shadow.quiet_length[p] ||
            shadow.quiet_start[p] >= shadow.quiet_start[q] + shadow.quiet_length[q])
          continue;
        if (shadow.quiet_wavelength[q] == shadow.quiet_wavelength[p] && refused &&
            result[COMMIT_REASON_QUIET])
          seen[CP_REFUSED_QUIET_ONE_WAVELENGTH] = 1;
        if (shadow.quiet_wavelength[q] != shadow.quiet_wavelength[p] && !refused)
          seen[CP_QUIET_OVERLAP_TWO_WAVELENGTHS] = 1;
      end
    if (!refused)
      for (int o = 0; o < ONUS; o++) begin
        int rise, shorter;
        if (shadow.onu_wavelength[o] == active.onu_wavelength[o]) continue;
        rise = shadow.eqd(o) - active.eqd(o);
        if (rise < 0) rise = 0;
        shorter = (shadow.fl < active.fl) ? shadow.fl : active.fl;
        if (shadow.onu_tune[o] + rise == shorter) seen[CP_TUNING_AT_LIMIT] = 1;
      end
  endfunction

  // EVENTS
  always @(negedge clk) begin
    logic [EVENTS-1:0] seen;
    seen = '0;

    if (!rst_n) begin
      clear();
      take_snapshot();
    end else begin
      // Drops of the messages that moved at the last edge
      if (adv_message_moving) begin
        if (grown(CNT_IDLE_DROP) > 0) seen[CP_DROP_ADV_IDLE] = 1;
        if (grown(CNT_ADV_MALFORMED) > 0) seen[CP_DROP_ADV_MALFORMED] = 1;
        if (grown(CNT_ADV_UNKNOWN) > 0) seen[CP_DROP_ADV_UNKNOWN] = 1;
        if (grown(CNT_ADV_ONU_MISMATCH) > 0) seen[CP_DROP_ADV_ONU_MISMATCH] = 1;
        if (grown(CNT_ADV_ONU_INACTIVE) > 0) seen[CP_DROP_ADV_ONU_INACTIVE] = 1;
        if (grown(CNT_ADV_OUT_OF_WINDOW) > 0) seen[CP_DROP_ADV_OUT_OF_WINDOW] = 1;
        if (grown(CNT_ADV_BANK_FULL) > 0) seen[CP_DROP_ADV_BANK_FULL] = 1;
        if (grown(CNT_ADV_LATE) > 0 && adv_message.size() == 2 &&
            report_offset(adv_message[0], int'(adv_message[1][55:48])) <= 0)
          seen[CP_REPORT_AFTER_RECORDS_OUT] = 1;
      end
      if (sts_message_moving) begin
        bit [3:0] kind;
        kind = sts_message[0][63:60];
        if (grown(CNT_IDLE_DROP) > (adv_message_moving ? 1 : 0)) seen[CP_DROP_STS_IDLE] = 1;
        if (grown(CNT_STS_MALFORMED) > 0) begin
          if (kind == TYPE_OUTCOME) seen[CP_DROP_OUT_MALFORMED] = 1;
          else seen[CP_DROP_STS_MALFORMED] = 1;
        end
        if (grown(CNT_STS_UNKNOWN) > 0) seen[CP_DROP_STS_UNKNOWN] = 1;
        if (grown(CNT_STS_STALE) > 0) seen[CP_DROP_STS_STALE] = 1;
        if (grown(CNT_OUT_DUPLICATE) > 0) seen[CP_DROP_OUT_DUPLICATE] = 1;
        if (grown(CNT_OUT_STALE) > 0) seen[CP_DROP_OUT_STALE] = 1;
        if (grown(CNT_OUT_UNKNOWN) > 0) seen[CP_DROP_OUT_UNKNOWN] = 1;
        if (grown(CNT_STS_WRONG_PORT) > 0) begin
          if (kind == TYPE_OUTCOME) seen[CP_WRONG_PORT_OUTCOME] = 1;
          else seen[CP_WRONG_PORT_STATUS] = 1;
        end
        // A missing outcome from the receivers of a cut port, taken by the
        // ledger
        if (kind == TYPE_OUTCOME && sts_message.size() == 2 && !sts_message[1][32] &&
            tb_dsc_top.receiver.cut[sts_message[0][STS_PORT_BIT]] &&
            grown(CNT_STS_WRONG_PORT) == 0 && grown(CNT_STS_MALFORMED) == 0 &&
            grown(CNT_IDLE_DROP) == 0 && grown(CNT_OUT_DUPLICATE) == 0 &&
            grown(CNT_OUT_STALE) == 0 && grown(CNT_OUT_UNKNOWN) == 0)
          seen[CP_CUT_MISSING_OUTCOME] = 1;
        if (kind == TYPE_STATUS && sts_message.size() == 2 && grown(CNT_STS_MALFORMED) == 0 &&
            grown(CNT_STS_UNKNOWN) == 0 && grown(CNT_STS_STALE) == 0 &&
            grown(CNT_IDLE_DROP) == 0 && status_with_later_grants(sts_message[0]))
          seen[CP_STATUS_LATER_GRANTS] = 1;
      end

      // Strobes
      if (grown(CNT_RESYNC) > 0) begin
        int distance;
        distance = frame_diff(tb_dsc_top.scoreboard.model.current_frame, frame_before);
        if (distance > 1) seen[CP_RESYNC_SKIP] = 1;
        else if (distance == 0) seen[CP_RESYNC_REPEAT] = 1;
        else if (distance < 0) seen[CP_RESYNC_BACK] = 1;
      end

      // Switches while running
      if (tb_dsc_top.scoreboard.model.epoch != epoch_before && running_before &&
          tb_dsc_top.scoreboard.model.running && config_before != null) begin
        if (in_flight_before >= 8) seen[CP_COMMIT_EIGHT_FRAMES_IN_FLIGHT] = 1;
        if (max_delay_onu_dropped(config_before, tb_dsc_top.scoreboard.model.active))
          seen[CP_MAX_EQD_ONU_DEACTIVATED] = 1;
        if (delays_changed(config_before, tb_dsc_top.scoreboard.model.active)) begin
          eqd_epoch_valid = 1;
          eqd_epoch = tb_dsc_top.scoreboard.model.epoch;
        end
      end

      // Builds
      if (tb_dsc_top.scoreboard.model.collision_cuts != cuts_before) seen[CP_COLLISION_CUT] = 1;
      if (tb_dsc_top.scoreboard.model.collision_drops != drops_before) seen[CP_COLLISION_DROP] = 1;
      if (tb_dsc_top.scoreboard.model.frame_end_caps != caps_before)
        seen[CP_SLOT_CROSSES_FRAME_END] = 1;
      if (tb_dsc_top.scoreboard.model.regrant_limits != limits_before) seen[CP_REGRANT_BOUND] = 1;

      // Lists given to the scoreboard
      if (tb_dsc_top.scoreboard.model_strobes != strobes_before) list_open_at_strobe = list_open;
      if (tb_dsc_top.scoreboard.model_strobes != strobes_before && collision_after_delay_change())
        seen[CP_EQD_CHANGE_COLLISION] = 1;
      if (grown(CNT_RESYNC) > 0) resync_since_build = 1;
      if (tb_dsc_top.scoreboard.model.latest_build != null &&
          tb_dsc_top.scoreboard.model.latest_build != build_before) begin
        build_seen(tb_dsc_top.scoreboard.model.latest_build, config_before, seen);
        resync_since_build = 0;
      end
      if (commit_written) commit_seen(seen);

      // Port switches and forced commands
      if (tb_dsc_top.scoreboard.model.switches != switches_before) begin
        case (tb_dsc_top.scoreboard.model.last_cause)
          2'd1: seen[CP_SWITCH_AUTOMATIC] = 1;
          2'd2: seen[CP_SWITCH_FORCED] = 1;
          2'd3: begin
            // Both causes at one start still make exactly one switch
            if (tb_dsc_top.scoreboard.model.switches == switches_before + 1 &&
                config_before != null &&
                tb_dsc_top.scoreboard.model.active.port != config_before.port)
              seen[CP_SWITCH_BOTH] = 1;
          end
          default: ;
        endcase
        if (in_flight_before >= LOOKAHEAD) seen[CP_SWITCH_FRAMES_IN_FLIGHT] = 1;
      end
      if (force_written) begin
        if (tb_dsc_top.scoreboard.model.force_refused && grown(CNT_COMMIT_REFUSED) > 0)
          seen[CP_FORCE_REFUSED] = 1;
        else if (force_pending_before && tb_dsc_top.scoreboard.model.force_pending)
          seen[CP_FORCE_REPLACED] = 1;
      end
      // A command naming the active port taken at a build start that the
      // automatic rule switches
      if (tb_dsc_top.scoreboard.model.switches != switches_before && force_pending_before &&
          !tb_dsc_top.scoreboard.model.force_pending &&
          tb_dsc_top.scoreboard.model.last_cause == 2'd1)
        seen[CP_FORCE_ACTIVE_PORT] = 1;
      // A delay rise without a move, by the port switch or by a commit alone
      if (tb_dsc_top.scoreboard.model.rise_blackouts != rise_blackouts_before) begin
        if (tb_dsc_top.scoreboard.model.switches != switches_before)
          seen[CP_RISE_BLACKOUT_SWITCH] = 1;
        else if (tb_dsc_top.scoreboard.model.epoch != epoch_before)
          seen[CP_RISE_BLACKOUT_COMMIT] = 1;
      end

      take_snapshot();

      // Messages moving at the next edge
      adv_message_moving = 0;
      sts_message_moving = 0;
      if (adv_tvalid && adv_tready) begin
        adv_beats.push_back(adv_tdata);
        if (adv_tlast) begin
          adv_message = adv_beats;
          adv_message_moving = 1;
          adv_beats.delete();
        end
      end
      if (sts_tvalid && sts_tready) begin
        sts_beats.push_back(sts_tdata);
        if (sts_tlast) begin
          sts_message = sts_beats;
          sts_message_moving = 1;
          sts_beats.delete();
        end
      end

      // Record beats moving at the next edge
      if (rec_tvalid && rec_tready) begin
        if (rec_second_beat) begin
          bit [7:0] flags;
          flags = rec_tdata[63:56];
          if (flags[FLAG_PINNED]) seen[CP_FLAG_PINNED] = 1;
          if (flags[FLAG_FIRST]) seen[CP_FLAG_FIRST] = 1;
          if (flags[FLAG_STATUS_REQUEST]) seen[CP_FLAG_STATUS_REQUEST] = 1;
          if (flags[FLAG_QUIET]) seen[CP_FLAG_QUIET] = 1;
          if (flags[FLAG_REPEAT]) seen[CP_FLAG_REPEAT] = 1;
          if (flags[FLAG_COLLISION]) seen[CP_FLAG_COLLISION] = 1;
          if (flags[FLAG_EMPTY]) seen[CP_FLAG_EMPTY] = 1;
          if (flags[FLAG_MISS]) seen[CP_FLAG_MISS] = 1;
          if (flags[FLAG_MISS] && flags[FLAG_REPEAT]) seen[CP_MISS_REPEAT] = 1;
          if (flags[FLAG_MISS] && flags[FLAG_EMPTY]) seen[CP_MISS_EMPTY] = 1;
          if (flags[FLAG_QUIET] && flags[FLAG_COLLISION]) seen[CP_COLLISION_QUIET] = 1;
        end
        rec_second_beat = rec_tlast ? 1'b0 : !rec_second_beat;
      end

      // Commit writes and load report reads at the next edge
      commit_written = apb_psel && apb_penable && apb_pready && apb_pwrite &&
          apb_paddr == REG_COMMIT && !apb_pslverr;
      force_written = apb_psel && apb_penable && apb_pready && apb_pwrite &&
          apb_paddr == REG_FORCE && !apb_pslverr;
      if (apb_psel && apb_penable && apb_pready && !apb_pwrite && !apb_pslverr &&
          apb_paddr >= TABLE_LOAD && apb_paddr <= REG_LOAD_FRAME && apb_prdata != 0)
        seen[CP_LOAD_REPORT_READ] = 1;

      // Lists at the port
      if (rec_tvalid && rec_tready && rec_tlast && rec_tdest === 1'b1) seen[CP_LIST_ON_PORT1] = 1;
      if (rec_tvalid) list_open = 1;
      if (rec_tvalid && rec_tready && rec_tlast) list_open = 0;

      // Error counters read back, against the last read of each
      if (apb_psel && apb_penable && apb_pready && !apb_pslverr) begin
        int k;
        k = (int'(apb_paddr) - int'(REG_COUNTER_BASE)) / 4;
        if (!apb_pwrite && apb_paddr >= REG_COUNTER_BASE && k < COUNTERS) begin
          if (apb_prdata > counter_read[k]) seen[CP_COUNT_ADV_MALFORMED+k] = 1;
          counter_read[k] = apb_prdata;
        end
        if (apb_pwrite && apb_paddr == REG_CTRL && apb_pstrb[0] && apb_pwdata[CTRL_CLEAR_COUNTERS])
          foreach (counter_read[c]) counter_read[c] = 0;
      end
    end

    hit <= seen;
  end

  // COVER POINTS
  cp_commit_eight_frames_in_flight: cover property (@(posedge clk) hit[CP_COMMIT_EIGHT_FRAMES_IN_FLIGHT])
    covered[CP_COMMIT_EIGHT_FRAMES_IN_FLIGHT]++;
  cp_report_after_records_out: cover property (@(posedge clk) hit[CP_REPORT_AFTER_RECORDS_OUT])
    covered[CP_REPORT_AFTER_RECORDS_OUT]++;
  cp_slot_crosses_frame_end: cover property (@(posedge clk) hit[CP_SLOT_CROSSES_FRAME_END])
    covered[CP_SLOT_CROSSES_FRAME_END]++;
  cp_max_eqd_onu_deactivated: cover property (@(posedge clk) hit[CP_MAX_EQD_ONU_DEACTIVATED])
    covered[CP_MAX_EQD_ONU_DEACTIVATED]++;
  cp_eqd_change_collision: cover property (@(posedge clk) hit[CP_EQD_CHANGE_COLLISION])
    covered[CP_EQD_CHANGE_COLLISION]++;

  cp_flag_pinned: cover property (@(posedge clk) hit[CP_FLAG_PINNED])
    covered[CP_FLAG_PINNED]++;
  cp_flag_first: cover property (@(posedge clk) hit[CP_FLAG_FIRST])
    covered[CP_FLAG_FIRST]++;
  cp_flag_status_request: cover property (@(posedge clk) hit[CP_FLAG_STATUS_REQUEST])
    covered[CP_FLAG_STATUS_REQUEST]++;
  cp_flag_quiet: cover property (@(posedge clk) hit[CP_FLAG_QUIET])
    covered[CP_FLAG_QUIET]++;
  cp_flag_repeat: cover property (@(posedge clk) hit[CP_FLAG_REPEAT])
    covered[CP_FLAG_REPEAT]++;
  cp_flag_collision: cover property (@(posedge clk) hit[CP_FLAG_COLLISION])
    covered[CP_FLAG_COLLISION]++;
  cp_flag_empty: cover property (@(posedge clk) hit[CP_FLAG_EMPTY])
    covered[CP_FLAG_EMPTY]++;
  cp_flag_miss: cover property (@(posedge clk) hit[CP_FLAG_MISS])
    covered[CP_FLAG_MISS]++;

  cp_count_adv_malformed: cover property (@(posedge clk) hit[CP_COUNT_ADV_MALFORMED])
    covered[CP_COUNT_ADV_MALFORMED]++;
  cp_count_adv_unknown: cover property (@(posedge clk) hit[CP_COUNT_ADV_UNKNOWN])
    covered[CP_COUNT_ADV_UNKNOWN]++;
  cp_count_adv_onu_mismatch: cover property (@(posedge clk) hit[CP_COUNT_ADV_ONU_MISMATCH])
    covered[CP_COUNT_ADV_ONU_MISMATCH]++;
  cp_count_adv_onu_inactive: cover property (@(posedge clk) hit[CP_COUNT_ADV_ONU_INACTIVE])
    covered[CP_COUNT_ADV_ONU_INACTIVE]++;
  cp_count_adv_out_of_window: cover property (@(posedge clk) hit[CP_COUNT_ADV_OUT_OF_WINDOW])
    covered[CP_COUNT_ADV_OUT_OF_WINDOW]++;
  cp_count_adv_late: cover property (@(posedge clk) hit[CP_COUNT_ADV_LATE])
    covered[CP_COUNT_ADV_LATE]++;
  cp_count_adv_bank_full: cover property (@(posedge clk) hit[CP_COUNT_ADV_BANK_FULL])
    covered[CP_COUNT_ADV_BANK_FULL]++;
  cp_count_sts_malformed: cover property (@(posedge clk) hit[CP_COUNT_STS_MALFORMED])
    covered[CP_COUNT_STS_MALFORMED]++;
  cp_count_sts_unknown: cover property (@(posedge clk) hit[CP_COUNT_STS_UNKNOWN])
    covered[CP_COUNT_STS_UNKNOWN]++;
  cp_count_sts_stale: cover property (@(posedge clk) hit[CP_COUNT_STS_STALE])
    covered[CP_COUNT_STS_STALE]++;
  cp_count_out_duplicate: cover property (@(posedge clk) hit[CP_COUNT_OUT_DUPLICATE])
    covered[CP_COUNT_OUT_DUPLICATE]++;
  cp_count_out_stale: cover property (@(posedge clk) hit[CP_COUNT_OUT_STALE])
    covered[CP_COUNT_OUT_STALE]++;
  cp_count_out_unknown: cover property (@(posedge clk) hit[CP_COUNT_OUT_UNKNOWN])
    covered[CP_COUNT_OUT_UNKNOWN]++;
  cp_count_out_timeout: cover property (@(posedge clk) hit[CP_COUNT_OUT_TIMEOUT])
    covered[CP_COUNT_OUT_TIMEOUT]++;
  cp_count_collision: cover property (@(posedge clk) hit[CP_COUNT_COLLISION])
    covered[CP_COUNT_COLLISION]++;
  cp_count_deadline_miss: cover property (@(posedge clk) hit[CP_COUNT_DEADLINE_MISS])
    covered[CP_COUNT_DEADLINE_MISS]++;
  cp_count_record_cap: cover property (@(posedge clk) hit[CP_COUNT_RECORD_CAP])
    covered[CP_COUNT_RECORD_CAP]++;
  cp_count_commit_refused: cover property (@(posedge clk) hit[CP_COUNT_COMMIT_REFUSED])
    covered[CP_COUNT_COMMIT_REFUSED]++;
  cp_count_resync: cover property (@(posedge clk) hit[CP_COUNT_RESYNC])
    covered[CP_COUNT_RESYNC]++;
  cp_count_tod_alarm: cover property (@(posedge clk) hit[CP_COUNT_TOD_ALARM])
    covered[CP_COUNT_TOD_ALARM]++;
  cp_count_idle_drop: cover property (@(posedge clk) hit[CP_COUNT_IDLE_DROP])
    covered[CP_COUNT_IDLE_DROP]++;
  cp_count_strobe_early: cover property (@(posedge clk) hit[CP_COUNT_STROBE_EARLY])
    covered[CP_COUNT_STROBE_EARLY]++;
  cp_count_flushed_reports: cover property (@(posedge clk) hit[CP_COUNT_FLUSHED_REPORTS])
    covered[CP_COUNT_FLUSHED_REPORTS]++;
  cp_count_blackout_drop: cover property (@(posedge clk) hit[CP_COUNT_BLACKOUT_DROP])
    covered[CP_COUNT_BLACKOUT_DROP]++;
  cp_count_sts_wrong_port: cover property (@(posedge clk) hit[CP_COUNT_STS_WRONG_PORT])
    covered[CP_COUNT_STS_WRONG_PORT]++;
  cp_count_switch: cover property (@(posedge clk) hit[CP_COUNT_SWITCH])
    covered[CP_COUNT_SWITCH]++;

  cp_drop_adv_idle: cover property (@(posedge clk) hit[CP_DROP_ADV_IDLE])
    covered[CP_DROP_ADV_IDLE]++;
  cp_drop_adv_malformed: cover property (@(posedge clk) hit[CP_DROP_ADV_MALFORMED])
    covered[CP_DROP_ADV_MALFORMED]++;
  cp_drop_adv_unknown: cover property (@(posedge clk) hit[CP_DROP_ADV_UNKNOWN])
    covered[CP_DROP_ADV_UNKNOWN]++;
  cp_drop_adv_onu_mismatch: cover property (@(posedge clk) hit[CP_DROP_ADV_ONU_MISMATCH])
    covered[CP_DROP_ADV_ONU_MISMATCH]++;
  cp_drop_adv_onu_inactive: cover property (@(posedge clk) hit[CP_DROP_ADV_ONU_INACTIVE])
    covered[CP_DROP_ADV_ONU_INACTIVE]++;
  cp_drop_adv_out_of_window: cover property (@(posedge clk) hit[CP_DROP_ADV_OUT_OF_WINDOW])
    covered[CP_DROP_ADV_OUT_OF_WINDOW]++;
  cp_drop_adv_bank_full: cover property (@(posedge clk) hit[CP_DROP_ADV_BANK_FULL])
    covered[CP_DROP_ADV_BANK_FULL]++;
  cp_drop_sts_idle: cover property (@(posedge clk) hit[CP_DROP_STS_IDLE])
    covered[CP_DROP_STS_IDLE]++;
  cp_drop_sts_malformed: cover property (@(posedge clk) hit[CP_DROP_STS_MALFORMED])
    covered[CP_DROP_STS_MALFORMED]++;
  cp_drop_out_malformed: cover property (@(posedge clk) hit[CP_DROP_OUT_MALFORMED])
    covered[CP_DROP_OUT_MALFORMED]++;
  cp_drop_sts_unknown: cover property (@(posedge clk) hit[CP_DROP_STS_UNKNOWN])
    covered[CP_DROP_STS_UNKNOWN]++;
  cp_drop_sts_stale: cover property (@(posedge clk) hit[CP_DROP_STS_STALE])
    covered[CP_DROP_STS_STALE]++;
  cp_drop_out_duplicate: cover property (@(posedge clk) hit[CP_DROP_OUT_DUPLICATE])
    covered[CP_DROP_OUT_DUPLICATE]++;
  cp_drop_out_stale: cover property (@(posedge clk) hit[CP_DROP_OUT_STALE])
    covered[CP_DROP_OUT_STALE]++;
  cp_drop_out_unknown: cover property (@(posedge clk) hit[CP_DROP_OUT_UNKNOWN])
    covered[CP_DROP_OUT_UNKNOWN]++;

  cp_miss_repeat: cover property (@(posedge clk) hit[CP_MISS_REPEAT])
    covered[CP_MISS_REPEAT]++;
  cp_miss_empty: cover property (@(posedge clk) hit[CP_MISS_EMPTY])
    covered[CP_MISS_EMPTY]++;
  cp_resync_skip: cover property (@(posedge clk) hit[CP_RESYNC_SKIP])
    covered[CP_RESYNC_SKIP]++;
  cp_resync_repeat: cover property (@(posedge clk) hit[CP_RESYNC_REPEAT])
    covered[CP_RESYNC_REPEAT]++;
  cp_resync_back: cover property (@(posedge clk) hit[CP_RESYNC_BACK])
    covered[CP_RESYNC_BACK]++;
  cp_collision_cut: cover property (@(posedge clk) hit[CP_COLLISION_CUT])
    covered[CP_COLLISION_CUT]++;
  cp_collision_drop: cover property (@(posedge clk) hit[CP_COLLISION_DROP])
    covered[CP_COLLISION_DROP]++;
  cp_collision_quiet: cover property (@(posedge clk) hit[CP_COLLISION_QUIET])
    covered[CP_COLLISION_QUIET]++;
  cp_regrant_bound: cover property (@(posedge clk) hit[CP_REGRANT_BOUND])
    covered[CP_REGRANT_BOUND]++;
  cp_status_later_grants: cover property (@(posedge clk) hit[CP_STATUS_LATER_GRANTS])
    covered[CP_STATUS_LATER_GRANTS]++;

  cp_move: cover property (@(posedge clk) hit[CP_MOVE])
    covered[CP_MOVE]++;
  cp_move_old_burst_at_fl: cover property (@(posedge clk) hit[CP_MOVE_OLD_BURST_AT_FL])
    covered[CP_MOVE_OLD_BURST_AT_FL]++;
  cp_move_tune_full_frame: cover property (@(posedge clk) hit[CP_MOVE_TUNE_FULL_FRAME])
    covered[CP_MOVE_TUNE_FULL_FRAME]++;
  cp_move_slot_across_blackout: cover property (@(posedge clk) hit[CP_MOVE_SLOT_ACROSS_BLACKOUT])
    covered[CP_MOVE_SLOT_ACROSS_BLACKOUT]++;
  cp_move_after_repeat: cover property (@(posedge clk) hit[CP_MOVE_AFTER_REPEAT])
    covered[CP_MOVE_AFTER_REPEAT]++;
  cp_move_after_resync: cover property (@(posedge clk) hit[CP_MOVE_AFTER_RESYNC])
    covered[CP_MOVE_AFTER_RESYNC]++;
  cp_move_back_in_blackout: cover property (@(posedge clk) hit[CP_MOVE_BACK_IN_BLACKOUT])
    covered[CP_MOVE_BACK_IN_BLACKOUT]++;
  cp_move_delay_rise: cover property (@(posedge clk) hit[CP_MOVE_DELAY_RISE])
    covered[CP_MOVE_DELAY_RISE]++;
  cp_move_frame_length: cover property (@(posedge clk) hit[CP_MOVE_FRAME_LENGTH])
    covered[CP_MOVE_FRAME_LENGTH]++;
  cp_move_reactivate: cover property (@(posedge clk) hit[CP_MOVE_REACTIVATE])
    covered[CP_MOVE_REACTIVATE]++;
  cp_move_deactivate: cover property (@(posedge clk) hit[CP_MOVE_DEACTIVATE])
    covered[CP_MOVE_DEACTIVATE]++;
  cp_move_collision: cover property (@(posedge clk) hit[CP_MOVE_COLLISION])
    covered[CP_MOVE_COLLISION]++;
  cp_blackout_beside_pinned: cover property (@(posedge clk) hit[CP_BLACKOUT_BESIDE_PINNED])
    covered[CP_BLACKOUT_BESIDE_PINNED]++;
  cp_move_bytes_after_blackout: cover property (@(posedge clk) hit[CP_MOVE_BYTES_AFTER_BLACKOUT])
    covered[CP_MOVE_BYTES_AFTER_BLACKOUT]++;
  cp_move_list_streaming: cover property (@(posedge clk) hit[CP_MOVE_LIST_STREAMING])
    covered[CP_MOVE_LIST_STREAMING]++;
  cp_quiet_beside_grant: cover property (@(posedge clk) hit[CP_QUIET_BESIDE_GRANT])
    covered[CP_QUIET_BESIDE_GRANT]++;
  cp_cap_rotates: cover property (@(posedge clk) hit[CP_CAP_ROTATES])
    covered[CP_CAP_ROTATES]++;
  cp_refused_onu_wavelength: cover property (@(posedge clk) hit[CP_REFUSED_ONU_WAVELENGTH])
    covered[CP_REFUSED_ONU_WAVELENGTH]++;
  cp_refused_quiet_one_wavelength: cover property (@(posedge clk) hit[CP_REFUSED_QUIET_ONE_WAVELENGTH])
    covered[CP_REFUSED_QUIET_ONE_WAVELENGTH]++;
  cp_quiet_overlap_two_wavelengths: cover property (@(posedge clk) hit[CP_QUIET_OVERLAP_TWO_WAVELENGTHS])
    covered[CP_QUIET_OVERLAP_TWO_WAVELENGTHS]++;
  cp_refused_tuning: cover property (@(posedge clk) hit[CP_REFUSED_TUNING])
    covered[CP_REFUSED_TUNING]++;
  cp_tuning_at_limit: cover property (@(posedge clk) hit[CP_TUNING_AT_LIMIT])
    covered[CP_TUNING_AT_LIMIT]++;
  cp_load_report_read: cover property (@(posedge clk) hit[CP_LOAD_REPORT_READ])
    covered[CP_LOAD_REPORT_READ]++;

  cp_switch_automatic: cover property (@(posedge clk) hit[CP_SWITCH_AUTOMATIC])
    covered[CP_SWITCH_AUTOMATIC]++;
  cp_switch_forced: cover property (@(posedge clk) hit[CP_SWITCH_FORCED])
    covered[CP_SWITCH_FORCED]++;
  cp_switch_both: cover property (@(posedge clk) hit[CP_SWITCH_BOTH])
    covered[CP_SWITCH_BOTH]++;
  cp_switch_frames_in_flight: cover property (@(posedge clk) hit[CP_SWITCH_FRAMES_IN_FLIGHT])
    covered[CP_SWITCH_FRAMES_IN_FLIGHT]++;
  cp_force_refused: cover property (@(posedge clk) hit[CP_FORCE_REFUSED])
    covered[CP_FORCE_REFUSED]++;
  cp_force_replaced: cover property (@(posedge clk) hit[CP_FORCE_REPLACED])
    covered[CP_FORCE_REPLACED]++;
  cp_force_active_port: cover property (@(posedge clk) hit[CP_FORCE_ACTIVE_PORT])
    covered[CP_FORCE_ACTIVE_PORT]++;
  cp_rise_blackout_switch: cover property (@(posedge clk) hit[CP_RISE_BLACKOUT_SWITCH])
    covered[CP_RISE_BLACKOUT_SWITCH]++;
  cp_rise_blackout_commit: cover property (@(posedge clk) hit[CP_RISE_BLACKOUT_COMMIT])
    covered[CP_RISE_BLACKOUT_COMMIT]++;
  cp_wrong_port_status: cover property (@(posedge clk) hit[CP_WRONG_PORT_STATUS])
    covered[CP_WRONG_PORT_STATUS]++;
  cp_wrong_port_outcome: cover property (@(posedge clk) hit[CP_WRONG_PORT_OUTCOME])
    covered[CP_WRONG_PORT_OUTCOME]++;
  cp_cut_missing_outcome: cover property (@(posedge clk) hit[CP_CUT_MISSING_OUTCOME])
    covered[CP_CUT_MISSING_OUTCOME]++;
  cp_list_on_port1: cover property (@(posedge clk) hit[CP_LIST_ON_PORT1])
    covered[CP_LIST_ON_PORT1]++;

  // HIT REPORT
  // Every count goes to the cover log. The printout comes after the verdict,
  // so only on request (+cover_report).
  `include "dsc_cover_log.svh"

  final begin
    for (int e = 0; e < EVENTS; e++) begin
      event_e name;
      name = event_e'(e);
      cover_log(name.name().tolower(), covered[e]);
      if ($test$plusargs("cover_report")) $display("cover %s %0d", name.name().tolower(), covered[e]);
    end
  end

endmodule
