// APB4 register file with shadow and active configuration, the commit switch and the port.

`include "dsc_widths.vh"

module dsc_regs #(
    parameter integer ONUS = 128,
    parameter integer ALLOCS = 512,
    parameter integer FH_ALLOCS = 32,
    parameter integer MAX_SPLITS = 16,
    parameter integer LOOKAHEAD = 8,
    parameter integer MAX_RECORDS = 1024,
    parameter integer REPORT_DEPTH = 1024,
    parameter integer OUTCOME_FRAMES = 4,
    parameter integer WAVELENGTHS = 4
) (
    clk,
    rst_n,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    irq,
    init_done,
    init_done_regs,
    running,
    build_busy,
    current_frame,
    tod_offset,
    build_cycles_last,
    build_cycles_max,
    event_pulse,
    event_regs,
    switch_request,
    switch_frame,
    switch_grant,
    port_fault_sync,
    strobe_event,
    strobe_frame,
    active_port,
    readout_request,
    readout_address,
    stats_readout_ack,
    stats_readout_data,
    ledger_readout_ack,
    ledger_readout_data,
    alloc_rd_enable,
    alloc_rd_index,
    alloc_rd_data,
    ctrl_enable,
    ctrl_clear_counters,
    cfg_frame_length,
    cfg_ratio_num,
    cfg_ratio_den,
    cfg_anchor_tick,
    cfg_anchor_frame,
    cfg_min_grant,
    cfg_poll_words,
    cfg_poll_interval,
    cfg_wait_bin,
    cfg_tod_threshold,
    cfg_epoch,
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
    cfg_onu_moving,
    cfg_onu_tune_need,
    cfg_fh_wavelength
);

  `include "dsc_defs.vh"

  // APB BUS
  localparam integer ADDR_W = `DSC_APB_ADDR_W;
  localparam integer DATA_W = `DSC_APB_DATA_W;
  localparam integer STRB_W = `DSC_APB_STRB_W;
  localparam integer PROT_W = `DSC_APB_PROT_W;

  // STATUS FIELDS
  localparam integer TOD_W = `DSC_TOD_OFFSET_W;
  localparam integer CYCLES_W = `DSC_CYCLES_W;

  // COMMIT REASONS AND INTERRUPTS
  localparam integer REASONS = 8;
  localparam integer IRQ_BITS = 14;
  localparam [EVENT_COUNT-1:0] EVENT_ONE = 1;

  // TABLE READ VIEWS
  // Each table port adds one source, with its hit decoded from the port address
  // and its view of the registered read address.
  localparam integer READ_SOURCES = 2;
  localparam integer SOURCE_SHADOW = 0;
  localparam integer SOURCE_TUNING = 1;

  input wire clk;
  input wire rst_n;

  // APB4 slave
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [ADDR_W-1:0] s_apb_paddr;
  input wire [DATA_W-1:0] s_apb_pwdata;
  input wire [STRB_W-1:0] s_apb_pstrb;
  input wire [PROT_W-1:0] s_apb_pprot;
  output wire [DATA_W-1:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;
  output wire irq;

  // Status from the other units
  input wire init_done;
  output wire init_done_regs;
  input wire running;
  input wire build_busy;
  input wire [FRAME_W-1:0] current_frame;
  input wire [TOD_W-1:0] tod_offset;
  input wire [CYCLES_W-1:0] build_cycles_last;
  input wire [CYCLES_W-1:0] build_cycles_max;
  input wire [EVENT_COUNT-1:0] event_pulse;
  output wire [EVENT_COUNT-1:0] event_regs;

  // Commit switch at build start
  input wire switch_request;
  input wire [FRAME_W-1:0] switch_frame;
  output wire switch_grant;

  // Protection switching
  input wire [1:0] port_fault_sync;
  input wire strobe_event;
  input wire [FRAME_W-1:0] strobe_frame;
  output wire active_port;  // port of the latest build started

  // Counter readout
  output wire readout_request;
  output wire [ADDR_W-1:0] readout_address;
  input wire stats_readout_ack;
  input wire [DATA_W-1:0] stats_readout_data;
  input wire ledger_readout_ack;
  input wire [DATA_W-1:0] ledger_readout_data;

  // Alloc-ID table read port (active copy)
  input wire alloc_rd_enable;
  input wire [INDEX_W-1:0] alloc_rd_index;
  output wire [ALLOC_ENTRY_W-1:0] alloc_rd_data;

  // Active configuration
  output wire ctrl_enable;
  output wire ctrl_clear_counters;
  output wire [WORD_W-1:0] cfg_frame_length;
  output wire [RATIO_W-1:0] cfg_ratio_num;
  output wire [RATIO_W-1:0] cfg_ratio_den;
  output wire [TIME_W-1:0] cfg_anchor_tick;
  output wire [FRAME_W-1:0] cfg_anchor_frame;
  output wire [WORD_W-1:0] cfg_min_grant;
  output wire [WORD_W-1:0] cfg_poll_words;
  output wire [WORD_W-1:0] cfg_poll_interval;
  output wire [WORD_W-1:0] cfg_wait_bin;
  output wire [TOD_W-1:0] cfg_tod_threshold;
  output wire [EPOCH_W-1:0] cfg_epoch;
  output wire [FH_ALLOCS-1:0] cfg_fh_enable;
  output wire [FH_ALLOCS-1:0] cfg_fh_eligible;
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
  output wire [ONUS-1:0] cfg_onu_active;
  output wire [ONUS*WORD_W-1:0] cfg_onu_eqd;
  output wire [PROFILES*OVERHEAD_W-1:0] cfg_profile_overhead;
  output wire [QUIET_WINDOWS-1:0] cfg_quiet_enable;
  output wire [QUIET_WINDOWS*WORD_W-1:0] cfg_quiet_start;
  output wire [QUIET_WINDOWS*WORD_W-1:0] cfg_quiet_length;
  output wire [QUIET_WINDOWS*ALLOC_ID_W-1:0] cfg_quiet_alloc_id;
  output wire [QUIET_WINDOWS*WAVELENGTH_W-1:0] cfg_quiet_wavelength;
  output wire [ONUS*WAVELENGTH_W-1:0] cfg_onu_wavelength;
  output wire [ONUS-1:0] cfg_onu_moving;
  output wire [ONUS*WORD_W-1:0] cfg_onu_tune_need;
  output wire [FH_ALLOCS*WAVELENGTH_W-1:0] cfg_fh_wavelength;

  // SUBMODULE SIGNALS
  wire [FRAME_W-1:0] commit_frame;
  wire pending;
  wire refused;
  wire [REASONS-1:0] reasons;
  wire refused_event;
  wire copy_start;
  wire apply_next;
  wire serving_request;
  wire grant_without_switch;
  wire [FRAME_W-1:0] latest_build_frame;
  wire commit_hold;
  wire force_hold;
  wire check_start;
  wire [FRAME_W-1:0] commit_value;
  wire commit_checked;
  wire config_write;
  wire [ADDR_W-1:2] write_address;
  wire [STRB_W-1:0] write_strobe;
  wire [DATA_W-1:0] write_data;
  wire [STRB_W-1:0] onu_write_strobe;
  wire [DATA_W-1:0] onu_write_data;
  wire [1:0] tune_write_strobe;
  wire [WORD_W-1:0] tune_write_data;
  wire [1:0] port_write_strobe;
  wire [WORD_W-1:0] port_write_data;
  wire alloc_request;
  wire [ADDR_W-1:2] read_address;
  wire [READ_SOURCES-1:0] source_hit;
  wire [READ_SOURCES*DATA_W-1:0] source_data;
  wire config_hit;
  wire [DATA_W-1:0] config_read_data;
  wire tune_hit;
  wire [DATA_W-1:0] tune_read_data;
  wire alloc_done;
  wire [DATA_W-1:0] alloc_read_data;
  wire copy_done;
  wire check_done;
  wire [REASONS-1:0] check_reasons;
  wire latest_build_valid;
  wire decide;
  wire [FRAME_W-1:0] decide_frame;
  wire switch_port;
  wire commit_switch;
  wire commit_apply;
  wire apply_switch;
  wire auto_enable;
  wire [HOLD_OFF_W-1:0] hold_off;
  wire force_write;
  wire force_port;
  wire [FRAME_W-1:0] force_frame;
  wire force_refused;
  wire switch_event;
  wire force_pending;
  wire force_pending_port;
  wire force_refused_status;
  wire [1:0] last_cause;
  wire [FRAME_W-1:0] protect_switch_frame;
  wire [1:0] fault_level;
  wire switched_port;  // follows the switch of the configuration
  wire [ONUS-1:0] active_onu_ranged0;
  wire [ONUS-1:0] active_onu_ranged1;
  wire [ONUS*WORD_W-1:0] active_onu_eqd0;
  wire [ONUS*WORD_W-1:0] active_onu_eqd1;
  wire [ONUS*WORD_W-1:0] onu_eqd_next;

  wire [WORD_W-1:0] shadow_frame_length;
  wire [RATIO_W-1:0] shadow_ratio_num;
  wire [RATIO_W-1:0] shadow_ratio_den;
  wire [TIME_W-1:0] shadow_anchor_tick;
  wire [FRAME_W-1:0] shadow_anchor_frame;
  wire [WORD_W-1:0] shadow_min_grant;
  wire [WORD_W-1:0] shadow_poll_words;
  wire [WORD_W-1:0] shadow_poll_interval;
  wire [WORD_W-1:0] shadow_wait_bin;
  wire [FH_ALLOCS-1:0] shadow_fh_enable;
  wire [FH_ALLOCS*ALLOC_ID_W-1:0] shadow_fh_alloc_id;
  wire [FH_ALLOCS*ONU_W-1:0] shadow_fh_onu;
  wire [FH_ALLOCS*WORD_W-1:0] shadow_fh_phase;
  wire [FH_ALLOCS*WORD_W-1:0] shadow_fh_spacing;
  wire [FH_ALLOCS*SPLITS_W-1:0] shadow_fh_splits;
  wire [FH_ALLOCS*PROFILE_W-1:0] shadow_fh_profile;
  wire [FH_ALLOCS*WORD_W-1:0] shadow_fh_fixed_words;
  wire [FH_ALLOCS*REGRANT_W-1:0] shadow_fh_regrant_bound;
  wire [FH_ALLOCS*WAVELENGTH_W-1:0] shadow_fh_wavelength;
  wire [ONUS-1:0] shadow_onu_active;
  wire [ONUS-1:0] shadow_onu_ranged0;
  wire [ONUS-1:0] shadow_onu_ranged1;
  wire [ONUS*WORD_W-1:0] shadow_onu_eqd0;
  wire [ONUS*WORD_W-1:0] shadow_onu_eqd1;
  wire [PROFILES*OVERHEAD_W-1:0] shadow_profile_overhead;
  wire [QUIET_WINDOWS-1:0] shadow_quiet_enable;
  wire [QUIET_WINDOWS*WORD_W-1:0] shadow_quiet_start;
  wire [QUIET_WINDOWS*WORD_W-1:0] shadow_quiet_length;
  wire [QUIET_WINDOWS*ALLOC_ID_W-1:0] shadow_quiet_alloc_id;
  wire [QUIET_WINDOWS*WAVELENGTH_W-1:0] shadow_quiet_wavelength;
  wire [ONUS*WAVELENGTH_W-1:0] shadow_onu_wavelength;
  wire [ONUS*WORD_W-1:0] shadow_onu_tune_words;

  // ADDRESS AND STROBES
  wire [ADDR_W-1:2] word_address = s_apb_paddr[ADDR_W-1:2];
  wire [DATA_W-1:0] byte_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  // APB ACCESS AND CONTROL REGISTERS
  dsc_regs_apb #(
      .ONUS(ONUS),
      .ALLOCS(ALLOCS),
      .FH_ALLOCS(FH_ALLOCS),
      .MAX_SPLITS(MAX_SPLITS),
      .LOOKAHEAD(LOOKAHEAD),
      .MAX_RECORDS(MAX_RECORDS),
      .REPORT_DEPTH(REPORT_DEPTH),
      .OUTCOME_FRAMES(OUTCOME_FRAMES),
      .WAVELENGTHS(WAVELENGTHS),
      .REASONS(REASONS),
      .IRQ_BITS(IRQ_BITS),
      .READ_SOURCES(READ_SOURCES)
  ) u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_pwrite(s_apb_pwrite),
      .word_address(word_address),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .init_done(init_done),
      .running(running),
      .build_busy(build_busy),
      .current_frame(current_frame),
      .tod_offset(tod_offset),
      .build_cycles_last(build_cycles_last),
      .build_cycles_max(build_cycles_max),
      .event_pulse(event_pulse),
      .commit_frame(commit_frame),
      .pending(pending),
      .refused(refused),
      .reasons(reasons),
      .epoch(cfg_epoch),
      .commit_refused(refused_event | force_refused),
      .switch_apply(commit_apply),
      .switch_event(switch_event),
      .commit_hold(commit_hold),
      .force_hold(force_hold),
      .check_start(check_start),
      .check_done(check_done),
      .commit_value(commit_value),
      .commit_checked(commit_checked),
      .read_address(read_address),
      .source_hit(source_hit),
      .source_data(source_data),
      .config_write(config_write),
      .write_address(write_address),
      .write_strobe(write_strobe),
      .write_data(write_data),
      .onu_write_strobe(onu_write_strobe),
      .onu_write_data(onu_write_data),
      .tune_write_strobe(tune_write_strobe),
      .tune_write_data(tune_write_data),
      .port_write_strobe(port_write_strobe),
      .port_write_data(port_write_data),
      .alloc_request(alloc_request),
      .alloc_done(alloc_done),
      .alloc_read_data(alloc_read_data),
      .readout_request(readout_request),
      .readout_address(readout_address),
      .stats_readout_ack(stats_readout_ack),
      .stats_readout_data(stats_readout_data),
      .ledger_readout_ack(ledger_readout_ack),
      .ledger_readout_data(ledger_readout_data),
      .ctrl_enable(ctrl_enable),
      .ctrl_clear_counters(ctrl_clear_counters),
      .cfg_tod_threshold(cfg_tod_threshold),
      .protect_status({
        22'd0,
        last_cause,
        2'd0,
        fault_level,
        force_refused_status,
        force_pending_port,
        force_pending,
        active_port
      }),
      .protect_switch_frame(protect_switch_frame),
      .auto_enable(auto_enable),
      .hold_off(hold_off),
      .force_write(force_write),
      .force_port(force_port),
      .force_frame(force_frame)
  );

  assign source_hit[SOURCE_SHADOW] = config_hit;
  assign source_data[SOURCE_SHADOW*DATA_W+:DATA_W] = config_read_data;
  assign source_hit[SOURCE_TUNING] = tune_hit;
  assign source_data[SOURCE_TUNING*DATA_W+:DATA_W] = tune_read_data;

  // COMMIT STATUS AND SWITCH
  dsc_regs_switch #(
      .REASONS(REASONS)
  ) u_switch (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .switch_request(switch_request),
      .switch_frame(switch_frame),
      .switch_grant(switch_grant),
      .strobe_event(strobe_event),
      .commit_hold(commit_hold),
      .force_hold(force_hold),
      .commit_checked(commit_checked),
      .commit_value(commit_value),
      .check_reasons(check_reasons),
      .copy_done(copy_done),
      .commit_frame(commit_frame),
      .pending(pending),
      .refused(refused),
      .reasons(reasons),
      .refused_event(refused_event),
      .epoch(cfg_epoch),
      .copy_start(copy_start),
      .apply_next(apply_next),
      .serving_request(serving_request),
      .grant_without_switch(grant_without_switch),
      .latest_build_frame(latest_build_frame),
      .latest_build_valid(latest_build_valid),
      .decide(decide),
      .decide_frame(decide_frame),
      .switch_port(switch_port),
      .commit_switch(commit_switch),
      .commit_apply(commit_apply),
      .apply_switch(apply_switch)
  );

  // SWITCH CONTROL
  dsc_regs_protect u_protect (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .strobe_event(strobe_event),
      .fault_sync(port_fault_sync),
      .auto_enable(auto_enable),
      .hold_off(hold_off),
      .force_write(force_write),
      .force_port(force_port),
      .force_frame(force_frame),
      .build_seen(latest_build_valid),
      .latest_build_frame(latest_build_frame),
      .build_request(switch_request),
      .current_frame(current_frame),
      .decide(decide),
      .decide_frame(decide_frame),
      .switch_port(switch_port),
      .apply_switch(apply_switch),
      .active_port(switched_port),
      .build_port(active_port),
      .force_refused(force_refused),
      .switch_event(switch_event),
      .force_pending(force_pending),
      .force_pending_port(force_pending_port),
      .force_refused_status(force_refused_status),
      .last_cause(last_cause),
      .switch_frame(protect_switch_frame),
      .fault_level(fault_level)
  );

  // SHADOW COPY
  dsc_regs_shadow #(
      .ONUS(ONUS),
      .FH_ALLOCS(FH_ALLOCS)
  ) u_shadow (
      .clk(clk),
      .rst_n(rst_n),
      .address(word_address),
      .read_address(read_address),
      .write_address(write_address),
      .hit(config_hit),
      .read_data(config_read_data),
      .write_enable(config_write),
      .write_strobe(write_strobe),
      .write_data(write_data),
      .onu_write_strobe(onu_write_strobe),
      .onu_write_data(onu_write_data),
      .port_write_strobe(port_write_strobe),
      .port_write_data(port_write_data),
      .shadow_frame_length(shadow_frame_length),
      .shadow_ratio_num(shadow_ratio_num),
      .shadow_ratio_den(shadow_ratio_den),
      .shadow_anchor_tick(shadow_anchor_tick),
      .shadow_anchor_frame(shadow_anchor_frame),
      .shadow_min_grant(shadow_min_grant),
      .shadow_poll_words(shadow_poll_words),
      .shadow_poll_interval(shadow_poll_interval),
      .shadow_wait_bin(shadow_wait_bin),
      .shadow_fh_enable(shadow_fh_enable),
      .shadow_fh_alloc_id(shadow_fh_alloc_id),
      .shadow_fh_onu(shadow_fh_onu),
      .shadow_fh_phase(shadow_fh_phase),
      .shadow_fh_spacing(shadow_fh_spacing),
      .shadow_fh_splits(shadow_fh_splits),
      .shadow_fh_profile(shadow_fh_profile),
      .shadow_fh_fixed_words(shadow_fh_fixed_words),
      .shadow_fh_regrant_bound(shadow_fh_regrant_bound),
      .shadow_fh_wavelength(shadow_fh_wavelength),
      .shadow_onu_active(shadow_onu_active),
      .shadow_onu_ranged0(shadow_onu_ranged0),
      .shadow_onu_ranged1(shadow_onu_ranged1),
      .shadow_onu_eqd0(shadow_onu_eqd0),
      .shadow_onu_eqd1(shadow_onu_eqd1),
      .shadow_onu_wavelength(shadow_onu_wavelength),
      .shadow_profile_overhead(shadow_profile_overhead),
      .shadow_quiet_enable(shadow_quiet_enable),
      .shadow_quiet_start(shadow_quiet_start),
      .shadow_quiet_length(shadow_quiet_length),
      .shadow_quiet_alloc_id(shadow_quiet_alloc_id),
      .shadow_quiet_wavelength(shadow_quiet_wavelength)
  );

  // ACTIVE COPY
  dsc_regs_config #(
      .ONUS(ONUS),
      .FH_ALLOCS(FH_ALLOCS)
  ) u_config (
      .clk(clk),
      .rst_n(rst_n),
      .apply_next(apply_next),
      .commit_switch(commit_switch),
      .next_port(active_port),
      .shadow_frame_length(shadow_frame_length),
      .shadow_ratio_num(shadow_ratio_num),
      .shadow_ratio_den(shadow_ratio_den),
      .shadow_anchor_tick(shadow_anchor_tick),
      .shadow_anchor_frame(shadow_anchor_frame),
      .shadow_min_grant(shadow_min_grant),
      .shadow_poll_words(shadow_poll_words),
      .shadow_poll_interval(shadow_poll_interval),
      .shadow_wait_bin(shadow_wait_bin),
      .shadow_fh_enable(shadow_fh_enable),
      .shadow_fh_alloc_id(shadow_fh_alloc_id),
      .shadow_fh_onu(shadow_fh_onu),
      .shadow_fh_phase(shadow_fh_phase),
      .shadow_fh_spacing(shadow_fh_spacing),
      .shadow_fh_splits(shadow_fh_splits),
      .shadow_fh_profile(shadow_fh_profile),
      .shadow_fh_fixed_words(shadow_fh_fixed_words),
      .shadow_fh_regrant_bound(shadow_fh_regrant_bound),
      .shadow_fh_wavelength(shadow_fh_wavelength),
      .shadow_onu_active(shadow_onu_active),
      .shadow_onu_ranged0(shadow_onu_ranged0),
      .shadow_onu_ranged1(shadow_onu_ranged1),
      .shadow_onu_eqd0(shadow_onu_eqd0),
      .shadow_onu_eqd1(shadow_onu_eqd1),
      .shadow_onu_wavelength(shadow_onu_wavelength),
      .shadow_profile_overhead(shadow_profile_overhead),
      .shadow_quiet_enable(shadow_quiet_enable),
      .shadow_quiet_start(shadow_quiet_start),
      .shadow_quiet_length(shadow_quiet_length),
      .shadow_quiet_alloc_id(shadow_quiet_alloc_id),
      .shadow_quiet_wavelength(shadow_quiet_wavelength),
      .cfg_frame_length(cfg_frame_length),
      .cfg_ratio_num(cfg_ratio_num),
      .cfg_ratio_den(cfg_ratio_den),
      .cfg_anchor_tick(cfg_anchor_tick),
      .cfg_anchor_frame(cfg_anchor_frame),
      .cfg_min_grant(cfg_min_grant),
      .cfg_poll_words(cfg_poll_words),
      .cfg_poll_interval(cfg_poll_interval),
      .cfg_wait_bin(cfg_wait_bin),
      .cfg_fh_enable(cfg_fh_enable),
      .cfg_fh_eligible(cfg_fh_eligible),
      .cfg_fh_alloc_id(cfg_fh_alloc_id),
      .cfg_fh_onu(cfg_fh_onu),
      .cfg_fh_phase(cfg_fh_phase),
      .cfg_fh_spacing(cfg_fh_spacing),
      .cfg_fh_splits(cfg_fh_splits),
      .cfg_fh_profile(cfg_fh_profile),
      .cfg_fh_fixed_words(cfg_fh_fixed_words),
      .cfg_fh_regrant_bound(cfg_fh_regrant_bound),
      .cfg_fh_generation(cfg_fh_generation),
      .cfg_fh_flush(cfg_fh_flush),
      .cfg_onu_active(cfg_onu_active),
      .cfg_onu_eqd(cfg_onu_eqd),
      .cfg_profile_overhead(cfg_profile_overhead),
      .cfg_quiet_enable(cfg_quiet_enable),
      .cfg_quiet_start(cfg_quiet_start),
      .cfg_quiet_length(cfg_quiet_length),
      .cfg_quiet_alloc_id(cfg_quiet_alloc_id),
      .cfg_quiet_wavelength(cfg_quiet_wavelength),
      .cfg_onu_wavelength(cfg_onu_wavelength),
      .cfg_fh_wavelength(cfg_fh_wavelength),
      .active_onu_ranged0(active_onu_ranged0),
      .active_onu_ranged1(active_onu_ranged1),
      .active_onu_eqd0(active_onu_eqd0),
      .active_onu_eqd1(active_onu_eqd1),
      .onu_eqd_next(onu_eqd_next)
  );

  // TUNING TABLE AND BLACKOUTS
  dsc_regs_tuning #(
      .ONUS(ONUS)
  ) u_tuning (
      .clk(clk),
      .rst_n(rst_n),
      .address(word_address),
      .read_address(read_address),
      .write_address(write_address),
      .hit(tune_hit),
      .read_data(tune_read_data),
      .write_enable(config_write),
      .write_strobe(tune_write_strobe),
      .write_words(tune_write_data),
      .apply_next(apply_next),
      .apply_moves(serving_request),
      .clear_moves(grant_without_switch),
      .commit_switch(commit_switch),
      .shadow_frame_length(shadow_frame_length),
      .active_frame_length(cfg_frame_length),
      .shadow_onu_wavelength(shadow_onu_wavelength),
      .active_onu_wavelength(cfg_onu_wavelength),
      .onu_eqd_next(onu_eqd_next),
      .onu_eqd_now(cfg_onu_eqd),
      .shadow_onu_tune_words(shadow_onu_tune_words),
      .cfg_onu_moving(cfg_onu_moving),
      .cfg_onu_tune_need(cfg_onu_tune_need)
  );

  // COMMIT CHECKS
  dsc_regs_check #(
      .ONUS(ONUS),
      .FH_ALLOCS(FH_ALLOCS),
      .MAX_SPLITS(MAX_SPLITS),
      .WAVELENGTHS(WAVELENGTHS)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .start(check_start),
      .commit_frame(commit_value),
      .latest_build_frame(latest_build_frame),
      .shadow_frame_length(shadow_frame_length),
      .shadow_ratio_num(shadow_ratio_num),
      .shadow_ratio_den(shadow_ratio_den),
      .shadow_min_grant(shadow_min_grant),
      .shadow_wait_bin(shadow_wait_bin),
      .shadow_fh_enable(shadow_fh_enable),
      .shadow_fh_alloc_id(shadow_fh_alloc_id),
      .shadow_fh_onu(shadow_fh_onu),
      .shadow_fh_phase(shadow_fh_phase),
      .shadow_fh_spacing(shadow_fh_spacing),
      .shadow_fh_splits(shadow_fh_splits),
      .shadow_fh_profile(shadow_fh_profile),
      .shadow_onu_active(shadow_onu_active),
      .shadow_onu_ranged0(shadow_onu_ranged0),
      .shadow_onu_ranged1(shadow_onu_ranged1),
      .shadow_onu_eqd0(shadow_onu_eqd0),
      .shadow_onu_eqd1(shadow_onu_eqd1),
      .shadow_profile_overhead(shadow_profile_overhead),
      .shadow_quiet_enable(shadow_quiet_enable),
      .shadow_quiet_start(shadow_quiet_start),
      .shadow_quiet_length(shadow_quiet_length),
      .shadow_quiet_wavelength(shadow_quiet_wavelength),
      .shadow_onu_wavelength(shadow_onu_wavelength),
      .shadow_onu_tune_words(shadow_onu_tune_words),
      .active_frame_length(cfg_frame_length),
      .active_onu_ranged0(active_onu_ranged0),
      .active_onu_ranged1(active_onu_ranged1),
      .active_onu_eqd0(active_onu_eqd0),
      .active_onu_eqd1(active_onu_eqd1),
      .active_onu_wavelength(cfg_onu_wavelength),
      .done(check_done),
      .reasons(check_reasons)
  );

  // ALLOC-ID TABLE
  dsc_regs_alloc #(
      .ALLOCS(ALLOCS)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done_regs),
      .apb_request(alloc_request),
      .apb_write(s_apb_pwrite),
      .apb_index(word_address[12:4]),
      .apb_word(word_address[3:2]),
      .apb_write_data(s_apb_pwdata),
      .apb_byte_mask(byte_mask),
      .apb_done(alloc_done),
      .apb_read_data(alloc_read_data),
      .copy_start(copy_start),
      .copy_done(copy_done),
      .alloc_rd_enable(alloc_rd_enable),
      .alloc_rd_index(alloc_rd_index),
      .alloc_rd_data(alloc_rd_data)
  );

  // OUTPUTS
  // A refused COMMIT and a refused FORCE are APB accesses apart, so they never
  // share a cycle
  assign event_regs = ({EVENT_COUNT{refused_event | force_refused}} &
                       (EVENT_ONE << EV_COMMIT_REFUSED)) |
      ({EVENT_COUNT{switch_event}} & (EVENT_ONE << EV_SWITCH));

  // Accepted and ignored: PPROT, the byte offset, PENABLE, the flushed-report
  // event and the strobe's frame. The port that follows the configuration
  // switch stays inside the switch control, because the port of a build
  // counts from its start.
  wire unused_inputs = &{1'b0, s_apb_pprot, s_apb_paddr[1:0], s_apb_penable,
                         event_pulse[EV_FLUSHED_REPORTS], strobe_frame, switched_port};

endmodule
