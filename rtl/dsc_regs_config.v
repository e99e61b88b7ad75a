// Active copy of the configuration and the served ONUs of the active port.

`include "dsc_widths.vh"

module dsc_regs_config #(
    parameter integer ONUS = 128,
    parameter integer FH_ALLOCS = 32
) (
    clk,
    rst_n,
    apply_next,
    commit_switch,
    next_port,
    shadow_frame_length,
    shadow_ratio_num,
    shadow_ratio_den,
    shadow_anchor_tick,
    shadow_anchor_frame,
    shadow_min_grant,
    shadow_poll_words,
    shadow_poll_interval,
    shadow_wait_bin,
    shadow_fh_enable,
    shadow_fh_alloc_id,
    shadow_fh_onu,
    shadow_fh_phase,
    shadow_fh_spacing,
    shadow_fh_splits,
    shadow_fh_profile,
    shadow_fh_fixed_words,
    shadow_fh_regrant_bound,
    shadow_fh_wavelength,
    shadow_onu_active,
    shadow_onu_ranged0,
    shadow_onu_ranged1,
    shadow_onu_eqd0,
    shadow_onu_eqd1,
    shadow_onu_wavelength,
    shadow_profile_overhead,
    shadow_quiet_enable,
    shadow_quiet_start,
    shadow_quiet_length,
    shadow_quiet_alloc_id,
    shadow_quiet_wavelength,
    cfg_frame_length,
    cfg_ratio_num,
    cfg_ratio_den,
    cfg_anchor_tick,
    cfg_anchor_frame,
    cfg_min_grant,
    cfg_poll_words,
    cfg_poll_interval,
    cfg_wait_bin,
    cfg_fh_enable,
    cfg_fh_eligible,
    cfg_fh_alloc_id,
    cfg_fh_onu,
    cfg_fh_phase,
    cfg_fh_spacing,
    cfg_fh_splits,
    cfg_fh_profile,
    cfg_fh_fixed_words,
    cfg_fh_regrant_bound,
    cfg_fh_generation,
    cfg_fh_flush,
    cfg_onu_active,
    cfg_onu_eqd,
    cfg_profile_overhead,
    cfg_quiet_enable,
    cfg_quiet_start,
    cfg_quiet_length,
    cfg_quiet_alloc_id,
    cfg_quiet_wavelength,
    cfg_onu_wavelength,
    cfg_fh_wavelength,
    active_onu_ranged0,
    active_onu_ranged1,
    active_onu_eqd0,
    active_onu_eqd1,
    onu_eqd_next
);

  `include "dsc_defs.vh"

  // SWITCH COPIES
  // An ONU holds 37 active bits with the delays and ranged bits of both ports,
  // so a copy serves four ONUs. At eight, one enable reached 296 flops.
  localparam integer FH_GROUP = 2;  // fronthaul entries per copy of the switch enable
  localparam integer ONU_GROUP = 4;  // ONUs per copy
  localparam integer FH_COPIES = (FH_ALLOCS + FH_GROUP - 1) / FH_GROUP;
  localparam integer ONU_COPIES = (ONUS + ONU_GROUP - 1) / ONU_GROUP;
  localparam integer ONU_IDS = 1 << ONU_W;

  input wire clk;
  input wire rst_n;

  // Switch steps
  input wire apply_next;  // high in the cycle before the switch cycle
  input wire commit_switch;  // the switch copies the shadow copy
  input wire next_port;  // active port from the switch on

  // Shadow copy
  input wire [WORD_W-1:0] shadow_frame_length;
  input wire [RATIO_W-1:0] shadow_ratio_num;
  input wire [RATIO_W-1:0] shadow_ratio_den;
  input wire [TIME_W-1:0] shadow_anchor_tick;
  input wire [FRAME_W-1:0] shadow_anchor_frame;
  input wire [WORD_W-1:0] shadow_min_grant;
  input wire [WORD_W-1:0] shadow_poll_words;
  input wire [WORD_W-1:0] shadow_poll_interval;
  input wire [WORD_W-1:0] shadow_wait_bin;
  input wire [FH_ALLOCS-1:0] shadow_fh_enable;
  input wire [FH_ALLOCS*ALLOC_ID_W-1:0] shadow_fh_alloc_id;
  input wire [FH_ALLOCS*ONU_W-1:0] shadow_fh_onu;
  input wire [FH_ALLOCS*WORD_W-1:0] shadow_fh_phase;
  input wire [FH_ALLOCS*WORD_W-1:0] shadow_fh_spacing;
  input wire [FH_ALLOCS*SPLITS_W-1:0] shadow_fh_splits;
  input wire [FH_ALLOCS*PROFILE_W-1:0] shadow_fh_profile;
  input wire [FH_ALLOCS*WORD_W-1:0] shadow_fh_fixed_words;
  input wire [FH_ALLOCS*REGRANT_W-1:0] shadow_fh_regrant_bound;
  input wire [FH_ALLOCS*WAVELENGTH_W-1:0] shadow_fh_wavelength;
  input wire [ONUS-1:0] shadow_onu_active;
  input wire [ONUS-1:0] shadow_onu_ranged0;
  input wire [ONUS-1:0] shadow_onu_ranged1;
  input wire [ONUS*WORD_W-1:0] shadow_onu_eqd0;
  input wire [ONUS*WORD_W-1:0] shadow_onu_eqd1;
  input wire [ONUS*WAVELENGTH_W-1:0] shadow_onu_wavelength;
  input wire [PROFILES*OVERHEAD_W-1:0] shadow_profile_overhead;
  input wire [QUIET_WINDOWS-1:0] shadow_quiet_enable;
  input wire [QUIET_WINDOWS*WORD_W-1:0] shadow_quiet_start;
  input wire [QUIET_WINDOWS*WORD_W-1:0] shadow_quiet_length;
  input wire [QUIET_WINDOWS*ALLOC_ID_W-1:0] shadow_quiet_alloc_id;
  input wire [QUIET_WINDOWS*WAVELENGTH_W-1:0] shadow_quiet_wavelength;

  // Active copy
  output wire [WORD_W-1:0] cfg_frame_length;
  output wire [RATIO_W-1:0] cfg_ratio_num;
  output wire [RATIO_W-1:0] cfg_ratio_den;
  output wire [TIME_W-1:0] cfg_anchor_tick;
  output wire [FRAME_W-1:0] cfg_anchor_frame;
  output wire [WORD_W-1:0] cfg_min_grant;
  output wire [WORD_W-1:0] cfg_poll_words;
  output wire [WORD_W-1:0] cfg_poll_interval;
  output wire [WORD_W-1:0] cfg_wait_bin;
  output wire [FH_ALLOCS-1:0] cfg_fh_enable;
  output wire [FH_ALLOCS-1:0] cfg_fh_eligible;  // enabled, with a served ONU
  output wire [FH_ALLOCS*ALLOC_ID_W-1:0] cfg_fh_alloc_id;
  output wire [FH_ALLOCS*ONU_W-1:0] cfg_fh_onu;
  output wire [FH_ALLOCS*WORD_W-1:0] cfg_fh_phase;
  output wire [FH_ALLOCS*WORD_W-1:0] cfg_fh_spacing;
  output wire [FH_ALLOCS*SPLITS_W-1:0] cfg_fh_splits;
  output wire [FH_ALLOCS*PROFILE_W-1:0] cfg_fh_profile;
  output wire [FH_ALLOCS*WORD_W-1:0] cfg_fh_fixed_words;
  output wire [FH_ALLOCS*REGRANT_W-1:0] cfg_fh_regrant_bound;
  output wire [FH_ALLOCS*GENERATION_W-1:0] cfg_fh_generation;
  output wire [FH_ALLOCS-1:0] cfg_fh_flush;
  output wire [ONUS-1:0] cfg_onu_active;  // served on the active port
  output wire [ONUS*WORD_W-1:0] cfg_onu_eqd;  // delay on the active port
  output wire [PROFILES*OVERHEAD_W-1:0] cfg_profile_overhead;
  output wire [QUIET_WINDOWS-1:0] cfg_quiet_enable;
  output wire [QUIET_WINDOWS*WORD_W-1:0] cfg_quiet_start;
  output wire [QUIET_WINDOWS*WORD_W-1:0] cfg_quiet_length;
  output wire [QUIET_WINDOWS*ALLOC_ID_W-1:0] cfg_quiet_alloc_id;
  output wire [QUIET_WINDOWS*WAVELENGTH_W-1:0] cfg_quiet_wavelength;
  output wire [ONUS*WAVELENGTH_W-1:0] cfg_onu_wavelength;
  output wire [FH_ALLOCS*WAVELENGTH_W-1:0] cfg_fh_wavelength;

  // Both ports of the active copy, and the delays the next switch presents
  output wire [ONUS-1:0] active_onu_ranged0;
  output wire [ONUS-1:0] active_onu_ranged1;
  output wire [ONUS*WORD_W-1:0] active_onu_eqd0;
  output wire [ONUS*WORD_W-1:0] active_onu_eqd1;
  output wire [ONUS*WORD_W-1:0] onu_eqd_next;

  reg [WORD_W-1:0] active_frame_length_reg;
  reg [RATIO_W-1:0] active_ratio_num_reg;
  reg [RATIO_W-1:0] active_ratio_den_reg;
  reg [TIME_W-1:0] active_anchor_tick_reg;
  reg [FRAME_W-1:0] active_anchor_frame_reg;
  reg [WORD_W-1:0] active_min_grant_reg;
  reg [WORD_W-1:0] active_poll_words_reg;
  reg [WORD_W-1:0] active_poll_interval_reg;
  reg [WORD_W-1:0] active_wait_bin_reg;
  reg [FH_ALLOCS-1:0] active_fh_enable_reg;
  reg [FH_ALLOCS-1:0] active_fh_eligible_reg;
  reg [FH_ALLOCS*ALLOC_ID_W-1:0] active_fh_alloc_id_reg;
  reg [FH_ALLOCS*ONU_W-1:0] active_fh_onu_reg;
  reg [FH_ALLOCS*WORD_W-1:0] active_fh_phase_reg;
  reg [FH_ALLOCS*WORD_W-1:0] active_fh_spacing_reg;
  reg [FH_ALLOCS*SPLITS_W-1:0] active_fh_splits_reg;
  reg [FH_ALLOCS*PROFILE_W-1:0] active_fh_profile_reg;
  reg [FH_ALLOCS*WORD_W-1:0] active_fh_fixed_words_reg;
  reg [FH_ALLOCS*REGRANT_W-1:0] active_fh_regrant_bound_reg;
  reg [FH_ALLOCS*GENERATION_W-1:0] active_fh_generation_reg;
  reg [FH_ALLOCS-1:0] active_fh_flush_reg;
  reg [ONUS-1:0] active_onu_active_reg;
  reg [ONUS-1:0] active_onu_ranged0_reg;
  reg [ONUS-1:0] active_onu_ranged1_reg;
  reg [ONUS*WORD_W-1:0] active_onu_eqd0_reg;
  reg [ONUS*WORD_W-1:0] active_onu_eqd1_reg;
  reg [ONUS-1:0] served_reg;
  reg [ONUS*WORD_W-1:0] served_eqd_reg;
  reg [ONUS*WAVELENGTH_W-1:0] active_onu_wavelength_reg;
  reg [FH_ALLOCS*WAVELENGTH_W-1:0] active_fh_wavelength_reg;
  reg [PROFILES*OVERHEAD_W-1:0] active_profile_overhead_reg;
  reg [QUIET_WINDOWS-1:0] active_quiet_enable_reg;
  reg [QUIET_WINDOWS*WORD_W-1:0] active_quiet_start_reg;
  reg [QUIET_WINDOWS*WORD_W-1:0] active_quiet_length_reg;
  reg [QUIET_WINDOWS*ALLOC_ID_W-1:0] active_quiet_alloc_id_reg;
  reg [QUIET_WINDOWS*WAVELENGTH_W-1:0] active_quiet_wavelength_reg;


  // SWITCH ENABLES
  // Every copy is loaded from apply_next in the same edge, so the whole active copy
  // still switches in one edge while each enable net drives a few hundred flops.
  // A port switch alone loads only the served bits, the delays, the eligible
  // entries and the generations.
  wire copy_next = apply_next & commit_switch;

  (* keep *) reg scalar_apply_reg;
  (* keep *) reg window_apply_reg;  // profiles and quiet windows
  (* keep *) reg [FH_COPIES-1:0] fh_apply_reg;
  (* keep *) reg [FH_COPIES-1:0] fh_present_reg;
  (* keep *) reg [ONU_COPIES-1:0] onu_apply_reg;
  (* keep *) reg [ONU_COPIES-1:0] onu_present_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scalar_apply_reg <= 1'b0;
      window_apply_reg <= 1'b0;
      fh_apply_reg <= {FH_COPIES{1'b0}};
      fh_present_reg <= {FH_COPIES{1'b0}};
      onu_apply_reg <= {ONU_COPIES{1'b0}};
      onu_present_reg <= {ONU_COPIES{1'b0}};
    end else begin
      scalar_apply_reg <= copy_next;
      window_apply_reg <= copy_next;
      fh_apply_reg <= {FH_COPIES{copy_next}};
      fh_present_reg <= {FH_COPIES{apply_next}};
      onu_apply_reg <= {ONU_COPIES{copy_next}};
      onu_present_reg <= {ONU_COPIES{apply_next}};
    end
  end

  // NEXT SERVED BITS AND DELAYS
  // Taken from the copy and the port that the build will use, two steps ahead of
  // the switch: the served bits, delays and entry fields first, then the
  // generation bumps and eligible entries. The selects are copied per group and
  // settle in the first switch step, and the shadow copy is frozen while a commit
  // is pending.
  (* keep *)reg [ONU_COPIES-1:0] onu_source_reg;  // from the shadow copy
  (* keep *)reg [ONU_COPIES-1:0] onu_port_reg;
  (* keep *)reg [ FH_COPIES-1:0] fh_source_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      onu_source_reg <= {ONU_COPIES{1'b0}};
      onu_port_reg   <= {ONU_COPIES{1'b0}};
      fh_source_reg  <= {FH_COPIES{1'b0}};
    end else begin
      onu_source_reg <= {ONU_COPIES{commit_switch}};
      onu_port_reg   <= {ONU_COPIES{next_port}};
      fh_source_reg  <= {FH_COPIES{commit_switch}};
    end
  end

  reg [ONUS-1:0] served_next_reg;
  reg [ONUS*WORD_W-1:0] eqd_next_reg;

  genvar g;

  generate
    for (g = 0; g < ONUS; g = g + 1) begin : onu_next
      wire source = onu_source_reg[g/ONU_GROUP];
      wire port = onu_port_reg[g/ONU_GROUP];
      wire active_bit = source ? shadow_onu_active[g] : active_onu_active_reg[g];
      wire ranged0 = source ? shadow_onu_ranged0[g] : active_onu_ranged0_reg[g];
      wire ranged1 = source ? shadow_onu_ranged1[g] : active_onu_ranged1_reg[g];
      wire [WORD_W-1:0] eqd0 = source ? shadow_onu_eqd0[g*WORD_W+:WORD_W] :
          active_onu_eqd0_reg[g*WORD_W+:WORD_W];
      wire [WORD_W-1:0] eqd1 = source ? shadow_onu_eqd1[g*WORD_W+:WORD_W] :
          active_onu_eqd1_reg[g*WORD_W+:WORD_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          served_next_reg[g] <= 1'b0;
          eqd_next_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
        end else begin
          served_next_reg[g] <= active_bit & (port ? ranged1 : ranged0);
          eqd_next_reg[g*WORD_W+:WORD_W] <= port ? eqd1 : eqd0;
        end
      end
    end
  endgenerate

  // GENERATION BUMP AND ELIGIBLE ENTRIES
  // An entry bumps when a commit changes its fields or the served bit of its
  // ONU changes. An ONU number past the table changes nothing and serves nothing.
  reg [FH_ALLOCS-1:0] fh_changed_reg;
  reg [FH_ALLOCS*ONU_W-1:0] fh_onu_next_reg;
  reg [FH_ALLOCS-1:0] fh_enable_next_reg;
  reg [FH_ALLOCS-1:0] bump_reg;
  reg [FH_ALLOCS-1:0] eligible_next_reg;

  wire [ONU_IDS-1:0] served_changed_wide = {
    {(ONU_IDS - ONUS) {1'b0}}, served_next_reg ^ served_reg
  };
  wire [ONU_IDS-1:0] served_next_wide = {{(ONU_IDS - ONUS) {1'b0}}, served_next_reg};

  generate
    for (g = 0; g < FH_ALLOCS; g = g + 1) begin : fh_next
      wire source = fh_source_reg[g/FH_GROUP];
      wire [ONU_W-1:0] next_onu = fh_onu_next_reg[g*ONU_W+:ONU_W];
      wire field_changed = (shadow_fh_enable[g] != active_fh_enable_reg[g]) ||
          (shadow_fh_alloc_id[g*ALLOC_ID_W+:ALLOC_ID_W] !=
           active_fh_alloc_id_reg[g*ALLOC_ID_W+:ALLOC_ID_W]) ||
          (shadow_fh_onu[g*ONU_W+:ONU_W] != active_fh_onu_reg[g*ONU_W+:ONU_W]);

      always @(posedge clk) begin
        if (!rst_n) begin
          fh_changed_reg[g] <= 1'b0;
          fh_onu_next_reg[g*ONU_W+:ONU_W] <= {ONU_W{1'b0}};
          fh_enable_next_reg[g] <= 1'b0;
          bump_reg[g] <= 1'b0;
          eligible_next_reg[g] <= 1'b0;
        end else begin
          fh_changed_reg[g] <= source & field_changed;
          fh_onu_next_reg[g*ONU_W+:ONU_W] <= source ? shadow_fh_onu[g*ONU_W+:ONU_W] :
              active_fh_onu_reg[g*ONU_W+:ONU_W];
          fh_enable_next_reg[g] <= source ? shadow_fh_enable[g] : active_fh_enable_reg[g];
          bump_reg[g] <= fh_changed_reg[g] | served_changed_wide[next_onu];
          eligible_next_reg[g] <= fh_enable_next_reg[g] & served_next_wide[next_onu];
        end
      end
    end
  endgenerate

  // SWITCH
  always @(posedge clk) begin
    if (!rst_n) begin
      active_frame_length_reg <= {WORD_W{1'b0}};
      active_ratio_num_reg <= {RATIO_W{1'b0}};
      active_ratio_den_reg <= {RATIO_W{1'b0}};
      active_anchor_tick_reg <= {TIME_W{1'b0}};
      active_anchor_frame_reg <= {FRAME_W{1'b0}};
      active_min_grant_reg <= {WORD_W{1'b0}};
      active_poll_words_reg <= {WORD_W{1'b0}};
      active_poll_interval_reg <= {WORD_W{1'b0}};
      active_wait_bin_reg <= {WORD_W{1'b0}};
    end else if (scalar_apply_reg) begin
      active_frame_length_reg <= shadow_frame_length;
      active_ratio_num_reg <= shadow_ratio_num;
      active_ratio_den_reg <= shadow_ratio_den;
      active_anchor_tick_reg <= shadow_anchor_tick;
      active_anchor_frame_reg <= shadow_anchor_frame;
      active_min_grant_reg <= shadow_min_grant;
      active_poll_words_reg <= shadow_poll_words;
      active_poll_interval_reg <= shadow_poll_interval;
      active_wait_bin_reg <= shadow_wait_bin;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_profile_overhead_reg <= {(PROFILES * OVERHEAD_W) {1'b0}};
      active_quiet_enable_reg <= {QUIET_WINDOWS{1'b0}};
      active_quiet_start_reg <= {(QUIET_WINDOWS * WORD_W) {1'b0}};
      active_quiet_length_reg <= {(QUIET_WINDOWS * WORD_W) {1'b0}};
      active_quiet_alloc_id_reg <= {(QUIET_WINDOWS * ALLOC_ID_W) {1'b0}};
      active_quiet_wavelength_reg <= {(QUIET_WINDOWS * WAVELENGTH_W) {1'b0}};
    end else if (window_apply_reg) begin
      active_profile_overhead_reg <= shadow_profile_overhead;
      active_quiet_enable_reg <= shadow_quiet_enable;
      active_quiet_start_reg <= shadow_quiet_start;
      active_quiet_length_reg <= shadow_quiet_length;
      active_quiet_alloc_id_reg <= shadow_quiet_alloc_id;
      active_quiet_wavelength_reg <= shadow_quiet_wavelength;
    end
  end

  generate
    for (g = 0; g < FH_ALLOCS; g = g + 1) begin : fh_switch
      wire apply = fh_apply_reg[g/FH_GROUP];

      always @(posedge clk) begin
        if (!rst_n) begin
          active_fh_enable_reg[g] <= 1'b0;
          active_fh_alloc_id_reg[g*ALLOC_ID_W+:ALLOC_ID_W] <= {ALLOC_ID_W{1'b0}};
          active_fh_onu_reg[g*ONU_W+:ONU_W] <= {ONU_W{1'b0}};
          active_fh_phase_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          active_fh_spacing_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          active_fh_splits_reg[g*SPLITS_W+:SPLITS_W] <= {SPLITS_W{1'b0}};
          active_fh_profile_reg[g*PROFILE_W+:PROFILE_W] <= {PROFILE_W{1'b0}};
          active_fh_fixed_words_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          active_fh_regrant_bound_reg[g*REGRANT_W+:REGRANT_W] <= {REGRANT_W{1'b0}};
          active_fh_wavelength_reg[g*WAVELENGTH_W+:WAVELENGTH_W] <= {WAVELENGTH_W{1'b0}};
        end else if (apply) begin
          active_fh_enable_reg[g] <= shadow_fh_enable[g];
          active_fh_alloc_id_reg[g*ALLOC_ID_W+:ALLOC_ID_W] <=
              shadow_fh_alloc_id[g*ALLOC_ID_W+:ALLOC_ID_W];
          active_fh_onu_reg[g*ONU_W+:ONU_W] <= shadow_fh_onu[g*ONU_W+:ONU_W];
          active_fh_phase_reg[g*WORD_W+:WORD_W] <= shadow_fh_phase[g*WORD_W+:WORD_W];
          active_fh_spacing_reg[g*WORD_W+:WORD_W] <= shadow_fh_spacing[g*WORD_W+:WORD_W];
          active_fh_splits_reg[g*SPLITS_W+:SPLITS_W] <= shadow_fh_splits[g*SPLITS_W+:SPLITS_W];
          active_fh_profile_reg[g*PROFILE_W+:PROFILE_W] <=
              shadow_fh_profile[g*PROFILE_W+:PROFILE_W];
          active_fh_fixed_words_reg[g*WORD_W+:WORD_W] <= shadow_fh_fixed_words[g*WORD_W+:WORD_W];
          active_fh_regrant_bound_reg[g*REGRANT_W+:REGRANT_W] <=
              shadow_fh_regrant_bound[g*REGRANT_W+:REGRANT_W];
          active_fh_wavelength_reg[g*WAVELENGTH_W+:WAVELENGTH_W] <=
              shadow_fh_wavelength[g*WAVELENGTH_W+:WAVELENGTH_W];
        end
      end

      // ELIGIBLE ENTRY, GENERATION AND FLUSH PULSE
      wire present = fh_present_reg[g/FH_GROUP];

      always @(posedge clk) begin
        if (!rst_n) begin
          active_fh_eligible_reg[g] <= 1'b0;
          active_fh_generation_reg[g*GENERATION_W+:GENERATION_W] <= {GENERATION_W{1'b0}};
          active_fh_flush_reg[g] <= 1'b0;
        end else begin
          active_fh_flush_reg[g] <= present & bump_reg[g];
          if (present) begin
            active_fh_eligible_reg[g] <= eligible_next_reg[g];
          end
          if (present & bump_reg[g]) begin
            active_fh_generation_reg[g*GENERATION_W+:GENERATION_W] <=
                active_fh_generation_reg[g*GENERATION_W+:GENERATION_W] + 1'b1;
          end
        end
      end
    end

    for (g = 0; g < ONUS; g = g + 1) begin : onu_switch
      always @(posedge clk) begin
        if (!rst_n) begin
          active_onu_active_reg[g] <= 1'b0;
          active_onu_ranged0_reg[g] <= 1'b0;
          active_onu_ranged1_reg[g] <= 1'b0;
          active_onu_eqd0_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          active_onu_eqd1_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          active_onu_wavelength_reg[g*WAVELENGTH_W+:WAVELENGTH_W] <= {WAVELENGTH_W{1'b0}};
        end else if (onu_apply_reg[g/ONU_GROUP]) begin
          active_onu_active_reg[g] <= shadow_onu_active[g];
          active_onu_ranged0_reg[g] <= shadow_onu_ranged0[g];
          active_onu_ranged1_reg[g] <= shadow_onu_ranged1[g];
          active_onu_eqd0_reg[g*WORD_W+:WORD_W] <= shadow_onu_eqd0[g*WORD_W+:WORD_W];
          active_onu_eqd1_reg[g*WORD_W+:WORD_W] <= shadow_onu_eqd1[g*WORD_W+:WORD_W];
          active_onu_wavelength_reg[g*WAVELENGTH_W+:WAVELENGTH_W] <=
              shadow_onu_wavelength[g*WAVELENGTH_W+:WAVELENGTH_W];
        end
      end

      // The presented bit and delay are registers of their own, so no port
      // select sits between the switch and their many readers.
      always @(posedge clk) begin
        if (!rst_n) begin
          served_reg[g] <= 1'b0;
          served_eqd_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
        end else if (onu_present_reg[g/ONU_GROUP]) begin
          served_reg[g] <= served_next_reg[g];
          served_eqd_reg[g*WORD_W+:WORD_W] <= eqd_next_reg[g*WORD_W+:WORD_W];
        end
      end
    end
  endgenerate

  // OUTPUTS
  assign cfg_frame_length = active_frame_length_reg;
  assign cfg_ratio_num = active_ratio_num_reg;
  assign cfg_ratio_den = active_ratio_den_reg;
  assign cfg_anchor_tick = active_anchor_tick_reg;
  assign cfg_anchor_frame = active_anchor_frame_reg;
  assign cfg_min_grant = active_min_grant_reg;
  assign cfg_poll_words = active_poll_words_reg;
  assign cfg_poll_interval = active_poll_interval_reg;
  assign cfg_wait_bin = active_wait_bin_reg;
  assign cfg_fh_enable = active_fh_enable_reg;
  assign cfg_fh_eligible = active_fh_eligible_reg;
  assign cfg_fh_alloc_id = active_fh_alloc_id_reg;
  assign cfg_fh_onu = active_fh_onu_reg;
  assign cfg_fh_phase = active_fh_phase_reg;
  assign cfg_fh_spacing = active_fh_spacing_reg;
  assign cfg_fh_splits = active_fh_splits_reg;
  assign cfg_fh_profile = active_fh_profile_reg;
  assign cfg_fh_fixed_words = active_fh_fixed_words_reg;
  assign cfg_fh_regrant_bound = active_fh_regrant_bound_reg;
  assign cfg_fh_generation = active_fh_generation_reg;
  assign cfg_fh_flush = active_fh_flush_reg;
  assign cfg_onu_active = served_reg;
  assign cfg_onu_eqd = served_eqd_reg;
  assign cfg_profile_overhead = active_profile_overhead_reg;
  assign cfg_quiet_enable = active_quiet_enable_reg;
  assign cfg_quiet_start = active_quiet_start_reg;
  assign cfg_quiet_length = active_quiet_length_reg;
  assign cfg_quiet_alloc_id = active_quiet_alloc_id_reg;
  assign cfg_quiet_wavelength = active_quiet_wavelength_reg;
  assign cfg_onu_wavelength = active_onu_wavelength_reg;
  assign cfg_fh_wavelength = active_fh_wavelength_reg;
  assign active_onu_ranged0 = active_onu_ranged0_reg;
  assign active_onu_ranged1 = active_onu_ranged1_reg;
  assign active_onu_eqd0 = active_onu_eqd0_reg;
  assign active_onu_eqd1 = active_onu_eqd1_reg;
  assign onu_eqd_next = eqd_next_reg;

endmodule
