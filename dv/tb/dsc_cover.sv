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
    input logic        rec_tlast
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
    EVENTS
  } event_e;

  logic [EVENTS-1:0] hit;
  int unsigned hits[EVENTS];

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
  bit eqd_epoch_valid;
  bit [15:0] eqd_epoch;

  // Messages moving at the next edge, which the model takes at that edge
  bit adv_message_moving;
  bit sts_message_moving;
  bit [63:0] adv_beats[$];
  bit [63:0] sts_beats[$];
  bit [63:0] adv_message[$];
  bit [63:0] sts_message[$];
  bit rec_second_beat;
  bit [31:0] counter_read[COUNTERS];

  initial begin
    hit = '0;
    foreach (hits[e]) hits[e] = 0;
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
    eqd_epoch_valid = 0;
    eqd_epoch = 0;
    adv_message_moving = 0;
    sts_message_moving = 0;
    adv_beats.delete();
    sts_beats.delete();
    rec_second_beat = 0;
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
      if (tb_dsc_top.scoreboard.model_strobes != strobes_before && collision_after_delay_change())
        seen[CP_EQD_CHANGE_COLLISION] = 1;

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

    for (int e = 0; e < EVENTS; e++) if (seen[e]) hits[e]++;
    hit <= seen;
  end

  // COVER POINTS
  cp_commit_eight_frames_in_flight: cover property (@(posedge clk) hit[CP_COMMIT_EIGHT_FRAMES_IN_FLIGHT]);
  cp_report_after_records_out: cover property (@(posedge clk) hit[CP_REPORT_AFTER_RECORDS_OUT]);
  cp_slot_crosses_frame_end: cover property (@(posedge clk) hit[CP_SLOT_CROSSES_FRAME_END]);
  cp_max_eqd_onu_deactivated: cover property (@(posedge clk) hit[CP_MAX_EQD_ONU_DEACTIVATED]);
  cp_eqd_change_collision: cover property (@(posedge clk) hit[CP_EQD_CHANGE_COLLISION]);

  cp_flag_pinned: cover property (@(posedge clk) hit[CP_FLAG_PINNED]);
  cp_flag_first: cover property (@(posedge clk) hit[CP_FLAG_FIRST]);
  cp_flag_status_request: cover property (@(posedge clk) hit[CP_FLAG_STATUS_REQUEST]);
  cp_flag_quiet: cover property (@(posedge clk) hit[CP_FLAG_QUIET]);
  cp_flag_repeat: cover property (@(posedge clk) hit[CP_FLAG_REPEAT]);
  cp_flag_collision: cover property (@(posedge clk) hit[CP_FLAG_COLLISION]);
  cp_flag_empty: cover property (@(posedge clk) hit[CP_FLAG_EMPTY]);
  cp_flag_miss: cover property (@(posedge clk) hit[CP_FLAG_MISS]);

  cp_count_adv_malformed: cover property (@(posedge clk) hit[CP_COUNT_ADV_MALFORMED]);
  cp_count_adv_unknown: cover property (@(posedge clk) hit[CP_COUNT_ADV_UNKNOWN]);
  cp_count_adv_onu_mismatch: cover property (@(posedge clk) hit[CP_COUNT_ADV_ONU_MISMATCH]);
  cp_count_adv_onu_inactive: cover property (@(posedge clk) hit[CP_COUNT_ADV_ONU_INACTIVE]);
  cp_count_adv_out_of_window: cover property (@(posedge clk) hit[CP_COUNT_ADV_OUT_OF_WINDOW]);
  cp_count_adv_late: cover property (@(posedge clk) hit[CP_COUNT_ADV_LATE]);
  cp_count_adv_bank_full: cover property (@(posedge clk) hit[CP_COUNT_ADV_BANK_FULL]);
  cp_count_sts_malformed: cover property (@(posedge clk) hit[CP_COUNT_STS_MALFORMED]);
  cp_count_sts_unknown: cover property (@(posedge clk) hit[CP_COUNT_STS_UNKNOWN]);
  cp_count_sts_stale: cover property (@(posedge clk) hit[CP_COUNT_STS_STALE]);
  cp_count_out_duplicate: cover property (@(posedge clk) hit[CP_COUNT_OUT_DUPLICATE]);
  cp_count_out_stale: cover property (@(posedge clk) hit[CP_COUNT_OUT_STALE]);
  cp_count_out_unknown: cover property (@(posedge clk) hit[CP_COUNT_OUT_UNKNOWN]);
  cp_count_out_timeout: cover property (@(posedge clk) hit[CP_COUNT_OUT_TIMEOUT]);
  cp_count_collision: cover property (@(posedge clk) hit[CP_COUNT_COLLISION]);
  cp_count_deadline_miss: cover property (@(posedge clk) hit[CP_COUNT_DEADLINE_MISS]);
  cp_count_record_cap: cover property (@(posedge clk) hit[CP_COUNT_RECORD_CAP]);
  cp_count_commit_refused: cover property (@(posedge clk) hit[CP_COUNT_COMMIT_REFUSED]);
  cp_count_resync: cover property (@(posedge clk) hit[CP_COUNT_RESYNC]);
  cp_count_tod_alarm: cover property (@(posedge clk) hit[CP_COUNT_TOD_ALARM]);
  cp_count_idle_drop: cover property (@(posedge clk) hit[CP_COUNT_IDLE_DROP]);
  cp_count_strobe_early: cover property (@(posedge clk) hit[CP_COUNT_STROBE_EARLY]);
  cp_count_flushed_reports: cover property (@(posedge clk) hit[CP_COUNT_FLUSHED_REPORTS]);

  cp_drop_adv_idle: cover property (@(posedge clk) hit[CP_DROP_ADV_IDLE]);
  cp_drop_adv_malformed: cover property (@(posedge clk) hit[CP_DROP_ADV_MALFORMED]);
  cp_drop_adv_unknown: cover property (@(posedge clk) hit[CP_DROP_ADV_UNKNOWN]);
  cp_drop_adv_onu_mismatch: cover property (@(posedge clk) hit[CP_DROP_ADV_ONU_MISMATCH]);
  cp_drop_adv_onu_inactive: cover property (@(posedge clk) hit[CP_DROP_ADV_ONU_INACTIVE]);
  cp_drop_adv_out_of_window: cover property (@(posedge clk) hit[CP_DROP_ADV_OUT_OF_WINDOW]);
  cp_drop_adv_bank_full: cover property (@(posedge clk) hit[CP_DROP_ADV_BANK_FULL]);
  cp_drop_sts_idle: cover property (@(posedge clk) hit[CP_DROP_STS_IDLE]);
  cp_drop_sts_malformed: cover property (@(posedge clk) hit[CP_DROP_STS_MALFORMED]);
  cp_drop_out_malformed: cover property (@(posedge clk) hit[CP_DROP_OUT_MALFORMED]);
  cp_drop_sts_unknown: cover property (@(posedge clk) hit[CP_DROP_STS_UNKNOWN]);
  cp_drop_sts_stale: cover property (@(posedge clk) hit[CP_DROP_STS_STALE]);
  cp_drop_out_duplicate: cover property (@(posedge clk) hit[CP_DROP_OUT_DUPLICATE]);
  cp_drop_out_stale: cover property (@(posedge clk) hit[CP_DROP_OUT_STALE]);
  cp_drop_out_unknown: cover property (@(posedge clk) hit[CP_DROP_OUT_UNKNOWN]);

  cp_miss_repeat: cover property (@(posedge clk) hit[CP_MISS_REPEAT]);
  cp_miss_empty: cover property (@(posedge clk) hit[CP_MISS_EMPTY]);
  cp_resync_skip: cover property (@(posedge clk) hit[CP_RESYNC_SKIP]);
  cp_resync_repeat: cover property (@(posedge clk) hit[CP_RESYNC_REPEAT]);
  cp_resync_back: cover property (@(posedge clk) hit[CP_RESYNC_BACK]);
  cp_collision_cut: cover property (@(posedge clk) hit[CP_COLLISION_CUT]);
  cp_collision_drop: cover property (@(posedge clk) hit[CP_COLLISION_DROP]);
  cp_collision_quiet: cover property (@(posedge clk) hit[CP_COLLISION_QUIET]);
  cp_regrant_bound: cover property (@(posedge clk) hit[CP_REGRANT_BOUND]);
  cp_status_later_grants: cover property (@(posedge clk) hit[CP_STATUS_LATER_GRANTS]);

  // HIT REPORT
  // Printed after the verdict, so only on request (+cover_report).
  final begin
    if ($test$plusargs("cover_report"))
      for (int e = 0; e < EVENTS; e++) begin
        event_e name;
        name = event_e'(e);
        $display("cover %s %0d", name.name().tolower(), hits[e]);
      end
  end

endmodule
