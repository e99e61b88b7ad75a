// Commit checks on the shadow copy, one fronthaul entry and one group of ONUs per cycle.

`include "dsc_widths.vh"

module dsc_regs_check #(
    parameter integer ONUS = 128,
    parameter integer FH_ALLOCS = 32,
    parameter integer MAX_SPLITS = 16,
    parameter integer WAVELENGTHS = 4
) (
    clk,
    rst_n,
    start,
    commit_frame,
    latest_build_frame,
    shadow_frame_length,
    shadow_ratio_num,
    shadow_ratio_den,
    shadow_min_grant,
    shadow_wait_bin,
    shadow_fh_enable,
    shadow_fh_alloc_id,
    shadow_fh_onu,
    shadow_fh_phase,
    shadow_fh_spacing,
    shadow_fh_splits,
    shadow_fh_profile,
    shadow_onu_active,
    shadow_onu_ranged0,
    shadow_onu_ranged1,
    shadow_onu_eqd0,
    shadow_onu_eqd1,
    shadow_onu_wavelength,
    shadow_onu_tune_words,
    shadow_profile_overhead,
    shadow_quiet_enable,
    shadow_quiet_start,
    shadow_quiet_length,
    shadow_quiet_wavelength,
    active_frame_length,
    active_onu_ranged0,
    active_onu_ranged1,
    active_onu_eqd0,
    active_onu_eqd1,
    active_onu_wavelength,
    done,
    reasons
);

  `include "dsc_defs.vh"

  // REASON BITS
  localparam integer REASON_PASSED = 0;
  localparam integer REASON_RATIO = 1;
  localparam integer REASON_FRAME = 2;
  localparam integer REASON_FRONTHAUL = 3;
  localparam integer REASON_ONU = 4;
  localparam integer REASON_QUIET = 5;
  localparam integer REASON_SCALAR = 6;
  localparam integer REASON_TUNING = 7;
  localparam integer REASONS = 8;

  // WALK SHAPE
  localparam integer ONU_LANES = (ONUS + 31) / 32;
  localparam integer ONU_GROUPS = (ONUS + ONU_LANES - 1) / ONU_LANES;
  localparam integer STEPS = (FH_ALLOCS > ONU_GROUPS) ? FH_ALLOCS : ONU_GROUPS;
  localparam integer STEP_W = 6;
  localparam integer SPAN_W = WORD_W + SPLITS_W + 1;
  localparam integer SPAN_STAGES = SPLITS_W;  // one shifted add per multiplier bit

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [FRAME_W-1:0] commit_frame;
  input wire [FRAME_W-1:0] latest_build_frame;
  input wire [WORD_W-1:0] shadow_frame_length;
  input wire [RATIO_W-1:0] shadow_ratio_num;
  input wire [RATIO_W-1:0] shadow_ratio_den;
  input wire [WORD_W-1:0] shadow_min_grant;
  input wire [WORD_W-1:0] shadow_wait_bin;
  input wire [FH_ALLOCS-1:0] shadow_fh_enable;
  input wire [FH_ALLOCS*ALLOC_ID_W-1:0] shadow_fh_alloc_id;
  input wire [FH_ALLOCS*ONU_W-1:0] shadow_fh_onu;
  input wire [FH_ALLOCS*WORD_W-1:0] shadow_fh_phase;
  input wire [FH_ALLOCS*WORD_W-1:0] shadow_fh_spacing;
  input wire [FH_ALLOCS*SPLITS_W-1:0] shadow_fh_splits;
  input wire [FH_ALLOCS*PROFILE_W-1:0] shadow_fh_profile;
  input wire [ONUS-1:0] shadow_onu_active;
  input wire [ONUS-1:0] shadow_onu_ranged0;
  input wire [ONUS-1:0] shadow_onu_ranged1;
  input wire [ONUS*WORD_W-1:0] shadow_onu_eqd0;
  input wire [ONUS*WORD_W-1:0] shadow_onu_eqd1;
  input wire [PROFILES*OVERHEAD_W-1:0] shadow_profile_overhead;
  input wire [QUIET_WINDOWS-1:0] shadow_quiet_enable;
  input wire [QUIET_WINDOWS*WORD_W-1:0] shadow_quiet_start;
  input wire [QUIET_WINDOWS*WORD_W-1:0] shadow_quiet_length;
  input wire [QUIET_WINDOWS*WAVELENGTH_W-1:0] shadow_quiet_wavelength;
  input wire [ONUS*WAVELENGTH_W-1:0] shadow_onu_wavelength;
  input wire [ONUS*WORD_W-1:0] shadow_onu_tune_words;
  input wire [WORD_W-1:0] active_frame_length;
  input wire [ONUS-1:0] active_onu_ranged0;
  input wire [ONUS-1:0] active_onu_ranged1;
  input wire [ONUS*WORD_W-1:0] active_onu_eqd0;
  input wire [ONUS*WORD_W-1:0] active_onu_eqd1;
  input wire [ONUS*WAVELENGTH_W-1:0] active_onu_wavelength;
  output reg done;
  output reg [REASONS-1:0] reasons;

  integer i;
  integer j;

  // STEP ISSUE
  // The table selects decode their own copies of the step, one for the entry
  // table and one per ONU lane, because a decode of a single step register
  // reached every field of an entry and of four ONUs (412 loads).
  localparam integer SELECT_COPIES = ONU_LANES + 1;
  localparam integer ENTRY_COPY = ONU_LANES;

  reg issuing_reg;
  reg [STEP_W-1:0] step_reg;
  (* keep *) reg [SELECT_COPIES*STEP_W-1:0] select_step_reg;

  wire [STEP_W-1:0] step_next = start ? {STEP_W{1'b0}} : step_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      issuing_reg <= 1'b0;
      step_reg <= {STEP_W{1'b0}};
      select_step_reg <= {(SELECT_COPIES * STEP_W) {1'b0}};
    end else begin
      if (start || issuing_reg) begin
        step_reg <= step_next;
        select_step_reg <= {SELECT_COPIES{step_next}};
      end
      if (start) begin
        issuing_reg <= 1'b1;
      end else if (issuing_reg && ({{(32 - STEP_W) {1'b0}}, step_reg} == STEPS - 1)) begin
        issuing_reg <= 1'b0;
      end
    end
  end

  // STAGE 1: SELECT ENTRY AND ONU GROUP
  reg s1_valid_reg;
  reg s1_last_reg;
  reg s1_fh_valid_reg;
  reg [STEP_W-1:0] s1_index_reg;
  reg s1_enable_reg;
  reg [ALLOC_ID_W-1:0] s1_alloc_id_reg;
  reg [ONU_W-1:0] s1_onu_reg;
  reg [WORD_W-1:0] s1_phase_reg;
  reg [WORD_W-1:0] s1_spacing_reg;
  reg [SPLITS_W-1:0] s1_splits_reg;
  reg [SPLITS_W-1:0] s1_multiplier_reg;
  reg [OVERHEAD_W-1:0] s1_overhead_reg;
  reg [ONU_LANES-1:0] s1_onu_active_reg;
  reg [ONU_LANES*WORD_W-1:0] s1_onu_eqd_reg;
  reg [ONU_LANES*WORD_W-1:0] s1_onu_eqd1_reg;
  reg [ONU_LANES*WORD_W-1:0] s1_onu_active_eqd_reg;
  reg [ONU_LANES*WORD_W-1:0] s1_onu_active_eqd1_reg;
  reg [ONU_LANES*2-1:0] s1_onu_ranged_reg;
  reg [ONU_LANES*2-1:0] s1_onu_active_ranged_reg;
  reg [ONU_LANES*WORD_W-1:0] s1_onu_tune_reg;
  reg [ONU_LANES*WAVELENGTH_W-1:0] s1_onu_wavelength_reg;
  reg [ONU_LANES-1:0] s1_onu_moving_reg;

  // Entry and ONU selects are AND-OR trees, so no index reaches past a table
  reg step_enable;
  reg [ALLOC_ID_W-1:0] step_alloc_id;
  reg [ONU_W-1:0] step_onu;
  reg [WORD_W-1:0] step_phase;
  reg [WORD_W-1:0] step_spacing;
  reg [SPLITS_W-1:0] step_splits;
  reg [PROFILE_W-1:0] step_profile;
  reg [ONU_LANES-1:0] step_onu_active;
  reg [ONU_LANES*WORD_W-1:0] step_onu_eqd;
  reg [ONU_LANES*WORD_W-1:0] step_onu_eqd1;
  reg [ONU_LANES*WORD_W-1:0] step_onu_active_eqd;
  reg [ONU_LANES*WORD_W-1:0] step_onu_active_eqd1;
  reg [ONU_LANES*2-1:0] step_onu_ranged;  // shadow RANGED1 and RANGED0 of each lane
  reg [ONU_LANES*2-1:0] step_onu_active_ranged;
  reg [ONU_LANES*WORD_W-1:0] step_onu_tune;
  reg [ONU_LANES*WAVELENGTH_W-1:0] step_onu_wavelength;
  reg [ONU_LANES*WAVELENGTH_W-1:0] step_onu_active_wavelength;
  reg [ONU_LANES-1:0] step_onu_moving;
  reg step_selected;
  wire step_is_fh = {{(32 - STEP_W) {1'b0}}, step_reg} < FH_ALLOCS;

  always @* begin
    step_enable = 1'b0;
    step_alloc_id = {ALLOC_ID_W{1'b0}};
    step_onu = {ONU_W{1'b0}};
    step_phase = {WORD_W{1'b0}};
    step_spacing = {WORD_W{1'b0}};
    step_splits = {SPLITS_W{1'b0}};
    step_profile = {PROFILE_W{1'b0}};
    for (i = 0; i < FH_ALLOCS; i = i + 1) begin
      step_selected = {{(32 - STEP_W) {1'b0}}, select_step_reg[ENTRY_COPY*STEP_W+:STEP_W]} == i;
      step_enable = step_enable | (step_selected & shadow_fh_enable[i]);
      step_alloc_id = step_alloc_id |
          ({ALLOC_ID_W{step_selected}} & shadow_fh_alloc_id[i*ALLOC_ID_W+:ALLOC_ID_W]);
      step_onu = step_onu | ({ONU_W{step_selected}} & shadow_fh_onu[i*ONU_W+:ONU_W]);
      step_phase = step_phase | ({WORD_W{step_selected}} & shadow_fh_phase[i*WORD_W+:WORD_W]);
      step_spacing = step_spacing | ({WORD_W{step_selected}} & shadow_fh_spacing[i*WORD_W+:WORD_W]);
      step_splits = step_splits |
          ({SPLITS_W{step_selected}} & shadow_fh_splits[i*SPLITS_W+:SPLITS_W]);
      step_profile = step_profile |
          ({PROFILE_W{step_selected}} & shadow_fh_profile[i*PROFILE_W+:PROFILE_W]);
    end
    step_onu_active = {ONU_LANES{1'b0}};
    step_onu_eqd = {(ONU_LANES * WORD_W) {1'b0}};
    step_onu_eqd1 = {(ONU_LANES * WORD_W) {1'b0}};
    step_onu_active_eqd = {(ONU_LANES * WORD_W) {1'b0}};
    step_onu_active_eqd1 = {(ONU_LANES * WORD_W) {1'b0}};
    step_onu_ranged = {(ONU_LANES * 2) {1'b0}};
    step_onu_active_ranged = {(ONU_LANES * 2) {1'b0}};
    step_onu_tune = {(ONU_LANES * WORD_W) {1'b0}};
    step_onu_wavelength = {(ONU_LANES * WAVELENGTH_W) {1'b0}};
    step_onu_active_wavelength = {(ONU_LANES * WAVELENGTH_W) {1'b0}};
    for (i = 0; i < ONU_GROUPS; i = i + 1) begin
      for (j = 0; j < ONU_LANES; j = j + 1) begin
        step_selected = {{(32 - STEP_W) {1'b0}}, select_step_reg[j*STEP_W+:STEP_W]} == i;
        if (i * ONU_LANES + j < ONUS) begin
          step_onu_active[j] = step_onu_active[j] |
              (step_selected & shadow_onu_active[i*ONU_LANES+j]);
          step_onu_eqd[j*WORD_W+:WORD_W] = step_onu_eqd[j*WORD_W+:WORD_W] |
              ({WORD_W{step_selected}} & shadow_onu_eqd0[(i*ONU_LANES+j)*WORD_W+:WORD_W]);
          step_onu_eqd1[j*WORD_W+:WORD_W] = step_onu_eqd1[j*WORD_W+:WORD_W] |
              ({WORD_W{step_selected}} & shadow_onu_eqd1[(i*ONU_LANES+j)*WORD_W+:WORD_W]);
          step_onu_active_eqd[j*WORD_W+:WORD_W] = step_onu_active_eqd[j*WORD_W+:WORD_W] |
              ({WORD_W{step_selected}} & active_onu_eqd0[(i*ONU_LANES+j)*WORD_W+:WORD_W]);
          step_onu_active_eqd1[j*WORD_W+:WORD_W] = step_onu_active_eqd1[j*WORD_W+:WORD_W] |
              ({WORD_W{step_selected}} & active_onu_eqd1[(i*ONU_LANES+j)*WORD_W+:WORD_W]);
          step_onu_ranged[j*2+:2] = step_onu_ranged[j*2+:2] | ({2{step_selected}} & {
            shadow_onu_ranged1[i*ONU_LANES+j], shadow_onu_ranged0[i*ONU_LANES+j]
          });
          step_onu_active_ranged[j*2+:2] = step_onu_active_ranged[j*2+:2] |
              ({2{step_selected}} & {
            active_onu_ranged1[i*ONU_LANES+j], active_onu_ranged0[i*ONU_LANES+j]
          });
          step_onu_tune[j*WORD_W+:WORD_W] = step_onu_tune[j*WORD_W+:WORD_W] |
              ({WORD_W{step_selected}} & shadow_onu_tune_words[(i*ONU_LANES+j)*WORD_W+:WORD_W]);
          step_onu_wavelength[j*WAVELENGTH_W+:WAVELENGTH_W] =
              step_onu_wavelength[j*WAVELENGTH_W+:WAVELENGTH_W] | ({WAVELENGTH_W{step_selected}} &
              shadow_onu_wavelength[(i*ONU_LANES+j)*WAVELENGTH_W+:WAVELENGTH_W]);
          step_onu_active_wavelength[j*WAVELENGTH_W+:WAVELENGTH_W] =
              step_onu_active_wavelength[j*WAVELENGTH_W+:WAVELENGTH_W] |
              ({WAVELENGTH_W{step_selected}} &
               active_onu_wavelength[(i*ONU_LANES+j)*WAVELENGTH_W+:WAVELENGTH_W]);
        end
      end
    end
    for (j = 0; j < ONU_LANES; j = j + 1) begin
      step_onu_moving[j] = step_onu_wavelength[j*WAVELENGTH_W+:WAVELENGTH_W] !=
          step_onu_active_wavelength[j*WAVELENGTH_W+:WAVELENGTH_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_last_reg <= 1'b0;
      s1_fh_valid_reg <= 1'b0;
      s1_index_reg <= {STEP_W{1'b0}};
      s1_enable_reg <= 1'b0;
      s1_alloc_id_reg <= {ALLOC_ID_W{1'b0}};
      s1_onu_reg <= {ONU_W{1'b0}};
      s1_phase_reg <= {WORD_W{1'b0}};
      s1_spacing_reg <= {WORD_W{1'b0}};
      s1_splits_reg <= {SPLITS_W{1'b0}};
      s1_multiplier_reg <= {SPLITS_W{1'b0}};
      s1_overhead_reg <= {OVERHEAD_W{1'b0}};
      s1_onu_active_reg <= {ONU_LANES{1'b0}};
      s1_onu_eqd_reg <= {(ONU_LANES * WORD_W) {1'b0}};
      s1_onu_eqd1_reg <= {(ONU_LANES * WORD_W) {1'b0}};
      s1_onu_active_eqd_reg <= {(ONU_LANES * WORD_W) {1'b0}};
      s1_onu_active_eqd1_reg <= {(ONU_LANES * WORD_W) {1'b0}};
      s1_onu_ranged_reg <= {(ONU_LANES * 2) {1'b0}};
      s1_onu_active_ranged_reg <= {(ONU_LANES * 2) {1'b0}};
      s1_onu_tune_reg <= {(ONU_LANES * WORD_W) {1'b0}};
      s1_onu_wavelength_reg <= {(ONU_LANES * WAVELENGTH_W) {1'b0}};
      s1_onu_moving_reg <= {ONU_LANES{1'b0}};
    end else begin
      s1_valid_reg <= issuing_reg;
      s1_last_reg <= issuing_reg && ({{(32 - STEP_W) {1'b0}}, step_reg} == STEPS - 1);
      s1_fh_valid_reg <= issuing_reg && step_is_fh;
      s1_index_reg <= step_reg;
      s1_enable_reg <= step_enable;
      s1_alloc_id_reg <= step_alloc_id;
      s1_onu_reg <= step_onu;
      s1_phase_reg <= step_phase;
      s1_spacing_reg <= step_spacing;
      s1_splits_reg <= step_splits;
      s1_multiplier_reg <= step_splits - 1'b1;
      s1_overhead_reg <= shadow_profile_overhead[step_profile*OVERHEAD_W+:OVERHEAD_W];
      s1_onu_active_reg <= issuing_reg ? step_onu_active : {ONU_LANES{1'b0}};
      s1_onu_eqd_reg <= step_onu_eqd;
      s1_onu_eqd1_reg <= step_onu_eqd1;
      s1_onu_active_eqd_reg <= step_onu_active_eqd;
      s1_onu_active_eqd1_reg <= step_onu_active_eqd1;
      s1_onu_ranged_reg <= step_onu_ranged;
      s1_onu_active_ranged_reg <= step_onu_active_ranged;
      s1_onu_tune_reg <= step_onu_tune;
      s1_onu_wavelength_reg <= issuing_reg ? step_onu_wavelength :
          {(ONU_LANES * WAVELENGTH_W) {1'b0}};
      s1_onu_moving_reg <= issuing_reg ? step_onu_moving : {ONU_LANES{1'b0}};
    end
  end

  // STAGE 2: FIELD CHECKS, ALIAS COMPARES, FIRST SHIFTED ADD
  reg s2_valid_reg;
  reg s2_field_bad_reg;
  reg s2_onu_bad_reg;
  reg [FH_ALLOCS-1:0] s2_alias_reg;
  reg [SPAN_W-1:0] span_sum_reg[1:SPAN_STAGES];
  reg [WORD_W-1:0] span_spacing_reg[1:SPAN_STAGES];
  reg [SPLITS_W-1:0] span_multiplier_reg[1:SPAN_STAGES];
  reg span_valid_reg[1:SPAN_STAGES];
  reg span_last_reg[1:SPAN_STAGES];
  reg span_check_reg[1:SPAN_STAGES];

  wire fh_enabled = s1_fh_valid_reg && s1_enable_reg;
  wire splits_bad = (s1_splits_reg == {SPLITS_W{1'b0}}) ||
      ({{(32 - SPLITS_W) {1'b0}}, s1_splits_reg} > MAX_SPLITS);
  wire onu_range_bad = {{(32 - ONU_W) {1'b0}}, s1_onu_reg} >= ONUS;
  wire phase_bad = s1_phase_reg < {{(WORD_W - OVERHEAD_W) {1'b0}}, s1_overhead_reg};
  wire spacing_bad = (s1_splits_reg > 5'd1) &&
      (s1_spacing_reg <= {{(WORD_W - OVERHEAD_W) {1'b0}}, s1_overhead_reg});

  reg [FH_ALLOCS-1:0] alias_next;
  reg onu_bad_next;

  always @* begin
    for (j = 0; j < FH_ALLOCS; j = j + 1) begin
      alias_next[j] = shadow_fh_enable[j] && (j < s1_index_reg) &&
          (shadow_fh_alloc_id[j*ALLOC_ID_W+:ALLOC_ID_W] == s1_alloc_id_reg);
    end
    onu_bad_next = 1'b0;
    for (j = 0; j < ONU_LANES; j = j + 1) begin
      onu_bad_next = onu_bad_next |
          (s1_onu_active_reg[j] && ((s1_onu_eqd_reg[j*WORD_W+:WORD_W] > shadow_frame_length) ||
                                    (s1_onu_eqd1_reg[j*WORD_W+:WORD_W] > shadow_frame_length))) |
          ({{(32 - WAVELENGTH_W) {1'b0}}, s1_onu_wavelength_reg[j*WAVELENGTH_W+:WAVELENGTH_W]} >=
           WAVELENGTHS);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_field_bad_reg <= 1'b0;
      s2_onu_bad_reg <= 1'b0;
      s2_alias_reg <= {FH_ALLOCS{1'b0}};
    end else begin
      s2_valid_reg <= s1_valid_reg;
      s2_field_bad_reg <= fh_enabled && (splits_bad || onu_range_bad || phase_bad || spacing_bad);
      s2_onu_bad_reg <= s1_valid_reg && onu_bad_next;
      s2_alias_reg <= fh_enabled ? alias_next : {FH_ALLOCS{1'b0}};
    end
  end

  // LAST SLOT START
  // PHASE + (SPLITS - 1) * SPACING as one shifted add per stage, multiplier bit k in stage k + 1.
  genvar k;
  generate
    for (k = 1; k <= SPAN_STAGES; k = k + 1) begin : span_stage
      wire [  SPAN_W-1:0] addend;
      wire [  SPAN_W-1:0] base;
      wire [  WORD_W-1:0] spacing;
      wire [SPLITS_W-1:0] multiplier;
      if (k == 1) begin : first
        assign spacing = s1_spacing_reg;
        assign multiplier = s1_multiplier_reg;
        assign base = {{(SPAN_W - WORD_W) {1'b0}}, s1_phase_reg};
      end else begin : later
        assign spacing = span_spacing_reg[k-1];
        assign multiplier = span_multiplier_reg[k-1];
        assign base = span_sum_reg[k-1];
      end
      assign addend = multiplier[k-1] ? ({{(SPAN_W - WORD_W) {1'b0}}, spacing} << (k - 1)) :
          {SPAN_W{1'b0}};

      always @(posedge clk) begin
        if (!rst_n) begin
          span_sum_reg[k] <= {SPAN_W{1'b0}};
          span_spacing_reg[k] <= {WORD_W{1'b0}};
          span_multiplier_reg[k] <= {SPLITS_W{1'b0}};
        end else begin
          span_sum_reg[k] <= base + addend;
          span_spacing_reg[k] <= spacing;
          span_multiplier_reg[k] <= multiplier;
        end
      end
    end
  endgenerate

  // Flags beside the adds
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 1; i <= SPAN_STAGES; i = i + 1) begin
        span_valid_reg[i] <= 1'b0;
        span_last_reg[i]  <= 1'b0;
        span_check_reg[i] <= 1'b0;
      end
    end else begin
      span_valid_reg[1] <= s1_valid_reg;
      span_last_reg[1]  <= s1_last_reg;
      span_check_reg[1] <= fh_enabled;
      for (i = 2; i <= SPAN_STAGES; i = i + 1) begin
        span_valid_reg[i] <= span_valid_reg[i-1];
        span_last_reg[i]  <= span_last_reg[i-1];
        span_check_reg[i] <= span_check_reg[i-1];
      end
    end
  end

  // TUNING TIME OF MOVING ONUS
  // The largest shadow delay and the smallest active delay over the ranged ports,
  // then their rise, then TUNE_WORDS plus the rise, then the compare, one add or
  // compare per stage. A side with no ranged port makes the rise 0.
  reg [ONU_LANES-1:0] t2_moving_reg;
  reg [ONU_LANES*WORD_W-1:0] t2_high_reg;  // Emax
  reg [ONU_LANES*WORD_W-1:0] t2_low_reg;  // Emin
  reg [ONU_LANES-1:0] t2_both_reg;  // both sides have a ranged port
  reg [ONU_LANES*WORD_W-1:0] t2_tune_reg;
  reg [ONU_LANES-1:0] t3_moving_reg;
  reg [ONU_LANES*WORD_W-1:0] t3_rise_reg;
  reg [ONU_LANES*WORD_W-1:0] t3_tune_reg;
  reg [ONU_LANES-1:0] t4_moving_reg;
  reg [ONU_LANES*(WORD_W+1)-1:0] t4_need_reg;
  reg [WORD_W-1:0] tune_limit_reg;  // smaller of the active and the shadow FL
  reg tuning_bad_next;

  genvar lane;
  generate
    for (lane = 0; lane < ONU_LANES; lane = lane + 1) begin : tune_lane
      wire [1:0] ranged = s1_onu_ranged_reg[lane*2+:2];
      wire [1:0] active_ranged = s1_onu_active_ranged_reg[lane*2+:2];
      wire [WORD_W-1:0] eqd0 = s1_onu_eqd_reg[lane*WORD_W+:WORD_W];
      wire [WORD_W-1:0] eqd1 = s1_onu_eqd1_reg[lane*WORD_W+:WORD_W];
      wire [WORD_W-1:0] active_eqd0 = s1_onu_active_eqd_reg[lane*WORD_W+:WORD_W];
      wire [WORD_W-1:0] active_eqd1 = s1_onu_active_eqd1_reg[lane*WORD_W+:WORD_W];
      wire high_is_one = ranged[1] & (~ranged[0] | (eqd1 > eqd0));
      wire low_is_one = active_ranged[1] & (~active_ranged[0] | (active_eqd1 < active_eqd0));
      wire [WORD_W:0] rise_next = {1'b0, t2_high_reg[lane*WORD_W+:WORD_W]} -
          {1'b0, t2_low_reg[lane*WORD_W+:WORD_W]};

      always @(posedge clk) begin
        if (!rst_n) begin
          t2_high_reg[lane*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          t2_low_reg[lane*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          t2_both_reg[lane] <= 1'b0;
          t2_tune_reg[lane*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          t3_rise_reg[lane*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          t3_tune_reg[lane*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          t4_need_reg[lane*(WORD_W+1)+:WORD_W+1] <= {(WORD_W + 1) {1'b0}};
        end else begin
          t2_high_reg[lane*WORD_W+:WORD_W] <= high_is_one ? eqd1 : eqd0;
          t2_low_reg[lane*WORD_W+:WORD_W] <= low_is_one ? active_eqd1 : active_eqd0;
          t2_both_reg[lane] <= (|ranged) & (|active_ranged);
          t2_tune_reg[lane*WORD_W+:WORD_W] <= s1_onu_tune_reg[lane*WORD_W+:WORD_W];
          // A fall counts as no rise
          t3_rise_reg[lane*WORD_W+:WORD_W] <= (!t2_both_reg[lane] || rise_next[WORD_W]) ?
              {WORD_W{1'b0}} : rise_next[WORD_W-1:0];
          t3_tune_reg[lane*WORD_W+:WORD_W] <= t2_tune_reg[lane*WORD_W+:WORD_W];
          t4_need_reg[lane*(WORD_W+1)+:WORD_W+1] <= {1'b0, t3_tune_reg[lane*WORD_W+:WORD_W]} +
              {1'b0, t3_rise_reg[lane*WORD_W+:WORD_W]};
        end
      end
    end
  endgenerate

  always @* begin
    tuning_bad_next = 1'b0;
    for (j = 0; j < ONU_LANES; j = j + 1) begin
      tuning_bad_next = tuning_bad_next | (t4_moving_reg[j] &&
          (t4_need_reg[j*(WORD_W+1)+:WORD_W+1] > {1'b0, tune_limit_reg}));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      t2_moving_reg  <= {ONU_LANES{1'b0}};
      t3_moving_reg  <= {ONU_LANES{1'b0}};
      t4_moving_reg  <= {ONU_LANES{1'b0}};
      tune_limit_reg <= {WORD_W{1'b0}};
    end else begin
      t2_moving_reg <= s1_onu_moving_reg;
      t3_moving_reg <= t2_moving_reg;
      t4_moving_reg <= t3_moving_reg;
      if (start) begin
        tune_limit_reg <= (active_frame_length < shadow_frame_length) ? active_frame_length :
            shadow_frame_length;
      end
    end
  end

  // FRONTHAUL AND ONU VERDICT
  reg fronthaul_bad_reg;
  reg onu_bad_reg;
  reg tuning_bad_reg;
  reg walk_done_reg;
  wire span_over = span_check_reg[SPAN_STAGES] &&
      (span_sum_reg[SPAN_STAGES] >= {{(SPAN_W - WORD_W) {1'b0}}, shadow_frame_length});

  always @(posedge clk) begin
    if (!rst_n) begin
      fronthaul_bad_reg <= 1'b0;
      onu_bad_reg <= 1'b0;
      tuning_bad_reg <= 1'b0;
      walk_done_reg <= 1'b0;
    end else if (start) begin
      fronthaul_bad_reg <= 1'b0;
      onu_bad_reg <= 1'b0;
      tuning_bad_reg <= 1'b0;
      walk_done_reg <= 1'b0;
    end else begin
      walk_done_reg <= span_valid_reg[SPAN_STAGES] && span_last_reg[SPAN_STAGES];
      if (s2_valid_reg && s2_onu_bad_reg) begin
        onu_bad_reg <= 1'b1;
      end
      if (tuning_bad_next) begin
        tuning_bad_reg <= 1'b1;
      end
      if (s2_valid_reg && (s2_field_bad_reg || (|s2_alias_reg))) begin
        fronthaul_bad_reg <= 1'b1;
      end
      if (span_valid_reg[SPAN_STAGES] && span_over) begin
        fronthaul_bad_reg <= 1'b1;
      end
    end
  end

  // SCALARS, QUIET WINDOWS AND PASSED
  reg [WORD_W:0] quiet_end_reg[0:QUIET_WINDOWS-1];
  reg [QUIET_WINDOWS-1:0] quiet_empty_reg;
  reg [WORD_W:0] passed_low_reg;  // low half of C - latest build, with its borrow
  reg [WORD_W-1:0] commit_high_reg;
  reg [WORD_W-1:0] latest_high_reg;
  reg quiet_bad_reg;
  reg passed_bad_reg;
  reg ratio_bad_reg;
  reg frame_bad_reg;
  reg scalar_bad_reg;
  reg start_delay_reg;
  reg quiet_bad_next;
  wire [WORD_W-1:0] passed_high = commit_high_reg - latest_high_reg -
      {{(WORD_W - 1) {1'b0}}, passed_low_reg[WORD_W]};

  always @* begin
    quiet_bad_next = 1'b0;
    // A later window of the same wavelength must start at or after the end of this one
    for (i = 0; i < QUIET_WINDOWS; i = i + 1) begin
      if (shadow_quiet_enable[i]) begin
        quiet_bad_next = quiet_bad_next | quiet_empty_reg[i] |
            (quiet_end_reg[i] > {1'b0, shadow_frame_length}) |
            ({{(32 - WAVELENGTH_W) {1'b0}},
              shadow_quiet_wavelength[i*WAVELENGTH_W+:WAVELENGTH_W]} >= WAVELENGTHS);
        for (j = i + 1; j < QUIET_WINDOWS; j = j + 1) begin
          quiet_bad_next = quiet_bad_next | (shadow_quiet_enable[j] &&
              (shadow_quiet_wavelength[j*WAVELENGTH_W+:WAVELENGTH_W] ==
               shadow_quiet_wavelength[i*WAVELENGTH_W+:WAVELENGTH_W]) &&
              (quiet_end_reg[i] > {1'b0, shadow_quiet_start[j*WORD_W+:WORD_W]}));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < QUIET_WINDOWS; i = i + 1) begin
        quiet_end_reg[i] <= {(WORD_W + 1) {1'b0}};
      end
      quiet_empty_reg <= {QUIET_WINDOWS{1'b0}};
      passed_low_reg  <= {(WORD_W + 1) {1'b0}};
      commit_high_reg <= {WORD_W{1'b0}};
      latest_high_reg <= {WORD_W{1'b0}};
      quiet_bad_reg   <= 1'b0;
      passed_bad_reg  <= 1'b0;
      ratio_bad_reg   <= 1'b0;
      frame_bad_reg   <= 1'b0;
      scalar_bad_reg  <= 1'b0;
      start_delay_reg <= 1'b0;
    end else begin
      start_delay_reg <= start;
      if (start) begin
        for (i = 0; i < QUIET_WINDOWS; i = i + 1) begin
          quiet_end_reg[i] <= {1'b0, shadow_quiet_start[i*WORD_W+:WORD_W]} +
              {1'b0, shadow_quiet_length[i*WORD_W+:WORD_W]};
          quiet_empty_reg[i] <= shadow_quiet_length[i*WORD_W+:WORD_W] == {WORD_W{1'b0}};
        end
        passed_low_reg <= {1'b0, commit_frame[WORD_W-1:0]} - {1'b0, latest_build_frame[WORD_W-1:0]};
        commit_high_reg <= commit_frame[FRAME_W-1:WORD_W];
        latest_high_reg <= latest_build_frame[FRAME_W-1:WORD_W];
        ratio_bad_reg <= (shadow_ratio_num == {RATIO_W{1'b0}}) ||
            (shadow_ratio_den == {RATIO_W{1'b0}});
        frame_bad_reg <= shadow_frame_length == {WORD_W{1'b0}};
        scalar_bad_reg <= (shadow_min_grant == {WORD_W{1'b0}}) ||
            (shadow_wait_bin == {WORD_W{1'b0}});
      end
      if (start_delay_reg) begin
        quiet_bad_reg <= quiet_bad_next;
        // C must be strictly after the latest started build, wrap-safe
        passed_bad_reg <= ((passed_high == {WORD_W{1'b0}}) &&
                           (passed_low_reg[WORD_W-1:0] == {WORD_W{1'b0}})) ||
            passed_high[WORD_W-1];
      end
    end
  end

  // RESULT
  always @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
      reasons <= {REASONS{1'b0}};
    end else begin
      done <= walk_done_reg;
      if (walk_done_reg) begin
        reasons[REASON_PASSED] <= passed_bad_reg;
        reasons[REASON_RATIO] <= ratio_bad_reg;
        reasons[REASON_FRAME] <= frame_bad_reg;
        reasons[REASON_FRONTHAUL] <= fronthaul_bad_reg;
        reasons[REASON_ONU] <= onu_bad_reg;
        reasons[REASON_QUIET] <= quiet_bad_reg;
        reasons[REASON_SCALAR] <= scalar_bad_reg;
        reasons[REASON_TUNING] <= tuning_bad_reg;
      end
    end
  end

endmodule
