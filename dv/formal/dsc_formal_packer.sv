module dsc_formal_packer #(
    parameter int FH_ALLOCS   = 2,
    parameter int MAX_SPLITS  = 2,
    parameter int MAX_RECORDS = 8,
    parameter int CACHE_DEPTH = 2,
    parameter int FRAME_LIMIT = 32,
    parameter int WAVELENGTHS = 1,
    parameter int ONUS        = 2   // at most 2, the harness follows ONUs by their low bit
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    build_start,
    input logic [            31:0] build_frame,
    input logic [            15:0] cfg_frame_length,
    input logic [            15:0] cfg_min_grant,
    input logic [FH_ALLOCS*16-1:0] cfg_fh_fixed_words,
    input logic [FH_ALLOCS*14-1:0] cfg_fh_alloc_id,
    input logic [            39:0] cfg_profile_overhead,
    input logic [             3:0] cfg_quiet_enable,
    input logic [            63:0] cfg_quiet_start,
    input logic [            63:0] cfg_quiet_length,
    input logic [            55:0] cfg_quiet_alloc_id,
    input logic [             7:0] cfg_quiet_wavelength,
    input logic [        ONUS-1:0] cfg_onu_moving,
    input logic [     ONUS*16-1:0] cfg_onu_tune_need,
    input logic                    s_pin_valid,
    input logic                    s_pin_end,
    input logic [             4:0] s_pin_index,
    input logic [             3:0] s_pin_slot,
    input logic [            15:0] s_pin_start,
    input logic [            15:0] s_pin_words,
    input logic [            15:0] s_pin_cap,
    input logic [            31:0] s_pin_bytes,
    input logic [             7:0] s_pin_onu,
    input logic [             1:0] s_pin_profile,
    input logic [             1:0] s_pin_wavelength,
    input logic                    s_be_valid,
    input logic                    s_be_end,
    input logic [             8:0] s_be_index,
    input logic [            13:0] s_be_alloc_id,
    input logic [             7:0] s_be_onu,
    input logic [             1:0] s_be_profile,
    input logic [            15:0] s_be_words,
    input logic                    s_be_status_request,
    input logic [             1:0] s_be_wavelength,
    input logic                    list_choice_valid,
    input logic [            31:0] list_choice_frame,
    input logic [             1:0] list_choice_source
);

  logic         init_done_packer;
  logic         build_done;
  logic         s_pin_ready;
  logic         carry_valid;
  logic [  4:0] carry_index;
  logic [ 31:0] carry_bytes;
  logic         dba_start;
  logic [WAVELENGTHS*32-1:0] dba_capacity;
  logic [WAVELENGTHS*32-1:0] load_pinned;
  logic [WAVELENGTHS*32-1:0] load_be;
  logic [WAVELENGTHS*32-1:0] load_idle;
  logic         s_be_ready;
  logic         unplaced_valid;
  logic [  8:0] unplaced_index;
  logic [ 15:0] unplaced_words;
  logic         placed_valid;
  logic [  8:0] placed_index;
  logic [ 15:0] placed_words;
  logic         scheduled_valid;
  logic [  4:0] scheduled_index;
  logic [  3:0] scheduled_slot;
  logic [ 31:0] scheduled_bytes;
  logic         record_write_valid;
  logic [127:0] record_write_data;
  logic         record_write_pinned;
  logic [ 23:0] event_packer;

  localparam int SPILL_COPIES = (FH_ALLOCS < 4) ? 1 : 4;

  logic [WAVELENGTHS-1:0] stats_build_done;

  dsc_packer #(
      .FH_ALLOCS  (FH_ALLOCS),
      .MAX_RECORDS(MAX_RECORDS),
      .MAX_SPLITS (MAX_SPLITS),
      .CACHE_DEPTH(CACHE_DEPTH),
      .ONUS       (ONUS),
      .WAVELENGTHS(WAVELENGTHS),
      .SPILL_COPIES(SPILL_COPIES)
  ) packer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done_packer    (init_done_packer),
      .build_start         ({(WAVELENGTHS + SPILL_COPIES + 5) {build_start}}),
      .build_frame         (build_frame),
      .build_done          (build_done),
      .stats_build_done    (stats_build_done),
      .cfg_frame_length    (cfg_frame_length),
      .cfg_min_grant       (cfg_min_grant),
      .cfg_fh_fixed_words  (cfg_fh_fixed_words),
      .cfg_fh_alloc_id     (cfg_fh_alloc_id),
      .cfg_profile_overhead(cfg_profile_overhead),
      .cfg_quiet_enable    (cfg_quiet_enable),
      .cfg_quiet_start     (cfg_quiet_start),
      .cfg_quiet_length    (cfg_quiet_length),
      .cfg_quiet_alloc_id  (cfg_quiet_alloc_id),
      .cfg_quiet_wavelength(cfg_quiet_wavelength),
      .cfg_onu_moving      (cfg_onu_moving),
      .cfg_onu_tune_need   (cfg_onu_tune_need),
      .s_pin_valid         (s_pin_valid),
      .s_pin_ready         (s_pin_ready),
      .s_pin_end           (s_pin_end),
      .s_pin_index         (s_pin_index),
      .s_pin_slot          (s_pin_slot),
      .s_pin_start         (s_pin_start),
      .s_pin_words         (s_pin_words),
      .s_pin_cap           (s_pin_cap),
      .s_pin_bytes         (s_pin_bytes),
      .s_pin_onu           (s_pin_onu),
      .s_pin_profile       (s_pin_profile),
      .s_pin_wavelength    (s_pin_wavelength),
      .carry_valid         (carry_valid),
      .carry_index         (carry_index),
      .carry_bytes         (carry_bytes),
      .dba_start           (dba_start),
      .dba_capacity        (dba_capacity),
      .s_be_valid          (s_be_valid),
      .s_be_ready          (s_be_ready),
      .s_be_end            (s_be_end),
      .s_be_index          (s_be_index),
      .s_be_alloc_id       (s_be_alloc_id),
      .s_be_onu            (s_be_onu),
      .s_be_profile        (s_be_profile),
      .s_be_words          (s_be_words),
      .s_be_status_request (s_be_status_request),
      .s_be_wavelength     (s_be_wavelength),
      .unplaced_valid      (unplaced_valid),
      .unplaced_index      (unplaced_index),
      .unplaced_words      (unplaced_words),
      .placed_valid        (placed_valid),
      .placed_index        (placed_index),
      .placed_words        (placed_words),
      .scheduled_valid     (scheduled_valid),
      .scheduled_index     (scheduled_index),
      .scheduled_slot      (scheduled_slot),
      .scheduled_bytes     (scheduled_bytes),
      .record_write_valid  (record_write_valid),
      .record_write_data   (record_write_data),
      .record_write_pinned (record_write_pinned),
      .list_choice_valid   (list_choice_valid),
      .list_choice_frame   (list_choice_frame),
      .list_choice_source  (list_choice_source),
      .load_pinned         (load_pinned),
      .load_be             (load_be),
      .load_idle           (load_idle),
      .event_packer        (event_packer)
  );

  // START
  logic reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  wire active = reset_seen_reg && rst_n;

  // CONFIGURATION
  function automatic logic [15:0] overhead(input logic [1:0] profile);
    overhead = {6'd0, cfg_profile_overhead[profile*10+:10]};
  endfunction

  wire [15:0] pin_overhead = overhead(s_pin_profile);
  wire [15:0] pin_fixed = cfg_fh_fixed_words[s_pin_index[0]*16+:16];
  wire [15:0] pin_bytes_words = 16'((s_pin_bytes + 32'd3) >> 2);

  // BUILD HISTORY
  logic                   building_reg;
  logic                   pin_ended_reg;
  logic                   dba_seen_reg;
  logic                   be_ended_reg;
  logic                   pin_any_reg;
  logic [           15:0] pin_start_reg;
  logic [            4:0] pin_index_reg;
  logic [  FH_ALLOCS-1:0] entry_seen_reg;
  logic [FH_ALLOCS*16-1:0] entry_next_reg;  // earliest span start of the next slot
  logic [ FH_ALLOCS*4-1:0] entry_slots_reg;
  logic [ FH_ALLOCS*8-1:0] entry_onu_reg;
  logic [ FH_ALLOCS*2-1:0] entry_profile_reg;
  logic [             1:0] pin_wavelength_reg;
  logic [          ONUS-1:0] onu_seen_reg;
  logic [        ONUS*2-1:0] onu_wavelength_reg;
  logic                    be_any_reg;
  logic [             1:0] be_group_reg;
  localparam int CFG_W = 224 + ONUS * 17;

  logic [        CFG_W-1:0] cfg_reg;

  wire pin_take = s_pin_valid && s_pin_ready;
  wire be_take = s_be_valid && s_be_ready;
  wire [CFG_W-1:0] cfg_now = {
    cfg_frame_length, cfg_min_grant, cfg_profile_overhead, cfg_quiet_enable, cfg_quiet_start,
    cfg_quiet_length, cfg_quiet_wavelength, cfg_onu_moving, cfg_onu_tune_need
  };

  // wavelength groups follow in rotating order from the frame's own
  function automatic logic [1:0] group(input logic [1:0] wavelength);
    group = 2'((wavelength - build_frame[1:0]) & 2'(WAVELENGTHS - 1));
  endfunction

  always @(posedge clk) begin
    cfg_reg <= cfg_now;
    if (!rst_n) begin
      building_reg <= 1'b0;
    end else if (build_start) begin
      building_reg   <= 1'b1;
      pin_ended_reg  <= 1'b0;
      dba_seen_reg   <= 1'b0;
      be_ended_reg   <= 1'b0;
      pin_any_reg    <= 1'b0;
      entry_seen_reg <= '0;
      entry_slots_reg <= '0;
      onu_seen_reg   <= '0;
      be_any_reg     <= 1'b0;
    end else begin
      if (build_done) building_reg <= 1'b0;
      if (dba_start) dba_seen_reg <= 1'b1;
      if (be_take && s_be_end) be_ended_reg <= 1'b1;
      if (pin_take) begin
        if (s_pin_end) begin
          pin_ended_reg <= 1'b1;
        end else begin
          pin_any_reg   <= 1'b1;
          pin_start_reg <= s_pin_start;
          pin_index_reg <= s_pin_index;
          entry_seen_reg[s_pin_index[0]] <= 1'b1;
          entry_next_reg[s_pin_index[0]*16+:16] <= s_pin_start + s_pin_cap + pin_overhead;
          entry_slots_reg[s_pin_index[0]*4+:4] <= entry_slots_reg[s_pin_index[0]*4+:4] + 4'd1;
          entry_onu_reg[s_pin_index[0]*8+:8] <= s_pin_onu;
          entry_profile_reg[s_pin_index[0]*2+:2] <= s_pin_profile;
          pin_wavelength_reg <= s_pin_wavelength;
          onu_seen_reg[s_pin_onu[0]] <= 1'b1;
          onu_wavelength_reg[s_pin_onu[0]*2+:2] <= s_pin_wavelength;
        end
      end
      if (be_take && !s_be_end) begin
        be_any_reg   <= 1'b1;
        be_group_reg <= group(s_be_wavelength);
        onu_seen_reg[s_be_onu[0]] <= 1'b1;
        onu_wavelength_reg[s_be_onu[0]*2+:2] <= s_be_wavelength;
      end
    end
  end

  logic       pin_hold_reg;
  logic [85:0] pin_data_reg;
  logic       be_hold_reg;
  logic [46:0] be_data_reg;

  wire [85:0] pin_data = {
    s_pin_end, s_pin_index, s_pin_slot, s_pin_start, s_pin_words, s_pin_cap, s_pin_bytes[15:0],
    s_pin_onu, s_pin_profile, s_pin_wavelength
  };
  wire [46:0] be_data = {
    s_be_end, s_be_index, s_be_alloc_id[0], s_be_onu, s_be_profile, s_be_words, s_be_status_request,
    s_be_wavelength, 7'd0
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      pin_hold_reg <= 1'b0;
      be_hold_reg  <= 1'b0;
    end else begin
      pin_hold_reg <= s_pin_valid && !s_pin_ready;
      be_hold_reg  <= s_be_valid && !s_be_ready;
    end
    pin_data_reg <= pin_data;
    be_data_reg  <= be_data;
  end

  // BLACKOUT
  // The harness follows the end distance of every ONU from the list chosen
  // for the frame before the build: that frame's own build, whose records
  // end where they end, or a repeat, which ends every ONU at FL.
  logic                builds_done_reg;
  logic                choice_seen_reg;
  logic [        31:0] last_frame_reg;
  logic [        15:0] last_length_reg;
  logic [ONUS*16-1:0] build_end_reg;  // last busy word of each ONU in this build
  logic [ONUS*16-1:0] last_end_reg;
  logic [        15:0] chosen_length_reg;
  logic [ONUS*16-1:0] chosen_end_reg;
  logic [        31:0] chosen_frame_reg;
  logic                build_choice_reg;  // the build started after a list choice
  logic [ONUS*16-1:0] blackout;

  // FL of the frame a repeat was chosen for: that of its latest build, or the
  // active one if no build of it ran
  wire [15:0] repeat_length = (builds_done_reg && list_choice_frame == last_frame_reg) ?
      last_length_reg : cfg_frame_length;

  always @* begin
    for (int o = 0; o < ONUS; o++) begin
      blackout[o*16+:16] = 16'd0;
      if (cfg_onu_moving[o] && {1'b0, cfg_onu_tune_need[o*16+:16]} + {1'b0, chosen_end_reg[o*16+:16]} >
          {1'b0, chosen_length_reg})
        blackout[o*16+:16] = cfg_onu_tune_need[o*16+:16] + chosen_end_reg[o*16+:16] - chosen_length_reg;
    end
  end

  // INPUT CONTRACT
  always @* begin
    if (reset_seen_reg) begin
      // configuration, fixed while a build runs and passed by the commit checks
      if (building_reg) assume (cfg_now == cfg_reg);
      assume (cfg_frame_length != 0 && cfg_frame_length <= FRAME_LIMIT);
      assume (cfg_min_grant != 0);
      for (int p = 0; p < 4; p++) assume (cfg_profile_overhead[p*10+:10] <= 3);
      for (int q = 0; q < 4; q++) begin
        if (cfg_quiet_enable[q]) begin
          assume (cfg_quiet_length[q*16+:16] != 0);
          assume ({1'b0, cfg_quiet_start[q*16+:16]} + {1'b0, cfg_quiet_length[q*16+:16]} <=
                  {1'b0, cfg_frame_length});
          assume (cfg_quiet_wavelength[q*2+:2] < WAVELENGTHS);
          for (int r = q + 1; r < 4; r++) begin
            if (cfg_quiet_enable[r] && cfg_quiet_wavelength[r*2+:2] == cfg_quiet_wavelength[q*2+:2])
              assume (cfg_quiet_start[r*16+:16] >= cfg_quiet_start[q*16+:16] + cfg_quiet_length[q*16+:16]);
          end
        end
      end

      // one build at a time
      assume (!(build_start && building_reg));

      // streams hold a beat until it is taken
      if (pin_hold_reg) assume (s_pin_valid && pin_data == pin_data_reg);
      if (be_hold_reg) assume (s_be_valid && be_data == be_data_reg);

      // pinned items of one build, from the splitter
      if (s_pin_valid) assume (building_reg && !build_start && !pin_ended_reg);
      if (s_pin_valid && !s_pin_end) begin
        assume (s_pin_index < FH_ALLOCS);
        assume (s_pin_slot == entry_slots_reg[s_pin_index[0]*4+:4] && s_pin_slot < MAX_SPLITS);
        assume (!pin_any_reg || {s_pin_wavelength, s_pin_start} > {pin_wavelength_reg, pin_start_reg} ||
                ({s_pin_wavelength, s_pin_start} == {pin_wavelength_reg, pin_start_reg} &&
                 s_pin_index > pin_index_reg));
        assume (s_pin_start >= pin_overhead);
        assume ({1'b0, s_pin_start} + {1'b0, s_pin_cap} <= {1'b0, cfg_frame_length});
        assume (s_pin_cap != 0 && s_pin_bytes < 32'h100);
        if (pin_fixed >= s_pin_cap) assume (s_pin_words == s_pin_cap && s_pin_bytes == 0);
        else
          assume (s_pin_words == pin_bytes_words + pin_fixed &&
                  s_pin_bytes <= {14'd0, s_pin_cap - pin_fixed, 2'b00});
        if (entry_seen_reg[s_pin_index[0]]) begin
          assume (s_pin_start >= entry_next_reg[s_pin_index[0]*16+:16]);
          assume (s_pin_onu == entry_onu_reg[s_pin_index[0]*8+:8]);
          assume (s_pin_profile == entry_profile_reg[s_pin_index[0]*2+:2]);
        end
      end

      // the best-effort list follows dba_start
      if (s_be_valid) assume (building_reg && dba_seen_reg && !be_ended_reg);
      if (s_be_valid && !s_be_end) assume (s_be_words < 16'd64);

      // wavelengths: an ONU sends on one of them, the list comes grouped in
      // the frame's order, and a moving ONU gets no list grant
      if (WAVELENGTHS == 1) begin
        assume (s_pin_wavelength == 0 && s_be_wavelength == 0 && cfg_quiet_wavelength == 0);
        assume (cfg_onu_moving == 0);
      end else begin
        if (s_pin_valid && !s_pin_end) begin
          assume (s_pin_wavelength < WAVELENGTHS && s_pin_onu < ONUS);
          if (onu_seen_reg[s_pin_onu[0]]) assume (s_pin_wavelength == onu_wavelength_reg[s_pin_onu[0]*2+:2]);
        end
        if (s_be_valid && !s_be_end) begin
          assume (s_be_wavelength < WAVELENGTHS && s_be_onu < ONUS && !cfg_onu_moving[s_be_onu[0]]);
          if (onu_seen_reg[s_be_onu[0]]) assume (s_be_wavelength == onu_wavelength_reg[s_be_onu[0]*2+:2]);
          if (be_any_reg) assume (group(s_be_wavelength) >= be_group_reg);
        end
        for (int o = 0; o < ONUS; o++) begin
          if (cfg_onu_moving[o]) assume (cfg_onu_tune_need[o*16+:16] <= cfg_frame_length);
        end
        if (cfg_onu_moving != 0) assume (building_reg ? build_choice_reg : choice_seen_reg);
        if (build_start && choice_seen_reg) assume (build_frame == chosen_frame_reg + 32'd1);
        if (list_choice_valid) begin
          assume (!building_reg && !build_start && list_choice_source <= 2'd1);
          if (list_choice_source == 2'd0)
            assume (builds_done_reg && list_choice_frame == last_frame_reg);
        end
      end
    end
  end

  // RECORDS
  wire [15:0] record_start = record_write_data[95:80];
  wire [15:0] record_size = record_write_data[79:64];
  wire [ 7:0] record_flags = record_write_data[63:56];
  wire [ 7:0] record_onu = record_write_data[55:48];
  wire [ 1:0] record_profile = record_write_data[47:46];
  wire [15:0] record_tag = record_write_data[15:0];
  wire        record_first = record_flags[1];
  wire        record_grant = !record_flags[3];
  wire [15:0] record_overhead = record_first ? overhead(record_profile) : 16'd0;
  wire [ 1:0] record_wavelength = record_write_data[17:16];
  wire [15:0] record_end = record_start + record_size;

  // The last record of every wavelength bounds the next one of that
  // wavelength. The burst rule looks at the record just before.
  logic [WAVELENGTHS-1:0] wavelength_open_reg;
  logic [WAVELENGTHS*16-1:0] wavelength_end_reg;
  logic        list_open_reg;
  logic [15:0] list_end_reg;
  logic        list_grant_reg;
  logic [ 7:0] list_onu_reg;
  logic [ 1:0] list_wavelength_reg;
  logic [10:0] list_count_reg;
  logic [ 1:0] builds_reg;

  wire        wavelength_open = wavelength_open_reg[record_wavelength%WAVELENGTHS];
  wire [15:0] wavelength_end = wavelength_end_reg[(record_wavelength%WAVELENGTHS)*16+:16];

  always @(posedge clk) begin
    if (!rst_n || build_start) begin
      wavelength_open_reg <= '0;
      list_open_reg  <= 1'b0;
      list_count_reg <= '0;
    end else if (record_write_valid) begin
      wavelength_open_reg[record_wavelength%WAVELENGTHS] <= 1'b1;
      wavelength_end_reg[(record_wavelength%WAVELENGTHS)*16+:16] <= record_end;
      list_open_reg  <= 1'b1;
      list_end_reg   <= record_end;
      list_grant_reg <= record_grant;
      list_onu_reg   <= record_onu;
      list_wavelength_reg <= record_wavelength;
      list_count_reg <= list_count_reg + 11'd1;
    end
    if (!rst_n) builds_reg <= '0;
    else if (build_start && builds_reg != 2'd3) builds_reg <= builds_reg + 2'd1;
  end

  // end distance of the list chosen for the last build, kept only where a
  // move can come
  always @(posedge clk) begin
    if (!rst_n || WAVELENGTHS == 1) begin
      builds_done_reg <= 1'b0;
      choice_seen_reg <= 1'b0;
      build_choice_reg <= 1'b0;
      chosen_end_reg  <= '0;
      build_end_reg   <= '0;
    end else begin
      if (build_start) begin
        choice_seen_reg  <= 1'b0;
        build_choice_reg <= choice_seen_reg;
        build_end_reg   <= '0;
        last_frame_reg  <= build_frame;
      end else if (building_reg) begin
        for (int o = 0; o < ONUS; o++) begin
          if (blackout[o*16+:16] > build_end_reg[o*16+:16]) build_end_reg[o*16+:16] <= blackout[o*16+:16];
          if (record_write_valid && record_onu == o && record_end > build_end_reg[o*16+:16] &&
              record_end > blackout[o*16+:16])
            build_end_reg[o*16+:16] <= record_end;
        end
      end
      if (build_done) begin
        builds_done_reg <= 1'b1;
        last_end_reg    <= build_end_reg;
        last_length_reg <= cfg_frame_length;
      end
      if (list_choice_valid) begin
        choice_seen_reg   <= 1'b1;
        chosen_frame_reg  <= list_choice_frame;
        if (list_choice_source == 2'd0) begin
          chosen_end_reg    <= last_end_reg;
          chosen_length_reg <= last_length_reg;
        end else begin
          for (int o = 0; o < ONUS; o++) chosen_end_reg[o*16+:16] <= repeat_length;
          chosen_length_reg <= repeat_length;
        end
      end
    end
  end

  // WATCHED PINNED ITEM
  logic [4:0] watch_index_reg;
  logic [3:0] watch_slot_reg;
  logic       watch_seen_reg;
  logic [15:0] watch_start_reg;
  logic [ 1:0] watch_wavelength_reg;

  always @(posedge clk) begin
    watch_index_reg <= watch_index_reg;
    watch_slot_reg  <= watch_slot_reg;
    if (!rst_n || build_start) begin
      watch_seen_reg <= 1'b0;
    end else if (pin_take && !s_pin_end && s_pin_index == watch_index_reg &&
                 s_pin_slot == watch_slot_reg) begin
      watch_seen_reg  <= 1'b1;
      watch_start_reg <= s_pin_start;
      watch_wavelength_reg <= s_pin_wavelength;
    end
  end

  always @* begin
    if (reset_seen_reg) assume (watch_index_reg < FH_ALLOCS && watch_slot_reg < MAX_SPLITS);
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (active && record_write_valid) begin
      // every span in [0, FL)
      assert (record_size != 0);
      assert (record_overhead <= record_start);
      assert ({1'b0, record_start} + {1'b0, record_size} <= {1'b0, cfg_frame_length});

      // no two spans of a wavelength overlap, overhead included, and each
      // wavelength's records come in start order
      assert (record_wavelength < WAVELENGTHS);
      assert (!wavelength_open || record_start - record_overhead >= wavelength_end);

      // a grant without overhead continues the burst before it
      if (record_grant && !record_first)
        assert (list_open_reg && list_grant_reg && list_onu_reg == record_onu &&
                list_wavelength_reg == record_wavelength && list_end_reg == record_start);

      // a pinned grant of a moving ONU starts its overhead at or after the
      // ONU's blackout end
      if (record_flags[0] && record_onu < ONUS && cfg_onu_moving[record_onu[0]])
        assert (record_start >= overhead(record_profile) + blackout[record_onu[0]*16+:16]);

      // a pinned grant starts on its exact word
      if (record_flags[0] && record_tag == {4'd0, watch_index_reg, 3'd0, watch_slot_reg})
        assert (watch_seen_reg && record_start == watch_start_reg &&
                record_wavelength == watch_wavelength_reg);
    end
  end

  // REACH
  always @(posedge clk) begin
    if (active) begin
      cover (record_write_valid);
      cover (record_write_valid && list_open_reg);
      cover (record_write_valid && record_flags[0]);
      cover (build_done);
      cover (record_write_valid && list_count_reg == 11'(MAX_RECORDS - 1));
      cover (record_write_valid && builds_reg == 2'd2);
      if (WAVELENGTHS > 1) begin
        cover (record_write_valid && record_wavelength == 1);
        cover (record_write_valid && record_flags[0] && cfg_onu_moving != 0);
        cover (event_packer[23]);  // BLACKOUT_DROP
      end
    end
  end

endmodule
